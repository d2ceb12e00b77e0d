// =============================================================================
// jm_dispatch.sv : flow locks, waiting lists and thread hand-off
// =============================================================================

module jm_dispatch
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG          = JM_CFG_FULL,
    parameter type     resp_t       = lookup_resp_t,
    parameter type     handoff_out_t = handoff_t,
    parameter type     retire_in_t  = retire_t,
    parameter type     verdict_t_   = verdict_msg_t
) (
    input  logic                                          clk,
    input  logic                                          rst_n,

    // Configuration
    input  block_cfg_t                                    cfg,

    // Packets attached to lines, and line events
    input  logic           [CFG.num_slices-1:0]           lookup_valid,
    output logic           [CFG.num_slices-1:0]           lookup_ready,
    input  resp_t          [CFG.num_slices-1:0]           lookup,
    input  logic           [CFG.num_slices-1:0]           line_event_valid,
    output logic           [CFG.num_slices-1:0]           line_event_ready,
    input  line_event_t    [CFG.num_slices-1:0]           line_event,

    // Packets without a flow
    input  logic           [CFG.num_ports-1:0]            bypass_valid,
    output logic           [CFG.num_ports-1:0]            bypass_ready,
    input  pkt_t           [CFG.num_ports-1:0]            bypass,

    // Context reads and writes, per slice
    output logic           [CFG.num_slices-1:0]           context_req_valid,
    input  logic           [CFG.num_slices-1:0]           context_req_ready,
    output context_req_t   [CFG.num_slices-1:0]           context_req,
    input  logic           [CFG.num_slices-1:0]           context_resp_valid,
    input  context_resp_t  [CFG.num_slices-1:0]           context_resp,
    output logic           [CFG.num_slices-1:0]           context_write_valid,
    input  logic           [CFG.num_slices-1:0]           context_write_ready,
    output context_write_t [CFG.num_slices-1:0]           context_write,

    // Hand-off and retirement, per engine
    output logic           [CFG.num_engines-1:0]          handoff_valid,
    input  logic           [CFG.num_engines-1:0]          handoff_ready,
    output handoff_out_t   [CFG.num_engines-1:0]          handoff,
    input  logic           [CFG.num_engines-1:0]          retire_valid,
    output logic           [CFG.num_engines-1:0]          retire_ready,
    input  retire_in_t     [CFG.num_engines-1:0]          retire,

    // Verdicts of packets that end without a thread
    output logic                                          error_valid,
    input  logic                                          error_ready,
    output verdict_t_                                     error,

    // Statistics
    output logic                                          stat_fill_error,
    output logic                                          stat_no_flow
);

endmodule
