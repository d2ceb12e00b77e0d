// =============================================================================
// jm_id_pool.sv : per-port packet ID pools
// =============================================================================

// FIFO levels are left open where only the handshake is used
/* verilator lint_off PINCONNECTEMPTY */

module jm_id_pool
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG = JM_CFG_FULL
) (
    input logic clk,
    input logic rst_n,

    // Allocation, one ID per port per cycle
    output logic [CFG.num_ports-1:0]                 alloc_valid,
    output logic [CFG.num_ports-1:0][LOCAL_ID_W-1:0] alloc_local,
    input  logic [CFG.num_ports-1:0]                 alloc_take,

    // IDs freed by the packet buffer
    input  logic    [FREE_LANES-1:0] free_valid,
    output logic    [FREE_LANES-1:0] free_ready,
    input  pkt_id_t [FREE_LANES-1:0] free_id,

    // IDs of frames dropped in ingress, one lane per port
    input  logic [CFG.num_ports-1:0]                 drop_valid,
    output logic [CFG.num_ports-1:0]                 drop_ready,
    input  logic [CFG.num_ports-1:0][LOCAL_ID_W-1:0] drop_local,

    // Every ID of the port is back in its pool
    output logic [CFG.num_ports-1:0] all_returned
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned IDS = CFG.ids_per_port;
  localparam int unsigned ID_AW = $clog2(IDS);
  localparam int unsigned FRESH_W = ID_AW + 1;
  localparam int unsigned LANE_DEPTH = 2;
  localparam int unsigned SOURCES = FREE_LANES + 1;
  localparam int unsigned SOURCE_IW = $clog2(SOURCES);
  localparam int unsigned LANE_IW = $clog2(FREE_LANES);

  typedef logic [ID_AW-1:0] local_t;

  // ===========================================================================
  // Input lanes
  // ===========================================================================

  logic    [FREE_LANES-1:0] lane_valid;
  logic    [FREE_LANES-1:0] lane_pop;
  pkt_id_t [FREE_LANES-1:0] lane_id;
  logic    [        NP-1:0] drop_head_valid;
  logic    [        NP-1:0] drop_pop;
  local_t  [        NP-1:0] drop_head;

  for (genvar lane = 0; lane < FREE_LANES; lane++) begin : g_lane
    jm_fifo #(
        .T    (pkt_id_t),
        .DEPTH(LANE_DEPTH)
    ) u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (free_valid[lane]),
        .in_ready (free_ready[lane]),
        .in_data  (free_id[lane]),
        .out_valid(lane_valid[lane]),
        .out_ready(lane_pop[lane]),
        .out_data (lane_id[lane]),
        .level    ()
    );
  end

  // ===========================================================================
  // One pool per port
  // ===========================================================================

  logic [NP-1:0][SOURCES-1:0] pool_grant;

  for (genvar port = 0; port < NP; port++) begin : g_pool

    logic   [  SOURCES-1:0] request;
    logic                   push;
    logic   [SOURCE_IW-1:0] source;
    local_t                 push_local;
    logic                   push_ready;
    logic                   recycled_valid;
    local_t                 recycled_local;
    logic   [  FRESH_W-1:0] fresh_q;
    logic                   fresh_left;
    logic   [  FRESH_W-1:0] free_level;

    jm_fifo #(
        .T    (local_t),
        .DEPTH(LANE_DEPTH)
    ) u_drop (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (drop_valid[port]),
        .in_ready (drop_ready[port]),
        .in_data  (drop_local[port][ID_AW-1:0]),
        .out_valid(drop_head_valid[port]),
        .out_ready(drop_pop[port]),
        .out_data (drop_head[port]),
        .level    ()
    );

    // Source FREE_LANES is the port's own drop lane
    always_comb begin
      for (int unsigned lane = 0; lane < FREE_LANES; lane++) begin
        request[lane] = lane_valid[lane] && (lane_id[lane][PKT_ID_W-1-:PORT_W] == PORT_W'(port));
      end
      request[FREE_LANES] = drop_head_valid[port];
    end

    jm_rr_arb #(
        .N(SOURCES)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .advance    (1'b1),
        .grant      (pool_grant[port]),
        .grant_valid(push),
        .grant_index(source)
    );

    assign push_local = (32'(source) == FREE_LANES) ? drop_head[port]
        : lane_id[source[LANE_IW-1:0]][ID_AW-1:0];
    assign drop_pop[port] = pool_grant[port][FREE_LANES];

    jm_fifo #(
        .T    (local_t),
        .DEPTH(IDS)
    ) u_free (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push),
        .in_ready (push_ready),
        .in_data  (push_local),
        .out_valid(recycled_valid),
        .out_ready(alloc_take[port] && !fresh_left),
        .out_data (recycled_local),
        .level    (free_level)
    );

    // Never-used IDs first
    assign fresh_left = (fresh_q < FRESH_W'(IDS));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fresh_q <= '0;
      end else if (alloc_take[port] && fresh_left) begin
        fresh_q <= fresh_q + 1'b1;
      end
    end

    assign alloc_valid[port]  = fresh_left || recycled_valid;
    assign all_returned[port] = (free_level == fresh_q);
    always_comb begin
      alloc_local[port]            = '0;
      alloc_local[port][ID_AW-1:0] = fresh_left ? fresh_q[ID_AW-1:0] : recycled_local;
    end

`ifndef SYNTHESIS
    logic [IDS-1:0] shadow_out_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_out_q <= '0;
      end else begin
        if (alloc_take[port]) begin
          shadow_out_q[alloc_local[port][ID_AW-1:0]] <= 1'b1;
        end
        if (push) begin
          shadow_out_q[push_local] <= 1'b0;
        end
      end
    end

    no_id_allocated_twice :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_take[port] |-> alloc_valid[port] && !shadow_out_q[alloc_local[port][ID_AW-1:0]])
    else $error("%m: packet ID %0d allocated while in use", alloc_local[port]);

    no_id_freed_twice :
    assert property (@(posedge clk) disable iff (!rst_n) push |-> shadow_out_q[push_local])
    else $error("%m: packet ID %0d freed while not in use", push_local);

    pool_never_full :
    assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready)
    else $error("%m: ID pool full");
`endif

  end

  always_comb begin
    lane_pop = '0;
    for (int unsigned port = 0; port < NP; port++) begin
      lane_pop |= pool_grant[port][FREE_LANES-1:0];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (IDS == (1 << ID_AW) && IDS >= 2 && IDS <= (1 << LOCAL_ID_W))
    else $fatal(1, "%m: IDs per port %0d must be a power of two", IDS);
  end

  for (genvar lane = 0; lane < FREE_LANES; lane++) begin : g_lane_checks
    freed_id_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid[lane] |-> (32'(free_id[lane][PKT_ID_W-1-:PORT_W]) < NP)
        && (32'(free_id[lane][LOCAL_ID_W-1:0]) < IDS))
    else $error("%m: freed packet ID %h out of range", free_id[lane]);
  end
`endif

endmodule
