// =============================================================================
// tb_top.sv : top-level testbench for jm_top
// =============================================================================

module tb_top;
  timeunit 1ps; timeprecision 1ps;
  import jm_pkg::*;
  import jm_model_pkg::*;
  import jm_tb_pkg::*;

  localparam jm_cfg_t CFG = JM_CFG_FULL;
  localparam int unsigned NP = CFG.num_ports;

  // ===========================================================================
  // Clock, about 480 MHz
  // ===========================================================================

  logic clk = 1'b0;

  always begin
    #1042 clk = 1'b1;
    #1041 clk = 1'b0;
  end

  // ===========================================================================
  // Bus models
  // ===========================================================================

  jm_axis_if axis[NP] (clk);
  jm_axi_if #(.ID_W(8)) memory_if (clk);
  jm_axi_if #(.ID_W(8)) host_if (clk);
  jm_axil_if csr_if (clk);
  jm_ctrl_if ctrl_if (clk);

  logic [NP-1:0]                  s_axis_tvalid;
  logic [NP-1:0]                  s_axis_tready;
  logic [NP-1:0][BEAT_W-1:0]      s_axis_tdata;
  logic [NP-1:0][BEAT_BYTES-1:0]  s_axis_tkeep;
  logic [NP-1:0]                  s_axis_tlast;
  logic [NP-1:0][TIME_W:0]        s_axis_tuser;
  logic [HOST_ID_W-1:0]           host_awid;
  logic [HOST_ID_W-1:0]           host_bid;

  for (genvar p = 0; p < NP; p++) begin : g_port
    assign s_axis_tvalid[p] = axis[p].tvalid;
    assign s_axis_tdata[p]  = axis[p].tdata;
    assign s_axis_tkeep[p]  = axis[p].tkeep;
    assign s_axis_tlast[p]  = axis[p].tlast;
    assign s_axis_tuser[p]  = axis[p].tuser;
    assign axis[p].tready   = s_axis_tready[p];
  end

  assign host_if.awid    = {2'b00, host_awid};
  assign host_bid        = host_if.bid[HOST_ID_W-1:0];
  assign host_if.arvalid = 1'b0;
  assign host_if.arid    = '0;
  assign host_if.araddr  = '0;
  assign host_if.arlen   = '0;
  assign host_if.arsize  = '0;
  assign host_if.arburst = '0;
  assign host_if.rready  = 1'b0;

  // ===========================================================================
  // Design
  // ===========================================================================

  jm_top #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (ctrl_if.rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .m_mem_awid    (memory_if.awid),
      .m_mem_awaddr  (memory_if.awaddr),
      .m_mem_awlen   (memory_if.awlen),
      .m_mem_awsize  (memory_if.awsize),
      .m_mem_awburst (memory_if.awburst),
      .m_mem_awvalid (memory_if.awvalid),
      .m_mem_awready (memory_if.awready),
      .m_mem_wdata   (memory_if.wdata),
      .m_mem_wstrb   (memory_if.wstrb),
      .m_mem_wlast   (memory_if.wlast),
      .m_mem_wvalid  (memory_if.wvalid),
      .m_mem_wready  (memory_if.wready),
      .m_mem_bid     (memory_if.bid),
      .m_mem_bresp   (memory_if.bresp),
      .m_mem_bvalid  (memory_if.bvalid),
      .m_mem_bready  (memory_if.bready),
      .m_mem_arid    (memory_if.arid),
      .m_mem_araddr  (memory_if.araddr),
      .m_mem_arlen   (memory_if.arlen),
      .m_mem_arsize  (memory_if.arsize),
      .m_mem_arburst (memory_if.arburst),
      .m_mem_arvalid (memory_if.arvalid),
      .m_mem_arready (memory_if.arready),
      .m_mem_rid     (memory_if.rid),
      .m_mem_rdata   (memory_if.rdata),
      .m_mem_rresp   (memory_if.rresp),
      .m_mem_rlast   (memory_if.rlast),
      .m_mem_rvalid  (memory_if.rvalid),
      .m_mem_rready  (memory_if.rready),
      .m_host_awid   (host_awid),
      .m_host_awaddr (host_if.awaddr),
      .m_host_awlen  (host_if.awlen),
      .m_host_awsize (host_if.awsize),
      .m_host_awburst(host_if.awburst),
      .m_host_awvalid(host_if.awvalid),
      .m_host_awready(host_if.awready),
      .m_host_wdata  (host_if.wdata),
      .m_host_wstrb  (host_if.wstrb),
      .m_host_wlast  (host_if.wlast),
      .m_host_wvalid (host_if.wvalid),
      .m_host_wready (host_if.wready),
      .m_host_bid    (host_bid),
      .m_host_bresp  (host_if.bresp),
      .m_host_bvalid (host_if.bvalid),
      .m_host_bready (host_if.bready),
      .s_csr_awaddr  (csr_if.awaddr),
      .s_csr_awvalid (csr_if.awvalid),
      .s_csr_awready (csr_if.awready),
      .s_csr_wdata   (csr_if.wdata),
      .s_csr_wstrb   (csr_if.wstrb),
      .s_csr_wvalid  (csr_if.wvalid),
      .s_csr_wready  (csr_if.wready),
      .s_csr_bresp   (csr_if.bresp),
      .s_csr_bvalid  (csr_if.bvalid),
      .s_csr_bready  (csr_if.bready),
      .s_csr_araddr  (csr_if.araddr),
      .s_csr_arvalid (csr_if.arvalid),
      .s_csr_arready (csr_if.arready),
      .s_csr_rdata   (csr_if.rdata),
      .s_csr_rresp   (csr_if.rresp),
      .s_csr_rvalid  (csr_if.rvalid),
      .s_csr_rready  (csr_if.rready),
      .irq_ring      (ctrl_if.irq_ring),
      .irq_block     (ctrl_if.irq_block)
  );

  // Search times at the program store pins, for the far-seek measurement
  bind jm_tcam jm_tb_search_probe #(
      .ENGINES(4)
  ) u_search_probe (
      .clk          (clk),
      .rst_n        (rst_n),
      .search_valid (search_valid),
      .search_key   (search_key),
      .search_tag   (search_tag),
      .search_hold  (search_hold),
      .result_valid (result_valid),
      .result_tag   (result_tag),
      .result_hit   (result_hit),
      .result_action(result_action)
  );

  // Window reads and bank writes at the packet buffer pins
  bind jm_pktbuf jm_tb_bank_probe #(
      .CFG(CFG)
  ) u_bank_probe (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_valid    (write_valid),
      .write_ready    (write_ready),
      .write_data     (write_data),
      .read_valid     (read_valid),
      .read_ready     (read_ready),
      .read_data_valid(read_data_valid),
      .cell_free_valid(cell_free_valid),
      .cell_free_ready(cell_free_ready),
      .cell_free      (cell_free)
  );

  // ===========================================================================
  // Test
  // ===========================================================================

  // Reset check
  // The units' registers take reset only on a falling edge of the
  // synchronized reset. Without one they keep their start values up to the
  // first clock edge, which passes unseen unless an assertion happens to
  // sample an out-of-range value there.
`ifndef JM_NETLIST
  bit reset_fell = 1'b0;

  always @(negedge u_dut.block_rst_n) reset_fell = 1'b1;

  initial begin
    @(posedge clk);
    jm_report::check(reset_fell, "synchronized reset did not fall before the first clock edge");
  end
`endif

  initial begin
    virtual jm_axis_if ports[4];
    jm_env             env;
    jm_tests           tests;
    string             name;
    int                seed;
    int                failures;

    name = "smoke";
    seed = 1;
    // Reset falls after time zero so that every register sees the edge. The
    // synchronized reset is held released until then, because a two-state
    // start value of 0 gives the registers behind it no falling edge, and they
    // would keep their start values until the first clock edge. A netlist run
    // starts from unknown values, which fall to 0 as an edge.
`ifndef JM_NETLIST
    force u_dut.block_rst_n = 1'b1;
`endif
    ctrl_if.rst_n = 1'b1;
    #1 ctrl_if.rst_n = 1'b0;
`ifndef JM_NETLIST
    release u_dut.block_rst_n;
`endif
    void'($value$plusargs("TEST=%s", name));
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(seed);

    failures = model_selftest();
    if (failures != 0) begin
      $display("FAIL: reference model self-test (%0d checks)", failures);
      $finish;
    end

    ports[0] = axis[0];
    ports[1] = axis[1];
    ports[2] = axis[2];
    ports[3] = axis[3];
    env = new(ports, memory_if, host_if, csr_if, ctrl_if);
    void'($value$plusargs("OUTDIR=%s", env.out_dir));
    jm_report::verbose = $test$plusargs("VERBOSE");
    tests = new(env);
    env.start();
    repeat (20) @(posedge clk);
    ctrl_if.rst_n <= 1'b1;
    $display("TEST %s seed %0d", name, seed);
    tests.run(name);
  end
endmodule
