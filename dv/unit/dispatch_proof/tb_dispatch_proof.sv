// =============================================================================
// tb_dispatch_proof.sv : dispatch testbench at the proof size
// =============================================================================

// The bench itself picks JM_CFG_PROOF from the TB_PROOF define of tb.f
module tb_dispatch_proof;

  tb_dispatch u_bench ();

endmodule
