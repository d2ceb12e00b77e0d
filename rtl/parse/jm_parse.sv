// =============================================================================
// jm_parse.sv : header parsers and arrival-ordered slice queues
// =============================================================================

module jm_parse
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG   = JM_CFG_FULL,
    parameter type     end_t = frame_end_t,
    parameter type     req_t = lookup_req_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,

    // From ingress
    input  logic         [CFG.num_ports-1:0]       header_valid,
    input  header_beat_t [CFG.num_ports-1:0]       header,
    input  logic         [CFG.num_ports-1:0]       frame_end_valid,
    input  end_t         [CFG.num_ports-1:0]       frame_end,

    // Flow lookups, one queue head per slice
    output logic         [CFG.num_slices-1:0]      lookup_valid,
    input  logic         [CFG.num_slices-1:0]      lookup_ready,
    output req_t         [CFG.num_slices-1:0]      lookup,

    // Packets without a flow, per port
    output logic         [CFG.num_ports-1:0]       bypass_valid,
    input  logic         [CFG.num_ports-1:0]       bypass_ready,
    output pkt_t         [CFG.num_ports-1:0]       bypass,

    // Oldest arrival not yet looked up, per slice
    output logic         [CFG.num_slices-1:0]      oldest_valid,
    output time_t        [CFG.num_slices-1:0]      oldest_time
);

endmodule
