// =============================================================================
// jm_tb_if.sv : testbench bus interfaces
// =============================================================================

// -----------------------------------------------------------------------------
// AXI4-Stream ingress port
// -----------------------------------------------------------------------------

interface jm_axis_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [255:0] tdata;
  logic [31:0]  tkeep;
  logic         tlast;
  logic [64:0]  tuser;

  clocking driver @(posedge clk);
    default input #1step output #0;
    output tvalid, tdata, tkeep, tlast, tuser;
    input tready;
  endclocking

  clocking monitor @(posedge clk);
    default input #1step;
    input tvalid, tready, tdata, tkeep, tlast, tuser;
  endclocking
endinterface

// -----------------------------------------------------------------------------
// AXI4 slave side, 512-bit data
// -----------------------------------------------------------------------------

interface jm_axi_if #(
    parameter int unsigned ID_W = 8
) (
    input logic clk
);
  logic [ID_W-1:0] awid;
  logic [63:0]     awaddr;
  logic [7:0]      awlen;
  logic [2:0]      awsize;
  logic [1:0]      awburst;
  logic            awvalid;
  logic            awready;
  logic [511:0]    wdata;
  logic [63:0]     wstrb;
  logic            wlast;
  logic            wvalid;
  logic            wready;
  logic [ID_W-1:0] bid;
  logic [1:0]      bresp;
  logic            bvalid;
  logic            bready;
  logic [ID_W-1:0] arid;
  logic [63:0]     araddr;
  logic [7:0]      arlen;
  logic [2:0]      arsize;
  logic [1:0]      arburst;
  logic            arvalid;
  logic            arready;
  logic [ID_W-1:0] rid;
  logic [511:0]    rdata;
  logic [1:0]      rresp;
  logic            rlast;
  logic            rvalid;
  logic            rready;

  clocking slave @(posedge clk);
    default input #1step output #0;
    input awid, awaddr, awlen, awsize, awburst, awvalid;
    output awready;
    input wdata, wstrb, wlast, wvalid;
    output wready;
    output bid, bresp, bvalid;
    input bready;
    input arid, araddr, arlen, arsize, arburst, arvalid;
    output arready;
    output rid, rdata, rresp, rlast, rvalid;
    input rready;
  endclocking
endinterface

// -----------------------------------------------------------------------------
// AXI4-Lite master side
// -----------------------------------------------------------------------------

interface jm_axil_if (
    input logic clk
);
  logic [15:0] awaddr;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [3:0]  wstrb;
  logic        wvalid;
  logic        wready;
  logic [1:0]  bresp;
  logic        bvalid;
  logic        bready;
  logic [15:0] araddr;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [1:0]  rresp;
  logic        rvalid;
  logic        rready;

  clocking master @(posedge clk);
    default input #1step output #0;
    output awaddr, awvalid, wdata, wstrb, wvalid, bready, araddr, arvalid, rready;
    input awready, wready, bresp, bvalid, arready, rdata, rresp, rvalid;
  endclocking
endinterface

// -----------------------------------------------------------------------------
// Clock, reset and interrupts
// -----------------------------------------------------------------------------

interface jm_ctrl_if (
    input logic clk
);
  logic        rst_n;
  logic [15:0] irq_ring;
  logic        irq_block;

  clocking monitor @(posedge clk);
    default input #1step;
    input rst_n, irq_ring, irq_block;
  endclocking
endinterface
