// =============================================================================
// jm_engine.sv : sixteen threads, search issue, ALU and actions
// =============================================================================

module jm_engine
  import jm_pkg::*;
#(
    parameter jm_cfg_t     CFG       = JM_CFG_FULL,
    parameter int unsigned ENGINE    = 0,
    parameter type         handoff_in_t = handoff_t,
    parameter type         retire_out_t = retire_t,
    parameter type         verdict_t_   = verdict_msg_t,
    parameter type         read_t    = buf_read_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,

    // Configuration
    input  block_cfg_t                               cfg,
    input  class_start_t [CFG.num_classes-1:0]       class_start,
    input  reg_t         [NUM_SHARED_GLOBALS-1:0]    shared_globals,

    // Packets from dispatch
    input  logic                                     handoff_valid,
    output logic                                     handoff_ready,
    input  handoff_in_t                              handoff,

    // Program store search port
    output logic                                     search_valid,
    output search_key_t                              search_key,
    output thread_t                                  search_tag,
    input  logic                                     search_hold,
    input  logic                                     result_valid,
    input  thread_t                                  result_tag,
    input  logic                                     result_hit,
    input  logic         [ENTRY_W-1:0]               result_index,
    input  action_t                                  result_action,

    // Packet buffer reads for the window
    output logic                                     read_valid,
    input  logic                                     read_ready,
    output read_t                                    read_req,
    input  logic                                     read_data_valid,
    input  logic         [BEAT_W-1:0]                read_data,

    // Retirement
    output logic                                     retire_valid,
    input  logic                                     retire_ready,
    output retire_out_t                              retire,
    output logic                                     verdict_valid,
    input  logic                                     verdict_ready,
    output verdict_t_                                verdict,

    // Event records
    output logic                                     event_valid,
    input  logic                                     event_ready,
    output event_record_t                            event_record,

    // Status
    output logic         [CFG.threads_per_engine-1:0] thread_busy,
    output engine_stats_t                            stats
);

endmodule
