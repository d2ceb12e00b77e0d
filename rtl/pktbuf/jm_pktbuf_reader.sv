// =============================================================================
// jm_pktbuf_reader.sv : in-order beat read port of the packet buffer
// =============================================================================

// FIFO levels are left open where only the handshake is used
/* verilator lint_off PINCONNECTEMPTY */

module jm_pktbuf_reader
  import jm_pkg::*;
#(
    parameter  jm_cfg_t     CFG    = JM_CFG_FULL,
    localparam int unsigned NB     = CFG.num_banks,
    localparam int unsigned BANK_W = $clog2(CFG.num_banks),
    localparam int unsigned ROW_W  = $clog2(CFG.num_cells) - BANK_W + 3
) (
    input logic clk,
    input logic rst_n,

    // Requests by packet, cell index and beat within the cell
    input  logic                     req_valid,
    output logic                     req_ready,
    input  pkt_id_t                  req_id,
    input  cell_t                    req_first_cell,
    input  logic    [CELL_IDX_W-1:0] req_cell_index,
    input  logic    [           2:0] req_beat,

    // Cell list lookup
    output logic                     lookup_valid,
    output pkt_id_t                  lookup_id,
    output logic    [CELL_IDX_W-1:0] lookup_index,
    input  logic                     lookup_grant,
    input  cell_t                    lookup_cell,
    input  logic    [CELL_IDX_W-1:0] lookup_count,

    // Bank read of the first beat; further beats use the following banks
    output logic                          bank_valid,
    output logic [BANK_W-1:0]             bank_index,
    output logic [ ROW_W-1:0]             bank_row,
    input  logic                          bank_grant,
    input  logic [    NB-1:0][BEAT_W-1:0] bank_rdata,

    // Data in request order
    output logic              data_valid,
    output logic [BEAT_W-1:0] data
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned REQUEST_DEPTH = 2;
  localparam int unsigned RESOLVED_DEPTH = 4;
  localparam int unsigned RESOLVED_LEVEL_W = $clog2(RESOLVED_DEPTH + 1);

  typedef struct packed {
    pkt_id_t               id;
    cell_t                 first_cell;
    logic [CELL_IDX_W-1:0] cell_index;
    logic [2:0]            beat;
  } request_t;

  typedef struct packed {
    logic              in_range;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
  } resolved_t;

  // ===========================================================================
  // Requests
  // ===========================================================================

  request_t request_in;
  logic     head_valid;
  logic     head_pop;
  request_t head;

  always_comb begin
    request_in            = '0;
    request_in.id         = req_id;
    request_in.first_cell = req_first_cell;
    request_in.cell_index = req_cell_index;
    request_in.beat       = req_beat;
  end

  jm_fifo #(
      .T    (request_t),
      .DEPTH(REQUEST_DEPTH)
  ) u_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_valid),
      .in_ready (req_ready),
      .in_data  (request_in),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .level    ()
  );

  // ===========================================================================
  // Cell resolution
  // ===========================================================================

  // Every request spends one cycle here, with or without a lookup, so the
  // order is kept. A request issues only with room in the resolved queue.
  logic                             needs_lookup;
  logic                             credit;
  logic      [RESOLVED_LEVEL_W-1:0] resolved_level;
  logic                             inflight_q;
  logic                             inflight_lookup_q;
  cell_t                            inflight_first_cell_q;
  logic      [      CELL_IDX_W-1:0] inflight_cell_index_q;
  logic      [                 2:0] inflight_beat_q;
  cell_t                            resolved_cell;
  resolved_t                        resolved_in;

  assign needs_lookup = (head.cell_index != '0);
  assign credit       = (32'(resolved_level) + 32'(inflight_q)) < RESOLVED_DEPTH;
  assign lookup_valid = head_valid && needs_lookup && credit;
  assign lookup_id    = head.id;
  assign lookup_index = head.cell_index;
  assign head_pop     = head_valid && credit && (!needs_lookup || lookup_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= head_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      inflight_lookup_q     <= needs_lookup;
      inflight_first_cell_q <= head.first_cell;
      inflight_cell_index_q <= head.cell_index;
      inflight_beat_q       <= head.beat;
    end
  end

  always_comb begin
    resolved_cell        = inflight_lookup_q ? lookup_cell : inflight_first_cell_q;
    resolved_in          = '0;
    resolved_in.in_range = !inflight_lookup_q || (inflight_cell_index_q < lookup_count);
    resolved_in.bank     = resolved_cell[BANK_W-1:0] + BANK_W'(inflight_beat_q);
    resolved_in.row      = ROW_W'({(32'(resolved_cell) >> BANK_W), inflight_beat_q});
  end

  // ===========================================================================
  // Bank reads
  // ===========================================================================

  logic                   resolved_valid;
  logic                   resolved_pop;
  resolved_t              resolved;
  logic                   read_q;
  logic                   zero_q;
  logic      [BANK_W-1:0] select_q;
  logic                   data_valid_q;
  logic      [BEAT_W-1:0] data_q;

  jm_fifo #(
      .T    (resolved_t),
      .DEPTH(RESOLVED_DEPTH)
  ) u_resolved (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inflight_q),
      .in_ready (),
      .in_data  (resolved_in),
      .out_valid(resolved_valid),
      .out_ready(resolved_pop),
      .out_data (resolved),
      .level    (resolved_level)
  );

  // A beat past the packet's cells reads no bank and returns zeros
  assign bank_valid   = resolved_valid && resolved.in_range;
  assign bank_index   = resolved.bank;
  assign bank_row     = resolved.row;
  assign resolved_pop = resolved_valid && (!resolved.in_range || bank_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q       <= 1'b0;
      data_valid_q <= 1'b0;
    end else begin
      read_q       <= resolved_pop;
      data_valid_q <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (resolved_pop) begin
      zero_q   <= !resolved.in_range;
      select_q <= resolved.bank;
    end
    if (read_q) begin
      data_q <= zero_q ? '0 : bank_rdata[select_q];
    end
  end

  assign data_valid = data_valid_q;
  assign data       = data_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  resolved_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q |-> (32'(resolved_level) < RESOLVED_DEPTH))
  else $error("%m: resolved queue overflow");

  grant_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) bank_grant |-> bank_valid)
  else $error("%m: bank granted without a request");

  lookup_grant_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_grant |-> lookup_valid)
  else $error("%m: lookup granted without a request");

  first_cell_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> (32'(req_first_cell) < CFG.num_cells))
  else $error("%m: first cell %0d past the cell count", req_first_cell);

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      request_in
  ))
  else $error("%m: request changed before it was taken");
`endif

endmodule
