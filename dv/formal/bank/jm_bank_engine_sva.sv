// =============================================================================
// jm_bank_engine_sva.sv : engine thread bank properties as assertions
// =============================================================================

// Bound into jm_engine. The program store timing that the proof assumes is
// checked here as assertions on the store's results.
module jm_bank_engine_sva
  import jm_pkg::*;
#(
    parameter jm_cfg_t     CFG     = JM_CFG_PROOF,
    parameter int unsigned LATENCY = 5
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input bank_t                                    active_bank,
    input bank_t                                    engine_bank,
    input logic  [CFG.threads_per_engine-1:0]       thread_busy,
    input bank_t [CFG.threads_per_engine-1:0]       thread_bank,
    input logic                                     search_valid,
    input search_key_t                              search_key,
    input bank_t                                    search_bank,
    input thread_t                                  search_tag,
    input logic                                     search_hold,
    input logic                                     result_valid,
    input thread_t                                  result_tag
);

  localparam int unsigned T = CFG.threads_per_engine;
  localparam int unsigned TW = (T > 1) ? $clog2(T) : 1;

  logic  [T-1:0] in_flight;
  bank_t [T-1:0] flight_bank;
  logic          result_known;

  jm_bank_search_shadow #(
      .THREADS(T)
  ) u_searches (
      .clk         (clk),
      .rst_n       (rst_n),
      .search_valid(search_valid),
      .search_tag  (search_tag),
      .search_bank (search_bank),
      .search_hold (search_hold),
      .result_valid(result_valid),
      .result_tag  (result_tag),
      .in_flight   (in_flight),
      .flight_bank (flight_bank),
      .result_known(result_known)
  );

  // ===========================================================================
  // Program store contract
  // ===========================================================================

  logic    [LATENCY-1:0] sent_q;
  thread_t [LATENCY-1:0] sent_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      sent_q <= {sent_q[LATENCY-2:0], search_valid && !search_hold};
    end
  end

  always_ff @(posedge clk) begin
    sent_tag_q <= {sent_tag_q[LATENCY-2:0], search_tag};
  end

  result_at_store_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (result_valid == sent_q[LATENCY-1]) && (!result_valid || (result_tag == sent_tag_q[LATENCY-1])))
  else $error("%m: result not %0d cycles after its search", LATENCY);

  result_for_search_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) result_known)
  else $error("%m: result for thread %0d without a search in flight", result_tag);

  // ===========================================================================
  // Properties
  // ===========================================================================

  reset_idle_on_bank_0 :
  assert property (@(posedge clk) !rst_n |-> (thread_busy == '0) && (engine_bank == 1'b0))
  else $error("%m: busy threads or bank %0d in reset", engine_bank);

  held_search_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_valid && search_hold |=> search_valid && $stable(search_key) && $stable(search_bank)
      && $stable(search_tag))
  else $error("%m: search dropped or changed under the hold");

  search_names_thread_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_valid |-> (32'(search_tag) < T) && thread_busy[search_tag[TW-1:0]]
      && (search_bank == thread_bank[search_tag[TW-1:0]]))
  else $error("%m: search of thread %0d names bank %0d", search_tag, search_bank);

  engine_bank_follows_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      (engine_bank == $past(engine_bank)) || (engine_bank == $past(active_bank)))
  else $error("%m: engine bank moved away from the active bank");

  engine_bank_one_cycle_behind :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> engine_bank == $past(active_bank))
  else $error("%m: engine bank is not the active bank of the cycle before");

  for (genvar thread = 0; thread < T; thread++) begin : g_thread
    thread_holds_bank_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_flight[thread] |-> thread_busy[thread] && (thread_bank[thread] == flight_bank[thread]))
    else $error("%m: thread %0d left bank %0d with a search in flight", thread, flight_bank[thread]);

    bank_kept_while_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        thread_busy[thread] |=> !thread_busy[thread] || $stable(thread_bank[thread]))
    else $error("%m: thread %0d changed bank while busy", thread);

    bank_taken_from_engine :
    assert property (@(posedge clk) disable iff (!rst_n)
        !thread_busy[thread] ##1 thread_busy[thread] |-> thread_bank[thread] == $past(engine_bank))
    else $error("%m: thread %0d did not take the engine's bank", thread);
  end

endmodule
