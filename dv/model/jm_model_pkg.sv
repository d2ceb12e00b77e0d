// =============================================================================
// jm_model_pkg.sv : transaction-level reference model
// =============================================================================

package jm_model_pkg;
  import jm_pkg::*;

  `include "jm_model_util.svh"
  `include "jm_model_parse.svh"
  `include "jm_model_program.svh"
  `include "jm_model_flow.svh"
  `include "jm_model_engine.svh"
  `include "jm_model_ring.svh"
  `include "jm_model_top.svh"
  `include "jm_model_selftest.svh"

endpackage
