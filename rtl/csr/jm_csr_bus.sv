// =============================================================================
// jm_csr_bus.sv : AXI4-Lite slave channels and responses
// =============================================================================

module jm_csr_bus
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic [  CSR_ADDR_W-1:0] s_csr_awaddr,
    input  logic                    s_csr_awvalid,
    output logic                    s_csr_awready,
    input  logic [  CSR_DATA_W-1:0] s_csr_wdata,
    input  logic [CSR_DATA_W/8-1:0] s_csr_wstrb,
    input  logic                    s_csr_wvalid,
    output logic                    s_csr_wready,
    output logic [             1:0] s_csr_bresp,
    output logic                    s_csr_bvalid,
    input  logic                    s_csr_bready,
    input  logic [  CSR_ADDR_W-1:0] s_csr_araddr,
    input  logic                    s_csr_arvalid,
    output logic                    s_csr_arready,
    output logic [  CSR_DATA_W-1:0] s_csr_rdata,
    output logic [             1:0] s_csr_rresp,
    output logic                    s_csr_rvalid,
    input  logic                    s_csr_rready,

    // Register writes, one per cycle, refused with write_error
    output logic                    write_fire,
    output logic [  CSR_ADDR_W-1:0] write_addr,
    output logic [  CSR_DATA_W-1:0] write_data,
    output logic [CSR_DATA_W/8-1:0] write_strb,
    input  logic                    write_error,

    // Register reads, one per cycle, refused with read_error
    output logic                  read_fire,
    output logic [CSR_ADDR_W-1:0] read_addr,
    input  logic [CSR_DATA_W-1:0] read_data,
    input  logic                  read_error
);

  localparam int unsigned STRB_W = CSR_DATA_W / 8;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [CSR_ADDR_W-1:0] addr_t;
  typedef logic [CSR_DATA_W-1:0] word_t;

  typedef struct packed {
    word_t             data;
    logic [STRB_W-1:0] strb;
  } write_beat_t;

  // ===========================================================================
  // Channels
  // ===========================================================================

  logic              aw_valid;
  write_beat_t       w_beat;
  logic              w_valid;
  logic              ar_valid;
  logic              b_valid_q;
  logic        [1:0] b_resp_q;
  logic              r_valid_q;
  logic        [1:0] r_resp_q;
  word_t             r_data_q;

  // A write executes when both halves are in and the response slot is free
  assign write_fire = aw_valid && w_valid && (!b_valid_q || s_csr_bready);
  assign read_fire  = ar_valid && (!r_valid_q || s_csr_rready);
  assign write_data = w_beat.data;
  assign write_strb = w_beat.strb;

  jm_reg_slice #(
      .T(addr_t)
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_csr_awvalid),
      .in_ready (s_csr_awready),
      .in_data  (s_csr_awaddr),
      .out_valid(aw_valid),
      .out_ready(write_fire),
      .out_data (write_addr)
  );

  jm_reg_slice #(
      .T(write_beat_t)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_csr_wvalid),
      .in_ready (s_csr_wready),
      .in_data  ('{data: s_csr_wdata, strb: s_csr_wstrb}),
      .out_valid(w_valid),
      .out_ready(write_fire),
      .out_data (w_beat)
  );

  jm_reg_slice #(
      .T(addr_t)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_csr_arvalid),
      .in_ready (s_csr_arready),
      .in_data  (s_csr_araddr),
      .out_valid(ar_valid),
      .out_ready(read_fire),
      .out_data (read_addr)
  );

  // ===========================================================================
  // Responses
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
      r_valid_q <= 1'b0;
      r_resp_q  <= RESP_OKAY;
      r_data_q  <= '0;
    end else begin
      if (write_fire) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= write_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_csr_bready) begin
        b_valid_q <= 1'b0;
      end
      if (read_fire) begin
        r_valid_q <= 1'b1;
        r_resp_q  <= read_error ? RESP_SLVERR : RESP_OKAY;
        r_data_q  <= read_error ? '0 : read_data;
      end else if (s_csr_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign s_csr_bvalid = b_valid_q;
  assign s_csr_bresp  = b_resp_q;
  assign s_csr_rvalid = r_valid_q;
  assign s_csr_rresp  = r_resp_q;
  assign s_csr_rdata  = r_data_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(s_csr_awready || s_csr_wready || s_csr_arready))
  else $error("%m: ready high in reset");

  write_response_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_csr_bvalid && !s_csr_bready |=> s_csr_bvalid && $stable(
      s_csr_bresp
  ))
  else $error("%m: write response changed before it was taken");

  read_response_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_csr_rvalid && !s_csr_rready |=> s_csr_rvalid && $stable(
      {s_csr_rresp, s_csr_rdata}
  ))
  else $error("%m: read response changed before it was taken");

  write_known :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> !$isunknown(write_error))
  else $error("%m: write decode unknown");

  read_known :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> !$isunknown(read_error))
  else $error("%m: read decode unknown");
`endif

endmodule
