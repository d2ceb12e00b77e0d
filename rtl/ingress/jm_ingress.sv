// =============================================================================
// jm_ingress.sv : MAC ports, cell segmentation and free lists
// =============================================================================

module jm_ingress
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG     = JM_CFG_FULL,
    parameter type     write_t = buf_write_t,
    parameter type     list_t  = cell_list_write_t,
    parameter type     end_t   = frame_end_t
) (
    input logic clk,
    input logic rst_n,

    // Control
    input logic  enable,
    input time_t block_time,

    // AXI4-Stream receive
    input  logic [CFG.num_ports-1:0]                 s_axis_tvalid,
    output logic [CFG.num_ports-1:0]                 s_axis_tready,
    input  logic [CFG.num_ports-1:0][    BEAT_W-1:0] s_axis_tdata,
    input  logic [CFG.num_ports-1:0][BEAT_BYTES-1:0] s_axis_tkeep,
    input  logic [CFG.num_ports-1:0]                 s_axis_tlast,
    input  logic [CFG.num_ports-1:0][      TIME_W:0] s_axis_tuser,

    // Beat writes into the packet buffer
    output logic   [CFG.num_ports-1:0] write_valid,
    input  logic   [CFG.num_ports-1:0] write_ready,
    output write_t [CFG.num_ports-1:0] write_data,

    // Cell list writes, always accepted
    output logic  [CFG.num_ports-1:0] cell_list_valid,
    output list_t [CFG.num_ports-1:0] cell_list,

    // Header beats and frame ends toward the parser
    output logic         [CFG.num_ports-1:0] header_valid,
    output header_beat_t [CFG.num_ports-1:0] header,
    output logic         [CFG.num_ports-1:0] frame_end_valid,
    output end_t         [CFG.num_ports-1:0] frame_end,

    // Returned cells and packet IDs
    input  logic    [FREE_LANES-1:0] cell_free_valid,
    output logic    [FREE_LANES-1:0] cell_free_ready,
    input  cell_t   [FREE_LANES-1:0] cell_free,
    input  logic    [FREE_LANES-1:0] id_free_valid,
    output logic    [FREE_LANES-1:0] id_free_ready,
    input  pkt_id_t [FREE_LANES-1:0] id_free,

    // Statistics
    output port_stats_t [CFG.num_ports-1:0] stats,

    // No packet ID is out, so no frame is received and no packet is held
    output logic idle
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned CELL_LANES = FREE_LANES + NP;

  // A port has first claim on the banks once every NP cycles, so its oldest
  // beat waits at most NP cycles. A last beat has at most WRITE_DEPTH +
  // WINDOW - 1 beats ahead of it, reaches the window two cycles after it is
  // taken and is written from the output register a cycle after it leaves.
  localparam int unsigned WRITE_DEPTH = INGRESS_WRITE_DEPTH;
  localparam int unsigned WINDOW = NP;
  localparam int unsigned FRAME_END_DELAY = frame_end_delay(NP);
  localparam int unsigned NB = CFG.num_banks;
  localparam int unsigned BANK_W = $clog2(NB);
  localparam int unsigned PORT_IW = (NP > 1) ? $clog2(NP) : 1;

  // ===========================================================================
  // Pools
  // ===========================================================================

  logic  [        NP-1:0]                 stash_valid;
  cell_t [        NP-1:0]                 stash_cell;
  logic  [        NP-1:0]                 stash_take;
  logic  [CELL_LANES-1:0]                 pool_free_valid;
  logic  [CELL_LANES-1:0]                 pool_free_ready;
  cell_t [CELL_LANES-1:0]                 pool_free_cell;
  logic  [        NP-1:0]                 id_valid;
  logic  [        NP-1:0][LOCAL_ID_W-1:0] id_local;
  logic  [        NP-1:0]                 id_take;
  logic  [        NP-1:0]                 return_cell_valid;
  logic  [        NP-1:0]                 return_cell_ready;
  cell_t [        NP-1:0]                 return_cell;
  logic  [        NP-1:0]                 return_id_valid;
  logic  [        NP-1:0]                 return_id_ready;
  logic  [        NP-1:0][LOCAL_ID_W-1:0] return_id;
  logic  [        NP-1:0]                 all_returned;

  assign pool_free_valid = {return_cell_valid, cell_free_valid};
  assign pool_free_cell = {return_cell, cell_free};
  assign cell_free_ready = pool_free_ready[FREE_LANES-1:0];
  assign return_cell_ready = pool_free_ready[CELL_LANES-1:FREE_LANES];

  jm_cell_pool #(
      .CFG  (CFG),
      .LANES(CELL_LANES)
  ) u_cell_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .stash_valid(stash_valid),
      .stash_cell (stash_cell),
      .stash_take (stash_take),
      .free_valid (pool_free_valid),
      .free_ready (pool_free_ready),
      .free_cell  (pool_free_cell)
  );

  jm_id_pool #(
      .CFG(CFG)
  ) u_id_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (id_valid),
      .alloc_local (id_local),
      .alloc_take  (id_take),
      .free_valid  (id_free_valid),
      .free_ready  (id_free_ready),
      .free_id     (id_free),
      .drop_valid  (return_id_valid),
      .drop_ready  (return_id_ready),
      .drop_local  (return_id),
      .all_returned(all_returned)
  );

  assign idle = &all_returned;

  // ===========================================================================
  // Ports
  // ===========================================================================

  logic   [NP-1:0][WINDOW-1:0] window_valid;
  write_t [NP-1:0][WINDOW-1:0] window;
  logic   [NP-1:0][WINDOW-1:0] take;

  // Frames are never back-pressured, so ready is simply the synchronized
  // reset: low in reset and high from the first cycle after it.
  assign s_axis_tready = {NP{rst_n}};

  for (genvar port = 0; port < NP; port++) begin : g_port
    jm_ingress_port #(
        .CFG            (CFG),
        .PORT           (port),
        .WRITE_DEPTH    (WRITE_DEPTH),
        .WINDOW         (WINDOW),
        .FRAME_END_DELAY(FRAME_END_DELAY),
        .write_t        (write_t),
        .list_t         (list_t),
        .end_t          (end_t)
    ) u_port (
        .clk              (clk),
        .rst_n            (rst_n),
        .enable           (enable),
        .block_time       (block_time),
        .tvalid           (s_axis_tvalid[port]),
        .tdata            (s_axis_tdata[port]),
        .tkeep            (s_axis_tkeep[port]),
        .tlast            (s_axis_tlast[port]),
        .tuser            (s_axis_tuser[port]),
        .stash_valid      (stash_valid[port]),
        .stash_cell       (stash_cell[port]),
        .stash_take       (stash_take[port]),
        .id_valid         (id_valid[port]),
        .id_local         (id_local[port]),
        .id_take          (id_take[port]),
        .window_valid     (window_valid[port]),
        .window           (window[port]),
        .take             (take[port]),
        .write_pending    (write_valid[port]),
        .cell_list_valid  (cell_list_valid[port]),
        .cell_list        (cell_list[port]),
        .header_valid     (header_valid[port]),
        .header           (header[port]),
        .frame_end_valid  (frame_end_valid[port]),
        .frame_end        (frame_end[port]),
        .return_cell_valid(return_cell_valid[port]),
        .return_cell_ready(return_cell_ready[port]),
        .return_cell      (return_cell[port]),
        .return_id_valid  (return_id_valid[port]),
        .return_id_ready  (return_id_ready[port]),
        .return_id        (return_id[port]),
        .stats            (stats[port])
    );
  end

  // ===========================================================================
  // Write scheduling
  // ===========================================================================

  // Ports claim banks in a priority order that rotates every cycle. Each port
  // writes the oldest beat in its window whose bank is still free. The other
  // ports claim at most NP - 1 banks, so a window of NP beats of one cell
  // always finds one. The packet buffer sees no conflict among the writes.
  logic [PORT_IW-1:0]                         first_port_q;
  logic [     NP-1:0][WINDOW-1:0]             choose;
  logic [     NP-1:0][WINDOW-1:0][BANK_W-1:0] bank;

  for (genvar port = 0; port < NP; port++) begin : g_bank
    for (genvar slot = 0; slot < WINDOW; slot++) begin : g_slot
      assign bank[port][slot] = window[port][slot].cell_id[BANK_W-1:0]
          + BANK_W'(window[port][slot].beat);
    end
  end

  // Bank compares between the slots of different ports
  logic [NP-1:0][WINDOW-1:0][NP-1:0][WINDOW-1:0] same_bank;

  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      for (int unsigned slot = 0; slot < WINDOW; slot++) begin
        for (int unsigned other = 0; other < NP; other++) begin
          for (int unsigned other_slot = 0; other_slot < WINDOW; other_slot++) begin
            same_bank[port][slot][other][other_slot] = (other != port)
                && (bank[port][slot] == bank[other][other_slot]);
          end
        end
      end
    end
  end

  // One schedule for each first port, chosen by the rotation
  // Within a schedule the order of the ports is fixed, so no port number
  // selects window data on the path from one turn to the next.
  logic [NP-1:0][NP-1:0][WINDOW-1:0] schedule;

  always_comb begin
    logic [PORT_IW-1:0] port;
    logic [PORT_IW-1:0] earlier;
    logic               found;
    logic               blocked;
    schedule = '0;
    for (int unsigned first = 0; first < NP; first++) begin
      for (int unsigned turn = 0; turn < NP; turn++) begin
        port  = PORT_IW'(first + turn);
        found = 1'b0;
        for (int unsigned slot = 0; slot < WINDOW; slot++) begin
          blocked = 1'b0;
          for (int unsigned prior = 0; prior < turn; prior++) begin
            earlier = PORT_IW'(first + prior);
            blocked |= (schedule[first][earlier] & same_bank[port][slot][earlier]) != '0;
          end
          if (!found && window_valid[port][slot] && !blocked) begin
            found                       = 1'b1;
            schedule[first][port][slot] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    choose = '0;
    for (int unsigned first = 0; first < NP; first++) begin
      choose |= (first_port_q == PORT_IW'(first)) ? schedule[first] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_port_q <= '0;
    end else begin
      first_port_q <= first_port_q + 1'b1;
    end
  end

  // Scheduled writes are registered toward the packet buffer. Writes are
  // never refused there, but if one were, every port would stop choosing for
  // a cycle so that only the refused writes are offered again.
  logic   [NP-1:0] write_valid_q;
  write_t [NP-1:0] write_q;
  logic            refused;

  assign refused = (write_valid_q & ~write_ready) != '0;

  for (genvar port = 0; port < NP; port++) begin : g_write
    write_t chosen;

    always_comb begin
      chosen = '0;
      for (int unsigned slot = 0; slot < WINDOW; slot++) begin
        chosen |= choose[port][slot] ? window[port][slot] : '0;
      end
    end

    assign take[port] = refused ? '0 : choose[port];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_valid_q[port] <= 1'b0;
      end else if (!refused) begin
        write_valid_q[port] <= (choose[port] != '0);
      end else begin
        write_valid_q[port] <= write_valid_q[port] && !write_ready[port];
      end
    end

    always_ff @(posedge clk) begin
      if (!refused) begin
        write_q[port] <= chosen;
      end
    end
  end

  assign write_valid = write_valid_q;
  assign write_data  = write_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (FRAME_END_DELAY == NP * (WRITE_DEPTH + WINDOW) + 4)
    else $fatal(1, "%m: frame end delay %0d does not match the write path", FRAME_END_DELAY);
    assert (NP == (1 << PORT_IW) && NB == (1 << BANK_W))
    else $fatal(1, "%m: port count %0d and bank count %0d must be powers of two", NP, NB);
  end

  writes_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) (write_valid & ~write_ready) == '0)
  else $error("%m: packet buffer refused a conflict-free write");

  ready_outside_reset :
  assert property (@(posedge clk) s_axis_tready == {NP{rst_n}})
  else $error("%m: tready differs from the reset state");

  for (genvar port = 0; port < NP; port++) begin : g_checks
    logic [FRAME_END_DELAY-1:0] last_beat_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_beat_q <= '0;
      end else begin
        last_beat_q <= {
          last_beat_q[FRAME_END_DELAY-2:0], s_axis_tvalid[port] && s_axis_tlast[port]
        };
      end
    end

    frame_end_after_last_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_end_valid[port] |-> last_beat_q[FRAME_END_DELAY-1])
    else $error("%m: port %0d frame end not %0d cycles after a last beat", port, FRAME_END_DELAY);
  end
`endif

endmodule
