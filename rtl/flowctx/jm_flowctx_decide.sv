// =============================================================================
// jm_flowctx_decide.sv : key compares and set update of one slice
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
    output logic                    b_valid,
    output op_kind_e                b_kind,
    output logic     [SET_BITS-1:0] b_set,
    output logic                    c_valid,
    output op_kind_e                c_kind,
    output logic     [SET_BITS-1:0] c_set,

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
    output line_data_t c_wdata,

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

  typedef struct packed {
    op_t                              op;
    logic [LINES-1:0][FLOW_KEY_W-1:0] tags;
    logic [LINES-1:0]                 tag_equal;
    logic [LINES-1:0][1:0]            fill_equal;
    logic                             equal_newer;
    logic                             equal_older;
    logic [1:0]                       fill_expired;
  } compare_t;

  // Scanner visit with its fill out on a bucket of the set
  typedef struct packed {
    logic     active;
    logic     closing;
    bucket_t  bucket;
    fill_id_t fill;
  } visit_t;

  typedef struct packed {
    set_index_t       set;
    set_state_t       state;
    visit_t           visit;
    logic [LINES-1:0] alloc;
    flow_key_t        key;
  } set_write_t;

  typedef struct packed {
    set_index_t       set;
    logic [LINES-1:0] alloc;
    flow_key_t        key;
  } tag_write_t;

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
  // Stage registers
  // ===========================================================================

  op_t      b_q;
  compare_t c_q;
  compare_t b_next;
  logic     b_valid_q;
  logic     c_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid && !(lookup_fail && (a_op.kind == OP_LOOKUP));
      c_valid_q <= b_valid_q && !(lookup_fail && (b_q.kind == OP_LOOKUP));
    end
  end

  always_ff @(posedge clk) begin
    b_q <= a_op;
    c_q <= b_next;
  end

  assign b_valid = b_valid_q;
  assign b_kind  = b_q.kind;
  assign b_set   = b_q.set;
  assign c_valid = c_valid_q;
  assign c_kind  = c_q.op.kind;
  assign c_set   = c_q.op.set;

  // ===========================================================================
  // Tag RAMs, one per line of a set, read in stage A
  // ===========================================================================

  logic [LINES-1:0][FLOW_KEY_W-1:0] tag_rdata;
  logic [LINES-1:0]                 c_alloc;

  for (genvar way = 0; way < LINES; way++) begin : g_tag
    jm_ram_1r1w #(
        .DEPTH(SETS),
        .WIDTH(FLOW_KEY_W)
    ) u_tag (
        .clk  (clk),
        .we   (c_alloc[way]),
        .waddr(c_q.op.set),
        .wdata(c_q.op.lookup.key),
        .re   (a_valid),
        .raddr(a_op.set),
        .rdata(tag_rdata[way])
    );
  end

  // ===========================================================================
  // Stage B: key compares
  // ===========================================================================

  set_write_t w1_q;
  tag_write_t w2_q;
  logic       w1_valid_q;
  logic       w2_valid_q;
  flow_key_t  compare_key;

  assign compare_key = (b_q.kind == OP_LOOKUP) ? b_q.lookup.key : head_record[0].key;

  always_comb begin
    b_next.op   = b_q;
    b_next.tags = tag_rdata;
    for (int way = 0; way < LINES; way++) begin
      b_next.tag_equal[way]     = (tag_rdata[way] == compare_key);
      b_next.fill_equal[way][0] = (tag_rdata[way] == head_record[0].key);
      b_next.fill_equal[way][1] = (tag_rdata[way] == head_record[1].key);
    end
    b_next.equal_newer = (b_q.lookup.key == c_q.op.lookup.key);
    b_next.equal_older = (b_q.lookup.key == w1_q.key);
    for (int way = 0; way < 2; way++) begin
      b_next.fill_expired[way] =
          has_expired(reference_time, head_record[way].last_seen, head_record[way].ctx.timeout);
    end
  end

  // Set state RAMs, read in stage B and written in stage C
  set_state_t state_rdata;
  logic       state_write;
  set_index_t state_waddr;
  set_state_t state_wdata;
  visit_t     visit_rdata;
  visit_t     visit_wdata;

  jm_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH($bits(set_state_t))
  ) u_state (
      .clk  (clk),
      .we   (state_write),
      .waddr(state_waddr),
      .wdata(state_wdata),
      .re   (b_valid_q),
      .raddr(b_q.set),
      .rdata(state_rdata)
  );

  jm_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH($bits(visit_t))
  ) u_visit (
      .clk  (clk),
      .we   (state_write),
      .waddr(state_waddr),
      .wdata(visit_wdata),
      .re   (b_valid_q),
      .raddr(b_q.set),
      .rdata(visit_rdata)
  );

  // ===========================================================================
  // Stage C: forwarding
  // ===========================================================================

  set_state_t             cur;
  set_state_t             nxt;
  visit_t                 cur_visit;
  visit_t                 nxt_visit;
  logic       [LINES-1:0] tag_hit;
  logic       [LINES-1:0] line_hit;
  flow_key_t  [LINES-1:0] line_key;

  // State from the write one cycle back, tags from up to two
  always_comb begin
    cur       = state_rdata;
    cur_visit = visit_rdata;
    if (w1_valid_q && (w1_q.set == c_q.op.set)) begin
      cur       = w1_q.state;
      cur_visit = w1_q.visit;
    end
    for (int way = 0; way < LINES; way++) begin
      tag_hit[way]  = c_q.tag_equal[way];
      line_key[way] = c_q.tags[way];
      if (w1_valid_q && (w1_q.set == c_q.op.set) && w1_q.alloc[way]) begin
        tag_hit[way]  = c_q.equal_newer;
        line_key[way] = w1_q.key;
      end else if (w2_valid_q && (w2_q.set == c_q.op.set) && w2_q.alloc[way]) begin
        tag_hit[way]  = c_q.equal_older;
        line_key[way] = w2_q.key;
      end
      line_hit[way] = tag_hit[way] && (cur[way].valid || cur[way].pending);
    end
  end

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
      .cur           (cur),
      .line_hit      (line_hit),
      .op_bucket     (c_q.op.bucket),
      .op_fill       (c_q.op.fill),
      .victim_start  (victim_start_q),
      .scan_active   (cur_visit.active),
      .scan_bucket   (cur_visit.bucket),
      .head_record   (head_record),
      .fill_equal    (c_q.fill_equal),
      .fill_expired  (c_q.fill_expired),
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

  assign op_line = c_q.op.line;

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
                || (cur_visit.active && !cur_visit.closing && (cur_visit.bucket == c_q.op.bucket));
    scan_blocks = cur_visit.active && cur_visit.closing && (cur_visit.bucket == c_q.op.bucket);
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
  assign scan_way = (c_q.op.phase == PHASE_WAY1);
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
    fill_alloc_bucket  = c_q.op.bucket;
    fill_alloc_scan    = 1'b0;
    write_alloc        = 1'b0;
    write_alloc_bucket = c_q.op.bucket;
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

    c_late             = '0;
    c_late.kind        = c_q.op.kind;
    c_late.slot        = {c_q.op.set, op_line};
    c_late.key         = line_key[op_line];
    c_late.bucket      = cur[op_line].bucket;
    c_late.way         = cur[op_line].way;
    c_late.fresh       = cur[op_line].fresh;
    c_late.transient   = cur[op_line].transient;
    c_late.arrival     = c_q.op.read.arrival_time;
    c_late.class_index = c_q.op.read.class_index;
    c_late.write_id    = write_alloc_id;

    if (c_valid_q) begin
      case (c_q.op.kind)

        // Lookup: hit, or a victim made pending with a new or shared fill
        OP_LOOKUP: begin
          out_item.result.packet = c_q.op.lookup.packet;
          if (hit_pick[LINE_BITS]) begin
            nxt[hit_pick[LINE_BITS-1:0]].refs = cur[hit_pick[LINE_BITS-1:0]].refs + 1'b1;
            nxt[hit_pick[LINE_BITS-1:0]].aged = 1'b0;
            out_push = 1'b1;
            out_item.result.line = global_line(c_q.op.set, hit_pick[LINE_BITS-1:0]);
            out_item.result.line_valid = cur[hit_pick[LINE_BITS-1:0]].valid;
            lookup_commit = 1'b1;
            stat_hit = 1'b1;
          end else if (victim_found && !scan_blocks) begin
            nxt[victim]         = '0;
            nxt[victim].pending = 1'b1;
            nxt[victim].refs    = REF_W'(1);
            nxt[victim].bucket  = c_q.op.bucket;
            nxt[victim].fill    = shared ? shared_fill : fill_alloc_id;
            nxt[victim].rank    = join_rank;
            c_alloc[victim]     = 1'b1;
            fill_alloc          = !shared;
            if (victim_dirty) begin
              write_alloc = 1'b1;
              write_alloc_bucket = cur[victim].bucket;
              c_late.data_read = 1'b1;
              c_late.slot = {c_q.op.set, victim};
              c_late.key = line_key[victim];
              c_late.write_source = WRITE_LINE;
              c_late.write_addr = record_address(table_base, cur[victim].bucket, cur[victim].way);
            end
            out_push = 1'b1;
            out_item.result.line = global_line(c_q.op.set, victim);
            out_item.result.line_valid = 1'b0;
            lookup_commit = 1'b1;
            stat_miss = 1'b1;
          end else begin
            lookup_fail = 1'b1;
          end
        end

        // Context read at hand-off
        OP_READ: begin
          c_late.data_read = 1'b1;
        end

        // Context write at retirement
        OP_WRITE: begin
          release_seen = 1'b1;
          nxt[op_line].refs = cur[op_line].refs - 1'b1;
          if (!c_q.op.write.release_only) begin
            nxt[op_line].fresh = 1'b0;
            nxt[op_line].dirty = !cur[op_line].transient;
            c_late.data_write = 1'b1;
            c_wdata = '{last_seen: c_q.op.write.last_seen, ctx: c_q.op.write.ctx};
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
            c_late.pass_final = !pass_more && !c_q.op.scan_fill;
            c_late.slot = {c_q.op.set, pass_line};
            nxt[pass_line].pending = 1'b0;
            for (int way = 0; way < LINES; way++) begin
              if (pass_mask[way] && (way_index_t'(way) != pass_line) && (cur[way].rank != '0)) begin
                nxt[way].rank = cur[way].rank - 1'b1;
              end
            end
            out_push = 1'b1;
            out_item.is_event = 1'b1;
            out_item.line_event.line = global_line(c_q.op.set, pass_line);
            if (head_error) begin
              nxt[pass_line].valid = 1'b0;
              out_item.line_event.kind = LINE_FILL_ERROR;
              stat_fill_error = 1'b1;
            end else begin
              out_item.line_event.kind = LINE_FILL_DONE;
              nxt[pass_line].valid = 1'b1;
              if (way_match[0] || way_match[1]) begin
                nxt[pass_line].way = !way_match[0];
                c_late.data_write = 1'b1;
                c_wdata = '{
                    last_seen: head_record[!way_match[0]].last_seen,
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
                  c_late.bucket      = c_q.op.bucket;
                end
              end else begin
                nxt[pass_line].fresh     = 1'b1;
                nxt[pass_line].transient = 1'b1;
                nxt[pass_line].way       = 1'b0;
                stat_insert_fail         = 1'b1;
              end
            end
          end else begin
            c_late.pass_final = (c_q.op.phase == PHASE_WAY1) || !c_q.op.scan_fill;
            if (c_q.op.scan_fill) begin
              nxt_visit.closing = 1'b1;
            end
            if ((c_q.op.phase != PHASE_LINES) && !head_error && !way_held[scan_way]
                && head_record[scan_way].valid && c_q.fill_expired[scan_way]) begin
              write_alloc         = 1'b1;
              c_late.write_source = WRITE_ZERO;
              c_late.write_addr   = record_address(table_base, c_q.op.bucket, scan_way);
              c_late.end_source   = END_FROM_FILL;
              c_late.end_reason   = FLOW_END_SCANNER;
              c_late.end_way      = scan_way;
              c_late.bucket       = c_q.op.bucket;
            end else if ((c_q.op.phase != PHASE_LINES) && !head_error && holder_ages) begin
              nxt[holder].aged = 1'b1;
              c_late.age_check = 1'b1;
              c_late.data_read = 1'b1;
              c_late.fresh     = cur[holder].fresh;
              c_late.slot      = {c_q.op.set, holder};
              c_late.arrival   = reference_time;
            end
          end
          if (c_late.pass_final && c_q.op.scan_fill) begin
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
            nxt_visit.bucket  = c_q.op.bucket;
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
  // Set writes and the forwarding registers
  // ===========================================================================

  always_comb begin
    if (init_busy) begin
      state_write = 1'b1;
      state_waddr = init_set;
      state_wdata = '0;
      visit_wdata = '0;
    end else begin
      state_write = c_valid_q;
      state_waddr = c_q.op.set;
      state_wdata = nxt;
      visit_wdata = nxt_visit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid_q     <= 1'b0;
      w2_valid_q     <= 1'b0;
      victim_start_q <= '0;
    end else begin
      w1_valid_q <= c_valid_q;
      w2_valid_q <= w1_valid_q;
      if (stat_miss) begin
        victim_start_q <= victim_start_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    w1_q.set   <= c_q.op.set;
    w1_q.state <= nxt;
    w1_q.visit <= nxt_visit;
    w1_q.alloc <= c_alloc;
    w1_q.key   <= c_q.op.lookup.key;
    w2_q.set   <= w1_q.set;
    w2_q.alloc <= w1_q.alloc;
    w2_q.key   <= w1_q.key;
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
                   c_valid_q && (c_q.op.kind == OP_WRITE) |-> (cur[op_line].refs != '0))
  else $error("%m: retirement on line %0d with no reference", op_line);

  refs_not_wrapped :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && (c_q.op.kind == OP_LOOKUP) && hit_pick[LINE_BITS]
                   |-> (cur[hit_pick[LINE_BITS-1:0]].refs != '1))
  else $error("%m: reference count overflow");

  victim_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && (c_q.op.kind == OP_LOOKUP) && !hit_pick[LINE_BITS] && victim_found
                   |-> (cur[victim].refs == '0) && !cur[victim].pending
                       && (!cur[victim].valid || !line_fill_busy[victim]))
  else $error("%m: victim line %0d is referenced or its bucket has a fill", victim);

  one_line_per_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && (c_q.op.kind == OP_LOOKUP) |-> $onehot0(
      line_hit
  ))
  else $error("%m: flow held by two lines of set %0d", c_q.op.set);

  read_valid_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && (c_q.op.kind == OP_READ)
                   |-> cur[op_line].valid && !cur[op_line].pending && (cur[op_line].refs != '0))
  else $error("%m: context read of line %0d without a context", op_line);

  write_valid_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && (c_q.op.kind == OP_WRITE) && !c_q.op.write.release_only
                   |-> cur[op_line].valid && !cur[op_line].pending)
  else $error("%m: context write to line %0d without a context", op_line);

  pass_has_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && (c_q.op.kind == OP_PASS) |-> head_valid && (head_id == c_q.op.fill))
  else $error("%m: pass without its returned bucket");

`endif

endmodule
