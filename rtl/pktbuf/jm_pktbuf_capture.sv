// =============================================================================
// jm_pktbuf_capture.sv : capture read port with pair lookahead
// =============================================================================

// FIFO levels are left open where only the handshake is used
/* verilator lint_off PINCONNECTEMPTY */

module jm_pktbuf_capture
  import jm_pkg::*;
#(
    parameter  jm_cfg_t     CFG    = JM_CFG_FULL,
    localparam int unsigned NB     = CFG.num_banks,
    localparam int unsigned BANK_W = $clog2(CFG.num_banks),
    localparam int unsigned ROW_W  = $clog2(CFG.num_cells) - BANK_W + 3
) (
    input logic clk,
    input logic rst_n,

    // Requests by packet, cell index and even beat within the cell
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

    // Banks taken by writes this cycle, and the pair read chosen around them
    input  logic [    NB-1:0]             write_busy,
    output logic                          bank_take,
    output logic [BANK_W-1:0]             bank_index,
    output logic [ ROW_W-1:0]             bank_row,
    input  logic [    NB-1:0][BEAT_W-1:0] bank_rdata,

    // Pairs in request order
    output logic                data_valid,
    output logic [2*BEAT_W-1:0] data
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned REQUEST_DEPTH = 2;
  localparam int unsigned ENTRIES = 8;
  localparam int unsigned SLOT_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);

  typedef struct packed {
    pkt_id_t               id;
    cell_t                 first_cell;
    logic [CELL_IDX_W-1:0] cell_index;
    logic [2:0]            beat;
  } request_t;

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

  // Every request spends one cycle here, with or without a lookup, and then
  // takes the next entry of the reorder ring.
  logic                   needs_lookup;
  logic                   credit;
  logic  [   COUNT_W-1:0] used_q;
  logic                   inflight_q;
  logic                   inflight_lookup_q;
  cell_t                  inflight_first_cell_q;
  logic  [CELL_IDX_W-1:0] inflight_cell_index_q;
  logic  [           2:0] inflight_beat_q;
  cell_t                  resolved_cell;
  logic                   resolved_in_range;

  assign needs_lookup = (head.cell_index != '0);
  assign credit       = (32'(used_q) + 32'(inflight_q)) < ENTRIES;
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

  assign resolved_cell = inflight_lookup_q ? lookup_cell : inflight_first_cell_q;
  assign resolved_in_range = !inflight_lookup_q || (inflight_cell_index_q < lookup_count);

  // ===========================================================================
  // Reorder ring
  // ===========================================================================

  // A pair reads both of its banks in one cycle. Any of the waiting pairs
  // may read, oldest first, so a pair whose bank is being written does not
  // hold up the ones behind it. Pairs leave in order.
  logic [ ENTRIES-1:0]               issued_q;
  logic [ ENTRIES-1:0]               filled_q;
  logic [ ENTRIES-1:0][  BANK_W-1:0] entry_bank_q;
  logic [ ENTRIES-1:0][   ROW_W-1:0] entry_row_q;
  logic [ ENTRIES-1:0][2*BEAT_W-1:0] entry_data_q;
  logic [  SLOT_W-1:0]               first_q;
  logic [  SLOT_W-1:0]               tail;
  logic                              pick;
  logic [  SLOT_W-1:0]               pick_entry;
  logic                              read_q;
  logic [  SLOT_W-1:0]               read_entry_q;
  logic [  BANK_W-1:0]               read_bank_q;
  logic                              leave;
  logic                              arriving;
  logic [2*BEAT_W-1:0]               pair_rdata;
  logic [  BANK_W-1:0]               resolved_bank;
  logic [   ROW_W-1:0]               resolved_row;

  assign tail          = first_q + SLOT_W'(used_q);
  assign resolved_bank = resolved_cell[BANK_W-1:0] + BANK_W'(inflight_beat_q);
  assign resolved_row  = ROW_W'({(32'(resolved_cell) >> BANK_W), inflight_beat_q});

  always_comb begin
    logic [SLOT_W-1:0] entry;
    logic [BANK_W-1:0] next_bank;
    pick       = 1'b0;
    pick_entry = '0;
    for (int unsigned age = 0; age < ENTRIES; age++) begin
      entry     = first_q + SLOT_W'(age);
      next_bank = entry_bank_q[entry] + 1'b1;
      if (!pick && (age < 32'(used_q)) && !issued_q[entry]
          && !write_busy[entry_bank_q[entry]] && !write_busy[next_bank]) begin
        pick       = 1'b1;
        pick_entry = entry;
      end
    end
  end

  assign bank_take  = pick;
  assign bank_index = entry_bank_q[pick_entry];
  assign bank_row   = entry_row_q[pick_entry];
  // The oldest pair leaves as soon as its data is in, from the banks directly
  assign arriving   = read_q && (read_entry_q == first_q);
  assign pair_rdata = {bank_rdata[read_bank_q+1'b1], bank_rdata[read_bank_q]};
  assign leave      = (used_q != '0) && (filled_q[first_q] || arriving);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q  <= '0;
      used_q   <= '0;
      issued_q <= '0;
      filled_q <= '0;
      read_q   <= 1'b0;
    end else begin
      read_q <= pick;
      used_q <= used_q + COUNT_W'(inflight_q) - COUNT_W'(leave);
      if (leave) begin
        first_q           <= first_q + 1'b1;
        issued_q[first_q] <= 1'b0;
        filled_q[first_q] <= 1'b0;
      end
      if (pick) begin
        issued_q[pick_entry] <= 1'b1;
      end
      if (read_q && !arriving) begin
        filled_q[read_entry_q] <= 1'b1;
      end
      // A pair past the packet's cells reads no bank and is zeros at once
      if (inflight_q && !resolved_in_range) begin
        issued_q[tail] <= 1'b1;
        filled_q[tail] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      read_entry_q <= pick_entry;
      read_bank_q  <= entry_bank_q[pick_entry];
    end
    if (inflight_q) begin
      entry_bank_q[tail] <= resolved_bank;
      entry_row_q[tail]  <= resolved_row;
      if (!resolved_in_range) begin
        entry_data_q[tail] <= '0;
      end
    end
    if (read_q) begin
      entry_data_q[read_entry_q] <= pair_rdata;
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  logic                data_valid_q;
  logic [2*BEAT_W-1:0] data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= leave;
    end
  end

  always_ff @(posedge clk) begin
    if (leave) begin
      data_q <= arriving ? pair_rdata : entry_data_q[first_q];
    end
  end

  assign data_valid = data_valid_q;
  assign data       = data_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (ENTRIES == (1 << SLOT_W))
    else $fatal(1, "%m: reorder ring of %0d entries is not a power of two", ENTRIES);
  end

  ring_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q |-> (32'(used_q) < ENTRIES))
  else $error("%m: reorder ring overflow");

  pick_waiting_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> !issued_q[pick_entry])
  else $error("%m: pair read twice");

  pick_avoids_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick |-> !write_busy[bank_index] && !write_busy[bank_index+1'b1])
  else $error("%m: pair read on a bank being written");

  fill_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_q |-> issued_q[read_entry_q] && !filled_q[read_entry_q] && (used_q != '0))
  else $error("%m: pair data for an entry not waiting for it");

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
