// =============================================================================
// jm_flowctx.sv : flow cache slices, fills, write-back and aging
// =============================================================================

module jm_flowctx
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG        = JM_CFG_FULL,
    parameter type     req_t      = lookup_req_t,
    parameter type     resp_t     = lookup_resp_t,
    parameter type     ctx_req_t  = context_req_t,
    parameter type     ctx_resp_t = context_resp_t,
    parameter type     ctx_wr_t   = context_write_t
) (
    input logic clk,
    input logic rst_n,

    // Configuration and commands
    /* verilator lint_off UNUSEDSIGNAL */  // flow cache settings only
    input  block_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  time_t      block_time,
    input  logic       table_clear,
    input  logic       cache_flush,
    output logic       clear_busy,
    output logic       clear_done,
    output logic       flush_busy,
    output logic       flush_done,

    // Lookups from the slice queues
    input  logic  [CFG.num_slices-1:0] lookup_valid,
    output logic  [CFG.num_slices-1:0] lookup_ready,
    input  req_t  [CFG.num_slices-1:0] lookup,
    input  logic  [CFG.num_slices-1:0] oldest_valid,
    input  time_t [CFG.num_slices-1:0] oldest_time,

    // Packets attached to lines, and line events, toward dispatch
    output logic        [CFG.num_slices-1:0] result_valid,
    input  logic        [CFG.num_slices-1:0] result_ready,
    output resp_t       [CFG.num_slices-1:0] result,
    output logic        [CFG.num_slices-1:0] line_event_valid,
    input  logic        [CFG.num_slices-1:0] line_event_ready,
    output line_event_t [CFG.num_slices-1:0] line_event,

    // Context reads at hand-off, responses in request order per slice
    input  logic      [CFG.num_slices-1:0] context_req_valid,
    output logic      [CFG.num_slices-1:0] context_req_ready,
    input  ctx_req_t  [CFG.num_slices-1:0] context_req,
    output logic      [CFG.num_slices-1:0] context_resp_valid,
    output ctx_resp_t [CFG.num_slices-1:0] context_resp,

    // Context writes at retirement
    input  logic    [CFG.num_slices-1:0] context_write_valid,
    output logic    [CFG.num_slices-1:0] context_write_ready,
    input  ctx_wr_t [CFG.num_slices-1:0] context_write,

    // Flow-end records
    output logic             flow_end_valid,
    input  logic             flow_end_ready,
    output flow_end_record_t flow_end,

    // Flow memory AXI4 master
    output logic [    MEM_ID_W-1:0] m_mem_awid,
    output logic [  AXI_ADDR_W-1:0] m_mem_awaddr,
    output logic [             7:0] m_mem_awlen,
    output logic [             2:0] m_mem_awsize,
    output logic [             1:0] m_mem_awburst,
    output logic                    m_mem_awvalid,
    input  logic                    m_mem_awready,
    output logic [  AXI_DATA_W-1:0] m_mem_wdata,
    output logic [AXI_DATA_W/8-1:0] m_mem_wstrb,
    output logic                    m_mem_wlast,
    output logic                    m_mem_wvalid,
    input  logic                    m_mem_wready,
    input  logic [    MEM_ID_W-1:0] m_mem_bid,
    input  logic [             1:0] m_mem_bresp,
    input  logic                    m_mem_bvalid,
    output logic                    m_mem_bready,
    output logic [    MEM_ID_W-1:0] m_mem_arid,
    output logic [  AXI_ADDR_W-1:0] m_mem_araddr,
    output logic [             7:0] m_mem_arlen,
    output logic [             2:0] m_mem_arsize,
    output logic [             1:0] m_mem_arburst,
    output logic                    m_mem_arvalid,
    input  logic                    m_mem_arready,
    input  logic [    MEM_ID_W-1:0] m_mem_rid,
    input  logic [  AXI_DATA_W-1:0] m_mem_rdata,
    input  logic [             1:0] m_mem_rresp,
    input  logic                    m_mem_rlast,
    input  logic                    m_mem_rvalid,
    output logic                    m_mem_rready,

    // Statistics
    output slice_stats_t [CFG.num_slices-1:0] stats,
    output stat_count_t                       bus_error,

    // No scanner visit and no memory request outstanding
    output logic idle
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NS = CFG.num_slices;
  localparam int unsigned SLICE_IW = (NS > 1) ? $clog2(NS) : 1;
  localparam int unsigned FILLS = CFG.fill_entries / CFG.num_slices;
  localparam int unsigned FID_W = (FILLS > 1) ? $clog2(FILLS) : 1;
  localparam int unsigned WRITES = CFG.writeback_entries;
  localparam int unsigned WID_W = (WRITES > 1) ? $clog2(WRITES) : 1;
  localparam int unsigned SCAN_W = jm_flowctx_pkg::BUCKET_W + 1;
  localparam logic [4:0] TABLE_SIZE_RESET = 5'd16;

  // ===========================================================================
  // Settings
  // ===========================================================================

  // The settings are copied into registers here, so that the paths from the
  // register block end at this boundary and not deep in the slices. The copy
  // holds the reset values of the register block, and the fields that this
  // unit does not read stay zero.
  block_cfg_t settings;
  block_cfg_t cfg_q;

  always_comb begin
    settings                 = '0;
    settings.enable          = cfg.enable;
    settings.default_timeout = cfg.default_timeout;
    settings.table_base      = cfg.table_base;
    settings.table_size_log2 = cfg.table_size_log2;
    settings.scan_interval   = cfg.scan_interval;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q                 <= '0;
      cfg_q.table_size_log2 <= TABLE_SIZE_RESET;
    end else begin
      cfg_q <= settings;
    end
  end

  // ===========================================================================
  // Slices
  // ===========================================================================

  logic                          [   NS-1:0]            read_valid;
  logic                          [   NS-1:0]            read_ready;
  logic                          [   NS-1:0][FID_W-1:0] read_id;
  jm_flowctx_pkg::bucket_t       [   NS-1:0]            read_bucket;
  logic                          [   NS-1:0]            fill_valid;
  logic                          [   NS-1:0]            fill_ready;
  jm_flowctx_pkg::fill_data_t                           fill;
  logic                          [   NS-1:0]            write_valid;
  logic                          [   NS-1:0]            write_ready;
  jm_flowctx_pkg::record_write_t [   NS-1:0]            write;
  logic                          [   NS-1:0]            write_done_valid;
  logic                          [WID_W-1:0]            write_done_id;
  logic                          [   NS-1:0]            writeback_error;
  logic                          [   NS-1:0]            end_valid;
  logic                          [   NS-1:0]            end_ready;
  flow_end_record_t              [   NS-1:0]            end_record;
  logic                          [   NS-1:0]            scan_valid;
  logic                          [   NS-1:0]            scan_ready;
  logic                          [   NS-1:0]            flush_idle;
  logic                          [   NS-1:0]            slice_idle;
  logic                          [   NS-1:0]            slice_walk;
  slice_stats_t                  [   NS-1:0]            slice_stats;
  jm_flowctx_pkg::bucket_t                              scan_bucket;
  logic                                                 flush_start;

  for (genvar slice = 0; slice < NS; slice++) begin : g_slice
    jm_flowctx_slice #(
        .CFG  (CFG),
        .SLICE(slice)
    ) u_slice (
        .clk                (clk),
        .rst_n              (rst_n),
        .cfg                (cfg_q),
        .block_time         (block_time),
        .lookup_valid       (lookup_valid[slice]),
        .lookup_ready       (lookup_ready[slice]),
        .lookup             (lookup_req_t'(lookup[slice])),
        .oldest_valid       (oldest_valid[slice]),
        .oldest_time        (oldest_time[slice]),
        .result_valid       (result_valid[slice]),
        .result_ready       (result_ready[slice]),
        .result             (result[slice]),
        .line_event_valid   (line_event_valid[slice]),
        .line_event_ready   (line_event_ready[slice]),
        .line_event         (line_event[slice]),
        .context_req_valid  (context_req_valid[slice]),
        .context_req_ready  (context_req_ready[slice]),
        .context_req        (context_req_t'(context_req[slice])),
        .context_resp_valid (context_resp_valid[slice]),
        .context_resp       (context_resp[slice]),
        .context_write_valid(context_write_valid[slice]),
        .context_write_ready(context_write_ready[slice]),
        .context_write      (context_write_t'(context_write[slice])),
        .flow_end_valid     (end_valid[slice]),
        .flow_end_ready     (end_ready[slice]),
        .flow_end           (end_record[slice]),
        .read_valid         (read_valid[slice]),
        .read_ready         (read_ready[slice]),
        .read_id            (read_id[slice]),
        .read_bucket        (read_bucket[slice]),
        .fill_valid         (fill_valid[slice]),
        .fill_ready         (fill_ready[slice]),
        .fill               (fill),
        .write_valid        (write_valid[slice]),
        .write_ready        (write_ready[slice]),
        .write              (write[slice]),
        .write_done_valid   (write_done_valid[slice]),
        .write_done_id      (write_done_id),
        .scan_valid         (scan_valid[slice]),
        .scan_ready         (scan_ready[slice]),
        .clear_start        (table_clear),
        .walk_busy          (slice_walk[slice]),
        .scan_bucket        (scan_bucket),
        .flush_start        (flush_start),
        .flush_idle         (flush_idle[slice]),
        .idle               (slice_idle[slice]),
        .stats              (slice_stats[slice])
    );

    always_comb begin
      stats[slice]                 = slice_stats[slice];
      stats[slice].writeback_error = writeback_error[slice];
    end
  end

  // ===========================================================================
  // Memory port
  // ===========================================================================

  logic memory_clear_busy;
  logic memory_clear_done;

  jm_flowctx_mem #(
      .CFG(CFG)
  ) u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg_q),
      .table_clear     (table_clear),
      .clear_busy      (memory_clear_busy),
      .clear_done      (memory_clear_done),
      .read_valid      (read_valid),
      .read_ready      (read_ready),
      .read_id         (read_id),
      .read_bucket     (read_bucket),
      .fill_valid      (fill_valid),
      .fill_ready      (fill_ready),
      .fill            (fill),
      .write_valid     (write_valid),
      .write_ready     (write_ready),
      .write           (write),
      .write_done_valid(write_done_valid),
      .write_done_id   (write_done_id),
      .writeback_error (writeback_error),
      .bus_error       (bus_error),
      .m_mem_awid      (m_mem_awid),
      .m_mem_awaddr    (m_mem_awaddr),
      .m_mem_awlen     (m_mem_awlen),
      .m_mem_awsize    (m_mem_awsize),
      .m_mem_awburst   (m_mem_awburst),
      .m_mem_awvalid   (m_mem_awvalid),
      .m_mem_awready   (m_mem_awready),
      .m_mem_wdata     (m_mem_wdata),
      .m_mem_wstrb     (m_mem_wstrb),
      .m_mem_wlast     (m_mem_wlast),
      .m_mem_wvalid    (m_mem_wvalid),
      .m_mem_wready    (m_mem_wready),
      .m_mem_bid       (m_mem_bid),
      .m_mem_bresp     (m_mem_bresp),
      .m_mem_bvalid    (m_mem_bvalid),
      .m_mem_bready    (m_mem_bready),
      .m_mem_arid      (m_mem_arid),
      .m_mem_araddr    (m_mem_araddr),
      .m_mem_arlen     (m_mem_arlen),
      .m_mem_arsize    (m_mem_arsize),
      .m_mem_arburst   (m_mem_arburst),
      .m_mem_arvalid   (m_mem_arvalid),
      .m_mem_arready   (m_mem_arready),
      .m_mem_rid       (m_mem_rid),
      .m_mem_rdata     (m_mem_rdata),
      .m_mem_rresp     (m_mem_rresp),
      .m_mem_rlast     (m_mem_rlast),
      .m_mem_rvalid    (m_mem_rvalid),
      .m_mem_rready    (m_mem_rready)
  );

  // ===========================================================================
  // Table clear
  // ===========================================================================

  // A clear is done once the zero writes are answered and every slice has
  // walked its sets. The walk is far shorter than the writes, but the done
  // pulse of the memory port is held back here if it comes first.
  logic clear_walk_q;
  logic clear_walk_busy;
  logic clear_owed_q;

  assign clear_walk_busy = clear_walk_q && (|slice_walk);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_walk_q <= 1'b0;
      clear_owed_q <= 1'b0;
    end else begin
      clear_walk_q <= table_clear || clear_walk_busy;
      clear_owed_q <= (memory_clear_done || clear_owed_q) && clear_walk_busy;
    end
  end

  assign clear_busy = memory_clear_busy || clear_walk_busy;
  assign clear_done = (memory_clear_done || clear_owed_q) && !clear_walk_busy;

  // ===========================================================================
  // Cache flush
  // ===========================================================================

  logic flush_busy_q;
  logic flush_started_q;

  assign flush_start = cache_flush && !flush_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_busy_q    <= 1'b0;
      flush_started_q <= 1'b0;
      flush_done      <= 1'b0;
    end else begin
      flush_done      <= 1'b0;
      flush_started_q <= flush_start;
      if (flush_start) begin
        flush_busy_q <= 1'b1;
      end else if (flush_busy_q && !flush_started_q && (&flush_idle)) begin
        flush_busy_q <= 1'b0;
        flush_done   <= 1'b1;
      end
    end
  end

  assign flush_busy = flush_busy_q;

  // ===========================================================================
  // Aging scanner
  // ===========================================================================

  // One bucket per scan_interval cycles, in bucket order, while the block is
  // enabled. A slice takes a visit into its own register, so visits of
  // several buckets can be out at once.
  logic [  SCAN_W-1:0] scan_next_q;
  logic [        31:0] scan_wait_q;
  logic                scan_request_q;
  logic [  SCAN_W-1:0] scan_buckets;
  logic [SLICE_IW-1:0] scan_slice;
  logic                scan_hold;
  logic                scan_taken;

  assign scan_buckets = SCAN_W'(1) << (cfg_q.table_size_log2 - 5'd1);
  assign scan_bucket  = jm_flowctx_pkg::bucket_t'(scan_next_q);
  assign scan_slice   = (NS > 1) ? scan_next_q[SLICE_IW-1:0] : '0;
  assign scan_hold    = flush_busy_q || clear_busy;
  assign scan_taken   = scan_request_q && (|(scan_valid & scan_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_next_q    <= '0;
      scan_wait_q    <= '0;
      scan_request_q <= 1'b0;
    end else begin
      if (!scan_request_q && (scan_wait_q != '1)) begin
        scan_wait_q <= scan_wait_q + 1'b1;
      end
      if (!scan_request_q && !scan_hold && cfg_q.enable && (cfg_q.scan_interval != '0)
          && (scan_wait_q >= cfg_q.scan_interval - 1'b1)) begin
        scan_request_q <= 1'b1;
        scan_wait_q    <= '0;
      end
      if (scan_taken) begin
        scan_request_q <= 1'b0;
        scan_next_q    <= (scan_next_q + 1'b1 >= scan_buckets) ? '0 : scan_next_q + 1'b1;
      end

      // The sweep starts again from bucket 0 after a table clear
      if (clear_busy) begin
        scan_next_q <= '0;
      end
    end
  end

  always_comb begin
    for (int slice = 0; slice < NS; slice++) begin
      scan_valid[slice] = scan_request_q && (scan_slice == SLICE_IW'(slice));
    end
  end

  // ===========================================================================
  // Flow-end records
  // ===========================================================================

  // The records are padded to the index width, so every index is in range
  flow_end_record_t [(1 << SLICE_IW)-1:0] end_slot;
  logic             [             NS-1:0] end_grant;
  logic                                   end_grant_valid;
  logic             [       SLICE_IW-1:0] end_grant_index;
  logic                                   end_slot_ready;

  assign end_slot = $bits(end_slot)'(end_record);

  jm_rr_arb #(
      .N(NS)
  ) u_end_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (end_valid),
      .advance    (end_slot_ready && end_grant_valid),
      .grant      (end_grant),
      .grant_valid(end_grant_valid),
      .grant_index(end_grant_index)
  );

  assign end_ready = end_slot_ready ? end_grant : '0;

  jm_reg_slice #(
      .T(flow_end_record_t)
  ) u_end_slot (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (end_grant_valid),
      .in_ready (end_slot_ready),
      .in_data  (end_slot[end_grant_index]),
      .out_valid(flow_end_valid),
      .out_ready(flow_end_ready),
      .out_data (flow_end)
  );

  // ===========================================================================
  // Idle
  // ===========================================================================

  // Memory requests taken from the slices and not yet answered by a fill or
  // a write response. The write-back entries are per slice.
  localparam int unsigned PENDING_MAX = CFG.fill_entries + NS * WRITES;
  localparam int unsigned PENDING_W = $clog2(PENDING_MAX + 1);

  logic [PENDING_W-1:0] pending_q;
  logic [PENDING_W-1:0] pending_up;
  logic [PENDING_W-1:0] pending_down;

  // The handshakes are summed as four-state bits instead of by $countones,
  // whose two-state count would read an unknown handshake as zero in
  // simulation while the netlist counts it either way.
  always_comb begin
    pending_up   = '0;
    pending_down = '0;
    for (int unsigned slice = 0; slice < NS; slice++) begin
      pending_up = pending_up + PENDING_W'(read_valid[slice] && read_ready[slice])
          + PENDING_W'(write_valid[slice] && write_ready[slice]);
      pending_down = pending_down + PENDING_W'(fill_valid[slice] && fill_ready[slice])
          + PENDING_W'(write_done_valid[slice]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + pending_up - pending_down;
    end
  end

  assign idle = (pending_q == '0) && (read_valid == '0) && (write_valid == '0)
      && (&slice_idle) && !scan_request_q && !flow_end_valid && !clear_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  scan_bucket_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
                   scan_request_q |-> (scan_next_q < scan_buckets))
  else $error("%m: scanner bucket outside the table");

  memory_answer_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (32'(pending_q) + 32'(pending_up)) >= 32'(pending_down))
  else $error("%m: memory answer without a request");

  pending_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pending_q) <= PENDING_MAX)
  else $error("%m: more memory requests out than fill and write-back entries");

  clear_walks_every_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
                   table_clear |=> (&slice_walk) && clear_walk_busy && clear_busy)
  else $error("%m: table clear did not start the set walk of every slice");

`ifndef FORMAL
  // Left out of proofs, whose harnesses never clear and start from any state
  // of the zero writes
  clear_done_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) clear_done |-> !(|slice_walk))
  else $error("%m: table clear reported done while a slice walks its sets");
`endif

  one_command_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) !(clear_busy && flush_busy_q))
  else $error("%m: table clear and cache flush run together");
`endif

endmodule
