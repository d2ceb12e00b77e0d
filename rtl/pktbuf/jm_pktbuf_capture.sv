// =============================================================================
// jm_pktbuf_capture.sv : capture read port with beat lookahead
// =============================================================================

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

    // Banks closed to capture this cycle, and up to two beat reads around them
    input  logic [NB-1:0]             blocked,
    output logic [   1:0]             bank_take,
    output logic [   1:0][BANK_W-1:0] bank_index,
    output logic [   1:0][ ROW_W-1:0] bank_row,
    input  logic [NB-1:0][BEAT_W-1:0] bank_rdata,

    // Pairs in request order
    output logic                data_valid,
    output logic [2*BEAT_W-1:0] data
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned ENTRIES = 16;
  localparam int unsigned SLOT_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned BEATS = 2 * ENTRIES;
  localparam int unsigned BEAT_SLOT_W = SLOT_W + 1;

  // ===========================================================================
  // Cell resolution
  // ===========================================================================

  logic [COUNT_W-1:0] used_q;
  logic               resolved_valid;
  logic               resolved_in_range;
  logic [ BANK_W-1:0] resolved_bank;
  logic [  ROW_W-1:0] resolved_row;

  jm_pktbuf_resolve #(
      .CFG      (CFG),
      .OUT_DEPTH(ENTRIES)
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
      .out_level     (used_q),
      .out_valid     (resolved_valid),
      .out_in_range  (resolved_in_range),
      .out_bank      (resolved_bank),
      .out_row       (resolved_row)
  );

  // ===========================================================================
  // Reorder ring
  // ===========================================================================

  // Each entry holds one pair as two beats that read their banks on their
  // own. Up to two beats of any waiting pairs read in a cycle, oldest first
  // and on different banks, so a bank taken by a write delays only its own
  // beat. Pairs leave in order. Beat slot {entry, half} holds the low beat
  // of the pair in half 0.
  logic [ENTRIES-1:0][            1:0]             issued_q;
  logic [ENTRIES-1:0][            1:0]             filled_q;
  logic [ENTRIES-1:0][            1:0][BEAT_W-1:0] entry_data_q;
  logic [ENTRIES-1:0][     BANK_W-1:0]             entry_bank_q;
  logic [ENTRIES-1:0][      ROW_W-1:0]             entry_row_q;
  logic [ SLOT_W-1:0]                              first_q;
  logic [ SLOT_W-1:0]                              tail;
  logic [  BEATS-1:0]                              ready_beat;
  logic [  BEATS-1:0][     BANK_W-1:0]             age_bank;
  logic [  BEATS-1:0][BEAT_SLOT_W-1:0]             age_slot;
  logic [        1:0]                              pick;
  logic [        1:0][BEAT_SLOT_W-1:0]             pick_slot;
  logic [        1:0][     BANK_W-1:0]             pick_bank;
  logic [        1:0]                              issue_q;
  logic [        1:0][BEAT_SLOT_W-1:0]             issue_slot_q;
  logic [        1:0][     BANK_W-1:0]             issue_bank_q;
  logic [        1:0][      ROW_W-1:0]             issue_row;
  logic [        1:0]                              read_q;
  logic [        1:0][BEAT_SLOT_W-1:0]             read_slot_q;
  logic [        1:0][     BANK_W-1:0]             read_bank_q;
  logic [        1:0][     BEAT_W-1:0]             read_rdata;
  logic [        1:0]                              arriving;
  logic [        1:0][     BEAT_W-1:0]             arriving_data;
  logic                                            leave;

  assign tail = first_q + SLOT_W'(used_q);

  // Beats by age, the low beat of a pair first
  always_comb begin
    logic [SLOT_W-1:0] entry;
    for (int unsigned age = 0; age < BEATS; age++) begin
      entry = first_q + SLOT_W'(age / 2);
      age_slot[age] = {entry, 1'(age % 2)};
      age_bank[age] = entry_bank_q[entry] + BANK_W'(age % 2);
      ready_beat[age] = ((age / 2) < 32'(used_q)) && !issued_q[entry][age%2]
          && !blocked[age_bank[age]];
    end
  end

  // The oldest ready beat, then the oldest ready beat on another bank
  always_comb begin
    pick      = '0;
    pick_slot = '0;
    pick_bank = '0;
    for (int unsigned age = 0; age < BEATS; age++) begin
      if (ready_beat[age] && !pick[0]) begin
        pick[0]      = 1'b1;
        pick_slot[0] = age_slot[age];
        pick_bank[0] = age_bank[age];
      end else if (ready_beat[age] && !pick[1] && (age_bank[age] != pick_bank[0])) begin
        pick[1]      = 1'b1;
        pick_slot[1] = age_slot[age];
        pick_bank[1] = age_bank[age];
      end
    end
  end

  // Picks are registered and read the banks in the next cycle. A pair starts
  // at an even beat of its cell, so the high beat's row differs in bit 0.
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (pick[lane]) begin
        issue_slot_q[lane] <= pick_slot[lane];
        issue_bank_q[lane] <= pick_bank[lane];
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      issue_row[lane] = {
        entry_row_q[issue_slot_q[lane][BEAT_SLOT_W-1:1]][ROW_W-1:1], issue_slot_q[lane][0]
      };
    end
  end

  assign bank_take  = issue_q;
  assign bank_index = issue_bank_q;
  assign bank_row   = issue_row;

  // The oldest pair leaves as soon as both beats are in, from the banks
  // directly for a beat read in the cycle before
  always_comb begin
    for (int unsigned half = 0; half < 2; half++) begin
      arriving[half]      = 1'b0;
      arriving_data[half] = entry_data_q[first_q][half];
      for (int unsigned lane = 0; lane < 2; lane++) begin
        read_rdata[lane] = bank_rdata[read_bank_q[lane]];
        if (read_q[lane] && (read_slot_q[lane] == {first_q, 1'(half)})) begin
          arriving[half]      = 1'b1;
          arriving_data[half] = read_rdata[lane];
        end
      end
    end
  end

  assign leave = (used_q != '0) && (filled_q[first_q][0] || arriving[0])
      && (filled_q[first_q][1] || arriving[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q  <= '0;
      used_q   <= '0;
      issued_q <= '0;
      filled_q <= '0;
      issue_q  <= '0;
      read_q   <= '0;
    end else begin
      issue_q <= pick;
      read_q  <= issue_q;
      used_q  <= used_q + COUNT_W'(resolved_valid) - COUNT_W'(leave);
      if (leave) begin
        first_q           <= first_q + 1'b1;
        issued_q[first_q] <= '0;
        filled_q[first_q] <= '0;
      end
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (pick[lane]) begin
          issued_q[pick_slot[lane][BEAT_SLOT_W-1:1]][pick_slot[lane][0]] <= 1'b1;
        end
        if (read_q[lane] && !(leave && (read_slot_q[lane][BEAT_SLOT_W-1:1] == first_q))) begin
          filled_q[read_slot_q[lane][BEAT_SLOT_W-1:1]][read_slot_q[lane][0]] <= 1'b1;
        end
      end
      // A pair past the packet's cells reads no bank and is zeros at once
      if (resolved_valid && !resolved_in_range) begin
        issued_q[tail] <= '1;
        filled_q[tail] <= '1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (issue_q[lane]) begin
        read_slot_q[lane] <= issue_slot_q[lane];
        read_bank_q[lane] <= issue_bank_q[lane];
      end
      if (read_q[lane]) begin
        entry_data_q[read_slot_q[lane][BEAT_SLOT_W-1:1]][read_slot_q[lane][0]] <= read_rdata[lane];
      end
    end
    if (resolved_valid) begin
      entry_bank_q[tail] <= resolved_bank;
      entry_row_q[tail]  <= resolved_row;
      if (!resolved_in_range) begin
        entry_data_q[tail] <= '0;
      end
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
    data_q <= leave ? {arriving_data[1], arriving_data[0]} : data_q;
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
  assert property (@(posedge clk) disable iff (!rst_n) resolved_valid |-> (32'(used_q) < ENTRIES))
  else $error("%m: reorder ring overflow");

  for (genvar lane = 0; lane < 2; lane++) begin : g_checks
    pick_waiting_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        pick[lane] |-> !issued_q[pick_slot[lane][BEAT_SLOT_W-1:1]][pick_slot[lane][0]])
    else $error("%m: beat read twice");

    pick_avoids_closed_banks :
    assert property (@(posedge clk) disable iff (!rst_n) pick[lane] |-> !blocked[pick_bank[lane]])
    else $error("%m: beat read on a closed bank");

    issue_after_pick :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_q[lane] |-> issued_q[issue_slot_q[lane][BEAT_SLOT_W-1:1]][issue_slot_q[lane][0]])
    else $error("%m: beat issued without a pick");

    fill_after_issue :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_q[lane] |-> issued_q[read_slot_q[lane][BEAT_SLOT_W-1:1]][read_slot_q[lane][0]]
        && !filled_q[read_slot_q[lane][BEAT_SLOT_W-1:1]][read_slot_q[lane][0]]
        && (used_q != '0))
    else $error("%m: beat data for a slot not waiting for it");
  end

  issues_on_two_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_q[1] |-> issue_q[0] && (issue_bank_q[0] != issue_bank_q[1]))
  else $error("%m: two beat reads issued on one bank");

  picks_on_two_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick[1] |-> pick[0] && (pick_bank[0] != pick_bank[1]))
  else $error("%m: two beat reads on one bank");

  pair_starts_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      resolved_valid && resolved_in_range |-> !resolved_row[0])
  else $error("%m: capture pair starts at an odd beat");

  pair_within_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      resolved_valid && resolved_in_range |-> (resolved_row[2:0] != 3'd7))
  else $error("%m: capture pair crosses a cell");
`endif

endmodule
