// =============================================================================
// tb_model.sv : reference model self-test on its own
// =============================================================================

module tb_model;
  import jm_model_pkg::*;

  initial begin
    automatic int failures = model_selftest();
    if (failures == 0) $display("PASS");
    else $display("FAIL: reference model self-test (%0d checks)", failures);
    $finish;
  end
endmodule
