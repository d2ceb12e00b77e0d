// =============================================================================
// jm_pktbuf_reader.sv : in-order beat read port of the packet buffer
// =============================================================================

// The resolved queue is sized so that its ready is never needed
/* verilator lint_off PINCONNECTEMPTY */

module jm_pktbuf_reader
  import jm_pkg::*;
#(
    parameter  jm_cfg_t     CFG    = JM_CFG_FULL,
    parameter  int unsigned WAIT_W = 6,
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

    // New cell lists
    input logic    [CFG.num_ports-1:0] list_valid,
    input pkt_id_t [CFG.num_ports-1:0] list_id,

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
    output logic [WAIT_W-1:0]             bank_wait,
    input  logic [    NB-1:0][BEAT_W-1:0] bank_rdata,

    // Data in request order
    output logic              data_valid,
    output logic [BEAT_W-1:0] data
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned RESOLVED_DEPTH = 4;
  localparam int unsigned RESOLVED_LEVEL_W = $clog2(RESOLVED_DEPTH + 1);

  typedef struct packed {
    logic              in_range;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
  } resolved_t;

  // ===========================================================================
  // Cell resolution
  // ===========================================================================

  logic                             resolved_push;
  logic      [RESOLVED_LEVEL_W-1:0] resolved_level;
  resolved_t                        resolved_in;

  jm_pktbuf_resolve #(
      .CFG      (CFG),
      .OUT_DEPTH(RESOLVED_DEPTH)
  ) u_resolve (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req_id        (req_id),
      .req_first_cell(req_first_cell),
      .req_cell_index(req_cell_index),
      .req_beat      (req_beat),
      .list_valid    (list_valid),
      .list_id       (list_id),
      .lookup_valid  (lookup_valid),
      .lookup_id     (lookup_id),
      .lookup_index  (lookup_index),
      .lookup_grant  (lookup_grant),
      .lookup_cell   (lookup_cell),
      .lookup_count  (lookup_count),
      .out_level     (resolved_level),
      .out_valid     (resolved_push),
      .out_in_range  (resolved_in.in_range),
      .out_bank      (resolved_in.bank),
      .out_row       (resolved_in.row)
  );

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
      .in_valid (resolved_push),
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

  // Cycles the head read has been refused a bank, for its priority
  logic [WAIT_W-1:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!bank_valid || bank_grant) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  assign bank_wait = wait_q;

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
  assert property (@(posedge clk) disable iff (!rst_n)
      resolved_push |-> (32'(resolved_level) < RESOLVED_DEPTH))
  else $error("%m: resolved queue overflow");

  grant_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) bank_grant |-> bank_valid)
  else $error("%m: bank granted without a request");

  wait_counts_refusals :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_valid && !bank_grant && (wait_q != '1) |=> (wait_q == $past(
      wait_q
  ) + 1'b1))
  else $error("%m: bank wait count lost a cycle");
`endif

endmodule
