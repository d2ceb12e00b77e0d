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

  logic        [ T-1:0] grant;
  logic                 grant_valid;
  logic        [TW-1:0] grant_index;
  logic                 out_valid_q;
  search_key_t          out_key_q;
  thread_t              out_tag_q;
  logic                 out_free;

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

  // Output register
  // The key leaves from a register, so the thread select and key mux end
  // inside the engine. A search held back by search_hold waits here, and
  // no new one is picked until it has gone.
  assign out_free     = !out_valid_q || !search_hold;
  assign issue_valid  = grant_valid && out_free;
  assign issue_thread = grant_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      out_key_q <= keys[grant_index];
      out_tag_q <= thread_t'(grant_index);
    end
  end

  assign search_valid = out_valid_q && !search_hold;
  assign search_key   = out_key_q;
  assign search_tag   = out_tag_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  no_search_while_hold :
  assert property (@(posedge clk) disable iff (!rst_n) search_hold |-> !search_valid)
  else $error("%m: search issued during hold");

  issue_to_ready_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> (grant == (T'(1) << grant_index)) && ready[grant_index])
  else $error("%m: search for thread %0d that is not ready", grant_index);

  ready_thread_served :
  assert property (@(posedge clk) disable iff (!rst_n) (ready != '0) && out_free |-> issue_valid)
  else $error("%m: output register free while a thread is ready");

  held_search_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_q && search_hold |=> out_valid_q && $stable(
      out_key_q
  ) && $stable(
      out_tag_q
  ))
  else $error("%m: held search changed before it was sent");
`endif

endmodule
