// =============================================================================
// jm_flowctx_port_fv.sv : fill and write rules at the flow memory port
// =============================================================================

// The set-update pipeline and the data stages are cut from the slice by the
// proof script. Their outputs toward the fill entries, the write tracker, the
// write queue and the returned-bucket queue are free, within the rules of
// jm_flowctx_entries, which the full harness and the simulation check.
module jm_flowctx_port_fv
  import jm_pkg::*;
  import jm_flowctx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Memory responses
    input logic                m_mem_awready,
    input logic                m_mem_wready,
    input logic [MEM_ID_W-1:0] m_mem_bid,
    input logic [         1:0] m_mem_bresp,
    input logic                m_mem_bvalid,
    input logic                m_mem_arready,
    input logic [MEM_ID_W-1:0] m_mem_rid,
    input logic [         1:0] m_mem_rresp,
    input logic                m_mem_rlast,
    input logic                m_mem_rvalid
);

  localparam jm_cfg_t CFG = JM_CFG_PROOF;
  localparam int unsigned FILLS = CFG.fill_entries / CFG.num_slices;
  localparam int unsigned FID_W = $clog2(FILLS);
  localparam int unsigned WRITES = CFG.writeback_entries;
  localparam int unsigned WID_W = $clog2(WRITES);

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  block_cfg_t                  cfg;
  logic       [AXI_DATA_W-1:0] m_mem_rdata;

  always_comb begin
    cfg                 = '0;
    cfg.enable          = 1'b1;
    cfg.table_size_log2 = 5'd16;
    m_mem_rdata         = '0;
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                                lookup_ready;
  logic                                result_valid;
  lookup_resp_t                        result;
  logic                                line_event_valid;
  line_event_t                         line_event;
  logic                                context_req_ready;
  logic                                context_resp_valid;
  context_resp_t                       context_resp;
  logic                                context_write_ready;
  logic                                flow_end_valid;
  flow_end_record_t                    flow_end;
  logic                                clear_busy;
  logic                                clear_done;
  logic                                flush_busy;
  logic                                flush_done;
  logic             [    MEM_ID_W-1:0] m_mem_awid;
  logic             [  AXI_ADDR_W-1:0] m_mem_awaddr;
  logic             [             7:0] m_mem_awlen;
  logic             [             2:0] m_mem_awsize;
  logic             [             1:0] m_mem_awburst;
  logic                                m_mem_awvalid;
  logic             [  AXI_DATA_W-1:0] m_mem_wdata;
  logic             [AXI_DATA_W/8-1:0] m_mem_wstrb;
  logic                                m_mem_wlast;
  logic                                m_mem_wvalid;
  logic                                m_mem_bready;
  logic             [    MEM_ID_W-1:0] m_mem_arid;
  logic             [  AXI_ADDR_W-1:0] m_mem_araddr;
  logic             [             7:0] m_mem_arlen;
  logic             [             2:0] m_mem_arsize;
  logic             [             1:0] m_mem_arburst;
  logic                                m_mem_arvalid;
  logic                                m_mem_rready;
  slice_stats_t                        stats;
  stat_count_t                         bus_error;

  jm_flowctx #(
      .CFG(CFG)
  ) u_flowctx (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .block_time         ('0),
      .table_clear        (1'b0),
      .cache_flush        (1'b0),
      .clear_busy         (clear_busy),
      .clear_done         (clear_done),
      .flush_busy         (flush_busy),
      .flush_done         (flush_done),
      .lookup_valid       (1'b0),
      .lookup_ready       (lookup_ready),
      .lookup             ('0),
      .oldest_valid       (1'b0),
      .oldest_time        ('0),
      .result_valid       (result_valid),
      .result_ready       (1'b1),
      .result             (result),
      .line_event_valid   (line_event_valid),
      .line_event_ready   (1'b1),
      .line_event         (line_event),
      .context_req_valid  (1'b0),
      .context_req_ready  (context_req_ready),
      .context_req        ('0),
      .context_resp_valid (context_resp_valid),
      .context_resp       (context_resp),
      .context_write_valid(1'b0),
      .context_write_ready(context_write_ready),
      .context_write      ('0),
      .flow_end_valid     (flow_end_valid),
      .flow_end_ready     (1'b1),
      .flow_end           (flow_end),
      .m_mem_awid         (m_mem_awid),
      .m_mem_awaddr       (m_mem_awaddr),
      .m_mem_awlen        (m_mem_awlen),
      .m_mem_awsize       (m_mem_awsize),
      .m_mem_awburst      (m_mem_awburst),
      .m_mem_awvalid      (m_mem_awvalid),
      .m_mem_awready      (m_mem_awready),
      .m_mem_wdata        (m_mem_wdata),
      .m_mem_wstrb        (m_mem_wstrb),
      .m_mem_wlast        (m_mem_wlast),
      .m_mem_wvalid       (m_mem_wvalid),
      .m_mem_wready       (m_mem_wready),
      .m_mem_bid          (m_mem_bid),
      .m_mem_bresp        (m_mem_bresp),
      .m_mem_bvalid       (m_mem_bvalid),
      .m_mem_bready       (m_mem_bready),
      .m_mem_arid         (m_mem_arid),
      .m_mem_araddr       (m_mem_araddr),
      .m_mem_arlen        (m_mem_arlen),
      .m_mem_arsize       (m_mem_arsize),
      .m_mem_arburst      (m_mem_arburst),
      .m_mem_arvalid      (m_mem_arvalid),
      .m_mem_arready      (m_mem_arready),
      .m_mem_rid          (m_mem_rid),
      .m_mem_rdata        (m_mem_rdata),
      .m_mem_rresp        (m_mem_rresp),
      .m_mem_rlast        (m_mem_rlast),
      .m_mem_rvalid       (m_mem_rvalid),
      .m_mem_rready       (m_mem_rready),
      .stats              (stats),
      .bus_error          (bus_error)
  );

  // ===========================================================================
  // Slice signals
  // ===========================================================================

  logic                                 fill_alloc;
  bucket_t                              fill_alloc_bucket;
  logic          [           FID_W-1:0] fill_alloc_id;
  logic          [ $clog2(FILLS+1)-1:0] fills_free;
  logic                                 write_alloc;
  bucket_t                              write_alloc_bucket;
  logic          [           WID_W-1:0] write_alloc_id;
  logic          [$clog2(WRITES+1)-1:0] writes_free;
  logic                                 write_push;
  record_write_t                        write_entry;
  logic                                 head_valid;
  logic                                 head_pop;
  logic          [           FID_W-1:0] head_id;
  logic                                 read_valid;
  logic                                 read_ready;
  logic          [           FID_W-1:0] read_id;
  logic                                 fill_valid;
  logic                                 fill_ready;
  logic          [           FID_W-1:0] fill_id;
  logic                                 write_done_valid;
  logic          [           WID_W-1:0] write_done_id;

  assign fill_alloc         = u_flowctx.g_slice[0].u_slice.fill_alloc;
  assign fill_alloc_bucket  = u_flowctx.g_slice[0].u_slice.fill_alloc_bucket;
  assign fill_alloc_id      = u_flowctx.g_slice[0].u_slice.fill_alloc_id;
  assign fills_free         = u_flowctx.g_slice[0].u_slice.fills_free;
  assign write_alloc        = u_flowctx.g_slice[0].u_slice.write_alloc;
  assign write_alloc_bucket = u_flowctx.g_slice[0].u_slice.write_alloc_bucket;
  assign write_alloc_id     = u_flowctx.g_slice[0].u_slice.write_alloc_id;
  assign writes_free        = u_flowctx.g_slice[0].u_slice.writes_free;
  assign write_push         = u_flowctx.g_slice[0].u_slice.write_push;
  assign write_entry        = u_flowctx.g_slice[0].u_slice.write_entry;
  assign head_valid         = u_flowctx.g_slice[0].u_slice.head_valid;
  assign head_pop           = u_flowctx.g_slice[0].u_slice.head_pop;
  assign head_id            = FID_W'(u_flowctx.g_slice[0].u_slice.head.id);
  assign read_valid         = u_flowctx.g_slice[0].u_slice.read_valid;
  assign read_ready         = u_flowctx.g_slice[0].u_slice.read_ready;
  assign read_id            = u_flowctx.g_slice[0].u_slice.read_id;
  assign fill_valid         = u_flowctx.g_slice[0].u_slice.fill_valid;
  assign fill_ready         = u_flowctx.g_slice[0].u_slice.fill_ready;
  assign fill_id            = FID_W'(u_flowctx.g_slice[0].u_slice.fill.id);
  assign write_done_valid   = u_flowctx.g_slice[0].u_slice.write_done_valid;
  assign write_done_id      = u_flowctx.g_slice[0].u_slice.write_done_id;

  // ===========================================================================
  // Shadows
  // ===========================================================================

  logic fill_alloc_has_room;
  logic fill_alloc_bucket_returned;
  logic write_alloc_has_room;
  logic write_alloc_bucket_returned;
  logic write_push_of_open_entry;
  logic head_pop_of_head;
  logic bucket_in_table;

  jm_flowctx_entries #(
      .FILLS  (FILLS),
      .WRITES (WRITES),
      .BUCKETS(4)
  ) u_entries (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .table_base                 (cfg.table_base),
      .fill_alloc                 (fill_alloc),
      .fill_alloc_bucket          (fill_alloc_bucket),
      .fill_alloc_id              (fill_alloc_id),
      .fills_free                 (fills_free),
      .write_alloc                (write_alloc),
      .write_alloc_bucket         (write_alloc_bucket),
      .write_alloc_id             (write_alloc_id),
      .writes_free                (writes_free),
      .write_push                 (write_push),
      .write_entry                (write_entry),
      .head_valid                 (head_valid),
      .head_pop                   (head_pop),
      .read_valid                 (read_valid),
      .read_ready                 (read_ready),
      .read_id                    (read_id),
      .fill_valid                 (fill_valid),
      .fill_ready                 (fill_ready),
      .fill_id                    (fill_id),
      .head_id                    (head_id),
      .write_done_valid           (write_done_valid),
      .write_done_id              (write_done_id),
      .fill_alloc_has_room        (fill_alloc_has_room),
      .fill_alloc_bucket_returned (fill_alloc_bucket_returned),
      .write_alloc_has_room       (write_alloc_has_room),
      .write_alloc_bucket_returned(write_alloc_bucket_returned),
      .write_push_of_open_entry   (write_push_of_open_entry),
      .head_pop_of_head           (head_pop_of_head),
      .bucket_in_table            (bucket_in_table)
  );

  logic response_of_open_read;
  logic response_of_open_write;
  logic read_fire;
  logic read_id_in_range;
  logic read_id_free;
  logic one_fill_per_bucket;
  logic fill_after_bucket_writes;
  logic write_fire;
  logic write_id_in_range;

  jm_flowctx_shadow #(
      .CFG(CFG)
  ) u_shadow (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .lookup_valid             (1'b0),
      .lookup_ready             (1'b0),
      .result_valid             (1'b0),
      .result_ready             (1'b0),
      .result                   ('0),
      .line_event_valid         (1'b0),
      .line_event_ready         (1'b0),
      .line_event               ('0),
      .context_write_valid      (1'b0),
      .context_write_ready      (1'b0),
      .context_write            ('0),
      .awid                     (m_mem_awid),
      .awaddr                   (m_mem_awaddr),
      .awvalid                  (m_mem_awvalid),
      .awready                  (m_mem_awready),
      .wlast                    (m_mem_wlast),
      .wvalid                   (m_mem_wvalid),
      .wready                   (m_mem_wready),
      .bid                      (m_mem_bid),
      .bvalid                   (m_mem_bvalid),
      .bready                   (m_mem_bready),
      .arid                     (m_mem_arid),
      .araddr                   (m_mem_araddr),
      .arvalid                  (m_mem_arvalid),
      .arready                  (m_mem_arready),
      .rid                      (m_mem_rid),
      .rlast                    (m_mem_rlast),
      .rvalid                   (m_mem_rvalid),
      .rready                   (m_mem_rready),
      .lookup_room              (),
      .release_of_free_reference(),
      .response_of_open_read    (response_of_open_read),
      .response_of_open_write   (response_of_open_write),
      .read_fire                (read_fire),
      .read_id_in_range         (read_id_in_range),
      .read_id_free             (read_id_free),
      .one_fill_per_bucket      (one_fill_per_bucket),
      .fill_after_bucket_writes (fill_after_bucket_writes),
      .write_fire               (write_fire),
      .write_id_in_range        (write_id_in_range)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Rules of the cut pipeline, and the memory contract
  always_comb begin
    if (rst_n) begin
      if (fill_alloc) begin
        assume (fill_alloc_has_room);
        assume (fill_alloc_bucket_returned);
      end
      if (write_alloc) begin
        assume (write_alloc_has_room);
        assume (write_alloc_bucket_returned);
      end
      if (write_push) begin
        assume (write_push_of_open_entry);
      end
      if (head_pop) begin
        assume (head_valid);
      end
      assume (bucket_in_table);
      if (m_mem_rvalid) begin
        assume (response_of_open_read);
      end
      if (m_mem_bvalid) begin
        assume (response_of_open_write);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n && $past(rst_n)) begin
      if ($past(m_mem_rvalid && !m_mem_rready)) begin
        assume (m_mem_rvalid && (m_mem_rid == $past(m_mem_rid)) &&
                (m_mem_rlast == $past(m_mem_rlast)));
      end
      if ($past(m_mem_bvalid && !m_mem_bready)) begin
        assume (m_mem_bvalid && (m_mem_bid == $past(m_mem_bid)));
      end
    end
  end

  // ===========================================================================
  // Settings
  // ===========================================================================

  // The unit's copy of the settings resets to the values that the constant
  // settings above hold, and then copies them in every cycle. The copy of
  // ENABLE is left free, because the scanner stays off with an interval of 0.
  logic settings_copied;

  always_comb begin
    settings_copied = (u_flowctx.cfg_q.table_base == cfg.table_base)
        && (u_flowctx.cfg_q.table_size_log2 == cfg.table_size_log2)
        && (u_flowctx.cfg_q.scan_interval == cfg.scan_interval)
        && (u_flowctx.cfg_q.default_timeout == cfg.default_timeout);
    if (rst_n) begin
      settings_copied_inv : assert (settings_copied);
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // Every fill ID is free (never used or in the free list) or held, and a
  // held ID is in exactly one place: the setup register, waiting for writes,
  // ready, the read address register, the memory, the gather register or the
  // returned-bucket queue. Every held write tracker entry is in the data
  // stages, the write queue, the write job or the memory. A fill that is
  // waiting is owed exactly the writes that hold it, and a fill past that
  // point sees no write to its bucket.
  localparam int unsigned FCNT_W = $clog2(FILLS + 1);
  localparam int unsigned WCNT_W = $clog2(WRITES + 1);
  localparam int unsigned BUCKETS = 4;

  logic          [FCNT_W-1:0]             never_used;
  logic          [ FID_W-1:0]             free_list        [ FILLS];
  logic          [ FID_W-1:0]             free_read;
  logic          [ FID_W-1:0]             free_write;
  logic          [FCNT_W-1:0]             free_level;
  logic                                   free_in_ready;
  logic          [WRITES-1:0]             write_busy;
  bucket_t       [WRITES-1:0]             write_bucket;
  logic          [WRITES-1:0]             write_holds;
  logic          [WRITES-1:0][ FID_W-1:0] write_fill;
  logic                                   setup_valid;
  bucket_t                                setup_bucket;
  logic          [ FID_W-1:0]             setup_id;
  bucket_t       [ FILLS-1:0]             unit_fill_bucket;
  logic          [ FILLS-1:0]             fill_ready_now;
  logic          [ FILLS-1:0][WCNT_W-1:0] fill_owed;
  record_write_t                          queued           [WRITES];
  logic          [ WID_W-1:0]             queue_read;
  logic          [ WID_W-1:0]             queue_write;
  logic          [WCNT_W-1:0]             queue_level;
  logic                                   queue_in_ready;

  assign never_used       = u_flowctx.g_slice[0].u_slice.u_fill.never_used_q;
  assign free_list        = u_flowctx.g_slice[0].u_slice.u_fill.u_returned.g_flops.entry_q;
  assign free_read        = u_flowctx.g_slice[0].u_slice.u_fill.u_returned.g_flops.read_pointer_q;
  assign free_write       = u_flowctx.g_slice[0].u_slice.u_fill.u_returned.g_flops.write_pointer_q;
  assign free_level       = u_flowctx.g_slice[0].u_slice.u_fill.u_returned.g_flops.level_q;
  assign free_in_ready    = u_flowctx.g_slice[0].u_slice.u_fill.u_returned.in_ready_q;
  assign write_busy       = u_flowctx.g_slice[0].u_slice.u_fill.write_busy_q;
  assign write_bucket     = u_flowctx.g_slice[0].u_slice.u_fill.write_bucket_q;
  assign write_holds      = u_flowctx.g_slice[0].u_slice.u_fill.write_holds_fill_q;
  assign write_fill       = u_flowctx.g_slice[0].u_slice.u_fill.write_fill_q;
  assign setup_valid      = u_flowctx.g_slice[0].u_slice.u_fill.setup_valid_q;
  assign setup_bucket     = u_flowctx.g_slice[0].u_slice.u_fill.setup_bucket_q;
  assign setup_id         = u_flowctx.g_slice[0].u_slice.u_fill.setup_id_q;
  assign unit_fill_bucket = u_flowctx.g_slice[0].u_slice.u_fill.fill_bucket_q;
  assign fill_ready_now   = u_flowctx.g_slice[0].u_slice.u_fill.fill_ready_q;
  assign fill_owed        = u_flowctx.g_slice[0].u_slice.u_fill.fill_owed_q;
  assign queued           = u_flowctx.g_slice[0].u_slice.u_write.g_flops.entry_q;
  assign queue_read       = u_flowctx.g_slice[0].u_slice.u_write.g_flops.read_pointer_q;
  assign queue_write      = u_flowctx.g_slice[0].u_slice.u_write.g_flops.write_pointer_q;
  assign queue_level      = u_flowctx.g_slice[0].u_slice.u_write.g_flops.level_q;
  assign queue_in_ready   = u_flowctx.g_slice[0].u_slice.u_write.in_ready_q;

  // Returned-bucket queue: the output queue, the RAM word in flight and the
  // stored words. At the proof size the queue's RAM is a row of 46-bit
  // register files, and the fill ID lies in the top one.
  localparam int unsigned RETURN_ID_LSB = $bits(fill_data_t) - MEM_ID_W;
  localparam int unsigned TILE_W = 46;
  localparam int unsigned RETURN_COLUMN = RETURN_ID_LSB / TILE_W;
  localparam int unsigned RETURN_BIT = RETURN_ID_LSB % TILE_W;

  fill_data_t              return_queue         [ 2];
  logic                    return_head;
  logic       [       1:0] return_count;
  logic                    return_in_flight;
  logic                    return_read;
  logic                    return_row;
  logic                    return_read_pointer;
  logic                    return_write_pointer;
  logic       [TILE_W-1:0] return_word;
  logic       [TILE_W-1:0] return_stored        [32];

  assign return_queue = u_flowctx.g_slice[0].u_slice.u_returned.g_ram.queue_q;
  assign return_head = u_flowctx.g_slice[0].u_slice.u_returned.g_ram.queue_head_q;
  assign return_count = u_flowctx.g_slice[0].u_slice.u_returned.g_ram.queue_count_q;
  assign return_in_flight = u_flowctx.g_slice[0].u_slice.u_returned.g_ram.in_flight_q;
  assign return_read = u_flowctx.g_slice[0].u_slice.u_returned.g_ram.u_ram.g_macro.read_q;
  assign return_row = u_flowctx.g_slice[0].u_slice.u_returned.g_ram.u_ram.g_macro.row_q;
  assign return_read_pointer = u_flowctx.g_slice[0].u_slice.u_returned.g_ram.read_pointer_q;
  assign return_write_pointer = u_flowctx.g_slice[0].u_slice.u_returned.g_ram.write_pointer_q;
  assign return_word = u_flowctx.g_slice[0].u_slice.u_returned.g_ram.u_ram.g_macro.g_row[0]
      .g_column[RETURN_COLUMN].g_32x46.u_macro.rdata_out;
  assign return_stored = u_flowctx.g_slice[0].u_slice.u_returned.g_ram.u_ram.g_macro.g_row[0]
      .g_column[RETURN_COLUMN].g_32x46.u_macro.mem_q;

  logic ar_valid;
  logic beat_valid;
  logic beat_last;
  logic [1:0] beat_tag;
  logic fill_full;
  logic [1:0] fill_tag;
  logic job_active;
  logic job_address_sent;
  logic job_data_sent;

  assign ar_valid         = u_flowctx.u_mem.ar_valid_q;
  assign beat_valid       = u_flowctx.u_mem.beat_valid_q;
  assign beat_last        = u_flowctx.u_mem.beat_last_q;
  assign beat_tag         = u_flowctx.u_mem.beat_tag_q;
  assign fill_full        = u_flowctx.u_mem.fill_full_q;
  assign fill_tag         = u_flowctx.u_mem.fill_tag_q;
  assign job_active       = u_flowctx.u_mem.job_active_q;
  assign job_address_sent = u_flowctx.u_mem.job_address_sent_q;
  assign job_data_sent    = u_flowctx.u_mem.job_data_sent_q;

  function automatic logic [AXI_ADDR_W-1:0] bucket_address(bucket_t bucket);
    return AXI_ADDR_W'({bucket, {BUCKET_BYTES_LOG2{1'b0}}});
  endfunction

  function automatic logic record_of_bucket(logic [AXI_ADDR_W-1:0] address, bucket_t bucket);
    return address == record_address('0, bucket, address[RECORD_BYTES_LOG2]);
  endfunction

  logic                           queues_consistent;
  logic                           fills_placed;
  logic                           fill_buckets_kept;
  logic                           reads_consistent;
  logic                           writes_placed;
  logic                           write_buckets_kept;
  logic                           write_job_consistent;
  logic                           writes_owed;

  logic    [FILLS-1:0][      7:0] fill_place;
  logic    [FILLS-1:0]            fill_held;
  logic    [FILLS-1:0]            fill_unreturned;
  bucket_t [FILLS-1:0]            fill_bucket;
  int                             free_count;
  int                             place_count;
  int                             queue_count;
  int                             owed_count;
  int                             open_count;
  int                             beats_gathered;
  int                             beats_expected;
  int                             returned_level;
  logic    [      4:0][FID_W-1:0] return_id;
  logic    [      4:0]            return_used;
  logic    [      1:0]            returned_stored;

  always_comb begin
    fill_held = u_entries.fill_held_q;
    fill_bucket = u_entries.fill_bucket_q;
    fill_unreturned = u_entries.fill_held_q & ~u_entries.fill_back_q;

    // Queues
    returned_stored = u_flowctx.g_slice[0].u_slice.u_returned.g_ram.stored_q;
    returned_level = 32'(returned_stored)
        + 32'(u_flowctx.g_slice[0].u_slice.u_returned.g_ram.in_flight_q)
        + 32'(u_flowctx.g_slice[0].u_slice.u_returned.g_ram.queue_count_q);
    queues_consistent = (never_used <= FCNT_W'(FILLS)) && (free_level <= FCNT_W'(FILLS))
        && (free_write == FID_W'(free_read + free_level))
        && (free_in_ready == (free_level != FCNT_W'(FILLS)))
        && (queue_level <= WCNT_W'(WRITES)) && (queue_write == WID_W'(queue_read + queue_level))
        && (queue_in_ready == (queue_level != WCNT_W'(WRITES)))
        && (returned_level <= 2) && ((returned_level - 32'(returned_stored)) <= 2)
        && (u_flowctx.g_slice[0].u_slice.u_returned.in_ready_q == (returned_level != 2))
        && (u_flowctx.u_mem.u_read_arb.pointer_q == '0)
        && (u_flowctx.u_mem.u_write_arb.pointer_q == '0);

    // Returned-bucket queue places
    return_used[0] = (return_count != '0);
    return_id[0] = FID_W'(return_queue[return_head].id);
    return_used[1] = (return_count == 2'd2);
    return_id[1] = FID_W'(return_queue[!return_head].id);
    return_used[2] = return_in_flight;
    return_id[2] = return_word[RETURN_BIT+:FID_W];
    return_used[3] = (returned_stored != '0);
    return_id[3] = return_stored[5'(return_read_pointer)][RETURN_BIT+:FID_W];
    return_used[4] = (returned_stored == 2'd2);
    return_id[4] = return_stored[5'(!return_read_pointer)][RETURN_BIT+:FID_W];
    queues_consistent = queues_consistent && (return_read == return_in_flight)
        && (!return_read || !return_row)
        && (return_write_pointer == (return_read_pointer ^ returned_stored[0]));

    // Fill IDs
    fills_placed = 1'b1;
    fill_buckets_kept = 1'b1;
    queue_count = 0;
    for (int id = 0; id < FILLS; id++) begin
      free_count = 32'(never_used <= FCNT_W'(id));
      for (int slot = 0; slot < FILLS; slot++) begin
        if ((slot < 32'(free_level)) && (free_list[FID_W'(free_read + FID_W'(slot))] == FID_W'(id))) begin
          free_count++;
        end
      end
      fill_place[id][0] = setup_valid && (setup_id == FID_W'(id));
      fill_place[id][1] = (fill_owed[id] != '0);
      fill_place[id][2] = fill_ready_now[id];
      fill_place[id][3] = ar_valid && (m_mem_arid == MEM_ID_W'(id));
      fill_place[id][4] = u_shadow.read_open_q[id];
      fill_place[id][5] = beat_valid && beat_last && (beat_tag == 2'(id));
      fill_place[id][6] = fill_full && (fill_tag == 2'(id));
      fill_place[id][7] = u_entries.fill_back_q[id];
      place_count = 0;
      for (int place = 0; place < 8; place++) begin
        place_count += 32'(fill_place[id][place]);
      end
      if ((free_count + 32'(fill_held[id])) != 1) begin
        fills_placed = 1'b0;
      end
      if (place_count != 32'(fill_held[id])) begin
        fills_placed = 1'b0;
      end
      if (u_entries.fill_issued_q[id] != (|fill_place[id][7:3])) begin
        fills_placed = 1'b0;
      end
      queue_count += 32'(u_entries.fill_back_q[id]);
      place_count = 0;
      for (int place = 0; place < 5; place++) begin
        if (return_used[place] && (return_id[place] == FID_W'(id))) begin
          place_count++;
        end
      end
      if (place_count != 32'(u_entries.fill_back_q[id])) begin
        fills_placed = 1'b0;
      end
      if (fill_held[id]) begin
        if (32'(fill_bucket[id]) >= BUCKETS) begin
          fill_buckets_kept = 1'b0;
        end
        if (fill_place[id][0] ? (setup_bucket != fill_bucket[id])
                              : (unit_fill_bucket[id] != fill_bucket[id])) begin
          fill_buckets_kept = 1'b0;
        end
        if (fill_place[id][3] && (m_mem_araddr != bucket_address(fill_bucket[id]))) begin
          fill_buckets_kept = 1'b0;
        end
        if (fill_place[id][4] && (u_shadow.read_bucket_q[id] != 2'(fill_bucket[id]))) begin
          fill_buckets_kept = 1'b0;
        end
      end
      for (int other = 0; other < FILLS; other++) begin
        if ((other != id) && fill_unreturned[id] && fill_unreturned[other]
            && (fill_bucket[other] == fill_bucket[id])) begin
          fill_buckets_kept = 1'b0;
        end
      end
    end
    if (queue_count != returned_level) begin
      fills_placed = 1'b0;
    end

    // Read port and shadow
    reads_consistent = (!ar_valid || (m_mem_arid < MEM_ID_W'(FILLS)))
        && (!beat_valid || (32'(beat_tag) < FILLS)) && (!fill_full || (32'(fill_tag) < FILLS));
    // Beats of an open read are counted by ID, the last one in the beat
    // register with all the others
    for (int id = 0; id < FILLS; id++) begin
      beats_gathered = 32'(u_flowctx.u_mem.part_count_q[id])
          + 32'(beat_valid && !beat_last && (beat_tag == 2'(id)));
      beats_expected = u_shadow.read_open_q[id] ? 32'(u_shadow.read_beats_q[id])
                     : (fill_place[id][5] ? (FILL_BEATS - 1) : 0);
      if ((beats_gathered != beats_expected)
          || (!u_shadow.read_open_q[id] && (u_shadow.read_beats_q[id] != '0))) begin
        reads_consistent = 1'b0;
      end
    end
    for (int bucket = 0; bucket < BUCKETS; bucket++) begin
      open_count = 0;
      for (int id = 0; id < FILLS; id++) begin
        if (u_shadow.read_open_q[id] && (u_shadow.read_bucket_q[id] == 2'(bucket))) begin
          open_count++;
        end
      end
      if (u_shadow.bucket_read_q[bucket] != (open_count != 0)) begin
        reads_consistent = 1'b0;
      end
    end

    // Write tracker entries
    writes_placed = 1'b1;
    write_buckets_kept = 1'b1;
    for (int entry = 0; entry < WRITES; entry++) begin
      place_count = 0;
      for (int slot = 0; slot < WRITES; slot++) begin
        if ((slot < 32'(queue_level)) && (queued[WID_W'(queue_read + WID_W'(slot))].id == MEM_ID_W'(entry))) begin
          place_count++;
          if (!record_of_bucket(
                  queued[WID_W'(queue_read+WID_W'(slot))].addr, u_entries.write_bucket_q[entry]
              )) begin
            write_buckets_kept = 1'b0;
          end
        end
      end
      if (job_active && !job_address_sent && (m_mem_awid == MEM_ID_W'(entry))) begin
        place_count++;
        if (!record_of_bucket(m_mem_awaddr, u_entries.write_bucket_q[entry])) begin
          write_buckets_kept = 1'b0;
        end
      end
      if (u_shadow.write_open_q[entry]) begin
        place_count++;
        if (u_shadow.write_bucket_q[entry] != 2'(u_entries.write_bucket_q[entry])) begin
          write_buckets_kept = 1'b0;
        end
      end
      if (place_count != 32'(u_entries.write_pushed_q[entry])) begin
        writes_placed = 1'b0;
      end
      if (write_busy[entry] != u_entries.write_held_q[entry]) begin
        writes_placed = 1'b0;
      end
      if (u_entries.write_pushed_q[entry] && !u_entries.write_held_q[entry]) begin
        writes_placed = 1'b0;
      end
      if (write_busy[entry] && ((write_bucket[entry] != u_entries.write_bucket_q[entry])
          || (32'(write_bucket[entry]) >= BUCKETS))) begin
        write_buckets_kept = 1'b0;
      end
    end
    for (int tag = WRITES; tag < 4; tag++) begin
      if (u_shadow.write_open_q[tag]) begin
        writes_placed = 1'b0;
      end
    end
    for (int slot = 0; slot < WRITES; slot++) begin
      if ((slot < 32'(queue_level)) && (queued[WID_W'(queue_read + WID_W'(slot))].id >= MEM_ID_W'(WRITES))) begin
        writes_placed = 1'b0;
      end
    end
    for (int bucket = 0; bucket < BUCKETS; bucket++) begin
      open_count = 0;
      for (int entry = 0; entry < WRITES; entry++) begin
        if (u_shadow.write_open_q[entry] && (u_shadow.write_bucket_q[entry] == 2'(bucket))) begin
          open_count++;
        end
      end
      if (32'(u_shadow.bucket_writes_q[bucket]) != open_count) begin
        writes_placed = 1'b0;
      end
    end

    // Write job and the shadow's data count
    write_job_consistent = !u_flowctx.u_mem.clear_active_q
        && (!job_active || (!u_flowctx.u_mem.job_clear_q && (m_mem_awid < MEM_ID_W'(WRITES))))
        && (job_active || (!job_address_sent && !job_data_sent))
        && !(job_address_sent && job_data_sent)
        && (m_mem_wvalid == (job_active && !job_data_sent))
        && (job_data_sent || (u_flowctx.u_mem.job_beat_q <= 2'(RECORD_BEATS - 1)))
        && (u_shadow.write_addresses_q == 4'(u_shadow.write_bursts_q
            + 4'(job_active && job_address_sent) - 4'(job_active && job_data_sent)));

    // Rule 1
    writes_owed = 1'b1;
    for (int id = 0; id < FILLS; id++) begin
      owed_count = 0;
      for (int entry = 0; entry < WRITES; entry++) begin
        if (write_holds[entry] && (write_fill[entry] == FID_W'(id))) begin
          owed_count++;
        end
        if (fill_unreturned[id] && !fill_place[id][0] && write_busy[entry]
            && (write_bucket[entry] == fill_bucket[id])
            && !(fill_place[id][1] && write_holds[entry] && (write_fill[entry] == FID_W'(id)))) begin
          writes_owed = 1'b0;
        end
      end
      if (32'(fill_owed[id]) != owed_count) begin
        writes_owed = 1'b0;
      end
    end
    for (int entry = 0; entry < WRITES; entry++) begin
      if (write_holds[entry] && (!write_busy[entry] || !fill_place[write_fill[entry]][1]
          || (write_bucket[entry] != fill_bucket[write_fill[entry]]))) begin
        writes_owed = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      queues_consistent_inv : assert (queues_consistent);
      fills_placed_inv : assert (fills_placed);
      fill_buckets_kept_inv : assert (fill_buckets_kept);
      reads_consistent_inv : assert (reads_consistent);
      writes_placed_inv : assert (writes_placed);
      write_buckets_kept_inv : assert (write_buckets_kept);
      write_job_consistent_inv : assert (write_job_consistent);
      writes_owed_inv : assert (writes_owed);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (read_fire) begin
        fill_id_in_range : assert (read_id_in_range);
        fill_id_not_in_use : assert (read_id_free);
        at_most_one_fill_per_bucket : assert (one_fill_per_bucket);
        no_fill_during_bucket_write : assert (fill_after_bucket_writes);
      end
      if (write_fire) begin
        write_id_in_range_only : assert (write_id_in_range);
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // Fill IDs read before, and buckets written since their last read
  logic [FILLS-1:0] id_read_before_q;
  logic [      3:0] bucket_written_q;
  logic [      1:0] read_bucket;
  logic [      1:0] write_bucket_done;

  assign read_bucket       = m_mem_araddr[9:8];
  assign write_bucket_done = u_shadow.write_bucket_q[m_mem_bid[1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_read_before_q <= '0;
      bucket_written_q <= '0;
    end else begin
      if (m_mem_bvalid && m_mem_bready) begin
        bucket_written_q[write_bucket_done] <= 1'b1;
      end
      if (read_fire) begin
        id_read_before_q[FID_W'(m_mem_arid)] <= 1'b1;
        bucket_written_q[read_bucket]        <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover_fill_id_reused : cover (read_fire && id_read_before_q[FID_W'(m_mem_arid)]);
      cover_write : cover (write_fire);
      cover_fill_waits_for_write : cover (fill_owed != '0);
      cover_fill_freed_by_write : cover (u_flowctx.g_slice[0].u_slice.u_fill.write_done_releases);
      cover_read_after_write : cover (read_fire && bucket_written_q[read_bucket]);
      cover_every_fill_open : cover (u_shadow.read_open_q == '1);
      cover_both_writes_open : cover (u_shadow.write_open_q[1:0] == 2'b11);
    end
  end

endmodule
