// =============================================================================
// jm_flowctx_decide.sv : set update decisions of one slice
// =============================================================================

module jm_flowctx_decide
  import jm_pkg::*;
  import jm_flowctx_pkg::*;
#(
    parameter  jm_cfg_t     CFG          = JM_CFG_FULL,
    parameter  int unsigned SLICE        = 0,
    parameter  type         op_t         = logic,
    parameter  type         late_t       = logic,
    parameter  type         out_item_t   = logic,
    parameter  type         line_state_t = logic,
    parameter  type         visit_t      = logic,
    localparam int unsigned FILLS        = CFG.fill_entries / CFG.num_slices,
    localparam int unsigned FID_W        = (FILLS > 1) ? $clog2(FILLS) : 1,
    localparam int unsigned WRITES       = CFG.writeback_entries,
    localparam int unsigned WID_W        = (WRITES > 1) ? $clog2(WRITES) : 1,
    localparam int unsigned SETS         = CFG.sets_per_slice,
    localparam int unsigned SET_BITS     = $clog2(SETS),
    localparam int unsigned LINES        = CFG.lines_per_set,
    localparam int unsigned LINE_BITS    = $clog2(LINES),
    localparam int unsigned REF_W        = $clog2(CFG.num_ports * CFG.ids_per_port + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic  [AXI_ADDR_W-1:0] table_base,
    input time_t                  reference_time,

    // Start-up walk of the set RAM
    input logic                init_busy,
    input logic [SET_BITS-1:0] init_set,

    // Stage A
    input logic a_valid,
    input op_t  a_op,

    // Returned bucket at the head of its queue
    input logic                     head_valid,
    input logic                     head_error,
    input logic         [FID_W-1:0] head_id,
    input flow_record_t [      1:0] head_record,

    // Ops in stages B and C
    output logic                     b_valid,
    output op_kind_e                 b_kind,
    output logic     [ SET_BITS-1:0] b_set,
    output logic     [LINE_BITS-1:0] b_line,
    output logic                     c_valid,
    output op_kind_e                 c_kind,
    output logic     [ SET_BITS-1:0] c_set,
    output logic     [LINE_BITS-1:0] c_line,

    // Fill entries and write tracker
    output logic                fill_alloc,
    output bucket_t             fill_alloc_bucket,
    output logic                fill_alloc_scan,
    input  logic    [FID_W-1:0] fill_alloc_id,
    output logic                write_alloc,
    output bucket_t             write_alloc_bucket,
    input  logic    [WID_W-1:0] write_alloc_id,

    // Results and line events
    output logic      out_push,
    output out_item_t out_item,

    // Outcomes toward issue
    output logic lookup_commit,
    output logic lookup_fail,
    output logic release_seen,
    output logic scan_taken,
    output logic scan_retry,
    output logic flush_report,
    output logic flush_line_done,

    // Toward the data stages
    output late_t      c_late,
    output slot_data_t c_wdata,

    // Statistics
    output logic stat_hit,
    output logic stat_miss,
    output logic stat_insert_fail,
    output logic stat_fill_error
);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef logic [SET_BITS-1:0] set_index_t;
  typedef logic [LINE_BITS-1:0] way_index_t;
  typedef logic [FID_W-1:0] fill_id_t;
  typedef line_state_t [LINES-1:0] set_state_t;

  /* verilator lint_off UNUSEDSIGNAL */  // takes whole fields, uses this slice's bits
  function automatic line_t global_line(set_index_t set, way_index_t way);
    line_t line;
    line = '0;
    line[WAY_W-1:0] = WAY_W'(way);
    line[WAY_W+:SET_W] = SET_W'(set);
    line[WAY_W+SET_W+:SLICE_W] = SLICE_W'(SLICE);
    return line;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Stages A to C: tag and set state RAMs
  // ===========================================================================

  op_t                         c_op;
  logic                        c_valid_q;
  set_state_t                  cur;
  set_state_t                  nxt;
  visit_t                      cur_visit;
  visit_t                      nxt_visit;
  logic       [LINES-1:0]      line_hit;
  flow_key_t  [LINES-1:0]      line_key;
  logic       [LINES-1:0][1:0] fill_equal;
  logic       [      1:0]      fill_expired;
  logic       [LINES-1:0]      c_alloc;

  jm_flowctx_sets #(
      .CFG         (CFG),
      .op_t        (op_t),
      .line_state_t(line_state_t),
      .visit_t     (visit_t)
  ) u_sets (
      .clk           (clk),
      .rst_n         (rst_n),
      .reference_time(reference_time),
      .init_busy     (init_busy),
      .init_set      (init_set),
      .a_valid       (a_valid),
      .a_op          (a_op),
      .lookup_fail   (lookup_fail),
      .head_record   (head_record),
      .b_valid       (b_valid),
      .b_kind        (b_kind),
      .b_set         (b_set),
      .b_line        (b_line),
      .c_valid       (c_valid_q),
      .c_op          (c_op),
      .cur           (cur),
      .cur_visit     (cur_visit),
      .line_hit      (line_hit),
      .line_key      (line_key),
      .fill_equal    (fill_equal),
      .fill_expired  (fill_expired),
      .nxt           (nxt),
      .nxt_visit     (nxt_visit),
      .tag_write     (c_alloc)
  );

  assign c_valid = c_valid_q;
  assign c_kind  = c_op.kind;
  assign c_set   = c_op.set;
  assign c_line  = c_op.line;

  // ===========================================================================
  // Stage C: candidates
  // ===========================================================================

  way_index_t               victim_start_q;
  logic       [  LINES-1:0] line_fill_busy;
  logic       [  LINES-1:0] bucket_pending;
  logic       [LINE_BITS:0] hit_pick;
  logic       [LINE_BITS:0] free_pick;
  logic       [LINE_BITS:0] clean_pick;
  logic       [LINE_BITS:0] dirty_pick;
  logic       [LINE_BITS:0] share_pick;
  logic       [  LINES-1:0] pass_mask;
  way_index_t               pass_line;
  logic                     pass_found;
  logic                     pass_more;
  logic       [        1:0] way_held;
  way_index_t [        1:0] way_holder;
  logic       [        1:0] way_match;
  logic       [        1:0] way_empty;
  logic       [        1:0] way_reclaim;

  jm_flowctx_pick #(
      .LINES      (LINES),
      .set_state_t(set_state_t),
      .fill_id_t  (fill_id_t)
  ) u_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .check_lookup  (c_valid_q && (c_op.kind == OP_LOOKUP)),
      .check_pass    (c_valid_q && (c_op.kind == OP_PASS)),
      .cur           (cur),
      .line_hit      (line_hit),
      .op_bucket     (c_op.bucket),
      .op_fill       (c_op.fill),
      .victim_start  (victim_start_q),
      .scan_active   (cur_visit.active),
      .scan_bucket   (cur_visit.bucket),
      .head_record   (head_record),
      .fill_equal    (fill_equal),
      .fill_expired  (fill_expired),
      .line_fill_busy(line_fill_busy),
      .hit_pick      (hit_pick),
      .free_pick     (free_pick),
      .clean_pick    (clean_pick),
      .dirty_pick    (dirty_pick),
      .share_pick    (share_pick),
      .pass_mask     (pass_mask),
      .pass_line     (pass_line),
      .pass_found    (pass_found),
      .pass_more     (pass_more),
      .way_held      (way_held),
      .way_holder    (way_holder),
      .way_match     (way_match),
      .way_empty     (way_empty),
      .way_reclaim   (way_reclaim),
      .bucket_pending(bucket_pending)
  );

  way_index_t op_line;
  way_index_t victim;
  logic       victim_found;
  logic       victim_dirty;
  fill_id_t   shared_fill;
  logic       shared;
  logic       scan_way;
  logic       scan_blocks;
  way_index_t join_rank;
  way_index_t holder;
  logic       holder_ages;
  logic       age_busy;
  logic       age_still;
  logic       victim_taken;

  assign op_line = c_op.line;

  // Once a scanner visit has resolved its pending lines it deletes expired
  // ways, so a miss on that bucket no longer shares it and is replayed until
  // the visit ends and its writes hold the next fill back.
  always_comb begin
    victim_found = free_pick[LINE_BITS] || clean_pick[LINE_BITS] || dirty_pick[LINE_BITS];
    victim_dirty = 1'b0;
    if (free_pick[LINE_BITS]) begin
      victim = free_pick[LINE_BITS-1:0];
    end else if (clean_pick[LINE_BITS]) begin
      victim = clean_pick[LINE_BITS-1:0];
    end else begin
      victim       = dirty_pick[LINE_BITS-1:0];
      victim_dirty = dirty_pick[LINE_BITS];
    end
    shared      = share_pick[LINE_BITS]
                || (cur_visit.active && !cur_visit.closing && (cur_visit.bucket == c_op.bucket));
    scan_blocks = cur_visit.active && cur_visit.closing && (cur_visit.bucket == c_op.bucket);
    shared_fill = share_pick[LINE_BITS] ? cur[share_pick[LINE_BITS-1:0]].fill : cur_visit.fill;
  end

  // A new pending line ranks behind every pending line of its bucket
  always_comb begin
    join_rank = '0;
    for (int way = 0; way < LINES; way++) begin
      join_rank = join_rank + way_index_t'(bucket_pending[way]);
    end
  end

  // Line aging. A way pass of a visit sends an unreferenced line that holds
  // the way to a last-seen check in stage F. The age op that follows re-tests
  // the line here, and the aged bit shows that no packet took it meanwhile.
  assign scan_way = (c_op.phase == PHASE_WAY1);
  assign holder = way_holder[scan_way];
  assign holder_ages = way_held[scan_way] && (cur[holder].refs == '0) && !cur[holder].fresh
                     && (bucket_pending == '0);
  assign age_busy = cur_visit.active && !cur_visit.closing
                  && (cur_visit.bucket == cur[op_line].bucket);
  always_comb begin
    age_still = cur[op_line].valid && cur[op_line].aged && !cur[op_line].transient
              && !cur[op_line].fresh && (cur[op_line].refs == '0) && !age_busy;
    for (int way = 0; way < LINES; way++) begin
      if (cur[way].pending && (cur[way].bucket == cur[op_line].bucket)) begin
        age_still = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Stage C: decision
  // ===========================================================================

  always_comb begin
    nxt                = cur;
    nxt_visit          = cur_visit;
    c_wdata            = '0;
    c_alloc            = '0;
    out_push           = 1'b0;
    out_item           = '0;
    fill_alloc         = 1'b0;
    fill_alloc_bucket  = c_op.bucket;
    fill_alloc_scan    = 1'b0;
    write_alloc        = 1'b0;
    write_alloc_bucket = c_op.bucket;
    lookup_commit      = 1'b0;
    lookup_fail        = 1'b0;
    release_seen       = 1'b0;
    flush_report       = 1'b0;
    flush_line_done    = 1'b0;
    scan_taken         = 1'b0;
    scan_retry         = 1'b0;
    stat_hit           = 1'b0;
    stat_miss          = 1'b0;
    stat_insert_fail   = 1'b0;
    stat_fill_error    = 1'b0;
    victim_taken       = 1'b0;

    c_late             = '0;
    c_late.kind        = c_op.kind;
    c_late.slot        = {c_op.set, op_line};
    c_late.key         = line_key[op_line];
    c_late.bucket      = cur[op_line].bucket;
    c_late.way         = cur[op_line].way;
    c_late.fresh       = cur[op_line].fresh;
    c_late.transient   = cur[op_line].transient;
    c_late.write_id    = write_alloc_id;

    if (c_valid_q) begin
      case (c_op.kind)

        // Lookup: the flow's line, or a victim made pending with a new or
        // shared fill. A lookup that joins the pending line of its own flow
        // finds no valid line, so it counts as a miss.
        OP_LOOKUP: begin
          out_item.result.packet = c_op.lookup.packet;
          if (hit_pick[LINE_BITS]) begin
            nxt[hit_pick[LINE_BITS-1:0]].refs = cur[hit_pick[LINE_BITS-1:0]].refs + 1'b1;
            nxt[hit_pick[LINE_BITS-1:0]].aged = 1'b0;
            out_push = 1'b1;
            out_item.result.line = global_line(c_op.set, hit_pick[LINE_BITS-1:0]);
            out_item.result.line_valid = cur[hit_pick[LINE_BITS-1:0]].valid;
            lookup_commit = 1'b1;
            stat_hit = cur[hit_pick[LINE_BITS-1:0]].valid;
            stat_miss = !cur[hit_pick[LINE_BITS-1:0]].valid;
          end else if (victim_found && !scan_blocks) begin
            victim_taken        = 1'b1;
            nxt[victim]         = '0;
            nxt[victim].pending = 1'b1;
            nxt[victim].refs    = REF_W'(1);
            nxt[victim].bucket  = c_op.bucket;
            nxt[victim].fill    = shared ? shared_fill : fill_alloc_id;
            nxt[victim].rank    = join_rank;
            c_alloc[victim]     = 1'b1;
            fill_alloc          = !shared;
            if (victim_dirty) begin
              write_alloc = 1'b1;
              write_alloc_bucket = cur[victim].bucket;
              c_late.data_read = 1'b1;
              c_late.slot = {c_op.set, victim};
              c_late.key = line_key[victim];
              c_late.write_source = WRITE_LINE;
              c_late.write_addr = record_address(table_base, cur[victim].bucket, cur[victim].way);
            end
            out_push = 1'b1;
            out_item.result.line = global_line(c_op.set, victim);
            out_item.result.line_valid = 1'b0;
            lookup_commit = 1'b1;
            stat_miss = 1'b1;
          end else begin
            lookup_fail = 1'b1;
          end
        end

        // Flow-end record of a context that expired at hand-off
        OP_END: begin
          c_late.data_read  = 1'b1;
          c_late.end_source = END_FROM_LINE;
          c_late.end_reason = FLOW_END_HANDOFF;
        end

        // Context write at retirement
        OP_WRITE: begin
          release_seen = 1'b1;
          nxt[op_line].refs = cur[op_line].refs - 1'b1;
          if (!c_op.write.release_only) begin
            nxt[op_line].fresh = 1'b0;
            nxt[op_line].dirty = !cur[op_line].transient;
            c_late.data_write = 1'b1;
            c_wdata.transient = cur[op_line].transient;
            c_wdata.bucket = cur[op_line].bucket;
            c_wdata.way = cur[op_line].way;
            c_wdata.data = '{
                last_seen: c_op.write.last_seen,
                program_number: c_op.write.program_number,
                ctx: c_op.write.ctx
            };
          end
          if (cur[op_line].transient && (cur[op_line].refs == REF_W'(1))) begin
            nxt[op_line].valid     = 1'b0;
            nxt[op_line].transient = 1'b0;
            nxt[op_line].dirty     = 1'b0;
            nxt[op_line].fresh     = 1'b0;
          end
        end

        // Fill resolution: one pending line, else one way of a scanner visit
        OP_PASS: begin
          release_seen = 1'b1;
          c_late.pass_resolved = pass_found;
          if (pass_found) begin
            c_late.pass_final = !pass_more && !c_op.scan_fill;
            c_late.slot = {c_op.set, pass_line};
            nxt[pass_line].pending = 1'b0;
            for (int way = 0; way < LINES; way++) begin
              if (pass_mask[way] && (way_index_t'(way) != pass_line) && (cur[way].rank != '0)) begin
                nxt[way].rank = cur[way].rank - 1'b1;
              end
            end
            out_push = 1'b1;
            out_item.is_event = 1'b1;
            out_item.line_event.line = global_line(c_op.set, pass_line);
            if (head_error) begin
              nxt[pass_line].valid = 1'b0;
              out_item.line_event.kind = LINE_FILL_ERROR;
              stat_fill_error = 1'b1;
            end else begin
              out_item.line_event.kind = LINE_FILL_DONE;
              nxt[pass_line].valid = 1'b1;
              if (way_match[0] || way_match[1]) begin
                nxt[pass_line].way = !way_match[0];
                c_wdata.data = '{
                    last_seen: head_record[!way_match[0]].last_seen,
                    program_number: head_record[!way_match[0]].program_number,
                    ctx: head_record[!way_match[0]].ctx
                };
              end else if (way_empty[0] || way_empty[1] || way_reclaim[0] || way_reclaim[1]) begin
                nxt[pass_line].fresh = 1'b1;
                nxt[pass_line].dirty = 1'b1;
                if (way_empty[0] || way_empty[1]) begin
                  nxt[pass_line].way = !way_empty[0];
                end else begin
                  nxt[pass_line].way = !way_reclaim[0];
                  c_late.end_source  = END_FROM_FILL;
                  c_late.end_reason  = FLOW_END_RECLAIM;
                  c_late.end_way     = !way_reclaim[0];
                  c_late.bucket      = c_op.bucket;
                end
              end else begin
                nxt[pass_line].fresh     = 1'b1;
                nxt[pass_line].transient = 1'b1;
                nxt[pass_line].way       = 1'b0;
                stat_insert_fail         = 1'b1;
              end
              c_late.data_write = 1'b1;
              c_wdata.fresh     = nxt[pass_line].fresh;
              c_wdata.transient = nxt[pass_line].transient;
              c_wdata.bucket    = c_op.bucket;
              c_wdata.way       = nxt[pass_line].way;
            end
          end else begin
            c_late.pass_final = (c_op.phase == PHASE_WAY1) || !c_op.scan_fill;
            if (c_op.scan_fill) begin
              nxt_visit.closing = 1'b1;
            end
            if ((c_op.phase != PHASE_LINES) && !head_error && !way_held[scan_way]
                && head_record[scan_way].valid && fill_expired[scan_way]) begin
              write_alloc         = 1'b1;
              c_late.write_source = WRITE_ZERO;
              c_late.write_addr   = record_address(table_base, c_op.bucket, scan_way);
              c_late.end_source   = END_FROM_FILL;
              c_late.end_reason   = FLOW_END_SCANNER;
              c_late.end_way      = scan_way;
              c_late.bucket       = c_op.bucket;
            end else if ((c_op.phase != PHASE_LINES) && !head_error && holder_ages) begin
              nxt[holder].aged = 1'b1;
              c_late.age_check = 1'b1;
              c_late.data_read = 1'b1;
              c_late.fresh     = cur[holder].fresh;
              c_late.slot      = {c_op.set, holder};
              c_late.arrival   = reference_time;
            end
          end
          if (c_late.pass_final && c_op.scan_fill) begin
            nxt_visit = '0;
          end
        end

        // Removal of an expired line found by a scanner pass
        OP_AGE: begin
          release_seen = 1'b1;
          if (age_still) begin
            nxt[op_line].valid  = 1'b0;
            nxt[op_line].dirty  = 1'b0;
            nxt[op_line].aged   = 1'b0;
            write_alloc         = 1'b1;
            write_alloc_bucket  = cur[op_line].bucket;
            c_late.data_read    = 1'b1;
            c_late.write_source = WRITE_ZERO;
            c_late.write_addr   = record_address(table_base, cur[op_line].bucket, cur[op_line].way);
            c_late.end_source   = END_FROM_LINE;
            c_late.end_reason   = FLOW_END_SCANNER;
          end
        end

        // Scanner visit: read the bucket, or try again while a fill holds it
        OP_SCAN: begin
          if (share_pick[LINE_BITS] || cur_visit.active) begin
            scan_retry = 1'b1;
          end else begin
            fill_alloc        = 1'b1;
            fill_alloc_scan   = 1'b1;
            scan_taken        = 1'b1;
            nxt_visit.active  = 1'b1;
            nxt_visit.closing = 1'b0;
            nxt_visit.bucket  = c_op.bucket;
            nxt_visit.fill    = fill_alloc_id;
          end
        end

        // Flush: write back and invalidate an idle line
        default: begin
          release_seen = 1'b1;
          flush_report = 1'b1;
          flush_line_done = !cur[op_line].valid && !cur[op_line].pending
                          && (cur[op_line].refs == '0);
          if (cur[op_line].valid && !cur[op_line].pending && (cur[op_line].refs == '0)
              && !line_fill_busy[op_line]) begin
            flush_line_done        = 1'b1;
            nxt[op_line].valid     = 1'b0;
            nxt[op_line].dirty     = 1'b0;
            nxt[op_line].fresh     = 1'b0;
            nxt[op_line].transient = 1'b0;
            nxt[op_line].aged      = 1'b0;
            if (cur[op_line].dirty && !cur[op_line].transient) begin
              write_alloc = 1'b1;
              write_alloc_bucket = cur[op_line].bucket;
              c_late.data_read = 1'b1;
              c_late.write_source = WRITE_LINE;
              c_late.write_addr = record_address(table_base, cur[op_line].bucket, cur[op_line].way);
            end
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Victim rotation
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_start_q <= '0;
    end else if (victim_taken) begin
      victim_start_q <= victim_start_q + 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [LINES-1:0] pending_same_bucket_other_fill;

  always_comb begin
    pending_same_bucket_other_fill = '0;
    for (int way = 0; way < LINES; way++) begin
      for (int other = 0; other < LINES; other++) begin
        if (cur[way].pending && cur[other].pending && (cur[way].bucket == cur[other].bucket)
            && (cur[way].fill != cur[other].fill)) begin
          pending_same_bucket_other_fill[way] = 1'b1;
        end
      end
    end
  end

  one_fill_per_bucket :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q |-> (pending_same_bucket_other_fill == '0))
  else $error("%m: two fills outstanding for one bucket");

  refs_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && (c_op.kind == OP_WRITE) |-> (cur[op_line].refs != '0))
  else $error("%m: retirement on line %0d with no reference", op_line);

  refs_not_wrapped :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && (c_op.kind == OP_LOOKUP) && hit_pick[LINE_BITS]
                   |-> (cur[hit_pick[LINE_BITS-1:0]].refs != '1))
  else $error("%m: reference count overflow");

  lookup_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && (c_op.kind == OP_LOOKUP) && lookup_commit
                   |-> (stat_hit == out_item.result.line_valid)
                       && (stat_miss == !out_item.result.line_valid))
  else $error("%m: lookup counted against the state of its line");

  victim_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && (c_op.kind == OP_LOOKUP) && !hit_pick[LINE_BITS] && victim_found
                   |-> (cur[victim].refs == '0) && !cur[victim].pending
                       && (!cur[victim].valid || !line_fill_busy[victim]))
  else $error("%m: victim line %0d is referenced or its bucket has a fill", victim);

  read_valid_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && (c_op.kind == OP_END)
                   |-> cur[op_line].valid && !cur[op_line].pending && (cur[op_line].refs != '0))
  else $error("%m: context read of line %0d without a context", op_line);

  write_valid_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && (c_op.kind == OP_WRITE) && !c_op.write.release_only
                   |-> cur[op_line].valid && !cur[op_line].pending)
  else $error("%m: context write to line %0d without a context", op_line);

  // Insertion order: pending lines of a fill hold the ranks 0 to n-1 once
  // each, and the line of rank 0 resolves first
  logic [LINES-1:0] rank_clash;

  always_comb begin
    rank_clash = '0;
    for (int way = 0; way < LINES; way++) begin
      for (int other = 0; other < LINES; other++) begin
        if ((way != other) && cur[way].pending && cur[other].pending
            && (cur[way].bucket == cur[other].bucket) && (cur[way].rank == cur[other].rank)) begin
          rank_clash[way] = 1'b1;
        end
      end
    end
  end

  pending_ranks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid_q |-> (rank_clash == '0))
  else $error("%m: two pending lines of one bucket hold the same rank");

  insert_in_arrival_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && (c_op.kind == OP_PASS) && pass_found |-> (cur[pass_line].rank == '0))
  else $error("%m: pending line %0d resolved ahead of an older one", pass_line);

  visit_of_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && (c_op.kind == OP_PASS) && c_op.scan_fill
                   |-> cur_visit.active && (cur_visit.fill == c_op.fill)
                       && (cur_visit.bucket == c_op.bucket))
  else $error("%m: scanner fill resolved without its visit");

  visit_keeps_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && (c_op.kind == OP_SCAN) && scan_taken |-> (bucket_pending == '0))
  else $error("%m: scanner visit issued while a fill of its bucket is out");

  pass_has_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && (c_op.kind == OP_PASS) |-> head_valid && (head_id == c_op.fill))
  else $error("%m: pass without its returned bucket");

`endif

endmodule
