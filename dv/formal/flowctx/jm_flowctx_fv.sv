// =============================================================================
// jm_flowctx_fv.sv : fill-per-bucket proof harness of the flow cache
// =============================================================================

module jm_flowctx_fv
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookups of sixteen flows in four buckets
    input logic       lookup_valid,
    input logic [3:0] lookup_flow,
    input logic       result_ready,
    input logic       line_event_ready,
    input logic       flow_end_ready,

    // Releases from dispatch
    input logic  context_write_valid,
    input line_t context_write_line,

    // Memory responses
    input logic                m_mem_awready,
    input logic                m_mem_wready,
    input logic [MEM_ID_W-1:0] m_mem_bid,
    input logic [         1:0] m_mem_bresp,
    input logic                m_mem_bvalid,
    input logic                m_mem_arready,
    input logic [MEM_ID_W-1:0] m_mem_rid,
    input logic [         3:0] m_mem_rkey,
    input logic                m_mem_rrecord_valid,
    input logic [         1:0] m_mem_rresp,
    input logic                m_mem_rlast,
    input logic                m_mem_rvalid
);

  localparam jm_cfg_t CFG = JM_CFG_PROOF;

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // A flow is four bits of its source port. Its two low bits are the table
  // hash, so four flows share each bucket. Times and timeouts are zero, so no
  // flow expires, and the scanner, flush and clear are off.
  block_cfg_t                      cfg;
  lookup_req_t                     lookup;
  context_write_t                  context_write;
  logic           [AXI_DATA_W-1:0] m_mem_rdata;

  always_comb begin
    cfg                                 = '0;
    cfg.enable                          = 1'b1;
    cfg.table_size_log2                 = 5'd16;
    lookup                              = '0;
    lookup.packet.parse.flow_valid      = 1'b1;
    lookup.packet.parse.table_hash[1:0] = lookup_flow[1:0];
    lookup.key.src_port[3:0]            = lookup_flow;
    context_write                       = '0;
    context_write.line                  = context_write_line;
    context_write.release_only          = 1'b1;
    // Odd beats hold the upper half of a record: its valid bit and key
    m_mem_rdata                         = '0;
    m_mem_rdata[AXI_DATA_W-1]           = m_mem_rrecord_valid;
    m_mem_rdata[238:235]                = m_mem_rkey;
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
      .lookup_valid       (lookup_valid),
      .lookup_ready       (lookup_ready),
      .lookup             (lookup),
      .oldest_valid       (1'b0),
      .oldest_time        ('0),
      .result_valid       (result_valid),
      .result_ready       (result_ready),
      .result             (result),
      .line_event_valid   (line_event_valid),
      .line_event_ready   (line_event_ready),
      .line_event         (line_event),
      .context_req_valid  (1'b0),
      .context_req_ready  (context_req_ready),
      .context_req        ('0),
      .context_resp_valid (context_resp_valid),
      .context_resp       (context_resp),
      .context_write_valid(context_write_valid),
      .context_write_ready(context_write_ready),
      .context_write      (context_write),
      .flow_end_valid     (flow_end_valid),
      .flow_end_ready     (flow_end_ready),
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
  // Shadow
  // ===========================================================================

  logic lookup_room;
  logic release_of_free_reference;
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
      .lookup_valid             (lookup_valid),
      .lookup_ready             (lookup_ready),
      .result_valid             (result_valid),
      .result_ready             (result_ready),
      .result                   (result),
      .line_event_valid         (line_event_valid),
      .line_event_ready         (line_event_ready),
      .line_event               (line_event),
      .context_write_valid      (context_write_valid),
      .context_write_ready      (context_write_ready),
      .context_write            (context_write),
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
      .lookup_room              (lookup_room),
      .release_of_free_reference(release_of_free_reference),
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

  always_comb begin
    if (rst_n) begin
      if (lookup_valid) begin
        assume (lookup_room);
      end
      if (context_write_valid) begin
        assume (release_of_free_reference);
      end
      if (m_mem_rvalid) begin
        assume (response_of_open_read);
      end
      if (m_mem_bvalid) begin
        assume (response_of_open_write);
      end
    end
  end

  // Offers toward the flow cache are held until taken
  always_ff @(posedge clk) begin
    if (started_q && rst_n && $past(rst_n)) begin
      if ($past(lookup_valid && !lookup_ready)) begin
        assume (lookup_valid && (lookup_flow == $past(lookup_flow)));
      end
      if ($past(context_write_valid && !context_write_ready)) begin
        assume (context_write_valid && (context_write_line == $past(context_write_line)));
      end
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
  // Slice rules
  // ===========================================================================

  // These rules are the assumptions of the port proof (jm_flowctx_port_fv)
  localparam int unsigned FILLS = CFG.fill_entries / CFG.num_slices;
  localparam int unsigned FID_W = $clog2(FILLS);
  localparam int unsigned WRITES = CFG.writeback_entries;
  localparam int unsigned WID_W = $clog2(WRITES);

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
      .fill_alloc                 (u_flowctx.g_slice[0].u_slice.fill_alloc),
      .fill_alloc_bucket          (u_flowctx.g_slice[0].u_slice.fill_alloc_bucket),
      .fill_alloc_id              (u_flowctx.g_slice[0].u_slice.fill_alloc_id),
      .fills_free                 (u_flowctx.g_slice[0].u_slice.fills_free),
      .write_alloc                (u_flowctx.g_slice[0].u_slice.write_alloc),
      .write_alloc_bucket         (u_flowctx.g_slice[0].u_slice.write_alloc_bucket),
      .write_alloc_id             (u_flowctx.g_slice[0].u_slice.write_alloc_id),
      .writes_free                (u_flowctx.g_slice[0].u_slice.writes_free),
      .write_push                 (u_flowctx.g_slice[0].u_slice.write_push),
      .write_entry                (u_flowctx.g_slice[0].u_slice.write_entry),
      .head_valid                 (u_flowctx.g_slice[0].u_slice.head_valid),
      .head_pop                   (u_flowctx.g_slice[0].u_slice.head_pop),
      .read_valid                 (u_flowctx.g_slice[0].u_slice.read_valid),
      .read_ready                 (u_flowctx.g_slice[0].u_slice.read_ready),
      .read_id                    (u_flowctx.g_slice[0].u_slice.read_id),
      .fill_valid                 (u_flowctx.g_slice[0].u_slice.fill_valid),
      .fill_ready                 (u_flowctx.g_slice[0].u_slice.fill_ready),
      .fill_id                    (FID_W'(u_flowctx.g_slice[0].u_slice.fill.id)),
      .head_id                    (FID_W'(u_flowctx.g_slice[0].u_slice.head.id)),
      .write_done_valid           (u_flowctx.g_slice[0].u_slice.write_done_valid),
      .write_done_id              (u_flowctx.g_slice[0].u_slice.write_done_id),
      .fill_alloc_has_room        (fill_alloc_has_room),
      .fill_alloc_bucket_returned (fill_alloc_bucket_returned),
      .write_alloc_has_room       (write_alloc_has_room),
      .write_alloc_bucket_returned(write_alloc_bucket_returned),
      .write_push_of_open_entry   (write_push_of_open_entry),
      .head_pop_of_head           (head_pop_of_head),
      .bucket_in_table            (bucket_in_table)
  );

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (u_flowctx.g_slice[0].u_slice.fill_alloc) begin
        fill_alloc_with_room : assert (fill_alloc_has_room);
        fill_alloc_after_bucket_returned : assert (fill_alloc_bucket_returned);
      end
      if (u_flowctx.g_slice[0].u_slice.write_alloc) begin
        write_alloc_with_room : assert (write_alloc_has_room);
        write_alloc_after_bucket_returned : assert (write_alloc_bucket_returned);
      end
      if (u_flowctx.g_slice[0].u_slice.write_push) begin
        write_push_of_held_entry : assert (write_push_of_open_entry);
      end
      if (u_flowctx.g_slice[0].u_slice.head_pop) begin
        head_pop_of_returned_fill : assert (head_pop_of_head);
      end
      buckets_in_table : assert (bucket_in_table);
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // Fill IDs read before, and buckets written since their last read
  logic [3:0] id_read_before_q;
  logic [3:0] bucket_written_q;
  logic [1:0] read_bucket;
  logic [1:0] write_bucket;
  logic [3:0] fill_waits_for_write;

  assign read_bucket  = m_mem_araddr[9:8];
  assign write_bucket = u_shadow.write_bucket_q[m_mem_bid[1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_read_before_q <= '0;
      bucket_written_q <= '0;
    end else begin
      if (m_mem_bvalid && m_mem_bready) begin
        bucket_written_q[write_bucket] <= 1'b1;
      end
      if (read_fire) begin
        id_read_before_q[m_mem_arid[1:0]] <= 1'b1;
        bucket_written_q[read_bucket]     <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < 4; entry++) begin
      fill_waits_for_write[entry] = (u_flowctx.g_slice[0].u_slice.u_fill.fill_owed_q[entry] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover_read : cover (read_fire);
      cover_every_fill_open : cover (u_shadow.read_open_q == 4'b1111);
      cover_fill_returned : cover (m_mem_rvalid && m_mem_rready && m_mem_rlast);

      // What the fill rule is about, each run by the reach task only
      reach_fill_id_reused : cover (read_fire && id_read_before_q[m_mem_arid[1:0]]);
      reach_write : cover (write_fire);
      reach_fill_waits_for_write : cover (fill_waits_for_write != '0);
      reach_read_after_write : cover (read_fire && bucket_written_q[read_bucket]);
    end
  end

endmodule
