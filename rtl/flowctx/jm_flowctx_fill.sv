// =============================================================================
// jm_flowctx_fill.sv : fill entries and write tracker of one slice
// =============================================================================

module jm_flowctx_fill
  import jm_pkg::*;
  import jm_flowctx_pkg::*;
#(
    parameter  int unsigned FILLS  = 64,
    parameter  int unsigned WRITES = 16,
    localparam int unsigned FID_W  = (FILLS > 1) ? $clog2(FILLS) : 1,
    localparam int unsigned WID_W  = (WRITES > 1) ? $clog2(WRITES) : 1,
    localparam int unsigned FCNT_W = $clog2(FILLS + 1),
    localparam int unsigned WCNT_W = $clog2(WRITES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Fill allocation from the set-update pipeline
    input  logic                 alloc_valid,
    input  bucket_t              alloc_bucket,
    input  logic                 alloc_scan,
    output logic    [ FID_W-1:0] alloc_id,
    output logic    [FCNT_W-1:0] fills_free,

    // Fill entry end and its scan flag
    input  logic                release_valid,
    input  logic    [FID_W-1:0] release_id,
    input  logic    [FID_W-1:0] query_id,
    output logic                query_scan,
    output bucket_t             query_bucket,

    // Write tracker allocation and responses
    input  logic                 write_alloc_valid,
    input  bucket_t              write_alloc_bucket,
    output logic    [ WID_W-1:0] write_alloc_id,
    output logic    [WCNT_W-1:0] writes_free,
    input  logic                 write_done_valid,
    input  logic    [ WID_W-1:0] write_done_id,

    // Read requests toward the memory port
    output logic                read_valid,
    input  logic                read_ready,
    output logic    [FID_W-1:0] read_id,
    output bucket_t             read_bucket
);

  // ===========================================================================
  // Fill entry free list
  // ===========================================================================

  // Entries are first taken in order from a counter, then from the list of
  // released entries, so no start-up walk is needed.
  logic [FCNT_W-1:0] never_used_q;
  logic              returned_valid;
  logic [ FID_W-1:0] returned_id;
  logic [FCNT_W-1:0] returned_level;
  logic              take_returned;
  logic              returned_in_ready;

  assign take_returned = alloc_valid && (never_used_q == FCNT_W'(FILLS));
  assign alloc_id = (never_used_q != FCNT_W'(FILLS)) ? FID_W'(never_used_q) : returned_id;
  assign fills_free = (FCNT_W'(FILLS) - never_used_q) + returned_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      never_used_q <= '0;
    end else if (alloc_valid && (never_used_q != FCNT_W'(FILLS))) begin
      never_used_q <= never_used_q + 1'b1;
    end
  end

  jm_fifo #(
      .T    (logic [FID_W-1:0]),
      .DEPTH(FILLS)
  ) u_returned (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (release_valid),
      .in_ready (returned_in_ready),
      .in_data  (release_id),
      .out_valid(returned_valid),
      .out_ready(take_returned),
      .out_data (returned_id),
      .level    (returned_level)
  );

  // ===========================================================================
  // Write tracker
  // ===========================================================================

  logic    [WRITES-1:0] write_busy_q;
  bucket_t [WRITES-1:0] write_bucket_q;
  logic    [WRITES-1:0] write_holds_fill_q;
  logic    [WRITES-1:0][FID_W-1:0] write_fill_q;
  logic    [WRITES-1:0] write_match;
  logic    [WCNT_W-1:0] busy_count;
  logic    [FCNT_W-1:0] owed_count;

  always_comb begin
    write_alloc_id = '0;
    for (int entry = WRITES - 1; entry >= 0; entry--) begin
      if (!write_busy_q[entry]) begin
        write_alloc_id = WID_W'(entry);
      end
    end
  end

  always_comb begin
    busy_count = '0;
    for (int entry = 0; entry < WRITES; entry++) begin
      busy_count = busy_count + WCNT_W'(write_busy_q[entry]);
    end
  end
  assign writes_free = WCNT_W'(WRITES) - busy_count;

  // The entry is taken at once, and its bucket is set up one cycle later
  // from a register, which keeps the write compares out of the decide stage.
  // A write allocated with the fill is in the tracker by then. No write to
  // the bucket can be allocated in the setup cycle, because its new pending
  // line keeps every line of the bucket in place (asserted).
  logic                setup_valid_q;
  bucket_t             setup_bucket_q;
  logic                setup_scan_q;
  logic    [FID_W-1:0] setup_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_valid_q <= 1'b0;
    end else begin
      setup_valid_q <= alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    setup_bucket_q <= alloc_bucket;
    setup_scan_q   <= alloc_scan;
    setup_id_q     <= alloc_id;
  end

  // Rule 1: a new fill waits for every write to its bucket, excluding one
  // answered in this cycle
  always_comb begin
    owed_count = '0;
    for (int entry = 0; entry < WRITES; entry++) begin
      write_match[entry] = write_busy_q[entry] && (write_bucket_q[entry] == setup_bucket_q)
                         && !(write_done_valid && (write_done_id == WID_W'(entry)));
      owed_count = owed_count + FCNT_W'(write_match[entry]);
    end
  end

  // ===========================================================================
  // Fill entries
  // ===========================================================================

  bucket_t [FILLS-1:0]             fill_bucket_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the index output is used instead
  logic    [FILLS-1:0]             read_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [FILLS-1:0]             fill_scan_q;
  logic    [FILLS-1:0]             fill_ready_q;
  logic    [FILLS-1:0][WCNT_W-1:0] fill_owed_q;
  logic                            read_grant_valid;
  logic    [FID_W-1:0]             read_grant_index;
  logic    [FID_W-1:0]             waiting_fill;
  logic                            write_done_releases;

  assign waiting_fill = write_fill_q[write_done_id];
  assign write_done_releases = write_done_valid && write_holds_fill_q[write_done_id]
                               && (fill_owed_q[waiting_fill] == WCNT_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_busy_q       <= '0;
      write_holds_fill_q <= '0;
      fill_ready_q       <= '0;
      fill_owed_q        <= '0;
    end else begin

      // Write responses
      if (write_done_valid) begin
        write_busy_q[write_done_id]       <= 1'b0;
        write_holds_fill_q[write_done_id] <= 1'b0;
        if (write_holds_fill_q[write_done_id]) begin
          fill_owed_q[waiting_fill] <= fill_owed_q[waiting_fill] - 1'b1;
        end
        if (write_done_releases) begin
          fill_ready_q[waiting_fill] <= 1'b1;
        end
      end

      // New writes
      if (write_alloc_valid) begin
        write_busy_q[write_alloc_id] <= 1'b1;
      end

      // New fills
      if (setup_valid_q) begin
        fill_owed_q[setup_id_q] <= WCNT_W'(owed_count);
        if (owed_count == '0) begin
          fill_ready_q[setup_id_q] <= 1'b1;
        end
        for (int entry = 0; entry < WRITES; entry++) begin
          if (write_match[entry]) begin
            write_holds_fill_q[entry] <= 1'b1;
          end
        end
      end

      // Read issue
      if (read_valid && read_ready) begin
        fill_ready_q[read_grant_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_alloc_valid) begin
      write_bucket_q[write_alloc_id] <= write_alloc_bucket;
    end
    if (setup_valid_q) begin
      fill_bucket_q[setup_id_q] <= setup_bucket_q;
      fill_scan_q[setup_id_q]   <= setup_scan_q;
      for (int entry = 0; entry < WRITES; entry++) begin
        if (write_match[entry]) begin
          write_fill_q[entry] <= setup_id_q;
        end
      end
    end
  end

  assign query_scan   = fill_scan_q[query_id];
  assign query_bucket = fill_bucket_q[query_id];

  // ===========================================================================
  // Read issue
  // ===========================================================================

  jm_rr_arb #(
      .N(FILLS)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (fill_ready_q),
      .advance    (read_valid && read_ready),
      .grant      (read_grant),
      .grant_valid(read_grant_valid),
      .grant_index(read_grant_index)
  );

  assign read_valid  = read_grant_valid;
  assign read_id     = read_grant_index;
  assign read_bucket = fill_bucket_q[read_grant_index];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The pipeline reserves an entry before it allocates one
  fill_alloc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> (fills_free != '0))
  else $error("%m: fill entry allocated with none free");

  no_write_in_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
                   setup_valid_q && write_alloc_valid |-> (write_alloc_bucket != setup_bucket_q))
  else $error("%m: write to a bucket allocated in the setup cycle of its fill");

  write_alloc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_alloc_valid |-> (writes_free != '0))
  else $error("%m: write tracker entry allocated with none free");

  returned_entry_present :
  assert property (@(posedge clk) disable iff (!rst_n) take_returned |-> returned_valid)
  else $error("%m: fill entry taken from an empty list");

  release_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> returned_in_ready)
  else $error("%m: fill entry released into a full list");

  write_done_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_done_valid |-> write_busy_q[write_done_id])
  else $error("%m: response for a write tracker entry that is free");

  // Rule 1: a fill is never issued while a write to its bucket is awaited
  for (genvar entry = 0; entry < WRITES; entry++) begin : g_rule_one
    no_read_past_write :
    assert property (@(posedge clk) disable iff (!rst_n)
                     read_valid |-> !(write_busy_q[entry] && (write_bucket_q[entry] == read_bucket)))
    else $error("%m: fill issued while a write to its bucket is outstanding");
  end

  no_write_while_fill_owes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_done_valid && write_holds_fill_q[write_done_id]
                   |-> (fill_owed_q[waiting_fill] != '0))
  else $error("%m: write response owed to a fill that waits for none");
`endif

endmodule
