// =============================================================================
// jm_gate_progress.sv : cycle count of a long netlist run
// =============================================================================

module jm_gate_progress #(
    parameter int unsigned INTERVAL = 10_000
) (
    input logic clk
);

  longint unsigned cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles % INTERVAL == 0) begin
      $display("progress: cycle %0d, testbench cycle %0d, at %0t", cycles,
               jm_tb_pkg::jm_report::cycle, $time);
    end
  end

endmodule

bind tb_top jm_gate_progress u_gate_progress (.clk(clk));
