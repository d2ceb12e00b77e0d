// =============================================================================
// jm_tb_pkg.sv : top-level testbench classes
// =============================================================================

package jm_tb_pkg;
  timeunit 1ps; timeprecision 1ps;
  import jm_pkg::*;
  import jm_model_pkg::*;

  `include "jm_tb_report.svh"
  `include "jm_tb_pcap.svh"
  `include "jm_tb_mac.svh"
  `include "jm_tb_mem.svh"
  `include "jm_tb_host.svh"
  `include "jm_tb_csr.svh"
  `include "jm_tb_ring.svh"
  `include "jm_tb_env.svh"
  `include "jm_tb_tests.svh"

endpackage
