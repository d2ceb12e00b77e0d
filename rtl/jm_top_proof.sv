// =============================================================================
// jm_top_proof.sv : proof-size configuration of the block
// =============================================================================

module jm_top_proof
  import jm_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic [JM_CFG_PROOF.num_ports-1:0]                s_axis_tvalid,
    output logic [JM_CFG_PROOF.num_ports-1:0]                s_axis_tready,
    input  logic [JM_CFG_PROOF.num_ports-1:0][BEAT_W-1:0]     s_axis_tdata,
    input  logic [JM_CFG_PROOF.num_ports-1:0][BEAT_BYTES-1:0] s_axis_tkeep,
    input  logic [JM_CFG_PROOF.num_ports-1:0]                s_axis_tlast,
    input  logic [JM_CFG_PROOF.num_ports-1:0][TIME_W:0]       s_axis_tuser,
    output logic [MEM_ID_W-1:0]                              m_mem_awid,
    output logic [AXI_ADDR_W-1:0]                            m_mem_awaddr,
    output logic [7:0]                                       m_mem_awlen,
    output logic [2:0]                                       m_mem_awsize,
    output logic [1:0]                                       m_mem_awburst,
    output logic                                             m_mem_awvalid,
    input  logic                                             m_mem_awready,
    output logic [AXI_DATA_W-1:0]                            m_mem_wdata,
    output logic [AXI_DATA_W/8-1:0]                          m_mem_wstrb,
    output logic                                             m_mem_wlast,
    output logic                                             m_mem_wvalid,
    input  logic                                             m_mem_wready,
    input  logic [MEM_ID_W-1:0]                              m_mem_bid,
    input  logic [1:0]                                       m_mem_bresp,
    input  logic                                             m_mem_bvalid,
    output logic                                             m_mem_bready,
    output logic [MEM_ID_W-1:0]                              m_mem_arid,
    output logic [AXI_ADDR_W-1:0]                            m_mem_araddr,
    output logic [7:0]                                       m_mem_arlen,
    output logic [2:0]                                       m_mem_arsize,
    output logic [1:0]                                       m_mem_arburst,
    output logic                                             m_mem_arvalid,
    input  logic                                             m_mem_arready,
    input  logic [MEM_ID_W-1:0]                              m_mem_rid,
    input  logic [AXI_DATA_W-1:0]                            m_mem_rdata,
    input  logic [1:0]                                       m_mem_rresp,
    input  logic                                             m_mem_rlast,
    input  logic                                             m_mem_rvalid,
    output logic                                             m_mem_rready,
    output logic [HOST_ID_W-1:0]                             m_host_awid,
    output logic [AXI_ADDR_W-1:0]                            m_host_awaddr,
    output logic [7:0]                                       m_host_awlen,
    output logic [2:0]                                       m_host_awsize,
    output logic [1:0]                                       m_host_awburst,
    output logic                                             m_host_awvalid,
    input  logic                                             m_host_awready,
    output logic [AXI_DATA_W-1:0]                            m_host_wdata,
    output logic [AXI_DATA_W/8-1:0]                          m_host_wstrb,
    output logic                                             m_host_wlast,
    output logic                                             m_host_wvalid,
    input  logic                                             m_host_wready,
    input  logic [HOST_ID_W-1:0]                             m_host_bid,
    input  logic [1:0]                                       m_host_bresp,
    input  logic                                             m_host_bvalid,
    output logic                                             m_host_bready,
    input  logic [CSR_ADDR_W-1:0]                            s_csr_awaddr,
    input  logic                                             s_csr_awvalid,
    output logic                                             s_csr_awready,
    input  logic [CSR_DATA_W-1:0]                            s_csr_wdata,
    input  logic [CSR_DATA_W/8-1:0]                          s_csr_wstrb,
    input  logic                                             s_csr_wvalid,
    output logic                                             s_csr_wready,
    output logic [1:0]                                       s_csr_bresp,
    output logic                                             s_csr_bvalid,
    input  logic                                             s_csr_bready,
    input  logic [CSR_ADDR_W-1:0]                            s_csr_araddr,
    input  logic                                             s_csr_arvalid,
    output logic                                             s_csr_arready,
    output logic [CSR_DATA_W-1:0]                            s_csr_rdata,
    output logic [1:0]                                       s_csr_rresp,
    output logic                                             s_csr_rvalid,
    input  logic                                             s_csr_rready,
    output logic [JM_CFG_PROOF.num_rings-1:0]                irq_ring,
    output logic                                             irq_block
);

  jm_top #(
      .CFG(JM_CFG_PROOF)
  ) u_top (
      .*
  );

endmodule
