// =============================================================================
// tb_common_macro.sv : generic blocks with the RAM wrappers on macro models
// =============================================================================

// The file list defines SYNTHESIS, so the large FIFO and both RAM wrappers
// build their macro form around the macro models, which drive x after a
// write or an idle cycle. The checks of tb_common then show that no such x
// reaches a wrapper's read data.
module tb_common_macro;

  tb_common u_common ();

endmodule
