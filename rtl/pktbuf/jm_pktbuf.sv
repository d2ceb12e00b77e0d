// =============================================================================
// jm_pktbuf.sv : packet data banks, cell lists and releases
// =============================================================================

module jm_pktbuf
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG       = JM_CFG_FULL,
    parameter type     write_t   = buf_write_t,
    parameter type     list_t    = cell_list_write_t,
    parameter type     read_t    = buf_read_t,
    parameter type     pair_t    = buf_pair_read_t,
    parameter type     release_req_t = release_t
) (
    input  logic                                          clk,
    input  logic                                          rst_n,

    // Ingress beat writes
    input  logic         [CFG.num_ports-1:0]              write_valid,
    output logic         [CFG.num_ports-1:0]              write_ready,
    input  write_t       [CFG.num_ports-1:0]              write_data,

    // Cell list writes
    input  logic         [CFG.num_ports-1:0]              cell_list_valid,
    input  list_t        [CFG.num_ports-1:0]              cell_list,

    // Window reads, one port per engine, data in request order
    input  logic         [CFG.num_engines-1:0]            read_valid,
    output logic         [CFG.num_engines-1:0]            read_ready,
    input  read_t        [CFG.num_engines-1:0]            read_req,
    output logic         [CFG.num_engines-1:0]            read_data_valid,
    output logic         [CFG.num_engines-1:0][BEAT_W-1:0] read_data,

    // Capture reads of two adjacent beats
    input  logic                                          capture_valid,
    output logic                                          capture_ready,
    input  pair_t                                         capture_req,
    output logic                                          capture_data_valid,
    output logic         [2*BEAT_W-1:0]                   capture_data,

    // Packet releases
    input  logic         [RELEASE_PORTS-1:0]              release_valid,
    output logic         [RELEASE_PORTS-1:0]              release_ready,
    input  release_req_t [RELEASE_PORTS-1:0]              release_req,

    // Cells and packet IDs back to ingress
    output logic         [FREE_LANES-1:0]                 cell_free_valid,
    input  logic         [FREE_LANES-1:0]                 cell_free_ready,
    output cell_t        [FREE_LANES-1:0]                 cell_free,
    output logic         [FREE_LANES-1:0]                 id_free_valid,
    input  logic         [FREE_LANES-1:0]                 id_free_ready,
    output pkt_id_t      [FREE_LANES-1:0]                 id_free
);

endmodule
