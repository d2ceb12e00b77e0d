// =============================================================================
// jm_rst_sync.sv : reset synchronizer, asynchronous assertion
// =============================================================================

module jm_rst_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n
);

  // The last stage is the reset of the logic behind it, so it is read both as
  // data and as an asynchronous reset by design.
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] stage_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[0], 1'b1};
    end
  end

  assign rst_n = stage_q[1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  reset_follows_input :
  assert property (@(posedge clk) !rst_n_async |-> !rst_n)
  else $error("%m: reset output released while the input is asserted");

  release_on_clock :
  assert property (@(posedge clk) $rose(rst_n) |-> $past(stage_q[0]))
  else $error("%m: reset released without passing the first stage");
`endif

endmodule
