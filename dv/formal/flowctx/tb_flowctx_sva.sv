// =============================================================================
// tb_flowctx_sva.sv : random flows and memory for the fill property checker
// =============================================================================

module tb_flowctx_sva;
  import jm_pkg::*;

  localparam jm_cfg_t CFG = JM_CFG_PROOF;
  localparam int unsigned LINES = CFG.num_slices * CFG.sets_per_slice * CFG.lines_per_set;
  localparam int unsigned TAGS = 4;
  localparam int unsigned BUCKETS = 4;
  localparam int unsigned FILL_BEATS = 4;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned DRAIN_CYCLES = 2000;

  logic                                   clk;
  logic                                   rst_n;

  block_cfg_t                             cfg;
  logic                                   lookup_valid;
  logic                                   lookup_ready;
  lookup_req_t                            lookup;
  logic                                   result_valid;
  logic                                   result_ready;
  lookup_resp_t                           result;
  logic                                   line_event_valid;
  logic                                   line_event_ready;
  line_event_t                            line_event;
  logic                                   context_req_ready;
  logic                                   context_resp_valid;
  context_resp_t                          context_resp;
  logic                                   context_write_valid;
  logic                                   context_write_ready;
  context_write_t                         context_write;
  logic                                   flow_end_valid;
  logic                                   flow_end_ready;
  flow_end_record_t                       flow_end;
  logic                                   clear_busy;
  logic                                   clear_done;
  logic                                   flush_busy;
  logic                                   flush_done;
  logic             [       MEM_ID_W-1:0] m_mem_awid;
  logic             [     AXI_ADDR_W-1:0] m_mem_awaddr;
  logic             [                7:0] m_mem_awlen;
  logic             [                2:0] m_mem_awsize;
  logic             [                1:0] m_mem_awburst;
  logic                                   m_mem_awvalid;
  logic                                   m_mem_awready;
  logic             [     AXI_DATA_W-1:0] m_mem_wdata;
  logic             [   AXI_DATA_W/8-1:0] m_mem_wstrb;
  logic                                   m_mem_wlast;
  logic                                   m_mem_wvalid;
  logic                                   m_mem_wready;
  logic             [       MEM_ID_W-1:0] m_mem_bid;
  logic             [                1:0] m_mem_bresp;
  logic                                   m_mem_bvalid;
  logic                                   m_mem_bready;
  logic             [       MEM_ID_W-1:0] m_mem_arid;
  logic             [     AXI_ADDR_W-1:0] m_mem_araddr;
  logic             [                7:0] m_mem_arlen;
  logic             [                2:0] m_mem_arsize;
  logic             [                1:0] m_mem_arburst;
  logic                                   m_mem_arvalid;
  logic                                   m_mem_arready;
  logic             [       MEM_ID_W-1:0] m_mem_rid;
  logic             [     AXI_DATA_W-1:0] m_mem_rdata;
  logic             [                1:0] m_mem_rresp;
  logic                                   m_mem_rlast;
  logic                                   m_mem_rvalid;
  logic                                   m_mem_rready;
  slice_stats_t                           stats;
  stat_count_t                            bus_error;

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

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Dispatch and memory models
  // ===========================================================================

  int unsigned refs                 [LINES];
  bit          filling              [LINES];
  bit          read_open            [ TAGS];
  bit          write_open           [ TAGS];
  int unsigned write_addresses;
  int unsigned write_bursts;
  int unsigned read_beats           [ TAGS];
  int unsigned beat_tag;
  int unsigned interleaved;
  int unsigned previous_tag;
  bit          previous_last;
  bit          traffic;
  int unsigned results;
  int unsigned fills;
  int unsigned live;
  bit          read_taken;
  bit          write_response_taken;
  bit          lookup_taken;
  bit          release_taken;
  bit          read_before          [ TAGS];
  int unsigned write_bucket         [ TAGS];
  bit          bucket_written       [BUCKETS];
  int unsigned reused;
  int unsigned reads_after_write;

  always @(negedge clk) begin
    if (rst_n) begin
      result_ready     <= 1'($urandom_range(3) != 0);
      line_event_ready <= 1'($urandom_range(3) != 0);
      flow_end_ready   <= 1'($urandom_range(1));
      m_mem_arready    <= 1'($urandom_range(1));
      m_mem_awready    <= 1'($urandom_range(1));
      m_mem_wready     <= 1'($urandom_range(1));
      if (lookup_taken) begin
        lookup_valid <= 1'b0;
      end
      if ((!lookup_valid || lookup_taken) && traffic && (live < CFG.num_ports * CFG.ids_per_port)
          && ($urandom_range(2) == 0)) begin
        logic [3:0] flow;
        flow = 4'($urandom);
        lookup                              <= '0;
        lookup.packet.parse.flow_valid      <= 1'b1;
        lookup.packet.parse.table_hash[1:0] <= flow[1:0];
        lookup.key.src_port[3:0]            <= flow;
        lookup_valid                        <= 1'b1;
        live++;
      end
      if (release_taken) begin
        context_write_valid <= 1'b0;
      end
      if ((!context_write_valid || release_taken) && ($urandom_range(2) == 0)) begin
        int unsigned line;
        line = $urandom_range(LINES - 1);
        if ((refs[line] != 0) && !filling[line]) begin
          context_write              <= '0;
          context_write.line         <= line_t'(line);
          context_write.release_only <= 1'b1;
          context_write_valid        <= 1'b1;
        end
      end
      if (!m_mem_rvalid || read_taken) begin
        m_mem_rvalid <= 1'b0;
        // Beats of open reads interleave in random order
        beat_tag = $urandom_range(TAGS - 1);
        if (read_open[beat_tag] && (read_beats[beat_tag] < FILL_BEATS)
            && ($urandom_range(3) != 0)) begin
          m_mem_rvalid              <= 1'b1;
          m_mem_rid                 <= MEM_ID_W'(beat_tag);
          m_mem_rlast               <= (read_beats[beat_tag] == FILL_BEATS - 1);
          m_mem_rresp               <= ($urandom_range(31) == 0) ? 2'b10 : 2'b00;
          m_mem_rdata               <= '0;
          m_mem_rdata[AXI_DATA_W-1] <= 1'($urandom);
          m_mem_rdata[238:235]      <= 4'($urandom);
          read_beats[beat_tag]++;
        end
      end
      if (!m_mem_bvalid || write_response_taken) begin
        int unsigned tag;
        tag = $urandom_range(TAGS - 1);
        m_mem_bvalid <= 1'b0;
        if (write_open[tag] && (write_addresses == write_bursts) && ($urandom_range(1) == 1)) begin
          write_open[tag] = 1'b0;
          m_mem_bvalid <= 1'b1;
          m_mem_bid    <= MEM_ID_W'(tag);
          m_mem_bresp  <= 2'b00;
        end
      end
    end
  end

  always @(posedge clk) begin
    read_taken           = m_mem_rvalid && m_mem_rready;
    write_response_taken = m_mem_bvalid && m_mem_bready;
    lookup_taken         = lookup_valid && lookup_ready;
    release_taken        = context_write_valid && context_write_ready;
    if (rst_n) begin
      if (result_valid && result_ready) begin
        refs[result.line]++;
        if (!result.line_valid) begin
          filling[result.line] = 1'b1;
        end
        results++;
      end
      if (line_event_valid && line_event_ready) begin
        filling[line_event.line] = 1'b0;
      end
      if (context_write_valid && context_write_ready) begin
        refs[context_write.line]--;
        live--;
      end
      if (m_mem_arvalid && m_mem_arready) begin
        read_open[m_mem_arid[1:0]] = 1'b1;
        read_beats[m_mem_arid[1:0]] = 0;
        fills++;
        reused += int'(read_before[m_mem_arid[1:0]]);
        reads_after_write += int'(bucket_written[m_mem_araddr[9:8]]);
        read_before[m_mem_arid[1:0]] = 1'b1;
        bucket_written[m_mem_araddr[9:8]] = 1'b0;
      end
      if (m_mem_rvalid && m_mem_rready) begin
        interleaved += int'(!previous_last && (m_mem_rid[1:0] != 2'(previous_tag)));
        previous_tag  = int'(m_mem_rid[1:0]);
        previous_last = m_mem_rlast;
      end
      if (m_mem_rvalid && m_mem_rready && m_mem_rlast) begin
        read_open[m_mem_rid[1:0]] = 1'b0;
      end
      if (m_mem_awvalid && m_mem_awready) begin
        write_open[m_mem_awid[1:0]] = 1'b1;
        write_bucket[m_mem_awid[1:0]] = int'(m_mem_awaddr[9:8]);
        write_addresses++;
      end
      if (m_mem_bvalid && m_mem_bready) begin
        bucket_written[write_bucket[m_mem_bid[1:0]]] = 1'b1;
      end
      if (m_mem_wvalid && m_mem_wready && m_mem_wlast) begin
        write_bursts++;
      end
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    bit open;
    rst_n               = 1'b0;
    traffic             = 1'b0;
    cfg                 = '0;
    cfg.enable          = 1'b1;
    cfg.table_size_log2 = 5'd16;
    lookup_valid        = 1'b0;
    lookup              = '0;
    result_ready        = 1'b0;
    line_event_ready    = 1'b0;
    flow_end_ready      = 1'b0;
    context_write_valid = 1'b0;
    context_write       = '0;
    m_mem_awready       = 1'b0;
    m_mem_wready        = 1'b0;
    m_mem_bvalid        = 1'b0;
    m_mem_bid           = '0;
    m_mem_bresp         = '0;
    m_mem_arready       = 1'b0;
    m_mem_rvalid        = 1'b0;
    m_mem_rid           = '0;
    m_mem_rdata         = '0;
    m_mem_rresp         = '0;
    m_mem_rlast         = 1'b0;
    write_addresses     = 0;
    write_bursts        = 0;
    interleaved         = 0;
    previous_tag        = 0;
    previous_last       = 1'b1;
    results             = 0;
    fills               = 0;
    reused              = 0;
    reads_after_write   = 0;
    live                = 0;
    for (int unsigned line = 0; line < LINES; line++) begin
      refs[line]    = 0;
      filling[line] = 1'b0;
    end
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      read_open[tag]      = 1'b0;
      read_beats[tag]     = 0;
      write_open[tag]     = 1'b0;
      read_before[tag]    = 1'b0;
      write_bucket[tag]   = 0;
    end
    for (int unsigned bucket = 0; bucket < BUCKETS; bucket++) begin
      bucket_written[bucket] = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    traffic = 1'b1;
    repeat (CYCLES) @(posedge clk);
    traffic = 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);
    open = lookup_valid;
    for (int unsigned line = 0; line < LINES; line++) begin
      open |= (refs[line] != 0);
    end
    $display("results %0d, fills %0d, fill IDs reused %0d, writes %0d, reads after a write %0d",
             results, fills, reused, write_addresses, reads_after_write);
    $display("interleaved read beats %0d", interleaved);
    if (open) begin
      $display("FAIL: lookups or references still open after the drain");
    end else if ((results == 0) || (fills == 0)) begin
      $display("FAIL: traffic did not reach results and fills");
    end else if ((reused == 0) || (write_addresses == 0) || (reads_after_write == 0)) begin
      $display("FAIL: traffic did not reuse a fill ID, write a bucket and read it again");
    end else if (interleaved == 0) begin
      $display("FAIL: no read beat came between the beats of another read");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule

bind jm_flowctx jm_flowctx_sva #(
    .CFG(CFG)
) u_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .lookup_valid       (lookup_valid[0]),
    .lookup_ready       (lookup_ready[0]),
    .result_valid       (result_valid[0]),
    .result_ready       (result_ready[0]),
    .result             (result[0]),
    .line_event_valid   (line_event_valid[0]),
    .line_event_ready   (line_event_ready[0]),
    .line_event         (line_event[0]),
    .context_write_valid(context_write_valid[0]),
    .context_write_ready(context_write_ready[0]),
    .context_write      (context_write[0]),
    .m_mem_awid         (m_mem_awid),
    .m_mem_awaddr       (m_mem_awaddr),
    .m_mem_awvalid      (m_mem_awvalid),
    .m_mem_awready      (m_mem_awready),
    .m_mem_wlast        (m_mem_wlast),
    .m_mem_wvalid       (m_mem_wvalid),
    .m_mem_wready       (m_mem_wready),
    .m_mem_bid          (m_mem_bid),
    .m_mem_bvalid       (m_mem_bvalid),
    .m_mem_bready       (m_mem_bready),
    .m_mem_arid         (m_mem_arid),
    .m_mem_araddr       (m_mem_araddr),
    .m_mem_arvalid      (m_mem_arvalid),
    .m_mem_arready      (m_mem_arready),
    .m_mem_rid          (m_mem_rid),
    .m_mem_rlast        (m_mem_rlast),
    .m_mem_rvalid       (m_mem_rvalid),
    .m_mem_rready       (m_mem_rready)
);

bind jm_flowctx_slice jm_flowctx_slice_sva #(
    .FILLS  (FILLS),
    .WRITES (WRITES),
    .BUCKETS(4)
) u_slice_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .table_base        (cfg.table_base),
    .fill_alloc        (fill_alloc),
    .fill_alloc_bucket (fill_alloc_bucket),
    .fill_alloc_id     (fill_alloc_id),
    .fills_free        (fills_free),
    .write_alloc       (write_alloc),
    .write_alloc_bucket(write_alloc_bucket),
    .write_alloc_id    (write_alloc_id),
    .writes_free       (writes_free),
    .write_push        (write_push),
    .write_entry       (write_entry),
    .head_valid        (head_valid),
    .head_pop          (head_pop),
    .read_valid        (read_valid),
    .read_ready        (read_ready),
    .read_id           (read_id),
    .fill_valid        (fill_valid),
    .fill_ready        (fill_ready),
    .fill_id           (fill_id_t'(fill.id)),
    .head_id           (fill_id_t'(head.id)),
    .write_done_valid  (write_done_valid),
    .write_done_id     (write_done_id)
);
