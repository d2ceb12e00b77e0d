// =============================================================================
// jm_verdict.sv : per-port reordering, post-discard and trailers
// =============================================================================

module jm_verdict
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG           = JM_CFG_FULL,
    parameter type     msg_t         = verdict_msg_t,
    parameter type     capture_t     = capture_req_t,
    parameter type     release_req_t = release_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,

    // Verdicts from the engines
    input  logic         [CFG.num_engines-1:0]           verdict_valid,
    output logic         [CFG.num_engines-1:0]           verdict_ready,
    input  msg_t         [CFG.num_engines-1:0]           verdict,

    // Verdicts of packets that ended without a thread
    input  logic                                         error_valid,
    output logic                                         error_ready,
    input  msg_t                                         error,

    // Kept packets toward capture
    output logic         [CAPTURE_LANES-1:0]             capture_valid,
    input  logic         [CAPTURE_LANES-1:0]             capture_ready,
    output capture_t     [CAPTURE_LANES-1:0]             capture,

    // Dropped packets back to the packet buffer
    output logic         [CAPTURE_LANES-1:0]             release_valid,
    input  logic         [CAPTURE_LANES-1:0]             release_ready,
    output release_req_t [CAPTURE_LANES-1:0]             release_req
);

endmodule
