// =============================================================================
// tb_verdict_bound.sv : verdict release bound at full size
// =============================================================================

// The bench runs its release bound case alone under the TB_RELEASE_BOUND
// define of tb.f
module tb_verdict_bound;

  tb_verdict u_bench ();

endmodule
