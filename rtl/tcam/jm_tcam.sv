// =============================================================================
// jm_tcam.sv : ternary program store with four search ports
// =============================================================================

module jm_tcam
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG      = JM_CFG_FULL,
    parameter type     key_t    = search_key_t,
    parameter type     result_t = action_t,
    parameter type     update_t = entry_update_t
) (
    input  logic                                              clk,
    input  logic                                              rst_n,

    // Search ports, one per engine, one key per cycle each
    input  logic    [CFG.num_engines-1:0]                     search_valid,
    input  key_t    [CFG.num_engines-1:0]                     search_key,
    input  thread_t [CFG.num_engines-1:0]                     search_tag,
    output logic                                              search_hold,

    // Results at a fixed latency, in order per port
    output logic    [CFG.num_engines-1:0]                     result_valid,
    output thread_t [CFG.num_engines-1:0]                     result_tag,
    output logic    [CFG.num_engines-1:0]                     result_hit,
    output logic    [CFG.num_engines-1:0][ENTRY_W-1:0]        result_index,
    output result_t [CFG.num_engines-1:0]                     result_action,

    // Entry updates
    input  logic                                              update_valid,
    output logic                                              update_ready,
    input  update_t                                           update,
    output logic                                              update_done,

    // Retire barrier
    input  logic                                              barrier_request,
    input  logic    [CFG.num_engines*CFG.threads_per_engine-1:0] thread_busy,
    output logic                                              barrier_busy,
    output logic                                              barrier_done
);

endmodule
