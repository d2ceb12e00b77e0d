// =============================================================================
// jm_rr_arb.sv : round-robin arbiter, one-hot grant
// =============================================================================

module jm_rr_arb #(
    parameter  int unsigned N  = 4,
    localparam int unsigned IW = (N > 1) ? $clog2(N) : 1
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic [ N-1:0] request,
    input  logic          advance,
    output logic [ N-1:0] grant,
    output logic          grant_valid,
    output logic [IW-1:0] grant_index
);

  localparam logic [IW-1:0] LAST = IW'(N - 1);

  logic [IW-1:0] pointer_q;
  logic [ N-1:0] eligible;
  logic [ N-1:0] masked;
  logic [ N-1:0] candidates;

  // Requesters at or above the pointer win first
  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      eligible[index] = (IW'(index) >= pointer_q);
    end
  end

  assign masked      = request & eligible;
  assign candidates  = (masked != '0) ? masked : request;
  assign grant       = candidates & (~candidates + 1'b1);
  assign grant_valid = (request != '0);

  // Encode
  always_comb begin
    grant_index = '0;
    for (int unsigned index = 0; index < N; index++) begin
      grant_index |= grant[index] ? IW'(index) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (advance && grant_valid) begin
      pointer_q <= (grant_index == LAST) ? '0 : grant_index + 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("%m: grant not one-hot: %b", grant);

  grant_only_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("%m: grant %b without request %b", grant, request);

  grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (grant != '0))
  else $error("%m: grant_valid disagrees with grant");

  if (N < (1 << IW)) begin : g_pointer_check
    pointer_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) pointer_q <= LAST)
    else $error("%m: pointer %0d past last requester", pointer_q);
  end

  request_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({request, advance}))
  else $error("%m: request or advance unknown");
`endif

endmodule
