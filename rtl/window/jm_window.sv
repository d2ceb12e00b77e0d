// =============================================================================
// jm_window.sv : per-thread data windows and packet prefetch
// =============================================================================

module jm_window
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG    = JM_CFG_FULL,
    parameter type     read_t = buf_read_t
) (
    input  logic                clk,
    input  logic                rst_n,

    // Packet buffer reads
    output logic                read_valid,
    input  logic                read_ready,
    output read_t               read_req,
    input  logic                read_data_valid,
    input  logic   [BEAT_W-1:0] read_data
);

endmodule
