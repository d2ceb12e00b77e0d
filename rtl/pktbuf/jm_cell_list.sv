// =============================================================================
// jm_cell_list.sv : cell lists and cell counts by packet ID
// =============================================================================

// The arbiter's grant index is left open where the one-hot grant is used
/* verilator lint_off PINCONNECTEMPTY */

module jm_cell_list
  import jm_pkg::*;
#(
    parameter jm_cfg_t     CFG        = JM_CFG_FULL,
    parameter int unsigned REQUESTERS = 9,
    parameter type         list_t     = cell_list_write_t
) (
    input logic clk,
    input logic rst_n,

    // Entries from ingress, one per port per cycle, always taken
    input logic  [CFG.num_ports-1:0] write_valid,
    input list_t [CFG.num_ports-1:0] write,

    // Lookups; the result follows the grant by one cycle
    input  logic    [REQUESTERS-1:0]                 lookup_valid,
    input  pkt_id_t [REQUESTERS-1:0]                 lookup_id,
    input  logic    [REQUESTERS-1:0][CELL_IDX_W-1:0] lookup_index,
    output logic    [REQUESTERS-1:0]                 lookup_grant,
    output cell_t   [REQUESTERS-1:0]                 lookup_cell,
    output logic    [REQUESTERS-1:0][CELL_IDX_W-1:0] lookup_count
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Each port owns a low and a high table, so ingress writes never collide
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned IDS = CFG.ids_per_port;
  localparam int unsigned ID_AW = $clog2(IDS);
  localparam int unsigned LOW_W = $clog2(CFG.max_cells_per_packet) - 1;
  localparam int unsigned LOW_CELLS = 1 << LOW_W;
  localparam int unsigned HIGH_W = $clog2(CFG.max_cells_per_packet - LOW_CELLS);
  localparam int unsigned PORT_IW = (NP > 1) ? $clog2(NP) : 1;

  // ===========================================================================
  // Tables
  // ===========================================================================

  logic  [NP-1:0][REQUESTERS-1:0] request;
  logic  [NP-1:0][REQUESTERS-1:0] grant;
  logic  [NP-1:0]                 read;
  cell_t [NP-1:0]                 list_rdata;
  logic  [NP-1:0][CELL_IDX_W-1:0] count_rdata;
  logic  [NP-1:0]                 write_valid_q;
  list_t [NP-1:0]                 write_q;

  for (genvar port = 0; port < NP; port++) begin : g_table

    // The single-port tables give every cycle with an ingress write to them
    always_comb begin
      for (int unsigned index = 0; index < REQUESTERS; index++) begin
        request[port][index] = lookup_valid[index] && !write_valid_q[port]
            && (lookup_id[index][PKT_ID_W-1-:PORT_W] == PORT_W'(port));
      end
    end

    jm_rr_arb #(
        .N(REQUESTERS)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request[port]),
        .advance    (1'b1),
        .grant      (grant[port]),
        .grant_valid(read[port]),
        .grant_index()
    );

    logic [     ID_AW-1:0] read_local;
    logic [CELL_IDX_W-1:0] read_index;

    // One-hot select of the granted lookup
    always_comb begin
      read_local = '0;
      read_index = '0;
      for (int unsigned index = 0; index < REQUESTERS; index++) begin
        read_local |= grant[port][index] ? lookup_id[index][ID_AW-1:0] : '0;
        read_index |= grant[port][index] ? lookup_index[index] : '0;
      end
    end

    // Writes are registered, so the table inputs start at flops. A list's
    // first LOW_CELLS entries are in the low table, the rest in the high one.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_valid_q[port] <= 1'b0;
      end else begin
        write_valid_q[port] <= write_valid[port];
      end
    end

    always_ff @(posedge clk) begin
      if (write_valid[port]) begin
        write_q[port] <= write[port];
      end
    end

    logic                                write_high;
    logic                                read_high;
    logic                                read_high_q;
    logic [ ID_AW+LOW_W-1:0]             low_address;
    logic [ID_AW+HIGH_W-1:0]             high_address;
    logic [             1:0][CELL_W-1:0] half_rdata;

    assign write_high = (32'(write_q[port].index) >= LOW_CELLS);
    assign read_high  = (32'(read_index) >= LOW_CELLS);

    always_comb begin
      low_address  = {read_local, read_index[LOW_W-1:0]};
      high_address = {read_local, read_index[HIGH_W-1:0]};
      if (write_valid_q[port]) begin
        low_address  = {write_q[port].id[ID_AW-1:0], write_q[port].index[LOW_W-1:0]};
        high_address = {write_q[port].id[ID_AW-1:0], write_q[port].index[HIGH_W-1:0]};
      end
    end

    jm_ram_sp #(
        .DEPTH(IDS << LOW_W),
        .WIDTH(CELL_W)
    ) u_list_low (
        .clk  (clk),
        .req  (write_valid_q[port] ? !write_high : (read[port] && !read_high)),
        .we   (write_valid_q[port]),
        .addr (low_address),
        .wdata(write_q[port].cell_id),
        .rdata(half_rdata[0])
    );

    jm_ram_sp #(
        .DEPTH(IDS << HIGH_W),
        .WIDTH(CELL_W)
    ) u_list_high (
        .clk  (clk),
        .req  (write_valid_q[port] ? write_high : (read[port] && read_high)),
        .we   (write_valid_q[port]),
        .addr (high_address),
        .wdata(write_q[port].cell_id),
        .rdata(half_rdata[1])
    );

    always_ff @(posedge clk) begin
      if (read[port]) begin
        read_high_q <= read_high;
      end
    end

    assign list_rdata[port] = half_rdata[read_high_q];

    // A list write also sets the count, so the first-cell write of a new
    // packet clears whatever the ID held before.
    jm_ram_1r1w #(
        .DEPTH(IDS),
        .WIDTH(CELL_IDX_W)
    ) u_count (
        .clk  (clk),
        .we   (write_valid_q[port]),
        .waddr(write_q[port].id[ID_AW-1:0]),
        .wdata(write_q[port].index + 1'b1),
        .re   (read[port]),
        .raddr(read_local),
        .rdata(count_rdata[port])
    );

  end

  // ===========================================================================
  // Results
  // ===========================================================================

  logic [REQUESTERS-1:0][PORT_IW-1:0] result_port_q;

  always_comb begin
    lookup_grant = '0;
    for (int unsigned port = 0; port < NP; port++) begin
      lookup_grant |= grant[port];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < REQUESTERS; index++) begin
      if (lookup_grant[index]) begin
        result_port_q[index] <= PORT_IW'(lookup_id[index][PKT_ID_W-1-:PORT_W]);
      end
    end
  end

  for (genvar index = 0; index < REQUESTERS; index++) begin : g_result
    assign lookup_cell[index]  = list_rdata[result_port_q[index]];
    assign lookup_count[index] = count_rdata[result_port_q[index]];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (HIGH_W >= 1 && CFG.max_cells_per_packet <= (1 << CELL_IDX_W))
    else $fatal(1, "%m: %0d cells a packet do not split into two tables", CFG.max_cells_per_packet);
  end

  for (genvar port = 0; port < NP; port++) begin : g_checks
    write_from_own_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_valid[port] |-> (write[port].id[PKT_ID_W-1-:PORT_W] == PORT_W'(port))
        && (32'(write[port].index) < CFG.max_cells_per_packet))
    else
      $error(
          "%m: port %0d list write for ID %h index %0d", port, write[port].id, write[port].index
      );

    one_reader :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant[port]))
    else $error("%m: two lookups granted on table %0d", port);
  end

  logic [REQUESTERS-1:0] lookup_out_of_range;

  always_comb begin
    for (int unsigned index = 0; index < REQUESTERS; index++) begin
      lookup_out_of_range[index] = lookup_valid[index]
          && ((32'(lookup_id[index][PKT_ID_W-1-:PORT_W]) >= NP)
          || (32'(lookup_id[index][LOCAL_ID_W-1:0]) >= IDS));
    end
  end

  lookup_port_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_out_of_range == '0)
  else $error("%m: lookup for a packet ID of a missing port");
`endif

endmodule
