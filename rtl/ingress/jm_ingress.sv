// =============================================================================
// jm_ingress.sv : MAC ports, cell segmentation and free lists
// =============================================================================

module jm_ingress
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG     = JM_CFG_FULL,
    parameter type     write_t = buf_write_t,
    parameter type     list_t  = cell_list_write_t,
    parameter type     end_t   = frame_end_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,

    // Control
    input  logic                                         enable,
    input  time_t                                        block_time,

    // AXI4-Stream receive
    input  logic        [CFG.num_ports-1:0]              s_axis_tvalid,
    output logic        [CFG.num_ports-1:0]              s_axis_tready,
    input  logic        [CFG.num_ports-1:0][BEAT_W-1:0]  s_axis_tdata,
    input  logic        [CFG.num_ports-1:0][BEAT_BYTES-1:0] s_axis_tkeep,
    input  logic        [CFG.num_ports-1:0]              s_axis_tlast,
    input  logic        [CFG.num_ports-1:0][TIME_W:0]    s_axis_tuser,

    // Beat writes into the packet buffer
    output logic        [CFG.num_ports-1:0]              write_valid,
    input  logic        [CFG.num_ports-1:0]              write_ready,
    output write_t      [CFG.num_ports-1:0]              write_data,

    // Cell list writes, always accepted
    output logic        [CFG.num_ports-1:0]              cell_list_valid,
    output list_t       [CFG.num_ports-1:0]              cell_list,

    // Header beats and frame ends toward the parser
    output logic        [CFG.num_ports-1:0]              header_valid,
    output header_beat_t [CFG.num_ports-1:0]             header,
    output logic        [CFG.num_ports-1:0]              frame_end_valid,
    output end_t        [CFG.num_ports-1:0]              frame_end,

    // Returned cells and packet IDs
    input  logic        [FREE_LANES-1:0]                 cell_free_valid,
    output logic        [FREE_LANES-1:0]                 cell_free_ready,
    input  cell_t       [FREE_LANES-1:0]                 cell_free,
    input  logic        [FREE_LANES-1:0]                 id_free_valid,
    output logic        [FREE_LANES-1:0]                 id_free_ready,
    input  pkt_id_t     [FREE_LANES-1:0]                 id_free,

    // Statistics
    output port_stats_t [CFG.num_ports-1:0]              stats
);

endmodule
