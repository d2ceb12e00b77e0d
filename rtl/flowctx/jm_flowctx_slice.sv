// =============================================================================
// jm_flowctx_slice.sv : one flow cache slice and its set-update pipeline
// =============================================================================

module jm_flowctx_slice
  import jm_pkg::*;
  import jm_flowctx_pkg::*;
#(
    parameter  jm_cfg_t     CFG    = JM_CFG_FULL,
    parameter  int unsigned SLICE  = 0,
    localparam int unsigned FILLS  = CFG.fill_entries / CFG.num_slices,
    localparam int unsigned FID_W  = (FILLS > 1) ? $clog2(FILLS) : 1,
    localparam int unsigned WRITES = CFG.writeback_entries,
    localparam int unsigned WID_W  = (WRITES > 1) ? $clog2(WRITES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    /* verilator lint_off UNUSEDSIGNAL */  // table base, size and default timeout only
    input block_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input time_t      block_time,

    // Lookups
    input  logic        lookup_valid,
    output logic        lookup_ready,
    input  lookup_req_t lookup,
    input  logic        oldest_valid,
    input  time_t       oldest_time,

    // Results and line events, one ordered stream
    output logic         result_valid,
    input  logic         result_ready,
    output lookup_resp_t result,
    output logic         line_event_valid,
    input  logic         line_event_ready,
    output line_event_t  line_event,

    // Context reads and writes
    input  logic           context_req_valid,
    output logic           context_req_ready,
    input  context_req_t   context_req,
    output logic           context_resp_valid,
    output context_resp_t  context_resp,
    input  logic           context_write_valid,
    output logic           context_write_ready,
    input  context_write_t context_write,

    // Flow-end records
    output logic             flow_end_valid,
    input  logic             flow_end_ready,
    output flow_end_record_t flow_end,

    // Memory port
    output logic                      read_valid,
    input  logic                      read_ready,
    output logic          [FID_W-1:0] read_id,
    output bucket_t                   read_bucket,
    input  logic                      fill_valid,
    output logic                      fill_ready,
    input  fill_data_t                fill,
    output logic                      write_valid,
    input  logic                      write_ready,
    output record_write_t             write,
    input  logic                      write_done_valid,
    input  logic          [WID_W-1:0] write_done_id,

    // Table clear, and the walk that invalidates every line
    input  logic clear_start,
    output logic walk_busy,

    // Scanner visits and cache flush
    input  logic    scan_valid,
    output logic    scan_ready,
    input  bucket_t scan_bucket,
    input  logic    flush_start,
    output logic    flush_idle,

    // No visit, fill, write-back or flow-end record in the slice
    output logic idle,

    // Statistics, write-back errors are counted by the memory port
    output slice_stats_t stats
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SETS = CFG.sets_per_slice;
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned LINES = CFG.lines_per_set;
  localparam int unsigned LINE_BITS = $clog2(LINES);
  localparam int unsigned SLOT_BITS = SET_BITS + LINE_BITS;
  localparam int unsigned REF_W = $clog2(CFG.num_ports * CFG.ids_per_port + 1);
  localparam int unsigned FCNT_W = $clog2(FILLS + 1);
  localparam int unsigned WCNT_W = $clog2(WRITES + 1);
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned END_DEPTH = 8;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned END_LEVEL_W = $clog2(END_DEPTH + 1);
  localparam int unsigned WRITE_LEVEL_W = $clog2(WRITES + 1);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef logic [SET_BITS-1:0] set_index_t;
  typedef logic [LINE_BITS-1:0] way_index_t;
  typedef logic [FID_W-1:0] fill_id_t;
  typedef logic [WID_W-1:0] write_id_t;

  // The aged bit marks a line sent to a last-seen check by a scanner pass.
  // The rank of a pending line counts the older pending lines of its bucket.
  typedef struct packed {
    logic             valid;
    logic             pending;
    logic             dirty;
    logic             transient;
    logic             fresh;
    logic             aged;
    logic [REF_W-1:0] refs;
    bucket_t          bucket;
    logic             way;
    fill_id_t         fill;
    way_index_t       rank;
  } line_state_t;

  // Scanner visit with its fill out on a bucket of the set
  typedef struct packed {
    logic     active;
    logic     closing;
    bucket_t  bucket;
    fill_id_t fill;
  } visit_t;

  typedef struct packed {
    op_kind_e       kind;
    set_index_t     set;
    way_index_t     line;
    bucket_t        bucket;
    fill_id_t       fill;
    logic           scan_fill;
    pass_phase_e    phase;
    lookup_req_t    lookup;
    context_write_t write;
  } op_t;

  typedef struct packed {
    op_kind_e              kind;
    logic                  data_read;
    logic                  data_write;
    logic [SLOT_BITS-1:0]  slot;
    flow_key_t             key;
    bucket_t               bucket;
    logic                  way;
    logic                  fresh;
    logic                  transient;
    time_t                 arrival;
    end_source_e           end_source;
    flow_end_reason_e      end_reason;
    logic                  end_way;
    write_source_e         write_source;
    write_id_t             write_id;
    logic [AXI_ADDR_W-1:0] write_addr;
    logic                  pass_final;
    logic                  pass_resolved;
    logic                  age_check;
  } late_t;

  typedef struct packed {
    logic         is_event;
    lookup_resp_t result;
    line_event_t  line_event;
  } out_item_t;

  // ===========================================================================
  // Bucket of a hash
  // ===========================================================================

  bucket_t bucket_mask;

  assign bucket_mask = bucket_t'((BUCKET_W + 1)'(1) << (cfg.table_size_log2 - 5'd1)) - 1'b1;

  // ===========================================================================
  // Fill entries and write tracker
  // ===========================================================================

  logic                    fill_alloc;
  bucket_t                 fill_alloc_bucket;
  logic                    fill_alloc_scan;
  fill_id_t                fill_alloc_id;
  logic       [FCNT_W-1:0] fills_free;
  logic                    head_scan;
  bucket_t                 head_bucket;
  logic                    write_alloc;
  bucket_t                 write_alloc_bucket;
  write_id_t               write_alloc_id;
  logic       [WCNT_W-1:0] writes_free;
  fill_data_t              head;
  logic                    head_pop;

  jm_flowctx_fill #(
      .FILLS (FILLS),
      .WRITES(WRITES)
  ) u_fill (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (fill_alloc),
      .alloc_bucket      (fill_alloc_bucket),
      .alloc_scan        (fill_alloc_scan),
      .alloc_id          (fill_alloc_id),
      .fills_free        (fills_free),
      .release_valid     (head_pop),
      .release_id        (fill_id_t'(head.id)),
      .query_id          (fill_id_t'(head.id)),
      .query_scan        (head_scan),
      .query_bucket      (head_bucket),
      .write_alloc_valid (write_alloc),
      .write_alloc_bucket(write_alloc_bucket),
      .write_alloc_id    (write_alloc_id),
      .writes_free       (writes_free),
      .write_done_valid  (write_done_valid),
      .write_done_id     (write_done_id),
      .read_valid        (read_valid),
      .read_ready        (read_ready),
      .read_id           (read_id),
      .read_bucket       (read_bucket)
  );

  // ===========================================================================
  // Returned buckets
  // ===========================================================================

  logic head_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
  logic [1:0] head_level;
  /* verilator lint_on UNUSEDSIGNAL */

  jm_fifo #(
      .T    (fill_data_t),
      .DEPTH(2)
  ) u_returned (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fill_valid),
      .in_ready (fill_ready),
      .in_data  (fill),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .level    (head_level)
  );

  flow_record_t [1:0] head_record;

  assign head_record[0] = flow_record_t'(head.data[RECORD_W-1:0]);
  assign head_record[1] = flow_record_t'(head.data[2*RECORD_W-1:RECORD_W]);

  // ===========================================================================
  // Output queues
  // ===========================================================================

  logic                                 out_push;
  out_item_t                            out_item;
  logic                                 out_in_ready;
  logic                                 out_valid;
  out_item_t                            out_head;
  logic             [  OUT_LEVEL_W-1:0] out_level;
  logic                                 end_push;
  flow_end_record_t                     end_record;
  logic                                 end_in_ready;
  logic             [  END_LEVEL_W-1:0] end_level;
  logic                                 write_push;
  record_write_t                        write_entry;
  logic                                 write_in_ready;
  logic             [WRITE_LEVEL_W-1:0] write_level;

  jm_fifo #(
      .T    (out_item_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  (out_item),
      .out_valid(out_valid),
      .out_ready((result_valid && result_ready) || (line_event_valid && line_event_ready)),
      .out_data (out_head),
      .level    (out_level)
  );

  assign result_valid     = out_valid && !out_head.is_event;
  assign result           = out_head.result;
  assign line_event_valid = out_valid && out_head.is_event;
  assign line_event       = out_head.line_event;

  jm_fifo #(
      .T    (flow_end_record_t),
      .DEPTH(END_DEPTH)
  ) u_end (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (end_push),
      .in_ready (end_in_ready),
      .in_data  (end_record),
      .out_valid(flow_end_valid),
      .out_ready(flow_end_ready),
      .out_data (flow_end),
      .level    (end_level)
  );

  // Every queued write holds a tracker entry, so this queue never fills
  jm_fifo #(
      .T    (record_write_t),
      .DEPTH(WRITES)
  ) u_write (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_push),
      .in_ready (write_in_ready),
      .in_data  (write_entry),
      .out_valid(write_valid),
      .out_ready(write_ready),
      .out_data (write),
      .level    (write_level)
  );

  // ===========================================================================
  // Stage A: lookup buffer, walks and issue
  // ===========================================================================

  logic                       init_busy;
  set_index_t                 init_set;
  time_t                      reference_time;
  logic                       lookup_stall;
  logic                       a_valid;
  op_t                        a_op;
  logic                       b_valid;
  op_kind_e                   b_kind;
  set_index_t                 b_set;
  way_index_t                 b_line;
  logic                       c_valid;
  op_kind_e                   c_kind;
  set_index_t                 c_set;
  way_index_t                 c_line;
  logic                       d_valid;
  op_kind_e                   d_kind;
  logic                       e_valid;
  op_kind_e                   e_kind;
  logic                       f_valid;
  op_kind_e                   f_kind;
  logic                       lookup_commit;
  logic                       lookup_fail;
  logic                       release_seen;
  logic                       scan_taken;
  logic                       scan_retry;
  logic                       flush_report;
  logic                       flush_line_done;
  logic                       pass_done;
  logic                       pass_final;
  logic                       pass_resolved;
  logic                       age_request;
  logic       [SLOT_BITS-1:0] age_slot;
  logic                       visit_idle;
  logic                       expired_valid;
  logic                       expired_ready;
  logic       [SLOT_BITS-1:0] expired_slot;

  jm_flowctx_issue #(
      .CFG (CFG),
      .op_t(op_t)
  ) u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .bucket_mask        (bucket_mask),
      .clear_start        (clear_start),
      .init_busy          (init_busy),
      .init_set           (init_set),
      .lookup_valid       (lookup_valid),
      .lookup_ready       (lookup_ready),
      .lookup             (lookup),
      .oldest_valid       (oldest_valid),
      .oldest_time        (oldest_time),
      .block_time         (block_time),
      .reference_time     (reference_time),
      .lookup_stall       (lookup_stall),
      .context_write_valid(context_write_valid),
      .context_write_ready(context_write_ready),
      .context_write      (context_write),
      .end_valid          (expired_valid),
      .end_ready          (expired_ready),
      .end_slot           (expired_slot),
      .head_valid         (head_valid),
      .head_id            (fill_id_t'(head.id)),
      .head_scan          (head_scan),
      .head_bucket        (head_bucket),
      .scan_valid         (scan_valid),
      .scan_ready         (scan_ready),
      .scan_bucket        (scan_bucket),
      .flush_start        (flush_start),
      .flush_idle         (flush_idle),
      .visit_idle         (visit_idle),
      .fills_free         (fills_free),
      .writes_free        (writes_free),
      .write_level        (write_level),
      .out_level          (out_level),
      .end_level          (end_level),
      .b_valid            (b_valid),
      .b_kind             (b_kind),
      .b_set              (b_set),
      .c_valid            (c_valid),
      .c_kind             (c_kind),
      .c_set              (c_set),
      .d_valid            (d_valid),
      .d_kind             (d_kind),
      .e_valid            (e_valid),
      .e_kind             (e_kind),
      .f_valid            (f_valid),
      .f_kind             (f_kind),
      .lookup_commit      (lookup_commit),
      .lookup_fail        (lookup_fail),
      .release_seen       (release_seen),
      .scan_taken         (scan_taken),
      .scan_retry         (scan_retry),
      .flush_report       (flush_report),
      .flush_line_done    (flush_line_done),
      .pass_done          (pass_done),
      .pass_final         (pass_final),
      .pass_resolved      (pass_resolved),
      .age_request        (age_request),
      .age_slot           (age_slot),
      .a_valid            (a_valid),
      .a_op               (a_op)
  );

  // ===========================================================================
  // Stages B and C: compares and set update
  // ===========================================================================

  late_t      c_late;
  slot_data_t c_wdata;
  logic       stat_hit;
  logic       stat_miss;
  logic       stat_insert_fail;
  logic       stat_fill_error;

  jm_flowctx_decide #(
      .CFG         (CFG),
      .SLICE       (SLICE),
      .op_t        (op_t),
      .late_t      (late_t),
      .out_item_t  (out_item_t),
      .line_state_t(line_state_t),
      .visit_t     (visit_t)
  ) u_decide (
      .clk               (clk),
      .rst_n             (rst_n),
      .table_base        (cfg.table_base),
      .reference_time    (reference_time),
      .init_busy         (init_busy),
      .init_set          (init_set),
      .a_valid           (a_valid),
      .a_op              (a_op),
      .head_valid        (head_valid),
      .head_error        (head.error),
      .head_id           (fill_id_t'(head.id)),
      .head_record       (head_record),
      .b_valid           (b_valid),
      .b_kind            (b_kind),
      .b_set             (b_set),
      .b_line            (b_line),
      .c_valid           (c_valid),
      .c_kind            (c_kind),
      .c_set             (c_set),
      .c_line            (c_line),
      .fill_alloc        (fill_alloc),
      .fill_alloc_bucket (fill_alloc_bucket),
      .fill_alloc_scan   (fill_alloc_scan),
      .fill_alloc_id     (fill_alloc_id),
      .write_alloc       (write_alloc),
      .write_alloc_bucket(write_alloc_bucket),
      .write_alloc_id    (write_alloc_id),
      .out_push          (out_push),
      .out_item          (out_item),
      .lookup_commit     (lookup_commit),
      .lookup_fail       (lookup_fail),
      .release_seen      (release_seen),
      .scan_taken        (scan_taken),
      .scan_retry        (scan_retry),
      .flush_report      (flush_report),
      .flush_line_done   (flush_line_done),
      .c_late            (c_late),
      .c_wdata           (c_wdata),
      .stat_hit          (stat_hit),
      .stat_miss         (stat_miss),
      .stat_insert_fail  (stat_insert_fail),
      .stat_fill_error   (stat_fill_error)
  );

  // ===========================================================================
  // Stages D to F: context data, responses and records
  // ===========================================================================

  logic                       stat_flow_end;
  logic                       stat_expired;
  logic                       context_read_free;
  logic                       context_read_valid;
  logic       [SLOT_BITS-1:0] context_read_slot;
  slot_data_t                 context_read_data;
  logic                       d_write;
  logic       [SLOT_BITS-1:0] d_slot;

  jm_flowctx_data #(
      .CFG   (CFG),
      .late_t(late_t)
  ) u_data (
      .clk               (clk),
      .rst_n             (rst_n),
      .c_valid           (c_valid),
      .c_late            (c_late),
      .c_wdata           (c_wdata),
      .head_record       (head_record),
      .d_valid           (d_valid),
      .d_kind            (d_kind),
      .e_valid           (e_valid),
      .e_kind            (e_kind),
      .f_valid           (f_valid),
      .f_kind            (f_kind),
      .context_read_free (context_read_free),
      .context_read_valid(context_read_valid),
      .context_read_slot (context_read_slot),
      .context_read_data (context_read_data),
      .d_write           (d_write),
      .d_slot            (d_slot),
      .end_push          (end_push),
      .end_record        (end_record),
      .write_push        (write_push),
      .write_entry       (write_entry),
      .pass_done         (pass_done),
      .pass_final        (pass_final),
      .pass_resolved     (pass_resolved),
      .age_request       (age_request),
      .age_slot          (age_slot),
      .stat_flow_end     (stat_flow_end)
  );

  // ===========================================================================
  // Context reads at hand-off, on their own port of the data RAM
  // ===========================================================================

  localparam int unsigned WRITE_PORTS = 4;

  logic [WRITE_PORTS-1:0]                write_pending;
  logic [WRITE_PORTS-1:0][SLOT_BITS-1:0] write_slot;

  // Retirements presented, in stages B and C, and every data write of stage D
  assign write_pending[0] = context_write_valid;
  assign write_slot[0] = {context_write.line[WAY_W+:SET_BITS], context_write.line[LINE_BITS-1:0]};
  assign write_pending[1] = b_valid && (b_kind == OP_WRITE);
  assign write_slot[1] = {b_set, b_line};
  assign write_pending[2] = c_valid && (c_kind == OP_WRITE);
  assign write_slot[2] = {c_set, c_line};
  assign write_pending[3] = d_write;
  assign write_slot[3] = d_slot;

  jm_flowctx_context #(
      .CFG        (CFG),
      .WRITE_PORTS(WRITE_PORTS)
  ) u_context (
      .clk               (clk),
      .rst_n             (rst_n),
      .default_timeout   (cfg.default_timeout),
      .context_req_valid (context_req_valid),
      .context_req_ready (context_req_ready),
      .context_req       (context_req),
      .context_resp_valid(context_resp_valid),
      .context_resp      (context_resp),
      .write_pending     (write_pending),
      .write_slot        (write_slot),
      .read_free         (context_read_free),
      .read_valid        (context_read_valid),
      .read_slot         (context_read_slot),
      .read_data         (context_read_data),
      .end_valid         (expired_valid),
      .end_ready         (expired_ready),
      .end_slot          (expired_slot),
      .stat_expired      (stat_expired)
  );

  assign head_pop = pass_done && pass_final;

  assign walk_busy = init_busy;

  // ===========================================================================
  // Idle
  // ===========================================================================

  // A fill entry is held from its allocation to the last pass over its
  // bucket, and a write entry until its response. With the held visit and
  // the pending age op, they cover a scanner visit from start to removal.
  assign idle = visit_idle && (fills_free == FCNT_W'(FILLS)) && (writes_free == WCNT_W'(WRITES))
      && !b_valid && !c_valid && !d_valid && !e_valid && !f_valid && (end_level == '0);

  // ===========================================================================
  // Statistics
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats <= '0;
    end else begin
      stats.hit             <= stat_hit;
      stats.miss            <= stat_miss;
      stats.insert_fail     <= stat_insert_fail;
      stats.fill_error      <= stat_fill_error;
      stats.flow_end        <= stat_flow_end;
      stats.expired         <= stat_expired;
      stats.writeback_error <= 1'b0;
      stats.stall           <= lookup_stall;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Queues sized by credits never overflow
  out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready)
  else $error("%m: result queue overflow");

  end_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) end_push |-> end_in_ready)
  else $error("%m: flow-end queue overflow");

  write_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> write_in_ready)
  else $error("%m: write-back queue overflow");

  // Entry records of the fill and write rules
  logic      [ FILLS-1:0] rule_fill_held_q;
  logic      [ FILLS-1:0] rule_fill_back_q;
  bucket_t   [ FILLS-1:0] rule_fill_bucket_q;
  logic      [WRITES-1:0] rule_write_held_q;
  logic      [WRITES-1:0] rule_write_pushed_q;
  bucket_t   [WRITES-1:0] rule_write_bucket_q;
  fill_id_t               rule_head_id;
  write_id_t              rule_push_id;
  logic                   rule_fill_bucket_open;
  logic                   rule_write_bucket_open;
  logic                   rule_push_open;

  assign rule_head_id = fill_id_t'(head.id);
  assign rule_push_id = write_id_t'(write_entry.id);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_fill_held_q    <= '0;
      rule_fill_back_q    <= '0;
      rule_write_held_q   <= '0;
      rule_write_pushed_q <= '0;
    end else begin
      if (head_pop) begin
        rule_fill_held_q[rule_head_id] <= 1'b0;
        rule_fill_back_q[rule_head_id] <= 1'b0;
      end
      if (fill_alloc) begin
        rule_fill_held_q[fill_alloc_id] <= 1'b1;
      end
      if (fill_valid && fill_ready) begin
        rule_fill_back_q[fill_id_t'(fill.id)] <= 1'b1;
      end
      if (write_done_valid) begin
        rule_write_held_q[write_done_id]   <= 1'b0;
        rule_write_pushed_q[write_done_id] <= 1'b0;
      end
      if (write_alloc) begin
        rule_write_held_q[write_alloc_id] <= 1'b1;
      end
      if (write_push) begin
        rule_write_pushed_q[rule_push_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_alloc) begin
      rule_fill_bucket_q[fill_alloc_id] <= fill_alloc_bucket;
    end
    if (write_alloc) begin
      rule_write_bucket_q[write_alloc_id] <= write_alloc_bucket;
    end
  end

  always_comb begin
    rule_fill_bucket_open  = 1'b0;
    rule_write_bucket_open = 1'b0;
    for (int entry = 0; entry < FILLS; entry++) begin
      if (rule_fill_held_q[entry] && !rule_fill_back_q[entry]) begin
        if (rule_fill_bucket_q[entry] == fill_alloc_bucket) begin
          rule_fill_bucket_open = 1'b1;
        end
        if (rule_fill_bucket_q[entry] == write_alloc_bucket) begin
          rule_write_bucket_open = 1'b1;
        end
      end
    end
    rule_push_open = (32'(write_entry.id) < WRITES) && rule_write_held_q[rule_push_id]
        && !rule_write_pushed_q[rule_push_id]
        && (write_entry.addr == record_address(cfg.table_base, rule_write_bucket_q[rule_push_id],
                                               write_entry.addr[RECORD_BYTES_LOG2]));
  end

  // Fill and write rules. Room for an allocation is asserted in the fill
  // entries.
  fill_alloc_after_bucket_returned :
  assert property (@(posedge clk) disable iff (!rst_n) fill_alloc |-> !rule_fill_bucket_open)
  else $error("%m: fill of bucket %0h allocated before its last fill returned", fill_alloc_bucket);

  write_alloc_after_bucket_returned :
  assert property (@(posedge clk) disable iff (!rst_n) write_alloc |-> !rule_write_bucket_open)
  else $error("%m: write to bucket %0h allocated while a fill of it is out", write_alloc_bucket);

  write_push_of_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> rule_push_open)
  else
    $error(
        "%m: write queued for entry %0d or address %0h out of its allocation",
        write_entry.id,
        write_entry.addr
    );

  head_pop_of_returned_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_pop |-> head_valid && rule_fill_held_q[rule_head_id]
                                && rule_fill_back_q[rule_head_id])
  else $error("%m: fill entry %0d popped while not returned", rule_head_id);
`endif

endmodule
