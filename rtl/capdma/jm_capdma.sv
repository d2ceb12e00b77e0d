// =============================================================================
// jm_capdma.sv : capture rings, staging blocks and host writes
// =============================================================================

module jm_capdma
  import jm_pkg::*;
  import jm_capdma_pkg::*;
#(
    parameter jm_cfg_t CFG           = JM_CFG_FULL,
    parameter type     capture_t     = capture_req_t,
    parameter type     pair_t        = buf_pair_read_t,
    parameter type     release_req_t = release_t
) (
    input logic clk,
    input logic rst_n,

    // Configuration and ring state
    // Only the ring selection and the idle time are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  block_cfg_t                       cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ring_cfg_t    [CFG.num_rings-1:0] ring_cfg,
    output ring_status_t [CFG.num_rings-1:0] ring_status,
    output logic         [CFG.num_rings-1:0] ring_irq,
    input  logic         [CFG.num_rings-1:0] ring_irq_clear,

    // Kept packets
    input  logic     [CAPTURE_LANES-1:0] capture_valid,
    output logic     [CAPTURE_LANES-1:0] capture_ready,
    input  capture_t [CAPTURE_LANES-1:0] capture,

    // Packet buffer reads
    output logic                 read_valid,
    input  logic                 read_ready,
    output pair_t                read_req,
    input  logic                 read_data_valid,
    input  logic  [2*BEAT_W-1:0] read_data,

    // Copied or refused packets back to the packet buffer
    output logic         [CAPTURE_LANES-1:0] release_valid,
    input  logic         [CAPTURE_LANES-1:0] release_ready,
    output release_req_t [CAPTURE_LANES-1:0] release_req,

    // Event and flow-end records
    input  logic             [CFG.num_engines-1:0] event_valid,
    output logic             [CFG.num_engines-1:0] event_ready,
    input  event_record_t    [CFG.num_engines-1:0] event_record,
    input  logic                                   flow_end_valid,
    output logic                                   flow_end_ready,
    input  flow_end_record_t                       flow_end,

    // Host AXI4 master, writes only
    output logic [   HOST_ID_W-1:0] m_host_awid,
    output logic [  AXI_ADDR_W-1:0] m_host_awaddr,
    output logic [             7:0] m_host_awlen,
    output logic [             2:0] m_host_awsize,
    output logic [             1:0] m_host_awburst,
    output logic                    m_host_awvalid,
    input  logic                    m_host_awready,
    output logic [  AXI_DATA_W-1:0] m_host_wdata,
    output logic [AXI_DATA_W/8-1:0] m_host_wstrb,
    output logic                    m_host_wlast,
    output logic                    m_host_wvalid,
    input  logic                    m_host_wready,
    input  logic [   HOST_ID_W-1:0] m_host_bid,
    input  logic [             1:0] m_host_bresp,
    input  logic                    m_host_bvalid,
    output logic                    m_host_bready,

    // Statistics
    output ring_stats_t [CFG.num_rings-1:0] stats,
    output stat_count_t                     ring_unknown,
    output logic                            bus_error
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NR = CFG.num_rings;
  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned LANES = ADMIT_LANES;
  localparam int unsigned STAGE_AW = $clog2(CFG.staging_blocks * BEATS_PER_BLOCK);

  // ===========================================================================
  // Ring configuration copies
  // ===========================================================================

  // Read pointers and sizes are registered before use. The pointers are then
  // those of the cycle in which the record was offered. Enable takes a second
  // register, so that an idle ring has reset its write side to the new sizes
  // when it starts.
  logic [NR-1:0] enable_in_q;
  logic [NR-1:0] enable_q;
  ring_offset_t [NR-1:0] area_q;
  ring_offset_t [NR-1:0] desc_area_q;
  ring_offset_t [NR-1:0] data_read_q;
  ring_offset_t [NR-1:0] desc_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_in_q <= '0;
      enable_q    <= '0;
    end else begin
      for (int unsigned index = 0; index < NR; index++) begin
        enable_in_q[index] <= ring_cfg[index].enable;
      end
      enable_q <= enable_in_q;
    end
  end

  ring_t event_ring_q;
  ring_t flow_end_ring_q;

  always_ff @(posedge clk) begin
    event_ring_q    <= cfg.event_ring;
    flow_end_ring_q <= cfg.flow_end_ring;
    for (int unsigned index = 0; index < NR; index++) begin
      area_q[index]      <= ring_offset_t'(1) << ring_cfg[index].data_size_log2;
      desc_area_q[index] <= ring_offset_t'(1) << ring_cfg[index].desc_size_log2;
      data_read_q[index] <= ring_cfg[index].data_read;
      desc_read_q[index] <= ring_cfg[index].desc_read;
    end
  end

  // ===========================================================================
  // Record inputs
  // ===========================================================================

  logic         [LANES-1:0]               pick_valid;
  logic         [LANES-1:0][SOURCE_W-1:0] pick_source;
  record_t      [LANES-1:0]               pick;
  length_prep_t [LANES-1:0]               pick_prep;
  logic         [   NE-1:0]               event_lost;
  logic                                   flow_end_lost;

  jm_capdma_source #(
      .CFG      (CFG),
      .capture_t(capture_t)
  ) u_source (
      .clk           (clk),
      .rst_n         (rst_n),
      .event_ring    (event_ring_q),
      .flow_end_ring (flow_end_ring_q),
      .area          (area_q),
      .capture_valid (capture_valid),
      .capture_ready (capture_ready),
      .capture       (capture),
      .event_valid   (event_valid),
      .event_ready   (event_ready),
      .event_record  (event_record),
      .flow_end_valid(flow_end_valid),
      .flow_end_ready(flow_end_ready),
      .flow_end      (flow_end),
      .pick_valid    (pick_valid),
      .pick_source   (pick_source),
      .pick          (pick),
      .pick_prep     (pick_prep),
      .event_lost    (event_lost),
      .flow_end_lost (flow_end_lost)
  );

  // ===========================================================================
  // Admission
  // ===========================================================================

  logic    [LANES-1:0]               decided;
  logic    [LANES-1:0]               decided_admit;
  logic    [LANES-1:0]               decided_full;
  logic    [LANES-1:0]               decided_overload;
  logic    [LANES-1:0]               decided_disabled;
  logic    [LANES-1:0][SOURCE_W-1:0] decided_source;
  record_t [LANES-1:0]               decided_record;
  ring_t   [LANES-1:0]               decided_ring;
  logic    [      1:0]               record_valid;
  logic    [      1:0]               record_ready;
  record_t [      1:0]               record;
  logic                              record_done;
  ring_t                             record_done_ring;
  logic                              block_freed;
  logic                              desc_retire_valid;
  ring_t                             desc_retire_ring;
  logic    [      2:0]               desc_retire_count;
  logic    [   NR-1:0]               ring_open;
  logic    [   NR-1:0]               ring_bursts_busy;
  logic    [   NR-1:0]               ring_restart;
  logic    [   NR-1:0]               ring_draining;
  logic    [   NR-1:0]               ring_running;
  logic    [   NR-1:0]               ring_has_records;

  jm_capdma_admit #(
      .CFG(CFG)
  ) u_admit (
      .clk              (clk),
      .rst_n            (rst_n),
      .ring_cfg         (ring_cfg),
      .enable           (enable_q),
      .data_area        (area_q),
      .desc_area        (desc_area_q),
      .data_read        (data_read_q),
      .desc_read        (desc_read_q),
      .pick_valid       (pick_valid),
      .pick_source      (pick_source),
      .pick             (pick),
      .pick_prep        (pick_prep),
      .decided          (decided),
      .decided_admit    (decided_admit),
      .decided_full     (decided_full),
      .decided_overload (decided_overload),
      .decided_disabled (decided_disabled),
      .decided_source   (decided_source),
      .decided_record   (decided_record),
      .record_valid     (record_valid),
      .record_ready     (record_ready),
      .record           (record),
      .record_done      (record_done),
      .record_done_ring (record_done_ring),
      .block_freed      (block_freed),
      .desc_retire_valid(desc_retire_valid),
      .desc_retire_ring (desc_retire_ring),
      .desc_retire_count(desc_retire_count),
      .ring_open        (ring_open),
      .ring_bursts_busy (ring_bursts_busy),
      .ring_restart     (ring_restart),
      .ring_draining    (ring_draining),
      .ring_running     (ring_running),
      .ring_has_records (ring_has_records),
      .ring_status      (ring_status)
  );

  // ===========================================================================
  // Statistics
  // ===========================================================================

  for (genvar index = 0; index < LANES; index++) begin : g_decided_ring
    assign decided_ring[index] = decided_record[index].ring;
  end

  jm_capdma_stats #(
      .CFG(CFG)
  ) u_stats (
      .clk             (clk),
      .rst_n           (rst_n),
      .decided         (decided),
      .decided_admit   (decided_admit),
      .decided_full    (decided_full),
      .decided_overload(decided_overload),
      .decided_disabled(decided_disabled),
      .decided_ring    (decided_ring),
      .event_lost      (event_lost),
      .flow_end_lost   (flow_end_lost),
      .event_ring      (event_ring_q),
      .flow_end_ring   (flow_end_ring_q),
      .ring_running    (ring_running),
      .stats           (stats),
      .ring_unknown    (ring_unknown)
  );

  // ===========================================================================
  // Releases
  // ===========================================================================

  logic         copy_release_valid;
  logic         copy_release_ready;
  release_req_t copy_release;

  jm_capdma_release #(
      .CFG          (CFG),
      .release_req_t(release_req_t)
  ) u_release (
      .clk               (clk),
      .rst_n             (rst_n),
      .decided           (decided),
      .decided_admit     (decided_admit),
      .decided_source    (decided_source),
      .decided_record    (decided_record),
      .copy_release_valid(copy_release_valid),
      .copy_release_ready(copy_release_ready),
      .copy_release      (copy_release),
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_req       (release_req)
  );

  // ===========================================================================
  // Copy engine and host writer
  // ===========================================================================

  logic                          burst_valid;
  logic                          burst_ready;
  block_burst_t                  burst;
  logic                          desc_valid;
  desc_entry_t                   desc;
  logic                          desc_out_valid;
  desc_entry_t                   desc_out;
  logic                          block_retire_valid;
  block_id_t                     block_retire;
  logic                          staging_read;
  logic         [  STAGE_AW-1:0] staging_read_addr;
  logic         [AXI_DATA_W-1:0] staging_rdata;

  jm_capdma_copy #(
      .CFG          (CFG),
      .pair_t       (pair_t),
      .release_req_t(release_req_t)
  ) u_copy (
      .clk               (clk),
      .rst_n             (rst_n),
      .block_idle_cycles (cfg.block_idle_cycles),
      .ring_draining     (ring_draining),
      .ring_has_records  (ring_has_records),
      .ring_open         (ring_open),
      .record_valid      (record_valid),
      .record_ready      (record_ready),
      .record            (record),
      .read_valid        (read_valid),
      .read_ready        (read_ready),
      .read_req          (read_req),
      .read_data_valid   (read_data_valid),
      .read_data         (read_data),
      .burst_valid       (burst_valid),
      .burst_ready       (burst_ready),
      .burst             (burst),
      .desc_valid        (desc_valid),
      .desc              (desc),
      .release_valid     (copy_release_valid),
      .release_ready     (copy_release_ready),
      .release_req       (copy_release),
      .record_done       (record_done),
      .record_done_ring  (record_done_ring),
      .block_retire_valid(block_retire_valid),
      .block_retire      (block_retire),
      .block_freed       (block_freed),
      .staging_read      (staging_read),
      .staging_read_addr (staging_read_addr),
      .staging_rdata     (staging_rdata)
  );

  // Descriptor entries are registered between the copy engine and the host
  // writer. Admission holds the descriptors of a ring within its queue, so
  // they are never refused.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_out_valid <= 1'b0;
    end else begin
      desc_out_valid <= desc_valid;
    end
  end

  always_ff @(posedge clk) begin
    desc_out <= desc;
  end

  jm_capdma_host #(
      .CFG(CFG)
  ) u_host (
      .clk               (clk),
      .rst_n             (rst_n),
      .ring_cfg          (ring_cfg),
      .ring_restart      (ring_restart),
      .burst_valid       (burst_valid),
      .burst_ready       (burst_ready),
      .burst             (burst),
      .desc_valid        (desc_out_valid),
      .desc              (desc_out),
      .staging_read      (staging_read),
      .staging_read_addr (staging_read_addr),
      .staging_rdata     (staging_rdata),
      .block_retire_valid(block_retire_valid),
      .block_retire      (block_retire),
      .desc_retire_valid (desc_retire_valid),
      .desc_retire_ring  (desc_retire_ring),
      .desc_retire_count (desc_retire_count),
      .ring_bursts_busy  (ring_bursts_busy),
      .ring_irq          (ring_irq),
      .ring_irq_clear    (ring_irq_clear),
      .bus_error         (bus_error),
      .m_host_awid       (m_host_awid),
      .m_host_awaddr     (m_host_awaddr),
      .m_host_awlen      (m_host_awlen),
      .m_host_awsize     (m_host_awsize),
      .m_host_awburst    (m_host_awburst),
      .m_host_awvalid    (m_host_awvalid),
      .m_host_awready    (m_host_awready),
      .m_host_wdata      (m_host_wdata),
      .m_host_wstrb      (m_host_wstrb),
      .m_host_wlast      (m_host_wlast),
      .m_host_wvalid     (m_host_wvalid),
      .m_host_wready     (m_host_wready),
      .m_host_bid        (m_host_bid),
      .m_host_bresp      (m_host_bresp),
      .m_host_bvalid     (m_host_bvalid),
      .m_host_bready     (m_host_bready)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert ((NR & (NR - 1)) == 0)
    else $fatal(1, "%m: ring count %0d is not a power of two", NR);
  end

  // An enable on its way to the ring has already cleared IDLE
  for (genvar index = 0; index < NR; index++) begin : g_ring_checks
    idle_clear_while_enable_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        (enable_in_q[index] || enable_q[index]) |-> !ring_status[index].idle)
    else $error("%m: ring %0d reports IDLE with an enable pending", index);
  end
`endif

endmodule
