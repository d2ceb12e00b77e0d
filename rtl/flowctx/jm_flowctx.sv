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
    input  logic                                         clk,
    input  logic                                         rst_n,

    // Configuration and commands
    input  block_cfg_t                                   cfg,
    input  class_start_t [CFG.num_classes-1:0]           class_start,
    input  time_t                                        block_time,
    input  logic                                         table_clear,
    input  logic                                         cache_flush,
    output logic                                         clear_busy,
    output logic                                         clear_done,
    output logic                                         flush_busy,
    output logic                                         flush_done,

    // Lookups from the slice queues
    input  logic         [CFG.num_slices-1:0]            lookup_valid,
    output logic         [CFG.num_slices-1:0]            lookup_ready,
    input  req_t         [CFG.num_slices-1:0]            lookup,
    input  logic         [CFG.num_slices-1:0]            oldest_valid,
    input  time_t        [CFG.num_slices-1:0]            oldest_time,

    // Packets attached to lines, and line events, toward dispatch
    output logic         [CFG.num_slices-1:0]            result_valid,
    input  logic         [CFG.num_slices-1:0]            result_ready,
    output resp_t        [CFG.num_slices-1:0]            result,
    output logic         [CFG.num_slices-1:0]            line_event_valid,
    input  logic         [CFG.num_slices-1:0]            line_event_ready,
    output line_event_t  [CFG.num_slices-1:0]            line_event,

    // Context reads at hand-off, responses in request order per slice
    input  logic         [CFG.num_slices-1:0]            context_req_valid,
    output logic         [CFG.num_slices-1:0]            context_req_ready,
    input  ctx_req_t     [CFG.num_slices-1:0]            context_req,
    output logic         [CFG.num_slices-1:0]            context_resp_valid,
    output ctx_resp_t    [CFG.num_slices-1:0]            context_resp,

    // Context writes at retirement
    input  logic         [CFG.num_slices-1:0]            context_write_valid,
    output logic         [CFG.num_slices-1:0]            context_write_ready,
    input  ctx_wr_t      [CFG.num_slices-1:0]            context_write,

    // Flow-end records
    output logic                                         flow_end_valid,
    input  logic                                         flow_end_ready,
    output flow_end_record_t                             flow_end,

    // Flow memory AXI4 master
    output logic         [MEM_ID_W-1:0]                  m_mem_awid,
    output logic         [AXI_ADDR_W-1:0]                m_mem_awaddr,
    output logic         [7:0]                           m_mem_awlen,
    output logic         [2:0]                           m_mem_awsize,
    output logic         [1:0]                           m_mem_awburst,
    output logic                                         m_mem_awvalid,
    input  logic                                         m_mem_awready,
    output logic         [AXI_DATA_W-1:0]                m_mem_wdata,
    output logic         [AXI_DATA_W/8-1:0]              m_mem_wstrb,
    output logic                                         m_mem_wlast,
    output logic                                         m_mem_wvalid,
    input  logic                                         m_mem_wready,
    input  logic         [MEM_ID_W-1:0]                  m_mem_bid,
    input  logic         [1:0]                           m_mem_bresp,
    input  logic                                         m_mem_bvalid,
    output logic                                         m_mem_bready,
    output logic         [MEM_ID_W-1:0]                  m_mem_arid,
    output logic         [AXI_ADDR_W-1:0]                m_mem_araddr,
    output logic         [7:0]                           m_mem_arlen,
    output logic         [2:0]                           m_mem_arsize,
    output logic         [1:0]                           m_mem_arburst,
    output logic                                         m_mem_arvalid,
    input  logic                                         m_mem_arready,
    input  logic         [MEM_ID_W-1:0]                  m_mem_rid,
    input  logic         [AXI_DATA_W-1:0]                m_mem_rdata,
    input  logic         [1:0]                           m_mem_rresp,
    input  logic                                         m_mem_rlast,
    input  logic                                         m_mem_rvalid,
    output logic                                         m_mem_rready,

    // Statistics
    output slice_stats_t [CFG.num_slices-1:0]            stats,
    output logic                                         bus_error
);

endmodule
