// =============================================================================
// jm_csr.sv : AXI4-Lite registers, program load and statistics
// =============================================================================

module jm_csr
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG      = JM_CFG_FULL,
    parameter type     update_t = entry_update_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,

    // AXI4-Lite slave
    input  logic             [CSR_ADDR_W-1:0]            s_csr_awaddr,
    input  logic                                         s_csr_awvalid,
    output logic                                         s_csr_awready,
    input  logic             [CSR_DATA_W-1:0]            s_csr_wdata,
    input  logic             [CSR_DATA_W/8-1:0]          s_csr_wstrb,
    input  logic                                         s_csr_wvalid,
    output logic                                         s_csr_wready,
    output logic             [1:0]                       s_csr_bresp,
    output logic                                         s_csr_bvalid,
    input  logic                                         s_csr_bready,
    input  logic             [CSR_ADDR_W-1:0]            s_csr_araddr,
    input  logic                                         s_csr_arvalid,
    output logic                                         s_csr_arready,
    output logic             [CSR_DATA_W-1:0]            s_csr_rdata,
    output logic             [1:0]                       s_csr_rresp,
    output logic                                         s_csr_rvalid,
    input  logic                                         s_csr_rready,

    // Configuration
    output block_cfg_t                                   cfg,
    output class_start_t     [CFG.num_classes-1:0]       class_start,
    output reg_t             [NUM_SHARED_GLOBALS-1:0]    shared_globals,
    output time_t                                        block_time,

    // Program store
    output logic                                         update_valid,
    input  logic                                         update_ready,
    output update_t                                      update,
    input  logic                                         update_done,
    output logic                                         barrier_request,
    input  logic                                         barrier_busy,
    input  logic                                         barrier_done,

    // Flow table commands
    output logic                                         table_clear,
    output logic                                         cache_flush,
    input  logic                                         clear_busy,
    input  logic                                         clear_done,
    input  logic                                         flush_busy,
    input  logic                                         flush_done,

    // Capture rings
    output ring_cfg_t        [CFG.num_rings-1:0]         ring_cfg,
    input  ring_status_t     [CFG.num_rings-1:0]         ring_status,
    input  logic             [CFG.num_rings-1:0]         ring_irq,
    output logic             [CFG.num_rings-1:0]         ring_irq_clear,

    // Statistics events
    input  port_stats_t      [CFG.num_ports-1:0]         port_stats,
    input  engine_stats_t    [CFG.num_engines-1:0]       engine_stats,
    input  slice_stats_t     [CFG.num_slices-1:0]        slice_stats,
    input  ring_stats_t      [CFG.num_rings-1:0]         ring_stats,
    input  misc_stats_t                                  misc_stats,
    input  logic                                         flow_bus_error,
    input  logic                                         host_bus_error,

    // Block interrupt
    output logic                                         irq_block
);

endmodule
