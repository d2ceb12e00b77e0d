// =============================================================================
// jm_bank_engine_fv.sv : engine thread bank proof harness
// =============================================================================

module jm_bank_engine_fv
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input bank_t                                                           active_bank,
    input program_cfg_t [PROGRAM_BANKS-1:0]                                programs,
    input class_start_t [PROGRAM_BANKS-1:0][JM_CFG_PROOF.num_classes-1:0] class_start,
    input reg_t         [NUM_SHARED_GLOBALS-1:0]                           shared_globals,
    input logic                                                            handoff_valid,
    input handoff_t                                                        handoff,
    input logic                                                            search_hold,
    input logic                                                            result_hit,
    input action_t                                                         result_action,
    input logic                                                            read_ready,
    input logic                                                            read_data_valid,
    input logic         [BEAT_W-1:0]                                       read_data,
    input logic                                                            retire_ready,
    input logic                                                            verdict_ready,
    input logic                                                            event_ready
);

  localparam jm_cfg_t CFG = JM_CFG_PROOF;
  localparam int unsigned T = CFG.threads_per_engine;
  localparam int unsigned TW = $clog2(T);
  localparam int unsigned LATENCY = 5;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                         handoff_ready;
  logic                         search_valid;
  search_key_t                  search_key;
  bank_t                        search_bank;
  thread_t                      search_tag;
  logic                         result_valid;
  thread_t                      result_tag;
  logic                         read_valid;
  buf_read_t                    read_req;
  logic                         retire_valid;
  retire_t                      retire;
  logic                         verdict_valid;
  verdict_msg_t                 verdict;
  logic                         event_valid;
  event_record_t                event_record;
  logic          [       T-1:0] thread_busy;
  bank_t         [       T-1:0] thread_bank;
  bank_t                        engine_bank;
  engine_stats_t                stats;

  jm_engine #(
      .CFG   (CFG),
      .ENGINE(0)
  ) u_engine (
      .clk            (clk),
      .rst_n          (rst_n),
      .active_bank    (active_bank),
      .programs       (programs),
      .class_start    (class_start),
      .shared_globals (shared_globals),
      .engine_bank    (engine_bank),
      .handoff_valid  (handoff_valid),
      .handoff_ready  (handoff_ready),
      .handoff        (handoff),
      .search_valid   (search_valid),
      .search_key     (search_key),
      .search_bank    (search_bank),
      .search_tag     (search_tag),
      .search_hold    (search_hold),
      .result_valid   (result_valid),
      .result_tag     (result_tag),
      .result_hit     (result_hit),
      .result_index   (ENTRY_W'(0)),
      .result_action  (result_action),
      .read_valid     (read_valid),
      .read_ready     (read_ready),
      .read_req       (read_req),
      .read_data_valid(read_data_valid),
      .read_data      (read_data),
      .retire_valid   (retire_valid),
      .retire_ready   (retire_ready),
      .retire         (retire),
      .verdict_valid  (verdict_valid),
      .verdict_ready  (verdict_ready),
      .verdict        (verdict),
      .event_valid    (event_valid),
      .event_ready    (event_ready),
      .event_record   (event_record),
      .thread_busy    (thread_busy),
      .thread_bank    (thread_bank),
      .stats          (stats)
  );

  // ===========================================================================
  // Program store and shadow
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // The store takes a search in a cycle with search_valid high and the hold
  // low, and returns its tag at the store's fixed latency. Hit and action
  // are free.
  logic                  search_sent;
  logic    [LATENCY-1:0] line_valid_q;
  thread_t [LATENCY-1:0] line_tag_q;

  assign search_sent = search_valid && !search_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
    end else begin
      line_valid_q <= {line_valid_q[LATENCY-2:0], search_sent};
    end
  end

  always_ff @(posedge clk) begin
    line_tag_q <= {line_tag_q[LATENCY-2:0], search_tag};
  end

  assign result_valid = line_valid_q[LATENCY-1];
  assign result_tag   = line_tag_q[LATENCY-1];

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
  // Environment
  // ===========================================================================

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Hand-offs carry frames of a legal length, and the packet buffer answers
  // only reads it has taken. The proof removes both assumptions, so that it
  // holds for any hand-off and any read data.
  logic [3:0] reads_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + 4'(read_valid && read_ready) - 4'(read_data_valid);
    end
  end

  always_comb begin
    if (rst_n) begin
      read_data_for_read : assume (!read_data_valid || (reads_q != '0));
      handoff_length_in_range :
      assume (!handoff_valid || ((32'(handoff.packet.length) >= CFG.min_frame_bytes)
                                 && (32'(handoff.packet.length) <= CFG.max_frame_bytes)));
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // Each searching thread has its search in exactly one place: the issue
  // register, the program store, or the result, operand and write-back
  // registers. A searching thread is busy and not done, a done thread is
  // busy, and the retirement pick and output stages hold done threads,
  // one-hot in their masks and never the same thread.
  logic [T-1:0] busy;
  logic [T-1:0] searching;
  logic [T-1:0] done;

  for (genvar thread = 0; thread < T; thread++) begin : g_state
    assign busy[thread]      = u_engine.u_exec.busy_q[thread];
    assign searching[thread] = u_engine.u_exec.searching_q[thread];
    assign done[thread]      = u_engine.u_exec.done_q[thread];
  end

  logic          out_valid;
  thread_t       out_tag;
  bank_t         out_bank;
  logic          pick_valid;
  logic [TW-1:0] pick_thread;
  logic          out_busy;
  logic [TW-1:0] out_thread;

  assign out_valid   = u_engine.u_issue.out_valid_q;
  assign out_tag     = u_engine.u_issue.out_tag_q;
  assign out_bank    = u_engine.u_issue.out_bank_q;
  assign pick_valid  = u_engine.u_retire.pick_valid_q;
  assign pick_thread = u_engine.u_retire.pick_thread_q;
  assign out_busy    = u_engine.u_retire.out_busy_q;
  assign out_thread  = u_engine.u_retire.out_thread_q;

  logic [T-1:0] places_ok;
  logic [T-1:0] flight_ok;
  logic         tags_ok;

  always_comb begin
    tags_ok = !out_valid || (32'(out_tag) < T);
    for (int unsigned stage = 0; stage < LATENCY; stage++) begin
      if (line_valid_q[stage] && (32'(line_tag_q[stage]) >= T)) begin
        tags_ok = 1'b0;
      end
    end
    for (int unsigned thread = 0; thread < T; thread++) begin
      logic [3:0] places;
      logic       stored;
      stored = 1'b0;
      places = 4'(out_valid && (out_tag == thread_t'(thread)));
      for (int unsigned stage = 0; stage < LATENCY; stage++) begin
        if (line_valid_q[stage] && (line_tag_q[stage] == thread_t'(thread))) begin
          places = places + 4'd1;
          stored = 1'b1;
        end
      end
      places = places + 4'(u_engine.u_exec.r_valid_q && (u_engine.u_exec.r_tag_q == TW'(thread)))
          + 4'(u_engine.u_exec.o_valid_q && (u_engine.u_exec.o_tag_q == TW'(thread)))
          + 4'(u_engine.u_exec.a_valid_q && (u_engine.u_exec.a_tag_q == TW'(thread)));
      places_ok[thread] = (places == 4'(searching[thread]));
      flight_ok[thread] = (in_flight[thread] == stored);
    end
  end

  always_comb begin
    if (rst_n) begin
      search_tags_in_range : assert (tags_ok);
      one_place_per_search : assert (&places_ok);
      flight_matches_store : assert (&flight_ok);
      issued_search_of_thread_bank :
      assert (!out_valid || (searching[out_tag[TW-1:0]] && (out_bank == thread_bank[out_tag[TW-1:0]])));
      searching_threads_busy : assert ((searching & ~busy) == '0 && (searching & done) == '0);
      done_threads_busy : assert ((done & ~busy) == '0);
      picked_thread_done : assert (!pick_valid || done[pick_thread]);
      leaving_thread_done : assert (!out_busy || done[out_thread]);
      pick_masks_one_hot :
      assert ((u_engine.u_retire.picked_q == (pick_valid ? (T'(1) << pick_thread) : T'(0)))
              && (u_engine.u_retire.leaving_q == (out_busy ? (T'(1) << out_thread) : T'(0))));
      picked_thread_not_leaving : assert (!(pick_valid && out_busy) || (pick_thread != out_thread));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (!rst_n) begin
      reset_idle_on_bank_0 : assert ((thread_busy == '0) && (engine_bank == 1'b0));
    end else begin
      search_names_thread_bank :
      assert (!search_valid || ((32'(search_tag) < T) && thread_busy[search_tag[TW-1:0]]
              && (search_bank == thread_bank[search_tag[TW-1:0]])));
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n && $past(rst_n) && $past(search_valid && search_hold)) begin
      held_search_kept :
      assert (search_valid && (search_key == $past(search_key)) && (search_bank == $past(search_bank))
              && (search_tag == $past(search_tag)));
    end
    if (started_q && rst_n) begin
      engine_bank_follows_active :
      assert ((engine_bank == $past(engine_bank)) || (engine_bank == $past(active_bank)));
    end
    if (started_q && rst_n && $past(rst_n)) begin
      engine_bank_one_cycle_behind : assert (engine_bank == $past(active_bank));
    end
  end

  for (genvar thread = 0; thread < T; thread++) begin : g_thread
    always_comb begin
      if (rst_n && in_flight[thread]) begin
        thread_holds_bank_in_flight :
        assert (thread_busy[thread] && (thread_bank[thread] == flight_bank[thread]));
      end
    end

    always_ff @(posedge clk) begin
      if (started_q && rst_n && $past(thread_busy[thread]) && thread_busy[thread]) begin
        bank_kept_while_busy : assert (thread_bank[thread] == $past(thread_bank[thread]));
      end
      if (started_q && rst_n && !$past(thread_busy[thread]) && thread_busy[thread]) begin
        bank_taken_from_engine : assert (thread_bank[thread] == $past(engine_bank));
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // Threads of both banks busy at once, a search sent on a bank the engine
  // has already left, and a search sent after waiting under the hold
  logic held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= search_valid && search_hold;
    end
  end

  logic [PROGRAM_BANKS-1:0] bank_busy;

  always_comb begin
    bank_busy = '0;
    for (int unsigned thread = 0; thread < T; thread++) begin
      if (thread_busy[thread]) begin
        bank_busy[thread_bank[thread]] = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      both_banks_busy : cover (&bank_busy);
      search_on_left_bank : cover (search_sent && (search_bank != engine_bank));
      held_search_sent : cover (held_q && search_sent);
    end
  end

endmodule
