// =============================================================================
// jm_engine_issue.sv : round-robin search issue from ready threads
// =============================================================================

module jm_engine_issue
  import jm_pkg::*;
#(
    parameter  jm_cfg_t     CFG = JM_CFG_FULL,
    localparam int unsigned T   = CFG.threads_per_engine,
    localparam int unsigned TW  = (T > 1) ? $clog2(T) : 1
) (
    input logic clk,
    input logic rst_n,

    // Threads
    input  logic        [ T-1:0] ready,
    input  search_key_t [ T-1:0] keys,
    output logic                 issue_valid,
    output logic        [TW-1:0] issue_thread,

    // Program store
    output logic        search_valid,
    output search_key_t search_key,
    output thread_t     search_tag,
    input  logic        search_hold
);

  logic [ T-1:0] grant;
  logic          grant_valid;
  logic [TW-1:0] grant_index;

  jm_rr_arb #(
      .N(T)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ready),
      .advance    (issue_valid),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  // The hold comes from a program store register, so it may gate issue directly
  assign issue_valid  = grant_valid && !search_hold;
  assign issue_thread = grant_index;
  assign search_valid = issue_valid;
  assign search_key   = keys[grant_index];
  assign search_tag   = thread_t'(grant_index);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  no_search_while_hold :
  assert property (@(posedge clk) disable iff (!rst_n) search_hold |-> !search_valid)
  else $error("%m: search issued during hold");

  issue_to_ready_thread :
  assert property (@(posedge clk) disable iff (!rst_n) search_valid |-> (grant == (T'(1) << grant_index)) && ready[grant_index])
  else $error("%m: search for thread %0d that is not ready", grant_index);

  ready_thread_served :
  assert property (@(posedge clk) disable iff (!rst_n) (ready != '0) && !search_hold |-> search_valid)
  else $error("%m: store idle while a thread is ready");
`endif

endmodule
