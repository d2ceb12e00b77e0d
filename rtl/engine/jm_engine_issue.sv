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
    input  logic        [ T-1:0] fresh,
    input  search_key_t [ T-1:0] keys,
    input  bank_t       [ T-1:0] banks,
    output logic                 issue_valid,
    output logic        [TW-1:0] issue_thread,

    // Program store
    output logic        search_valid,
    output search_key_t search_key,
    output bank_t       search_bank,
    output thread_t     search_tag,
    input  logic        search_hold
);

  localparam int unsigned PASS_LIMIT = 8;
  localparam int unsigned PASS_W = $clog2(PASS_LIMIT + 1);

  logic        [     T-1:0] grant;
  logic                     grant_valid;
  logic        [    TW-1:0] grant_index;
  logic        [     T-1:0] fresh_ready;
  logic                     fresh_valid;
  logic        [    TW-1:0] fresh_index;
  logic                     fresh_first;
  logic                     others_waiting;
  logic                     limit_reached;
  logic        [     T-1:0] rr_request;
  logic        [PASS_W-1:0] passed_q;
  logic                     out_valid_q;
  search_key_t              out_key_q;
  bank_t                    out_bank_q;
  thread_t                  out_tag_q;
  logic                     out_free;

  // Fresh thread first
  // A thread whose window was refilled from its own write-back without a
  // read goes ahead of the round robin, so threads whose far reads return at
  // the same time do not stretch its search loop. Write-backs come one a
  // cycle, so at most one thread is fresh. After PASS_LIMIT fresh issues in
  // a row with other threads waiting, the round robin takes the next cycle,
  // so near loops on most threads of the engine cannot starve the rest.
  // The fresh thread is left out of that cycle's request, so the cycle goes
  // to a waiting thread, and is issued only if no other thread is ready.
  assign fresh_ready    = ready & fresh;
  assign fresh_valid    = (fresh_ready != '0);
  assign others_waiting = ((ready & ~fresh) != '0);
  assign limit_reached  = (32'(passed_q) >= PASS_LIMIT);
  assign rr_request     = limit_reached ? (ready & ~fresh) : ready;
  assign fresh_first    = fresh_valid && !(limit_reached && grant_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else if (issue_valid) begin
      passed_q <= (fresh_first && others_waiting) ? passed_q + 1'b1 : '0;
    end
  end

  always_comb begin
    fresh_index = '0;
    for (int unsigned thread = 0; thread < T; thread++) begin
      fresh_index |= fresh_ready[thread] ? TW'(thread) : '0;
    end
  end

  jm_rr_arb #(
      .N(T)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (rr_request),
      .advance    (issue_valid && !fresh_first),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  // Output register
  // The key leaves from a register, so the thread select and key mux end
  // inside the engine. A search held back by search_hold waits here, and
  // no new one is picked until it has gone. It stays valid under the hold,
  // and the program store takes it only once the hold is low, so that no
  // path runs through the engine from search_hold to search_valid.
  assign out_free     = !out_valid_q || !search_hold;
  assign issue_valid  = (grant_valid || fresh_valid) && out_free;
  assign issue_thread = fresh_first ? fresh_index : grant_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= grant_valid || fresh_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      out_key_q <= keys[issue_thread];
      out_tag_q <= thread_t'(issue_thread);
    end
  end

  // The bank selects the program store's match lines, so it is reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_bank_q <= '0;
    end else if (issue_valid) begin
      out_bank_q <= banks[issue_thread];
    end
  end

  assign search_valid = out_valid_q;
  assign search_key   = out_key_q;
  assign search_bank  = out_bank_q;
  assign search_tag   = out_tag_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  issue_to_ready_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> ready[issue_thread] && (fresh_first || (grant == (T'(1) << grant_index))))
  else $error("%m: search for thread %0d that is not ready", issue_thread);

  one_fresh_thread :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fresh))
  else $error("%m: threads %b fresh in one cycle", fresh);

  fresh_thread_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      fresh_valid && out_free && (32'(passed_q) < PASS_LIMIT) |-> issue_valid && fresh[issue_thread])
  else $error("%m: fresh thread %0d not issued first", fresh_index);

  waiting_thread_after_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && limit_reached && others_waiting |-> !fresh[issue_thread])
  else $error("%m: fresh thread %0d issued in the round robin's cycle", issue_thread);

  passed_over_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(passed_q) <= PASS_LIMIT)
  else $error("%m: round robin passed over %0d times", passed_q);

  ready_thread_served :
  assert property (@(posedge clk) disable iff (!rst_n) (ready != '0) && out_free |-> issue_valid)
  else $error("%m: output register free while a thread is ready");

  held_search_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_q && search_hold |=> out_valid_q && $stable(
      out_key_q
  ) && $stable(
      out_bank_q
  ) && $stable(
      out_tag_q
  ))
  else $error("%m: held search changed before it was sent");
`endif

endmodule
