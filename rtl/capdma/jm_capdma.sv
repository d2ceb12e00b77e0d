// =============================================================================
// jm_capdma.sv : capture rings, staging blocks and host writes
// =============================================================================

module jm_capdma
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG           = JM_CFG_FULL,
    parameter type     capture_t     = capture_req_t,
    parameter type     pair_t        = buf_pair_read_t,
    parameter type     release_req_t = release_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,

    // Configuration and ring state
    input  block_cfg_t                                   cfg,
    input  ring_cfg_t        [CFG.num_rings-1:0]         ring_cfg,
    output ring_status_t     [CFG.num_rings-1:0]         ring_status,
    output logic             [CFG.num_rings-1:0]         ring_irq,
    input  logic             [CFG.num_rings-1:0]         ring_irq_clear,

    // Kept packets
    input  logic             [CAPTURE_LANES-1:0]         capture_valid,
    output logic             [CAPTURE_LANES-1:0]         capture_ready,
    input  capture_t         [CAPTURE_LANES-1:0]         capture,

    // Packet buffer reads
    output logic                                         read_valid,
    input  logic                                         read_ready,
    output pair_t                                        read_req,
    input  logic                                         read_data_valid,
    input  logic             [2*BEAT_W-1:0]              read_data,

    // Copied or refused packets back to the packet buffer
    output logic             [CAPTURE_LANES-1:0]         release_valid,
    input  logic             [CAPTURE_LANES-1:0]         release_ready,
    output release_req_t     [CAPTURE_LANES-1:0]         release_req,

    // Event and flow-end records
    input  logic             [CFG.num_engines-1:0]       event_valid,
    output logic             [CFG.num_engines-1:0]       event_ready,
    input  event_record_t    [CFG.num_engines-1:0]       event_record,
    input  logic                                         flow_end_valid,
    output logic                                         flow_end_ready,
    input  flow_end_record_t                             flow_end,

    // Host AXI4 master, writes only
    output logic             [HOST_ID_W-1:0]             m_host_awid,
    output logic             [AXI_ADDR_W-1:0]            m_host_awaddr,
    output logic             [7:0]                       m_host_awlen,
    output logic             [2:0]                       m_host_awsize,
    output logic             [1:0]                       m_host_awburst,
    output logic                                         m_host_awvalid,
    input  logic                                         m_host_awready,
    output logic             [AXI_DATA_W-1:0]            m_host_wdata,
    output logic             [AXI_DATA_W/8-1:0]          m_host_wstrb,
    output logic                                         m_host_wlast,
    output logic                                         m_host_wvalid,
    input  logic                                         m_host_wready,
    input  logic             [HOST_ID_W-1:0]             m_host_bid,
    input  logic             [1:0]                       m_host_bresp,
    input  logic                                         m_host_bvalid,
    output logic                                         m_host_bready,

    // Statistics
    output ring_stats_t      [CFG.num_rings-1:0]         stats,
    output logic                                         bus_error
);

endmodule
