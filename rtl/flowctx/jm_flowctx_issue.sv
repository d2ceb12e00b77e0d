// =============================================================================
// jm_flowctx_issue.sv : lookup buffer, walks and stage A of one slice
// =============================================================================

module jm_flowctx_issue
  import jm_pkg::*;
  import jm_flowctx_pkg::*;
#(
    parameter  jm_cfg_t     CFG         = JM_CFG_FULL,
    parameter  type         op_t        = logic,
    localparam int unsigned FILLS       = CFG.fill_entries / CFG.num_slices,
    localparam int unsigned FID_W       = (FILLS > 1) ? $clog2(FILLS) : 1,
    localparam int unsigned FCNT_W      = $clog2(FILLS + 1),
    localparam int unsigned WRITES      = CFG.writeback_entries,
    localparam int unsigned WCNT_W      = $clog2(WRITES + 1),
    localparam int unsigned SETS        = CFG.sets_per_slice,
    localparam int unsigned SET_BITS    = $clog2(SETS),
    localparam int unsigned LINE_BITS   = $clog2(CFG.lines_per_set),
    localparam int unsigned OUT_DEPTH   = 8,
    localparam int unsigned END_DEPTH   = 8,
    localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1),
    localparam int unsigned END_LEVEL_W = $clog2(END_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input bucket_t bucket_mask,

    // Walk of the set RAM, after reset and at a table clear
    input  logic                clear_start,
    output logic                init_busy,
    output logic [SET_BITS-1:0] init_set,

    // Lookups
    input  logic        lookup_valid,
    output logic        lookup_ready,
    input  lookup_req_t lookup,
    input  logic        oldest_valid,
    input  time_t       oldest_time,
    input  time_t       block_time,
    output time_t       reference_time,
    output logic        lookup_stall,

    // Context writes, and slots of contexts that expired at hand-off
    input  logic                                    context_write_valid,
    output logic                                    context_write_ready,
    input  context_write_t                          context_write,
    input  logic                                    end_valid,
    output logic                                    end_ready,
    input  logic           [SET_BITS+LINE_BITS-1:0] end_slot,

    // Returned bucket at the head of its queue
    input logic                head_valid,
    input logic    [FID_W-1:0] head_id,
    input logic                head_scan,
    input bucket_t             head_bucket,

    // Scanner visits and cache flush
    input  logic    scan_valid,
    output logic    scan_ready,
    input  bucket_t scan_bucket,
    input  logic    flush_start,
    output logic    flush_idle,
    output logic    visit_idle,

    // Free entries downstream
    input logic [     FCNT_W-1:0] fills_free,
    input logic [     WCNT_W-1:0] writes_free,
    input logic [     WCNT_W-1:0] write_level,
    input logic [OUT_LEVEL_W-1:0] out_level,
    input logic [END_LEVEL_W-1:0] end_level,

    // Ops in later stages
    input logic                    b_valid,
    input op_kind_e                b_kind,
    input logic     [SET_BITS-1:0] b_set,
    input logic                    c_valid,
    input op_kind_e                c_kind,
    input logic     [SET_BITS-1:0] c_set,
    input logic                    d_valid,
    input op_kind_e                d_kind,
    input logic                    e_valid,
    input op_kind_e                e_kind,
    input logic                    f_valid,
    input op_kind_e                f_kind,

    // Outcomes of stage C
    input logic lookup_commit,
    input logic lookup_fail,
    input logic release_seen,
    input logic scan_taken,
    input logic scan_retry,
    input logic flush_report,
    input logic flush_line_done,

    // Outcomes of stage F
    input logic                          pass_done,
    input logic                          pass_final,
    input logic                          pass_resolved,
    input logic                          age_request,
    input logic [SET_BITS+LINE_BITS-1:0] age_slot,

    // Stage A
    output logic a_valid,
    output op_t  a_op
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NS = CFG.num_slices;
  localparam int unsigned SLICE_BITS = (NS > 1) ? $clog2(NS) : 0;
  localparam int unsigned LINES = CFG.lines_per_set;
  localparam int unsigned SLOTS = SETS * LINES;
  localparam int unsigned SLOT_BITS = SET_BITS + LINE_BITS;
  localparam int unsigned LOOKUP_DEPTH = 4;
  localparam int unsigned LOOKUP_PTR_W = $clog2(LOOKUP_DEPTH);
  localparam int unsigned LOOKUP_CNT_W = $clog2(LOOKUP_DEPTH + 1);

  typedef logic [SET_BITS-1:0] set_index_t;
  typedef logic [LINE_BITS-1:0] way_index_t;
  typedef logic [FID_W-1:0] fill_id_t;

  // Helpers take whole line and bucket fields and use the bits of this slice
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_index_t line_set(line_t line);
    return line[WAY_W+:SET_BITS];
  endfunction

  function automatic way_index_t line_way(line_t line);
    return line[LINE_BITS-1:0];
  endfunction

  function automatic set_index_t bucket_set(bucket_t bucket);
    return bucket[SLICE_BITS+:SET_BITS];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Set walk
  // ===========================================================================

  // Set state lives in a RAM with no reset, so every set is cleared first. A
  // table clear walks the sets again, which invalidates every line without
  // write-back.
  logic       init_busy_q;
  set_index_t init_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_set_q  <= '0;
    end else if (clear_start) begin
      init_busy_q <= 1'b1;
      init_set_q  <= '0;
    end else if (init_busy_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == set_index_t'(SETS - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_busy = init_busy_q;
  assign init_set  = init_set_q;

  // ===========================================================================
  // Lookup buffer
  // ===========================================================================

  // Lookups issue ahead of their commit in stage C. A lookup that finds its
  // set full is replayed with every younger lookup.
  lookup_req_t                    lookup_entry_q     [LOOKUP_DEPTH];
  logic        [LOOKUP_PTR_W-1:0] lookup_head_q;
  logic        [LOOKUP_CNT_W-1:0] lookup_count_q;
  logic        [LOOKUP_CNT_W-1:0] lookup_issued_q;
  logic                           lookup_push;
  logic                           lookup_issue;
  logic                           wait_release_q;
  logic        [LOOKUP_PTR_W-1:0] lookup_issue_slot;
  logic        [LOOKUP_PTR_W-1:0] lookup_tail_slot;
  lookup_req_t                    lookup_next;
  bucket_t                        lookup_next_bucket;

  assign lookup_ready = !init_busy_q && (lookup_count_q != LOOKUP_CNT_W'(LOOKUP_DEPTH));
  assign lookup_push = lookup_valid && lookup_ready;
  assign lookup_issue_slot = lookup_head_q + LOOKUP_PTR_W'(lookup_issued_q);
  assign lookup_tail_slot = lookup_head_q + LOOKUP_PTR_W'(lookup_count_q);
  assign lookup_next = lookup_entry_q[lookup_issue_slot];
  assign lookup_next_bucket = lookup_next.packet.parse.table_hash[BUCKET_W-1:0] & bucket_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_head_q   <= '0;
      lookup_count_q  <= '0;
      lookup_issued_q <= '0;
      wait_release_q  <= 1'b0;
    end else begin
      lookup_count_q <= lookup_count_q + LOOKUP_CNT_W'(lookup_push) - LOOKUP_CNT_W'(lookup_commit);
      if (lookup_commit) begin
        lookup_head_q <= lookup_head_q + 1'b1;
      end
      if (lookup_fail) begin
        lookup_issued_q <= '0;
      end else begin
        lookup_issued_q <= lookup_issued_q + LOOKUP_CNT_W'(lookup_issue)
                           - LOOKUP_CNT_W'(lookup_commit);
      end
      if (lookup_fail) begin
        wait_release_q <= 1'b1;
      end else if (release_seen) begin
        wait_release_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_push) begin
      lookup_entry_q[lookup_tail_slot] <= lookup;
    end
  end

  assign lookup_stall = wait_release_q && (lookup_count_q != '0);

  // Aging reference: the oldest packet of the slice not yet looked up. It is
  // taken from a register, one cycle old. An older reference is never later
  // than the arrival of a packet still to be looked up, so it can only spare
  // a flow, and it keeps the input ports and the buffer out of the 64-bit
  // expiry compare.
  time_t reference_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_q <= '0;
    end else if (lookup_count_q != '0) begin
      reference_q <= lookup_entry_q[lookup_head_q].packet.arrival_time;
    end else if (oldest_valid) begin
      reference_q <= oldest_time;
    end else begin
      reference_q <= block_time;
    end
  end

  assign reference_time = reference_q;

  // ===========================================================================
  // Pass control
  // ===========================================================================

  // A returned bucket is resolved by passes through the pipeline, one line
  // each, then one per way for a scanner visit. A pass is issued only when
  // no op on its set is in stages B or C, and the next one when it leaves.
  op_kind_e    a_kind;
  logic        pass_busy_q;
  pass_phase_e pass_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_busy_q  <= 1'b0;
      pass_phase_q <= PHASE_LINES;
    end else begin
      if (pass_done) begin
        pass_busy_q <= 1'b0;
        if (pass_final) begin
          pass_phase_q <= PHASE_LINES;
        end else if (!pass_resolved) begin
          pass_phase_q <= (pass_phase_q == PHASE_LINES) ? PHASE_WAY0 : PHASE_WAY1;
        end
      end else if (head_valid && !pass_busy_q && (a_kind == OP_PASS) && a_valid) begin
        pass_busy_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Line aging
  // ===========================================================================

  // A scanner pass that finds an expired cached line leaves its slot here,
  // and the line is removed by an age op that re-tests it in stage C.
  logic                 age_valid_q;
  logic [SLOT_BITS-1:0] age_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_valid_q <= 1'b0;
      age_slot_q  <= '0;
    end else begin
      if (age_request) begin
        age_valid_q <= 1'b1;
        age_slot_q  <= age_slot;
      end else if (a_valid && (a_kind == OP_AGE)) begin
        age_valid_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Scanner visit
  // ===========================================================================

  // A visit is held here until its fill is allocated. One that finds a fill
  // of its bucket outstanding, or another visit on its set, is issued again,
  // so that a busy bucket is revisited and never skipped.
  logic    visit_valid_q;
  logic    visit_issued_q;
  bucket_t visit_bucket_q;
  logic    visit_issue;

  assign scan_ready = scan_valid && !visit_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_valid_q  <= 1'b0;
      visit_issued_q <= 1'b0;
    end else begin
      if (scan_ready) begin
        visit_valid_q <= 1'b1;
      end else if (scan_taken) begin
        visit_valid_q <= 1'b0;
      end
      if (visit_issue) begin
        visit_issued_q <= 1'b1;
      end else if (scan_taken || scan_retry) begin
        visit_issued_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_ready) begin
      visit_bucket_q <= scan_bucket & bucket_mask;
    end
  end

  assign visit_idle = !visit_valid_q && !age_valid_q;

  // ===========================================================================
  // Flush walk
  // ===========================================================================

  typedef enum logic [1:0] {
    FLUSH_IDLE  = 2'd0,
    FLUSH_SWEEP = 2'd1,
    FLUSH_CHECK = 2'd2,
    FLUSH_DRAIN = 2'd3
  } flush_state_e;

  flush_state_e                 flush_state_q;
  logic         [SLOT_BITS-1:0] flush_slot_q;
  logic                         flush_incomplete_q;
  logic         [          2:0] flush_in_flight_q;
  logic                         flush_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_state_q      <= FLUSH_IDLE;
      flush_slot_q       <= '0;
      flush_incomplete_q <= 1'b0;
      flush_in_flight_q  <= '0;
    end else begin
      flush_in_flight_q <= flush_in_flight_q + 3'(flush_issue) - 3'(flush_report);
      if (flush_report && !flush_line_done) begin
        flush_incomplete_q <= 1'b1;
      end
      case (flush_state_q)
        FLUSH_IDLE: begin
          if (flush_start) begin
            flush_state_q      <= FLUSH_SWEEP;
            flush_slot_q       <= '0;
            flush_incomplete_q <= 1'b0;
          end
        end
        FLUSH_SWEEP: begin
          if (flush_issue) begin
            flush_slot_q <= flush_slot_q + 1'b1;
            if (flush_slot_q == SLOT_BITS'(SLOTS - 1)) begin
              flush_state_q <= FLUSH_CHECK;
            end
          end
        end
        FLUSH_CHECK: begin
          if ((flush_in_flight_q == '0) && !flush_report) begin
            if (flush_incomplete_q) begin
              flush_state_q      <= FLUSH_SWEEP;
              flush_incomplete_q <= 1'b0;
            end else begin
              flush_state_q <= FLUSH_DRAIN;
            end
          end
        end
        default: begin
          if ((writes_free == WCNT_W'(WRITES)) && (write_level == '0) && !age_valid_q) begin
            flush_state_q <= FLUSH_IDLE;
          end
        end
      endcase
    end
  end

  assign flush_idle = (flush_state_q == FLUSH_IDLE);

  // ===========================================================================
  // Room downstream
  // ===========================================================================

  // An op is issued only if the entries it may take are free after every op
  // ahead of it that may take one: stages B and C for entries taken in C,
  // B to F for flow-end records pushed in F
  function automatic logic takes_out(op_kind_e kind);
    return (kind == OP_LOOKUP) || (kind == OP_PASS);
  endfunction

  function automatic logic takes_fill(op_kind_e kind);
    return (kind == OP_LOOKUP) || (kind == OP_SCAN);
  endfunction

  function automatic logic takes_write(op_kind_e kind);
    return (kind == OP_LOOKUP) || (kind == OP_PASS) || (kind == OP_FLUSH) || (kind == OP_AGE);
  endfunction

  function automatic logic takes_end(op_kind_e kind);
    return (kind == OP_END) || (kind == OP_PASS) || (kind == OP_AGE);
  endfunction

  logic [2:0] early_out;
  logic [2:0] early_fill;
  logic [2:0] early_write;
  logic [3:0] late_end;
  logic       out_room;
  logic       end_room;
  logic       fill_room;
  logic       write_room;

  always_comb begin
    early_out = 3'(b_valid && takes_out(b_kind)) + 3'(c_valid && takes_out(c_kind));
    early_fill = 3'(b_valid && takes_fill(b_kind)) + 3'(c_valid && takes_fill(c_kind));
    early_write = 3'(b_valid && takes_write(b_kind)) + 3'(c_valid && takes_write(c_kind));
    late_end = 4'(b_valid && takes_end(b_kind)) + 4'(c_valid && takes_end(c_kind)) +
        4'(d_valid && takes_end(d_kind)) + 4'(e_valid && takes_end(e_kind)) +
        4'(f_valid && takes_end(f_kind));
  end

  assign out_room   = 32'(OUT_LEVEL_W'(OUT_DEPTH) - out_level) > 32'(early_out);
  assign end_room   = 32'(END_LEVEL_W'(END_DEPTH) - end_level) > 32'(late_end);
  assign fill_room  = 32'(fills_free) > 32'(early_fill);
  assign write_room = 32'(writes_free) > 32'(early_write);

  // ===========================================================================
  // Stage A: issue
  // ===========================================================================

  set_index_t pass_set;
  set_index_t age_set;
  logic       pass_clear;
  logic       want_pass;
  logic       want_age;
  logic       want_write;
  logic       want_end;
  logic       want_lookup;
  logic       want_scan;
  logic       want_flush;
  logic       flushing;

  // Sets of the ops in stages B and C, for the pass check only. These copies
  // load only with a valid op, so synthesis keeps them apart from the stage
  // registers, whose set bits drive the RAM addresses and the forwarding.
  set_index_t b_set_q;
  set_index_t c_set_q;

  always_ff @(posedge clk) begin
    if (a_valid) begin
      b_set_q <= a_op.set;
    end
    if (b_valid) begin
      c_set_q <= b_set_q;
    end
  end

  assign flushing = (flush_state_q != FLUSH_IDLE);
  assign pass_set = bucket_set(head_bucket);
  assign pass_clear = !(b_valid && (b_set_q == pass_set)) && !(c_valid && (c_set_q == pass_set));
  assign age_set = age_slot_q[LINE_BITS+:SET_BITS];

  // A lookup issued in the cycle of a replay is cancelled on its way into
  // stage B. Stage A does not look at the replay itself, which would put the
  // whole decide stage in front of the issue choice and the tag RAM address.
  // A way pass waits until the age op of the pass before it has issued.
  // Retirements wait behind a flow-end op, which must read the expired
  // context before the retirement of its packet overwrites it.
  assign want_pass   = head_valid && !pass_busy_q && !age_valid_q && pass_clear && out_room
                     && end_room && write_room;
  assign want_age = age_valid_q && end_room && write_room;
  assign want_write = context_write_valid && !end_valid;
  assign want_end = end_valid && end_room;
  assign want_lookup = (lookup_count_q != lookup_issued_q) && !wait_release_q && !flushing
                     && out_room && fill_room && write_room;
  assign want_scan = visit_valid_q && !visit_issued_q && !flushing && fill_room && write_room;
  assign want_flush = (flush_state_q == FLUSH_SWEEP) && write_room;

  always_comb begin
    a_valid = !init_busy_q;
    a_kind  = OP_LOOKUP;
    if (want_pass) begin
      a_kind = OP_PASS;
    end else if (want_end) begin
      a_kind = OP_END;
    end else if (want_write) begin
      a_kind = OP_WRITE;
    end else if (want_age) begin
      a_kind = OP_AGE;
    end else if (want_lookup) begin
      a_kind = OP_LOOKUP;
    end else if (want_scan) begin
      a_kind = OP_SCAN;
    end else if (want_flush) begin
      a_kind = OP_FLUSH;
    end else begin
      a_valid = 1'b0;
    end
  end

  assign context_write_ready = a_valid && (a_kind == OP_WRITE);
  assign end_ready           = a_valid && (a_kind == OP_END);
  assign lookup_issue        = a_valid && (a_kind == OP_LOOKUP);
  assign visit_issue         = a_valid && (a_kind == OP_SCAN);
  assign flush_issue         = a_valid && (a_kind == OP_FLUSH);

  always_comb begin
    a_op           = '0;
    a_op.kind      = a_kind;
    a_op.lookup    = lookup_next;
    a_op.write     = context_write;
    a_op.fill      = head_id;
    a_op.scan_fill = head_scan;
    a_op.phase     = pass_phase_q;
    case (a_kind)
      OP_LOOKUP: begin
        a_op.bucket = lookup_next_bucket;
        a_op.set    = bucket_set(lookup_next_bucket);
      end
      OP_WRITE: begin
        a_op.set  = line_set(context_write.line);
        a_op.line = line_way(context_write.line);
      end
      OP_END: begin
        a_op.set  = end_slot[LINE_BITS+:SET_BITS];
        a_op.line = end_slot[LINE_BITS-1:0];
      end
      OP_PASS: begin
        a_op.bucket = head_bucket;
        a_op.set    = pass_set;
      end
      OP_AGE: begin
        a_op.set  = age_set;
        a_op.line = age_slot_q[LINE_BITS-1:0];
      end
      OP_SCAN: begin
        a_op.bucket = visit_bucket_q;
        a_op.set    = bucket_set(visit_bucket_q);
      end
      default: begin
        a_op.set  = flush_slot_q[LINE_BITS+:SET_BITS];
        a_op.line = flush_slot_q[LINE_BITS-1:0];
      end
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  one_age_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) age_request |-> !age_valid_q)
  else $error("%m: second line aging request while one waits");

  visit_outcome_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (scan_taken || scan_retry) |-> visit_valid_q && visit_issued_q && !visit_issue)
  else $error("%m: scanner visit outcome without a visit in the pipeline");

  pass_set_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!b_valid || (b_set_q == b_set)) && (!c_valid || (c_set_q == c_set)))
  else $error("%m: set copy of the pass check differs from its stage");

  // A clear is issued only when the block is ready, so it finds no op, fill,
  // write-back, lookup or visit in the slice
  clear_on_quiet_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
                   clear_start |-> !a_valid && !b_valid && !c_valid && !d_valid && !e_valid
                                   && !f_valid && (lookup_count_q == '0) && !head_valid
                                   && !context_write_valid && !end_valid && !visit_valid_q
                                   && !age_valid_q && (flush_state_q == FLUSH_IDLE)
                                   && (fills_free == FCNT_W'(FILLS))
                                   && (writes_free == WCNT_W'(WRITES)) && (write_level == '0))
  else $error("%m: table clear with work in the slice");

  clear_walks_every_set :
  assert property (@(posedge clk) disable iff (!rst_n)
                   clear_start |=> init_busy_q && (init_set_q == '0))
  else $error("%m: table clear did not restart the set walk");

  lookup_buffer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (lookup_issued_q <= lookup_count_q)
                   && (lookup_count_q <= LOOKUP_CNT_W'(LOOKUP_DEPTH)))
  else $error("%m: lookup buffer counts out of range");
`endif

endmodule
