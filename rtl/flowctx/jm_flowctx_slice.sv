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
    input block_cfg_t                         cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input class_start_t [CFG.num_classes-1:0] class_start,
    input time_t                              block_time,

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

    // Scanner visits and cache flush
    input  logic    scan_valid,
    output logic    scan_ready,
    input  bucket_t scan_bucket,
    output logic    scan_done,
    input  logic    flush_start,
    output logic    flush_idle,

    // Statistics, write-back errors are counted by the memory port
    output slice_stats_t stats
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NS = CFG.num_slices;
  localparam int unsigned SLICE_BITS = (NS > 1) ? $clog2(NS) : 0;
  localparam int unsigned SETS = CFG.sets_per_slice;
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned LINES = CFG.lines_per_set;
  localparam int unsigned LINE_BITS = $clog2(LINES);
  localparam int unsigned SLOTS = SETS * LINES;
  localparam int unsigned SLOT_BITS = SET_BITS + LINE_BITS;
  localparam int unsigned REF_W = $clog2(CFG.num_ports * CFG.ids_per_port + 1);
  localparam int unsigned FCNT_W = $clog2(FILLS + 1);
  localparam int unsigned WCNT_W = $clog2(WRITES + 1);
  localparam int unsigned LOOKUP_DEPTH = 4;
  localparam int unsigned LOOKUP_PTR_W = $clog2(LOOKUP_DEPTH);
  localparam int unsigned LOOKUP_CNT_W = $clog2(LOOKUP_DEPTH + 1);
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

  typedef struct packed {
    logic             valid;
    logic             pending;
    logic             dirty;
    logic             transient;
    logic             fresh;
    logic [REF_W-1:0] refs;
    bucket_t          bucket;
    logic             way;
    fill_id_t         fill;
  } line_state_t;

  typedef line_state_t [LINES-1:0] set_state_t;

  typedef enum logic [2:0] {
    OP_LOOKUP = 3'd0,
    OP_READ   = 3'd1,
    OP_WRITE  = 3'd2,
    OP_PASS   = 3'd3,
    OP_SCAN   = 3'd4,
    OP_FLUSH  = 3'd5
  } op_kind_e;

  typedef enum logic [1:0] {
    PHASE_LINES = 2'd0,
    PHASE_WAY0  = 2'd1,
    PHASE_WAY1  = 2'd2
  } pass_phase_e;

  typedef enum logic [1:0] {
    END_NONE      = 2'd0,
    END_FROM_LINE = 2'd1,
    END_FROM_FILL = 2'd2
  } end_source_e;

  typedef enum logic [1:0] {
    WRITE_NONE = 2'd0,
    WRITE_LINE = 2'd1,
    WRITE_ZERO = 2'd2
  } write_source_e;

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
    context_req_t   read;
  } op_t;

  typedef struct packed {
    op_t                              op;
    logic [LINES-1:0][FLOW_KEY_W-1:0] tags;
    logic [LINES-1:0]                 tag_equal;
    logic [LINES-1:0][1:0]            fill_equal;
    logic                             equal_newer;
    logic                             equal_older;
    logic [1:0]                       fill_expired;
  } compare_t;

  typedef struct packed {
    set_index_t set;
    set_state_t state;
    logic [LINES-1:0] alloc;
    flow_key_t key;
  } set_write_t;

  typedef struct packed {
    set_index_t set;
    logic [LINES-1:0] alloc;
    flow_key_t key;
  } tag_write_t;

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
    logic [3:0]            class_index;
    end_source_e           end_source;
    flow_end_reason_e      end_reason;
    logic                  end_way;
    write_source_e         write_source;
    write_id_t             write_id;
    logic [AXI_ADDR_W-1:0] write_addr;
    logic                  pass_final;
    logic                  pass_resolved;
    logic                  scan_finished;
  } late_t;

  typedef struct packed {
    logic         is_event;
    lookup_resp_t result;
    line_event_t  line_event;
  } out_item_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Helpers take whole line and bucket fields and use the bits of this slice
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic line_t global_line(set_index_t set, way_index_t way);
    line_t line;
    line = '0;
    line[WAY_W-1:0] = WAY_W'(way);
    line[WAY_W+:SET_W] = SET_W'(set);
    line[WAY_W+SET_W+:SLICE_W] = SLICE_W'(SLICE);
    return line;
  endfunction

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

  // Lowest set bit at or after a rotating start
  function automatic logic [LINE_BITS:0] first_from(logic [LINES-1:0] mask, way_index_t start);
    logic       [LINE_BITS:0] found;
    way_index_t               index;
    found = '0;
    for (int step = LINES - 1; step >= 0; step--) begin
      index = start + way_index_t'(step);
      if (mask[index]) begin
        found = {1'b1, index};
      end
    end
    return found;
  endfunction

  // ===========================================================================
  // Start-up walk
  // ===========================================================================

  // Set state lives in a RAM with no reset, so every set is cleared first
  logic       init_busy_q;
  set_index_t init_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_set_q  <= '0;
    end else if (init_busy_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == set_index_t'(SETS - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Bucket of a hash
  // ===========================================================================

  bucket_t bucket_mask;

  assign bucket_mask = bucket_t'((BUCKET_W + 1)'(1) << (cfg.table_size_log2 - 5'd1)) - 1'b1;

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
  logic                           lookup_commit;
  logic                           lookup_fail;
  logic                           wait_release_q;
  logic                           release_seen;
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

  // Aging reference: the oldest packet of the slice not yet looked up
  time_t reference_time;

  always_comb begin
    if (lookup_count_q != '0) begin
      reference_time = lookup_entry_q[lookup_head_q].packet.arrival_time;
    end else if (oldest_valid) begin
      reference_time = oldest_time;
    end else begin
      reference_time = block_time;
    end
  end

  // ===========================================================================
  // Fill entries and write tracker
  // ===========================================================================

  logic                    fill_alloc;
  bucket_t                 fill_alloc_bucket;
  logic                    fill_alloc_scan;
  fill_id_t                fill_alloc_id;
  logic       [FCNT_W-1:0] fills_free;
  logic                    fill_release;
  fill_id_t                fill_release_id;
  logic                    head_scan;
  bucket_t                 head_bucket;
  logic                    write_alloc;
  bucket_t                 write_alloc_bucket;
  write_id_t               write_alloc_id;
  logic       [WCNT_W-1:0] writes_free;
  fill_data_t              head;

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
      .release_valid     (fill_release),
      .release_id        (fill_release_id),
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
  logic head_pop;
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
  // Pass control
  // ===========================================================================

  // A returned bucket is resolved by passes through the pipeline, one line
  // each, then one per way for a scanner visit. A pass is issued only when
  // no op on its set is in stages B or C, and the next one when it leaves.
  logic        a_valid;
  op_kind_e    a_kind;
  logic        pass_busy_q;
  pass_phase_e pass_phase_q;
  logic        pass_done;
  logic        pass_final;
  logic        pass_resolved;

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

  assign head_pop        = pass_done && pass_final;
  assign fill_release    = head_pop;
  assign fill_release_id = fill_id_t'(head.id);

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
  logic                         flush_report;
  logic                         flush_line_done;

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
          if ((writes_free == WCNT_W'(WRITES)) && (write_level == '0)) begin
            flush_state_q <= FLUSH_IDLE;
          end
        end
      endcase
    end
  end

  assign flush_idle = (flush_state_q == FLUSH_IDLE);

  // ===========================================================================
  // Stage A: issue
  // ===========================================================================

  late_t      d_q;
  line_data_t d_wdata_q;
  late_t      e_q;
  // Stage F keeps the fields of earlier stages it does not read
  /* verilator lint_off UNUSEDSIGNAL */
  late_t      f_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       d_valid_q;
  logic       e_valid_q;
  logic       f_valid_q;

  op_t        b_q;
  compare_t   c_q;
  logic       b_valid_q;
  logic       c_valid_q;
  op_t        a_op;
  set_index_t pass_set;
  logic       pass_clear;
  logic       out_room;
  logic       end_room;
  logic       fill_room;
  logic       write_room;
  logic       want_pass;
  logic       want_write;
  logic       want_read;
  logic       want_lookup;
  logic       want_scan;
  logic       want_flush;
  logic       flushing;

  assign flushing = (flush_state_q != FLUSH_IDLE);
  // An op is issued only if the entries it may take are free after every op
  // ahead of it that may take one: stages B and C for entries taken in C,
  // B to F for flow-end records pushed in F
  logic [2:0] early_out;
  logic [2:0] early_fill;
  logic [2:0] early_write;
  logic [3:0] late_end;

  function automatic logic takes_out(op_kind_e kind);
    return (kind == OP_LOOKUP) || (kind == OP_PASS);
  endfunction

  function automatic logic takes_fill(op_kind_e kind);
    return (kind == OP_LOOKUP) || (kind == OP_SCAN);
  endfunction

  function automatic logic takes_write(op_kind_e kind);
    return (kind == OP_LOOKUP) || (kind == OP_PASS) || (kind == OP_FLUSH);
  endfunction

  function automatic logic takes_end(op_kind_e kind);
    return (kind == OP_READ) || (kind == OP_PASS);
  endfunction

  always_comb begin
    early_out = 3'(b_valid_q && takes_out(b_q.kind)) + 3'(c_valid_q && takes_out(c_q.op.kind));
    early_fill = 3'(b_valid_q && takes_fill(b_q.kind)) + 3'(c_valid_q && takes_fill(c_q.op.kind));
    early_write = 3'(b_valid_q && takes_write(b_q.kind)) +
        3'(c_valid_q && takes_write(c_q.op.kind));
    late_end = 4'(b_valid_q && takes_end(b_q.kind)) + 4'(c_valid_q && takes_end(c_q.op.kind)) +
        4'(d_valid_q && takes_end(d_q.kind)) + 4'(e_valid_q && takes_end(e_q.kind)) +
        4'(f_valid_q && takes_end(f_q.kind));
  end

  assign out_room = 32'(OUT_LEVEL_W'(OUT_DEPTH) - out_level) > 32'(early_out);
  assign end_room = 32'(END_LEVEL_W'(END_DEPTH) - end_level) > 32'(late_end);
  assign fill_room = 32'(fills_free) > 32'(early_fill);
  assign write_room = 32'(writes_free) > 32'(early_write);

  assign pass_set = bucket_set(head_bucket);
  assign pass_clear = !(b_valid_q && (b_q.set == pass_set))
                    && !(c_valid_q && (c_q.op.set == pass_set));

  assign want_pass = head_valid && !pass_busy_q && pass_clear && out_room && end_room && write_room;
  assign want_write = context_write_valid;
  assign want_read = context_req_valid && end_room;
  assign want_lookup = (lookup_count_q != lookup_issued_q) && !wait_release_q && !flushing
                     && !lookup_fail && out_room && fill_room && write_room;
  assign want_scan = scan_valid && !flushing && fill_room && write_room;
  assign want_flush = (flush_state_q == FLUSH_SWEEP) && write_room;

  always_comb begin
    a_valid = !init_busy_q;
    a_kind  = OP_LOOKUP;
    if (want_pass) begin
      a_kind = OP_PASS;
    end else if (want_write) begin
      a_kind = OP_WRITE;
    end else if (want_read) begin
      a_kind = OP_READ;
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
  assign context_req_ready   = a_valid && (a_kind == OP_READ);
  assign lookup_issue        = a_valid && (a_kind == OP_LOOKUP);
  assign scan_ready          = a_valid && (a_kind == OP_SCAN);
  assign flush_issue         = a_valid && (a_kind == OP_FLUSH);

  always_comb begin
    a_op           = '0;
    a_op.kind      = a_kind;
    a_op.lookup    = lookup_next;
    a_op.write     = context_write;
    a_op.read      = context_req;
    a_op.fill      = fill_id_t'(head.id);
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
      OP_READ: begin
        a_op.set  = line_set(context_req.line);
        a_op.line = line_way(context_req.line);
      end
      OP_PASS: begin
        a_op.bucket = head_bucket;
        a_op.set    = pass_set;
      end
      OP_SCAN: begin
        a_op.bucket = scan_bucket & bucket_mask;
        a_op.set    = bucket_set(scan_bucket);
      end
      default: begin
        a_op.set  = flush_slot_q[LINE_BITS+:SET_BITS];
        a_op.line = flush_slot_q[LINE_BITS-1:0];
      end
    endcase
  end

  // Tag RAMs, one per line of a set, read in stage A
  logic       [LINES-1:0][FLOW_KEY_W-1:0] tag_rdata;
  logic       [LINES-1:0]                 tag_write;
  set_index_t                             c_set;
  flow_key_t                              c_key;

  for (genvar way = 0; way < LINES; way++) begin : g_tag
    jm_ram_1r1w #(
        .DEPTH(SETS),
        .WIDTH(FLOW_KEY_W)
    ) u_tag (
        .clk  (clk),
        .we   (tag_write[way]),
        .waddr(c_set),
        .wdata(c_key),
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
  compare_t   b_next;
  flow_key_t  compare_key;
  time_t      b_reference;

  assign compare_key = (b_q.kind == OP_LOOKUP) ? b_q.lookup.key : head_record[0].key;
  assign b_reference = reference_time;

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
          has_expired(b_reference, head_record[way].last_seen, head_record[way].ctx.timeout);
    end
  end

  // Set state RAM, read in stage B and written in stage C
  set_state_t state_rdata;
  logic       state_write;
  set_index_t state_waddr;
  set_state_t state_wdata;
  set_state_t c_next_state;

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

  // ===========================================================================
  // Stage C: set update
  // ===========================================================================

  logic                   c_valid;
  line_data_t             c_wdata;
  set_state_t             cur;
  set_state_t             nxt;
  logic       [LINES-1:0] c_alloc;
  logic       [LINES-1:0] tag_hit;
  logic       [LINES-1:0] line_hit;
  flow_key_t  [LINES-1:0] line_key;
  logic       [LINES-1:0] line_fill_busy;
  logic                   scan_active_q;
  logic                   scan_closing_q;
  logic                   scan_close;
  bucket_t                scan_bucket_q;
  fill_id_t               scan_fill_q;
  logic                   scan_begin;
  logic                   scan_end;
  way_index_t             victim_start_q;
  late_t                  c_late;
  logic                   stat_hit;
  logic                   stat_miss;
  logic                   stat_insert_fail;
  logic                   stat_fill_error;

  // Lookups younger than a failed one are dropped here and replayed
  assign c_valid = c_valid_q;
  assign c_set   = c_q.op.set;
  assign c_key   = c_q.op.lookup.key;

  // Forwarding: state from the write one cycle back, tags from up to two
  always_comb begin
    cur = state_rdata;
    if (w1_valid_q && (w1_q.set == c_q.op.set)) begin
      cur = w1_q.state;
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

  // Rule 2: a line whose bucket has a fill outstanding is never removed
  always_comb begin
    for (int way = 0; way < LINES; way++) begin
      line_fill_busy[way] = scan_active_q && (scan_bucket_q == cur[way].bucket);
      for (int other = 0; other < LINES; other++) begin
        if (cur[other].pending && (cur[other].bucket == cur[way].bucket)) begin
          line_fill_busy[way] = 1'b1;
        end
      end
    end
  end

  // Once a scanner visit has resolved its pending lines it deletes expired
  // ways, so a miss on that bucket no longer shares it and is replayed until
  // the visit ends and its writes hold the next fill back.

  // Lookup candidates
  logic [  LINES-1:0] free_mask;
  logic [  LINES-1:0] clean_mask;
  logic [  LINES-1:0] dirty_mask;
  logic [  LINES-1:0] share_mask;
  logic [LINE_BITS:0] hit_pick;
  logic [LINE_BITS:0] free_pick;
  logic [LINE_BITS:0] clean_pick;
  logic [LINE_BITS:0] dirty_pick;
  logic [LINE_BITS:0] share_pick;

  always_comb begin
    for (int way = 0; way < LINES; way++) begin
      free_mask[way] = !cur[way].valid && !cur[way].pending && (cur[way].refs == '0);
      clean_mask[way] = cur[way].valid && !cur[way].pending && (cur[way].refs == '0)
                      && !line_fill_busy[way] && (!cur[way].dirty || cur[way].transient);
      dirty_mask[way] = cur[way].valid && !cur[way].pending && (cur[way].refs == '0)
                      && !line_fill_busy[way] && cur[way].dirty && !cur[way].transient;
      share_mask[way] = cur[way].pending && (cur[way].bucket == c_q.op.bucket);
    end
    hit_pick   = first_from(line_hit, '0);
    free_pick  = first_from(free_mask, victim_start_q);
    clean_pick = first_from(clean_mask, victim_start_q);
    dirty_pick = first_from(dirty_mask, victim_start_q);
    share_pick = first_from(share_mask, '0);
  end

  // Pass candidates
  logic       [  LINES-1:0] pass_mask;
  logic       [LINE_BITS:0] pass_pick;
  way_index_t               pass_line;
  logic                     pass_more;
  logic       [        1:0] way_held;
  logic       [        1:0] way_match;
  logic       [        1:0] way_empty;
  logic       [        1:0] way_reclaim;
  logic       [        1:0] way_claimed;

  always_comb begin
    for (int way = 0; way < LINES; way++) begin
      pass_mask[way] = cur[way].pending && (cur[way].fill == c_q.op.fill)
                     && (cur[way].bucket == c_q.op.bucket);
    end
    pass_pick = first_from(pass_mask, '0);
    pass_line = pass_pick[LINE_BITS-1:0];
    pass_more = |(pass_mask & ~(LINES'(1) << pass_line));
    for (int record = 0; record < 2; record++) begin
      way_held[record]    = 1'b0;
      way_claimed[record] = 1'b0;
      for (int way = 0; way < LINES; way++) begin
        if (cur[way].valid && !cur[way].transient && (cur[way].bucket == c_q.op.bucket)
            && (cur[way].way == record[0])) begin
          way_held[record] = 1'b1;
        end
        if (pass_mask[way] && (way_index_t'(way) != pass_line) && c_q.fill_equal[way][record]) begin
          way_claimed[record] = 1'b1;
        end
      end
      way_match[record] = head_record[record].valid && c_q.fill_equal[pass_line][record]
                        && !way_held[record];
      way_empty[record] = !way_held[record] && !head_record[record].valid;
      way_reclaim[record] = !way_held[record] && head_record[record].valid
                          && c_q.fill_expired[record] && !way_claimed[record];
    end
  end

  logic     [LINE_BITS-1:0] op_line;
  logic     [LINE_BITS-1:0] victim;
  logic                     victim_found;
  logic                     victim_dirty;
  fill_id_t                 shared_fill;
  logic                     shared;
  logic                     scan_way;
  logic                     scan_blocks;

  assign op_line = c_q.op.line;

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
                || (scan_active_q && !scan_closing_q && (scan_bucket_q == c_q.op.bucket));
    scan_blocks = scan_active_q && scan_closing_q && (scan_bucket_q == c_q.op.bucket);
    shared_fill = share_pick[LINE_BITS] ? cur[share_pick[LINE_BITS-1:0]].fill : scan_fill_q;
  end

  assign scan_way = (c_q.op.phase == PHASE_WAY1);

  always_comb begin
    nxt                = cur;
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
    scan_begin         = 1'b0;
    scan_end           = 1'b0;
    scan_close         = 1'b0;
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

    if (c_valid) begin
      case (c_q.op.kind)

        // Lookup: hit, or a victim made pending with a new or shared fill
        OP_LOOKUP: begin
          out_item.result.packet = c_q.op.lookup.packet;
          if (hit_pick[LINE_BITS]) begin
            nxt[hit_pick[LINE_BITS-1:0]].refs = cur[hit_pick[LINE_BITS-1:0]].refs + 1'b1;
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
            c_alloc[victim]     = 1'b1;
            fill_alloc          = !shared;
            if (victim_dirty) begin
              write_alloc = 1'b1;
              write_alloc_bucket = cur[victim].bucket;
              c_late.data_read = 1'b1;
              c_late.slot = {c_q.op.set, victim};
              c_late.key = line_key[victim];
              c_late.write_source = WRITE_LINE;
              c_late.write_addr =
                  record_address(cfg.table_base, cur[victim].bucket, cur[victim].way);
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
          c_late.pass_resolved = pass_pick[LINE_BITS];
          if (pass_pick[LINE_BITS]) begin
            c_late.pass_final = !pass_more && !c_q.op.scan_fill;
            c_late.slot = {c_q.op.set, pass_line};
            nxt[pass_line].pending = 1'b0;
            out_push = 1'b1;
            out_item.is_event = 1'b1;
            out_item.line_event.line = global_line(c_q.op.set, pass_line);
            if (head.error) begin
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
            scan_close        = c_q.op.scan_fill;
            if ((c_q.op.phase != PHASE_LINES) && !head.error
                && !way_held[scan_way] && head_record[scan_way].valid
                && c_q.fill_expired[scan_way]) begin
              write_alloc         = 1'b1;
              c_late.write_source = WRITE_ZERO;
              c_late.write_addr   = record_address(cfg.table_base, c_q.op.bucket, scan_way);
              c_late.end_source   = END_FROM_FILL;
              c_late.end_reason   = FLOW_END_SCANNER;
              c_late.end_way      = scan_way;
              c_late.bucket       = c_q.op.bucket;
            end
          end
          if (c_late.pass_final && c_q.op.scan_fill) begin
            scan_end = 1'b1;
            c_late.scan_finished = 1'b1;
          end
        end

        // Scanner visit: read the bucket unless a fill holds it
        OP_SCAN: begin
          if (shared) begin
            c_late.scan_finished = 1'b1;
          end else begin
            fill_alloc      = 1'b1;
            fill_alloc_scan = 1'b1;
            scan_begin      = 1'b1;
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
            if (cur[op_line].dirty && !cur[op_line].transient) begin
              write_alloc = 1'b1;
              write_alloc_bucket = cur[op_line].bucket;
              c_late.data_read = 1'b1;
              c_late.write_source = WRITE_LINE;
              c_late.write_addr =
                  record_address(cfg.table_base, cur[op_line].bucket, cur[op_line].way);
            end
          end
        end
      endcase
    end
  end

  assign c_next_state = nxt;
  assign tag_write    = c_alloc;

  // Set writes and the forwarding registers
  always_comb begin
    if (init_busy_q) begin
      state_write = 1'b1;
      state_waddr = init_set_q;
      state_wdata = '0;
    end else begin
      state_write = c_valid;
      state_waddr = c_q.op.set;
      state_wdata = c_next_state;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid_q     <= 1'b0;
      w2_valid_q     <= 1'b0;
      scan_active_q  <= 1'b0;
      scan_closing_q <= 1'b0;
      victim_start_q <= '0;
    end else begin
      w1_valid_q <= c_valid;
      w2_valid_q <= w1_valid_q;
      if (scan_begin) begin
        scan_active_q <= 1'b1;
      end else if (scan_end) begin
        scan_active_q <= 1'b0;
      end
      if (scan_end) begin
        scan_closing_q <= 1'b0;
      end else if (scan_close) begin
        scan_closing_q <= 1'b1;
      end
      if (stat_miss) begin
        victim_start_q <= victim_start_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    w1_q.set   <= c_q.op.set;
    w1_q.state <= c_next_state;
    w1_q.alloc <= c_alloc;
    w1_q.key   <= c_q.op.lookup.key;
    w2_q.set   <= w1_q.set;
    w2_q.alloc <= w1_q.alloc;
    w2_q.key   <= w1_q.key;
    if (scan_begin) begin
      scan_bucket_q <= c_q.op.bucket;
      scan_fill_q   <= fill_alloc_id;
    end
  end

  // ===========================================================================
  // Stage registers A to C
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid && !(lookup_fail && (a_kind == OP_LOOKUP));
      c_valid_q <= b_valid_q && !(lookup_fail && (b_q.kind == OP_LOOKUP));
    end
  end

  always_ff @(posedge clk) begin
    b_q <= a_op;
    c_q <= b_next;
  end

  // ===========================================================================
  // Stages D to F: context data
  // ===========================================================================

  line_data_t data_rdata;
  line_data_t f_data_q;
  time_t      f_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_valid;
      e_valid_q <= d_valid_q;
      f_valid_q <= e_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    d_q       <= c_late;
    d_wdata_q <= c_wdata;
    e_q       <= d_q;
    f_q       <= e_q;
    f_data_q  <= data_rdata;
    f_age_q   <= e_q.arrival - data_rdata.last_seen;
  end

  jm_ram_sp #(
      .DEPTH(SLOTS),
      .WIDTH(LINE_DATA_W)
  ) u_data (
      .clk  (clk),
      .req  (d_valid_q && (d_q.data_read || d_q.data_write)),
      .we   (d_q.data_write),
      .addr (d_q.slot),
      .wdata(d_wdata_q),
      .rdata(data_rdata)
  );

  // ===========================================================================
  // Stage F: responses, records and write-backs
  // ===========================================================================

  logic         f_expired;
  logic         f_new_flow;
  flow_ctx_t    new_ctx;
  flow_record_t f_record;
  line_data_t   f_fill_data;

  assign f_expired  = !f_q.fresh && (f_age_q > {{(TIME_W - TIMEOUT_W) {1'b0}}, f_data_q.ctx.timeout});
  assign f_new_flow = f_q.fresh || f_expired;

  always_comb begin
    new_ctx         = '0;
    new_ctx.state   = class_start[f_q.class_index].new_flow.state;
    new_ctx.channel = class_start[f_q.class_index].new_flow.channel;
    new_ctx.timeout = cfg.default_timeout;
  end

  assign context_resp_valid = f_valid_q && (f_q.kind == OP_READ);
  assign context_resp.ctx = f_new_flow ? new_ctx : f_data_q.ctx;
  assign context_resp.flow_index = {f_q.bucket, f_q.way};
  assign context_resp.new_flow = f_new_flow;
  assign context_resp.transient = f_q.transient;

  // Flow-end records
  assign f_fill_data = '{
          last_seen: head_record[f_q.end_way].last_seen,
          ctx: head_record[f_q.end_way].ctx
      };

  always_comb begin
    end_push   = 1'b0;
    end_record = '0;
    if (f_valid_q && (f_q.kind == OP_READ) && f_expired) begin
      end_push   = 1'b1;
      end_record = make_flow_end(f_q.key, f_q.bucket, f_q.way, f_data_q, FLOW_END_HANDOFF);
    end else if (f_valid_q && (f_q.end_source == END_FROM_FILL)) begin
      end_push = 1'b1;
      end_record = make_flow_end(head_record[f_q.end_way].key, f_q.bucket, f_q.end_way, f_fill_data,
                                 f_q.end_reason);
    end
  end

  // Write-backs
  always_comb begin
    f_record           = '0;
    f_record.valid     = 1'b1;
    f_record.key       = f_q.key;
    f_record.last_seen = f_data_q.last_seen;
    f_record.ctx       = f_data_q.ctx;
    write_push         = f_valid_q && (f_q.write_source != WRITE_NONE);
    write_entry.id     = MEM_ID_W'(f_q.write_id);
    write_entry.addr   = f_q.write_addr;
    write_entry.record = (f_q.write_source == WRITE_LINE) ? RECORD_W'(f_record) : '0;
  end

  assign pass_done     = f_valid_q && (f_q.kind == OP_PASS);
  assign pass_final    = f_q.pass_final;
  assign pass_resolved = f_q.pass_resolved;
  assign scan_done     = f_valid_q && f_q.scan_finished;

  // ===========================================================================
  // Statistics
  // ===========================================================================

  logic stat_flow_end_q;
  logic stat_expired_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats           <= '0;
      stat_flow_end_q <= 1'b0;
      stat_expired_q  <= 1'b0;
    end else begin
      stat_flow_end_q       <= end_push;
      stat_expired_q        <= context_resp_valid && f_expired;
      stats.hit             <= stat_hit;
      stats.miss            <= stat_miss;
      stats.insert_fail     <= stat_insert_fail;
      stats.fill_error      <= stat_fill_error;
      stats.flow_end        <= stat_flow_end_q;
      stats.expired         <= stat_expired_q;
      stats.writeback_error <= 1'b0;
      stats.stall           <= wait_release_q && (lookup_count_q != '0);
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

  // At most one fill per bucket
  one_fill_per_bucket :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid |-> (pending_same_bucket_other_fill == '0))
  else $error("%m: two fills outstanding for one bucket");

  // Reference counts never go below zero or wrap
  refs_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid && (c_q.op.kind == OP_WRITE) |-> (cur[op_line].refs != '0))
  else $error("%m: retirement on line %0d with no reference", op_line);

  refs_not_wrapped :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid && (c_q.op.kind == OP_LOOKUP) && hit_pick[LINE_BITS]
                   |-> (cur[hit_pick[LINE_BITS-1:0]].refs != '1))
  else $error("%m: reference count overflow");

  // No victim with references or with a fill outstanding in its bucket
  victim_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid && (c_q.op.kind == OP_LOOKUP) && !hit_pick[LINE_BITS] && victim_found
                   |-> (cur[victim].refs == '0) && !cur[victim].pending
                       && (!cur[victim].valid || !line_fill_busy[victim]))
  else $error("%m: victim line %0d is referenced or its bucket has a fill", victim);

  // One line per flow
  one_line_per_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid && (c_q.op.kind == OP_LOOKUP) |-> $onehot0(
      line_hit
  ))
  else $error("%m: flow held by two lines of set %0d", c_q.op.set);

  // Context reads and writes name a line that holds a context
  read_valid_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid && (c_q.op.kind == OP_READ)
                   |-> cur[op_line].valid && !cur[op_line].pending && (cur[op_line].refs != '0))
  else $error("%m: context read of line %0d without a context", op_line);

  write_valid_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid && (c_q.op.kind == OP_WRITE) && !c_q.op.write.release_only
                   |-> cur[op_line].valid && !cur[op_line].pending)
  else $error("%m: context write to line %0d without a context", op_line);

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

  // A pass always finds the bucket it resolves
  pass_has_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid && (c_q.op.kind == OP_PASS) |-> head_valid
                                                          && (fill_id_t'(head.id) == c_q.op.fill))
  else $error("%m: pass without its returned bucket");
`endif

endmodule
