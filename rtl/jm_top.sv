// =============================================================================
// jm_top.sv : Jember-DPI inspection and capture block
// =============================================================================

module jm_top
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG = JM_CFG_FULL
) (
    input  logic                                         clk,
    input  logic                                         rst_n,

    // Ingress AXI4-Stream ports
    input  logic [CFG.num_ports-1:0]                     s_axis_tvalid,
    output logic [CFG.num_ports-1:0]                     s_axis_tready,
    input  logic [CFG.num_ports-1:0][BEAT_W-1:0]         s_axis_tdata,
    input  logic [CFG.num_ports-1:0][BEAT_BYTES-1:0]     s_axis_tkeep,
    input  logic [CFG.num_ports-1:0]                     s_axis_tlast,
    input  logic [CFG.num_ports-1:0][TIME_W:0]           s_axis_tuser,

    // Flow memory AXI4 master
    output logic [MEM_ID_W-1:0]                          m_mem_awid,
    output logic [AXI_ADDR_W-1:0]                        m_mem_awaddr,
    output logic [7:0]                                   m_mem_awlen,
    output logic [2:0]                                   m_mem_awsize,
    output logic [1:0]                                   m_mem_awburst,
    output logic                                         m_mem_awvalid,
    input  logic                                         m_mem_awready,
    output logic [AXI_DATA_W-1:0]                        m_mem_wdata,
    output logic [AXI_DATA_W/8-1:0]                      m_mem_wstrb,
    output logic                                         m_mem_wlast,
    output logic                                         m_mem_wvalid,
    input  logic                                         m_mem_wready,
    input  logic [MEM_ID_W-1:0]                          m_mem_bid,
    input  logic [1:0]                                   m_mem_bresp,
    input  logic                                         m_mem_bvalid,
    output logic                                         m_mem_bready,
    output logic [MEM_ID_W-1:0]                          m_mem_arid,
    output logic [AXI_ADDR_W-1:0]                        m_mem_araddr,
    output logic [7:0]                                   m_mem_arlen,
    output logic [2:0]                                   m_mem_arsize,
    output logic [1:0]                                   m_mem_arburst,
    output logic                                         m_mem_arvalid,
    input  logic                                         m_mem_arready,
    input  logic [MEM_ID_W-1:0]                          m_mem_rid,
    input  logic [AXI_DATA_W-1:0]                        m_mem_rdata,
    input  logic [1:0]                                   m_mem_rresp,
    input  logic                                         m_mem_rlast,
    input  logic                                         m_mem_rvalid,
    output logic                                         m_mem_rready,

    // Host AXI4 master, writes only
    output logic [HOST_ID_W-1:0]                         m_host_awid,
    output logic [AXI_ADDR_W-1:0]                        m_host_awaddr,
    output logic [7:0]                                   m_host_awlen,
    output logic [2:0]                                   m_host_awsize,
    output logic [1:0]                                   m_host_awburst,
    output logic                                         m_host_awvalid,
    input  logic                                         m_host_awready,
    output logic [AXI_DATA_W-1:0]                        m_host_wdata,
    output logic [AXI_DATA_W/8-1:0]                      m_host_wstrb,
    output logic                                         m_host_wlast,
    output logic                                         m_host_wvalid,
    input  logic                                         m_host_wready,
    input  logic [HOST_ID_W-1:0]                         m_host_bid,
    input  logic [1:0]                                   m_host_bresp,
    input  logic                                         m_host_bvalid,
    output logic                                         m_host_bready,

    // AXI4-Lite register slave
    input  logic [CSR_ADDR_W-1:0]                        s_csr_awaddr,
    input  logic                                         s_csr_awvalid,
    output logic                                         s_csr_awready,
    input  logic [CSR_DATA_W-1:0]                        s_csr_wdata,
    input  logic [CSR_DATA_W/8-1:0]                      s_csr_wstrb,
    input  logic                                         s_csr_wvalid,
    output logic                                         s_csr_wready,
    output logic [1:0]                                   s_csr_bresp,
    output logic                                         s_csr_bvalid,
    input  logic                                         s_csr_bready,
    input  logic [CSR_ADDR_W-1:0]                        s_csr_araddr,
    input  logic                                         s_csr_arvalid,
    output logic                                         s_csr_arready,
    output logic [CSR_DATA_W-1:0]                        s_csr_rdata,
    output logic [1:0]                                   s_csr_rresp,
    output logic                                         s_csr_rvalid,
    input  logic                                         s_csr_rready,

    // Interrupts
    output logic [CFG.num_rings-1:0]                     irq_ring,
    output logic                                         irq_block
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned NS = CFG.num_slices;
  localparam int unsigned NR = CFG.num_rings;
  localparam int unsigned NT = CFG.num_engines * CFG.threads_per_engine;

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic block_rst_n;

  jm_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n      (block_rst_n)
  );

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  // Register block outputs
  block_cfg_t                                            cfg;
  class_start_t [PROGRAM_BANKS-1:0][CFG.num_classes-1:0] class_start;
  program_cfg_t [PROGRAM_BANKS-1:0]                      programs;
  bank_t                                                 active_bank;
  reg_t         [NUM_SHARED_GLOBALS-1:0]                 shared_globals;
  time_t                                                 block_time;

  // Ingress to packet buffer and parser
  logic             [NP-1:0] write_valid;
  logic             [NP-1:0] write_ready;
  buf_write_t       [NP-1:0] write_data;
  logic             [NP-1:0] cell_list_valid;
  cell_list_write_t [NP-1:0] cell_list;
  logic             [NP-1:0] header_valid;
  header_beat_t     [NP-1:0] header;
  logic             [NP-1:0] frame_end_valid;
  frame_end_t       [NP-1:0] frame_end;
  port_stats_t      [NP-1:0] port_stats;
  logic                      ingress_idle;

  // Free lists
  logic    [FREE_LANES-1:0] cell_free_valid;
  logic    [FREE_LANES-1:0] cell_free_ready;
  cell_t   [FREE_LANES-1:0] cell_free;
  logic    [FREE_LANES-1:0] id_free_valid;
  logic    [FREE_LANES-1:0] id_free_ready;
  pkt_id_t [FREE_LANES-1:0] id_free;

  // Packet releases: verdict lanes first, then capture lanes
  logic     [RELEASE_PORTS-1:0] release_valid;
  logic     [RELEASE_PORTS-1:0] release_ready;
  release_t [RELEASE_PORTS-1:0] release_req;

  // Parser to flow cache and dispatch
  logic        [NS-1:0] lookup_valid;
  logic        [NS-1:0] lookup_ready;
  lookup_req_t [NS-1:0] lookup;
  logic        [NP-1:0] bypass_valid;
  logic        [NP-1:0] bypass_ready;
  pkt_t        [NP-1:0] bypass;
  logic        [NS-1:0] oldest_valid;
  time_t       [NS-1:0] oldest_time;

  // Flow cache to dispatch
  logic           [NS-1:0] result_valid;
  logic           [NS-1:0] result_ready;
  lookup_resp_t   [NS-1:0] result;
  logic           [NS-1:0] line_event_valid;
  logic           [NS-1:0] line_event_ready;
  line_event_t    [NS-1:0] line_event;
  logic           [NS-1:0] context_req_valid;
  logic           [NS-1:0] context_req_ready;
  context_req_t   [NS-1:0] context_req;
  logic           [NS-1:0] context_resp_valid;
  context_resp_t  [NS-1:0] context_resp;
  logic           [NS-1:0] context_write_valid;
  logic           [NS-1:0] context_write_ready;
  context_write_t [NS-1:0] context_write;
  slice_stats_t   [NS-1:0] slice_stats;
  logic                    flow_end_valid;
  logic                    flow_end_ready;
  flow_end_record_t        flow_end;
  stat_count_t             flow_bus_error;
  logic                    flow_idle;
  logic                    table_clear;
  logic                    cache_flush;
  logic                    clear_busy;
  logic                    clear_done;
  logic                    flush_busy;
  logic                    flush_done;

  // Dispatch to engines
  logic          [NE-1:0] handoff_valid;
  logic          [NE-1:0] handoff_ready;
  handoff_t      [NE-1:0] handoff;
  logic          [NE-1:0] retire_valid;
  logic          [NE-1:0] retire_ready;
  retire_t       [NE-1:0] retire;
  logic                   error_valid;
  logic                   error_ready;
  verdict_msg_t           error;
  stat_count_t            stat_fill_error;
  stat_count_t            stat_no_flow;

  // Engines to program store, packet buffer, verdict and capture
  logic          [NE-1:0]              search_valid;
  search_key_t   [NE-1:0]              search_key;
  bank_t         [NE-1:0]              search_bank;
  thread_t       [NE-1:0]              search_tag;
  logic                                search_hold;
  logic          [NE-1:0]              tcam_result_valid;
  thread_t       [NE-1:0]              tcam_result_tag;
  logic          [NE-1:0]              tcam_result_hit;
  logic          [NE-1:0][ENTRY_W-1:0] tcam_result_index;
  action_t       [NE-1:0]              tcam_result_action;
  logic          [NE-1:0]              read_valid;
  logic          [NE-1:0]              read_ready;
  buf_read_t     [NE-1:0]              read_req;
  logic          [NE-1:0]              read_data_valid;
  logic          [NE-1:0][BEAT_W-1:0]  read_data;
  logic          [NE-1:0]              verdict_valid;
  logic          [NE-1:0]              verdict_ready;
  verdict_msg_t  [NE-1:0]              verdict;
  logic          [NE-1:0]              event_valid;
  logic          [NE-1:0]              event_ready;
  event_record_t [NE-1:0]              event_record;
  logic          [NT-1:0]              thread_busy;
  bank_t         [NT-1:0]              thread_bank;
  bank_t         [NE-1:0]              engine_bank;
  engine_stats_t [NE-1:0]              engine_stats;

  // Program store updates
  logic          update_valid;
  logic          update_ready;
  entry_update_t update;
  logic          update_done;
  logic          barrier_request;
  logic          barrier_busy;
  logic          barrier_done;

  // Verdict to capture
  logic         [CAPTURE_LANES-1:0] capture_valid;
  logic         [CAPTURE_LANES-1:0] capture_ready;
  capture_req_t [CAPTURE_LANES-1:0] capture;

  // Capture to packet buffer and register block
  logic                      capture_read_valid;
  logic                      capture_read_ready;
  buf_pair_read_t            capture_read_req;
  logic                      capture_data_valid;
  logic     [2*BEAT_W-1:0]   capture_data;
  ring_cfg_t    [NR-1:0]     ring_cfg;
  ring_status_t [NR-1:0]     ring_status;
  logic         [NR-1:0]     ring_irq_clear;
  ring_stats_t  [NR-1:0]     ring_stats;
  logic                      host_bus_error;
  stat_count_t               stat_ring_unknown;
  misc_stats_t               misc_stats;

  logic         [NR-1:0]     ring_irq_pending;

  assign irq_ring   = ring_irq_pending;
  assign misc_stats = '{
          flow_bus_error: flow_bus_error,
          host_bus_error: stat_count_t'(host_bus_error),
          fill_error_verdict: stat_fill_error,
          no_flow: stat_no_flow,
          ring_unknown: stat_ring_unknown
      };

  // ===========================================================================
  // Register block
  // ===========================================================================

  jm_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk            (clk),
      .rst_n          (block_rst_n),
      .s_csr_awaddr   (s_csr_awaddr),
      .s_csr_awvalid  (s_csr_awvalid),
      .s_csr_awready  (s_csr_awready),
      .s_csr_wdata    (s_csr_wdata),
      .s_csr_wstrb    (s_csr_wstrb),
      .s_csr_wvalid   (s_csr_wvalid),
      .s_csr_wready   (s_csr_wready),
      .s_csr_bresp    (s_csr_bresp),
      .s_csr_bvalid   (s_csr_bvalid),
      .s_csr_bready   (s_csr_bready),
      .s_csr_araddr   (s_csr_araddr),
      .s_csr_arvalid  (s_csr_arvalid),
      .s_csr_arready  (s_csr_arready),
      .s_csr_rdata    (s_csr_rdata),
      .s_csr_rresp    (s_csr_rresp),
      .s_csr_rvalid   (s_csr_rvalid),
      .s_csr_rready   (s_csr_rready),
      .cfg            (cfg),
      .class_start    (class_start),
      .programs       (programs),
      .active_bank    (active_bank),
      .engine_bank    (engine_bank),
      .thread_busy    (thread_busy),
      .thread_bank    (thread_bank),
      .shared_globals (shared_globals),
      .block_time     (block_time),
      .update_valid   (update_valid),
      .update_ready   (update_ready),
      .update         (update),
      .update_done    (update_done),
      .barrier_request(barrier_request),
      .barrier_busy   (barrier_busy),
      .barrier_done   (barrier_done),
      .table_clear    (table_clear),
      .cache_flush    (cache_flush),
      .clear_busy     (clear_busy),
      .clear_done     (clear_done),
      .flush_busy     (flush_busy),
      .flush_done     (flush_done),
      .ingress_idle   (ingress_idle),
      .flow_idle      (flow_idle),
      .ring_cfg       (ring_cfg),
      .ring_status    (ring_status),
      .ring_irq       (ring_irq_pending),
      .ring_irq_clear (ring_irq_clear),
      .port_stats     (port_stats),
      .engine_stats   (engine_stats),
      .slice_stats    (slice_stats),
      .ring_stats     (ring_stats),
      .misc_stats     (misc_stats),
      .flow_bus_error (flow_bus_error != '0),
      .host_bus_error (host_bus_error),
      .irq_block      (irq_block)
  );

  // ===========================================================================
  // Ingress and packet buffer
  // ===========================================================================

  jm_ingress #(
      .CFG(CFG)
  ) u_ingress (
      .clk            (clk),
      .rst_n          (block_rst_n),
      .enable         (cfg.enable),
      .block_time     (block_time),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tkeep   (s_axis_tkeep),
      .s_axis_tlast   (s_axis_tlast),
      .s_axis_tuser   (s_axis_tuser),
      .write_valid    (write_valid),
      .write_ready    (write_ready),
      .write_data     (write_data),
      .cell_list_valid(cell_list_valid),
      .cell_list      (cell_list),
      .header_valid   (header_valid),
      .header         (header),
      .frame_end_valid(frame_end_valid),
      .frame_end      (frame_end),
      .cell_free_valid(cell_free_valid),
      .cell_free_ready(cell_free_ready),
      .cell_free      (cell_free),
      .id_free_valid  (id_free_valid),
      .id_free_ready  (id_free_ready),
      .id_free        (id_free),
      .stats          (port_stats),
      .idle           (ingress_idle)
  );

  jm_pktbuf #(
      .CFG(CFG)
  ) u_pktbuf (
      .clk               (clk),
      .rst_n             (block_rst_n),
      .write_valid       (write_valid),
      .write_ready       (write_ready),
      .write_data        (write_data),
      .cell_list_valid   (cell_list_valid),
      .cell_list         (cell_list),
      .read_valid        (read_valid),
      .read_ready        (read_ready),
      .read_req          (read_req),
      .read_data_valid   (read_data_valid),
      .read_data         (read_data),
      .capture_valid     (capture_read_valid),
      .capture_ready     (capture_read_ready),
      .capture_req       (capture_read_req),
      .capture_data_valid(capture_data_valid),
      .capture_data      (capture_data),
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_req       (release_req),
      .cell_free_valid   (cell_free_valid),
      .cell_free_ready   (cell_free_ready),
      .cell_free         (cell_free),
      .id_free_valid     (id_free_valid),
      .id_free_ready     (id_free_ready),
      .id_free           (id_free)
  );

  // ===========================================================================
  // Parse and flow cache
  // ===========================================================================

  jm_parse #(
      .CFG(CFG)
  ) u_parse (
      .clk            (clk),
      .rst_n          (block_rst_n),
      .header_valid   (header_valid),
      .header         (header),
      .frame_end_valid(frame_end_valid),
      .frame_end      (frame_end),
      .lookup_valid   (lookup_valid),
      .lookup_ready   (lookup_ready),
      .lookup         (lookup),
      .bypass_valid   (bypass_valid),
      .bypass_ready   (bypass_ready),
      .bypass         (bypass),
      .oldest_valid   (oldest_valid),
      .oldest_time    (oldest_time)
  );

  jm_flowctx #(
      .CFG(CFG)
  ) u_flowctx (
      .clk                (clk),
      .rst_n              (block_rst_n),
      .cfg                (cfg),
      .block_time         (block_time),
      .table_clear        (table_clear),
      .cache_flush        (cache_flush),
      .clear_busy         (clear_busy),
      .clear_done         (clear_done),
      .flush_busy         (flush_busy),
      .flush_done         (flush_done),
      .lookup_valid       (lookup_valid),
      .lookup_ready       (lookup_ready),
      .lookup             (lookup),
      .oldest_valid       (oldest_valid),
      .oldest_time        (oldest_time),
      .result_valid       (result_valid),
      .result_ready       (result_ready),
      .result             (result),
      .line_event_valid   (line_event_valid),
      .line_event_ready   (line_event_ready),
      .line_event         (line_event),
      .context_req_valid  (context_req_valid),
      .context_req_ready  (context_req_ready),
      .context_req        (context_req),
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
      .stats              (slice_stats),
      .bus_error          (flow_bus_error),
      .idle               (flow_idle)
  );

  // ===========================================================================
  // Dispatch, engines and program store
  // ===========================================================================

  jm_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk                (clk),
      .rst_n              (block_rst_n),
      .cfg                (cfg),
      .lookup_valid       (result_valid),
      .lookup_ready       (result_ready),
      .lookup             (result),
      .line_event_valid   (line_event_valid),
      .line_event_ready   (line_event_ready),
      .line_event         (line_event),
      .bypass_valid       (bypass_valid),
      .bypass_ready       (bypass_ready),
      .bypass             (bypass),
      .context_req_valid  (context_req_valid),
      .context_req_ready  (context_req_ready),
      .context_req        (context_req),
      .context_resp_valid (context_resp_valid),
      .context_resp       (context_resp),
      .context_write_valid(context_write_valid),
      .context_write_ready(context_write_ready),
      .context_write      (context_write),
      .handoff_valid      (handoff_valid),
      .handoff_ready      (handoff_ready),
      .handoff            (handoff),
      .retire_valid       (retire_valid),
      .retire_ready       (retire_ready),
      .retire             (retire),
      .error_valid        (error_valid),
      .error_ready        (error_ready),
      .error              (error),
      .stat_fill_error    (stat_fill_error),
      .stat_no_flow       (stat_no_flow)
  );

  // The bank returns to the register block without a register stage, so
  // that engine_bank, thread_busy and thread_bank show the engines' state of
  // one and the same cycle to the swap's completion check.
  for (genvar engine = 0; engine < NE; engine++) begin : g_engine
    jm_engine #(
        .CFG   (CFG),
        .ENGINE(engine)
    ) u_engine (
        .clk            (clk),
        .rst_n          (block_rst_n),
        .active_bank    (active_bank),
        .programs       (programs),
        .class_start    (class_start),
        .shared_globals (shared_globals),
        .engine_bank    (engine_bank[engine]),
        .handoff_valid  (handoff_valid[engine]),
        .handoff_ready  (handoff_ready[engine]),
        .handoff        (handoff[engine]),
        .search_valid   (search_valid[engine]),
        .search_key     (search_key[engine]),
        .search_bank    (search_bank[engine]),
        .search_tag     (search_tag[engine]),
        .search_hold    (search_hold),
        .result_valid   (tcam_result_valid[engine]),
        .result_tag     (tcam_result_tag[engine]),
        .result_hit     (tcam_result_hit[engine]),
        .result_index   (tcam_result_index[engine]),
        .result_action  (tcam_result_action[engine]),
        .read_valid     (read_valid[engine]),
        .read_ready     (read_ready[engine]),
        .read_req       (read_req[engine]),
        .read_data_valid(read_data_valid[engine]),
        .read_data      (read_data[engine]),
        .retire_valid   (retire_valid[engine]),
        .retire_ready   (retire_ready[engine]),
        .retire         (retire[engine]),
        .verdict_valid  (verdict_valid[engine]),
        .verdict_ready  (verdict_ready[engine]),
        .verdict        (verdict[engine]),
        .event_valid    (event_valid[engine]),
        .event_ready    (event_ready[engine]),
        .event_record   (event_record[engine]),
        .thread_busy    (thread_busy[engine*CFG.threads_per_engine+:CFG.threads_per_engine]),
        .thread_bank    (thread_bank[engine*CFG.threads_per_engine+:CFG.threads_per_engine]),
        .stats          (engine_stats[engine])
    );
  end

  jm_tcam #(
      .CFG(CFG)
  ) u_tcam (
      .clk            (clk),
      .rst_n          (block_rst_n),
      .search_valid   (search_valid),
      .search_key     (search_key),
      .search_bank    (search_bank),
      .search_tag     (search_tag),
      .search_hold    (search_hold),
      .result_valid   (tcam_result_valid),
      .result_tag     (tcam_result_tag),
      .result_hit     (tcam_result_hit),
      .result_index   (tcam_result_index),
      .result_action  (tcam_result_action),
      .update_valid   (update_valid),
      .update_ready   (update_ready),
      .update         (update),
      .update_done    (update_done),
      .barrier_request(barrier_request),
      .thread_busy    (thread_busy),
      .barrier_busy   (barrier_busy),
      .barrier_done   (barrier_done)
  );

  // ===========================================================================
  // Verdict and capture
  // ===========================================================================

  jm_verdict #(
      .CFG(CFG)
  ) u_verdict (
      .clk          (clk),
      .rst_n        (block_rst_n),
      .verdict_valid(verdict_valid),
      .verdict_ready(verdict_ready),
      .verdict      (verdict),
      .error_valid  (error_valid),
      .error_ready  (error_ready),
      .error        (error),
      .capture_valid(capture_valid),
      .capture_ready(capture_ready),
      .capture      (capture),
      .release_valid(release_valid[CAPTURE_LANES-1:0]),
      .release_ready(release_ready[CAPTURE_LANES-1:0]),
      .release_req  (release_req[CAPTURE_LANES-1:0])
  );

  jm_capdma #(
      .CFG(CFG)
  ) u_capdma (
      .clk            (clk),
      .rst_n          (block_rst_n),
      .cfg            (cfg),
      .ring_cfg       (ring_cfg),
      .ring_status    (ring_status),
      .ring_irq       (ring_irq_pending),
      .ring_irq_clear (ring_irq_clear),
      .capture_valid  (capture_valid),
      .capture_ready  (capture_ready),
      .capture        (capture),
      .read_valid     (capture_read_valid),
      .read_ready     (capture_read_ready),
      .read_req       (capture_read_req),
      .read_data_valid(capture_data_valid),
      .read_data      (capture_data),
      .release_valid  (release_valid[RELEASE_PORTS-1:CAPTURE_LANES]),
      .release_ready  (release_ready[RELEASE_PORTS-1:CAPTURE_LANES]),
      .release_req    (release_req[RELEASE_PORTS-1:CAPTURE_LANES]),
      .event_valid    (event_valid),
      .event_ready    (event_ready),
      .event_record   (event_record),
      .flow_end_valid (flow_end_valid),
      .flow_end_ready (flow_end_ready),
      .flow_end       (flow_end),
      .m_host_awid    (m_host_awid),
      .m_host_awaddr  (m_host_awaddr),
      .m_host_awlen   (m_host_awlen),
      .m_host_awsize  (m_host_awsize),
      .m_host_awburst (m_host_awburst),
      .m_host_awvalid (m_host_awvalid),
      .m_host_awready (m_host_awready),
      .m_host_wdata   (m_host_wdata),
      .m_host_wstrb   (m_host_wstrb),
      .m_host_wlast   (m_host_wlast),
      .m_host_wvalid  (m_host_wvalid),
      .m_host_wready  (m_host_wready),
      .m_host_bid     (m_host_bid),
      .m_host_bresp   (m_host_bresp),
      .m_host_bvalid  (m_host_bvalid),
      .m_host_bready  (m_host_bready),
      .stats          (ring_stats),
      .ring_unknown   (stat_ring_unknown),
      .bus_error      (host_bus_error)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // No port accepts a transfer while the block is in reset
  a_no_accept_in_reset :
  assert property (@(posedge clk) !block_rst_n |-> (s_axis_tready == '0) && !s_csr_awready
                   && !s_csr_arready && !s_csr_wready);
`endif

endmodule
