// =============================================================================
// jm_engine_m35_fv.sv : engine against its m35 copy, same inputs
// =============================================================================

module jm_engine_m35_fv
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
    input logic         [ENTRY_W-1:0]                                      result_index,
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
  // Design and copy
  // ===========================================================================

  typedef struct packed {
    logic                  handoff_ready;
    logic                  search_valid;
    search_key_t           search_key;
    bank_t                 search_bank;
    thread_t               search_tag;
    logic                  read_valid;
    buf_read_t             read_req;
    logic                  retire_valid;
    retire_t               retire;
    logic                  verdict_valid;
    verdict_msg_t          verdict;
    logic                  event_valid;
    event_record_t         event_record;
    logic          [T-1:0] thread_busy;
    bank_t         [T-1:0] thread_bank;
    bank_t                 engine_bank;
    engine_stats_t         stats;
  } ports_t;

  logic    result_valid;
  thread_t result_tag;
  ports_t  gold;
  ports_t  copy;

  jm_engine #(
      .CFG   (CFG),
      .ENGINE(0)
  ) u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .active_bank    (active_bank),
      .programs       (programs),
      .class_start    (class_start),
      .shared_globals (shared_globals),
      .engine_bank    (gold.engine_bank),
      .handoff_valid  (handoff_valid),
      .handoff_ready  (gold.handoff_ready),
      .handoff        (handoff),
      .search_valid   (gold.search_valid),
      .search_key     (gold.search_key),
      .search_bank    (gold.search_bank),
      .search_tag     (gold.search_tag),
      .search_hold    (search_hold),
      .result_valid   (result_valid),
      .result_tag     (result_tag),
      .result_hit     (result_hit),
      .result_index   (result_index),
      .result_action  (result_action),
      .read_valid     (gold.read_valid),
      .read_ready     (read_ready),
      .read_req       (gold.read_req),
      .read_data_valid(read_data_valid),
      .read_data      (read_data),
      .retire_valid   (gold.retire_valid),
      .retire_ready   (retire_ready),
      .retire         (gold.retire),
      .verdict_valid  (gold.verdict_valid),
      .verdict_ready  (verdict_ready),
      .verdict        (gold.verdict),
      .event_valid    (gold.event_valid),
      .event_ready    (event_ready),
      .event_record   (gold.event_record),
      .thread_busy    (gold.thread_busy),
      .thread_bank    (gold.thread_bank),
      .stats          (gold.stats)
  );

  jm_engine_mutant #(
      .CFG   (CFG),
      .ENGINE(0)
  ) u_copy (
      .clk            (clk),
      .rst_n          (rst_n),
      .active_bank    (active_bank),
      .programs       (programs),
      .class_start    (class_start),
      .shared_globals (shared_globals),
      .engine_bank    (copy.engine_bank),
      .handoff_valid  (handoff_valid),
      .handoff_ready  (copy.handoff_ready),
      .handoff        (handoff),
      .search_valid   (copy.search_valid),
      .search_key     (copy.search_key),
      .search_bank    (copy.search_bank),
      .search_tag     (copy.search_tag),
      .search_hold    (search_hold),
      .result_valid   (result_valid),
      .result_tag     (result_tag),
      .result_hit     (result_hit),
      .result_index   (result_index),
      .result_action  (result_action),
      .read_valid     (copy.read_valid),
      .read_ready     (read_ready),
      .read_req       (copy.read_req),
      .read_data_valid(read_data_valid),
      .read_data      (read_data),
      .retire_valid   (copy.retire_valid),
      .retire_ready   (retire_ready),
      .retire         (copy.retire),
      .verdict_valid  (copy.verdict_valid),
      .verdict_ready  (verdict_ready),
      .verdict        (copy.verdict),
      .event_valid    (copy.event_valid),
      .event_ready    (event_ready),
      .event_record   (copy.event_record),
      .thread_busy    (copy.thread_busy),
      .thread_bank    (copy.thread_bank),
      .stats          (copy.stats)
  );

  // ===========================================================================
  // Program store
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // The store takes a search in a cycle with search_valid high and the hold
  // low, and returns its tag at the store's fixed latency. Hit, index and
  // action are free.
  logic                  search_sent;
  logic    [LATENCY-1:0] line_valid_q;
  thread_t [LATENCY-1:0] line_tag_q;

  assign search_sent = gold.search_valid && !search_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
    end else begin
      line_valid_q <= {line_valid_q[LATENCY-2:0], search_sent};
    end
  end

  always_ff @(posedge clk) begin
    line_tag_q <= {line_tag_q[LATENCY-2:0], gold.search_tag};
  end

  assign result_valid = line_valid_q[LATENCY-1];
  assign result_tag   = line_tag_q[LATENCY-1];

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // ===========================================================================
  // State of the two
  // ===========================================================================

  // Every register and memory word of the two is equal, except the bank of
  // a thread that is not busy. Flops without a reset may start at any value,
  // the same in both.
`define JM_SAME(path) (u_gold.path == u_copy.path)
`define JM_STORE(parity, column) \
  u_window.g_store[parity].u_store.g_macro.g_row[0].g_column[column].g_32x46.u_macro

  logic same_top;
  logic same_exec;
  logic same_regs;
  logic same_issue;
  logic same_retire;
  logic same_window;
  logic same_store;
  logic same_state;

  // Window store, six register file columns for each beat parity
  logic [5:0] same_column;

  for (genvar column = 0; column < 6; column++) begin : g_column
    always_comb begin
      same_column[column] = `JM_SAME(`JM_STORE(0, column).rdata_out)
          && `JM_SAME(`JM_STORE(1, column).rdata_out);
      for (int unsigned word = 0; word < 32; word++) begin
        if (!(`JM_SAME(`JM_STORE(0, column).mem_q[word])
              && `JM_SAME(`JM_STORE(1, column).mem_q[word]))) begin
          same_column[column] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    same_top = `JM_SAME(engine_bank_q) && `JM_SAME(packet_info);
    for (int unsigned thread = 0; thread < T; thread++) begin
      if (u_gold.u_exec.busy_q[thread] && !`JM_SAME(thread_bank_q[thread])) begin
        same_top = 1'b0;
      end
    end

    same_exec = `JM_SAME(u_exec.r_valid_q) && `JM_SAME(u_exec.r_tag_q)
        && `JM_SAME(u_exec.r_hit_q) && `JM_SAME(u_exec.r_action_q)
        && `JM_SAME(u_exec.o_valid_q) && `JM_SAME(u_exec.o_tag_q)
        && `JM_SAME(u_exec.o_hit_q) && `JM_SAME(u_exec.o_action_q)
        && `JM_SAME(u_exec.o_a_q) && `JM_SAME(u_exec.o_b_q)
        && `JM_SAME(u_exec.o_subtract_q) && `JM_SAME(u_exec.o_budget_q)
        && `JM_SAME(u_exec.a_valid_q) && `JM_SAME(u_exec.a_tag_q)
        && `JM_SAME(u_exec.a_hit_q) && `JM_SAME(u_exec.a_opcode_q)
        && `JM_SAME(u_exec.a_immediate_q) && `JM_SAME(u_exec.a_end_q)
        && `JM_SAME(u_exec.a_reason_q) && `JM_SAME(u_exec.a_stack_error_q)
        && `JM_SAME(u_exec.a_result_q) && `JM_SAME(u_exec.a_write_q)
        && `JM_SAME(u_exec.a_dest_q) && `JM_SAME(u_exec.a_flags_valid_q)
        && `JM_SAME(u_exec.a_flags_q) && `JM_SAME(u_exec.a_offset_q)
        && `JM_SAME(u_exec.a_end_of_packet_q) && `JM_SAME(u_exec.a_length_q)
        && `JM_SAME(u_exec.a_select_q) && `JM_SAME(u_exec.a_snap_q)
        && `JM_SAME(u_exec.a_timeout_q) && `JM_SAME(u_exec.a_value_q)
        && `JM_SAME(u_exec.a_key_q) && `JM_SAME(u_exec.a_stack_q);
    for (int unsigned thread = 0; thread < T; thread++) begin
      if (!(`JM_SAME(u_exec.busy_q[thread]) && `JM_SAME(u_exec.searching_q[thread])
            && `JM_SAME(u_exec.done_q[thread]) && `JM_SAME(u_exec.event_q[thread])
            && `JM_SAME(u_exec.key_q[thread]) && `JM_SAME(u_exec.offset_q[thread])
            && `JM_SAME(u_exec.stack_q[thread]) && `JM_SAME(u_exec.outcome_q[thread])
            && `JM_SAME(u_exec.capture_q[thread]) && `JM_SAME(u_exec.searches_q[thread]))) begin
        same_exec = 1'b0;
      end
    end

    same_regs = `JM_SAME(u_exec.u_regs.read_thread_q) && `JM_SAME(u_exec.u_regs.read_index_a_q)
        && `JM_SAME(u_exec.u_regs.read_index_b_q)
        && `JM_SAME(u_exec.u_regs.u_thread_a.g_flops.rdata_q)
        && `JM_SAME(u_exec.u_regs.u_thread_b.g_flops.rdata_q);
    for (int unsigned thread = 0; thread < T; thread++) begin
      if (!(`JM_SAME(u_exec.u_regs.held_q[thread]) && `JM_SAME(u_exec.u_regs.written_q[thread])))
      begin
        same_regs = 1'b0;
      end
    end
    for (int unsigned word = 0; word < T * NUM_THREAD_REGS; word++) begin
      if (!(`JM_SAME(u_exec.u_regs.u_thread_a.g_flops.mem_q[word])
            && `JM_SAME(u_exec.u_regs.u_thread_b.g_flops.mem_q[word]))) begin
        same_regs = 1'b0;
      end
    end

    same_issue = `JM_SAME(u_issue.passed_q) && `JM_SAME(u_issue.out_valid_q)
        && `JM_SAME(u_issue.out_key_q) && `JM_SAME(u_issue.out_bank_q)
        && `JM_SAME(u_issue.out_tag_q) && `JM_SAME(u_issue.u_arb.pointer_q);

    same_retire = `JM_SAME(u_retire.pick_valid_q) && `JM_SAME(u_retire.pick_thread_q)
        && `JM_SAME(u_retire.out_busy_q) && `JM_SAME(u_retire.out_thread_q)
        && `JM_SAME(u_retire.retire_valid_q) && `JM_SAME(u_retire.verdict_valid_q)
        && `JM_SAME(u_retire.picked_q) && `JM_SAME(u_retire.leaving_q)
        && `JM_SAME(u_retire.retire_q) && `JM_SAME(u_retire.verdict_q)
        && `JM_SAME(u_retire.event_lock_q) && `JM_SAME(u_retire.event_lock_thread_q)
        && `JM_SAME(u_retire.stats) && `JM_SAME(u_retire.u_pick_arb.pointer_q)
        && `JM_SAME(u_retire.u_event_arb.pointer_q)
        && `JM_SAME(u_retire.u_records.g_flops.rdata_q);
    for (int unsigned thread = 0; thread < T; thread++) begin
      if (!`JM_SAME(u_retire.u_records.g_flops.mem_q[thread])) begin
        same_retire = 1'b0;
      end
    end

    same_window = `JM_SAME(u_window.response_valid_q) && `JM_SAME(u_window.response_tag_q)
        && `JM_SAME(u_window.response_data_q) && `JM_SAME(u_window.fill_valid_q)
        && `JM_SAME(u_window.fill_thread_q) && `JM_SAME(u_window.fill_lane_q)
        && `JM_SAME(u_window.fill_low_parity_q) && `JM_SAME(u_window.fill_enable_q)
        && `JM_SAME(u_window.fill_zero_q) && `JM_SAME(u_window.fill_high_q)
        && `JM_SAME(u_window.fresh_q) && `JM_SAME(u_window.pending_valid_q)
        && `JM_SAME(u_window.pending_req_q) && `JM_SAME(u_window.pending_tag_q)
        && `JM_SAME(u_window.u_load_arb.pointer_q) && `JM_SAME(u_window.u_slot_arb.pointer_q)
        && `JM_SAME(u_window.u_tags.in_ready_q)
        && `JM_SAME(u_window.u_tags.g_flops.write_pointer_q)
        && `JM_SAME(u_window.u_tags.g_flops.read_pointer_q)
        && `JM_SAME(u_window.u_tags.g_flops.level_q);
    for (int unsigned thread = 0; thread < T; thread++) begin
      if (!(`JM_SAME(u_window.id_q[thread]) && `JM_SAME(u_window.first_cell_q[thread])
            && `JM_SAME(u_window.beat_count_q[thread]) && `JM_SAME(u_window.offset_q[thread])
            && `JM_SAME(u_window.slot_beat_q[thread]) && `JM_SAME(u_window.request_q[thread])
            && `JM_SAME(u_window.inflight_q[thread]) && `JM_SAME(u_window.loading_q[thread])
            && `JM_SAME(u_window.load_beat_q[thread]) && `JM_SAME(u_window.load_last_q[thread])
            && `JM_SAME(u_window.load_inflight_q[thread]) && `JM_SAME(u_window.wait_q[thread])
            && `JM_SAME(u_window.data_q[thread]) && `JM_SAME(u_window.past_end_q[thread])))
      begin
        same_window = 1'b0;
      end
    end
    for (int unsigned entry = 0; entry < 16; entry++) begin
      if (!`JM_SAME(u_window.u_tags.g_flops.entry_q[entry])) begin
        same_window = 1'b0;
      end
    end

    same_store = `JM_SAME(u_window.g_store[0].u_store.g_macro.hold_q)
        && `JM_SAME(u_window.g_store[0].u_store.g_macro.read_q)
        && `JM_SAME(u_window.g_store[0].u_store.g_macro.row_q)
        && `JM_SAME(u_window.g_store[1].u_store.g_macro.hold_q)
        && `JM_SAME(u_window.g_store[1].u_store.g_macro.read_q)
        && `JM_SAME(u_window.g_store[1].u_store.g_macro.row_q);
    same_store = same_store && (&same_column);

    same_state = same_top && same_exec && same_regs && same_issue && same_retire && same_window
        && same_store;
  end

`undef JM_SAME
`undef JM_STORE

  // ===========================================================================
  // Invariants of the design
  // ===========================================================================

  // As in the program bank proof: each searching thread has its search in
  // exactly one place, a searching or done thread is busy, and the
  // retirement stages hold done threads. Added here: an event is pending
  // only on a busy thread that is not retiring, and the held event record
  // is that of a pending thread.
  logic [T-1:0] busy;
  logic [T-1:0] searching;
  logic [T-1:0] done;
  logic [T-1:0] pending;

  for (genvar thread = 0; thread < T; thread++) begin : g_state
    assign busy[thread]      = u_gold.u_exec.busy_q[thread];
    assign searching[thread] = u_gold.u_exec.searching_q[thread];
    assign done[thread]      = u_gold.u_exec.done_q[thread];
    assign pending[thread]   = u_gold.u_exec.event_q[thread];
  end

  logic          out_valid;
  thread_t       out_tag;
  logic          pick_valid;
  logic [TW-1:0] pick_thread;
  logic          out_busy;
  logic [TW-1:0] out_thread;
  logic          event_lock;
  logic [TW-1:0] event_lock_thread;

  assign out_valid         = u_gold.u_issue.out_valid_q;
  assign out_tag           = u_gold.u_issue.out_tag_q;
  assign pick_valid        = u_gold.u_retire.pick_valid_q;
  assign pick_thread       = u_gold.u_retire.pick_thread_q;
  assign out_busy          = u_gold.u_retire.out_busy_q;
  assign out_thread        = u_gold.u_retire.out_thread_q;
  assign event_lock        = u_gold.u_retire.event_lock_q;
  assign event_lock_thread = u_gold.u_retire.event_lock_thread_q;

  logic [T-1:0] places_ok;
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
      places = 4'(out_valid && (out_tag == thread_t'(thread)));
      for (int unsigned stage = 0; stage < LATENCY; stage++) begin
        if (line_valid_q[stage] && (line_tag_q[stage] == thread_t'(thread))) begin
          places = places + 4'd1;
        end
      end
      places = places + 4'(u_gold.u_exec.r_valid_q && (u_gold.u_exec.r_tag_q == TW'(thread)))
          + 4'(u_gold.u_exec.o_valid_q && (u_gold.u_exec.o_tag_q == TW'(thread)))
          + 4'(u_gold.u_exec.a_valid_q && (u_gold.u_exec.a_tag_q == TW'(thread)));
      places_ok[thread] = (places == 4'(searching[thread]));
    end
  end

  always_comb begin
    if (rst_n) begin
      search_tags_in_range : assert (tags_ok);
      one_place_per_search : assert (&places_ok);
      searching_threads_busy : assert ((searching & ~busy) == '0 && (searching & done) == '0);
      done_threads_busy : assert ((done & ~busy) == '0);
      picked_thread_done : assert (!pick_valid || done[pick_thread]);
      leaving_thread_done : assert (!out_busy || done[out_thread]);
      pick_masks_one_hot :
      assert ((u_gold.u_retire.picked_q == (pick_valid ? (T'(1) << pick_thread) : T'(0)))
              && (u_gold.u_retire.leaving_q == (out_busy ? (T'(1) << out_thread) : T'(0))));
      picked_thread_not_leaving : assert (!(pick_valid && out_busy) || (pick_thread != out_thread));
      pending_threads_busy : assert ((pending & ~busy) == '0);
      retiring_thread_without_event :
      assert (!(pick_valid && pending[pick_thread]) && !(out_busy && pending[out_thread]));
      held_event_pending : assert (!event_lock || pending[event_lock_thread]);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Every output is equal in the two, except an event record while none is
  // offered and the bank of a thread that is not busy. The units that take
  // these read them only then: the capture path queues an event record only
  // with event_valid and event_ready, and the swap's completion check reads
  // a thread's bank only while the thread is busy.
  ports_t gold_seen;
  ports_t copy_seen;

  always_comb begin
    gold_seen = gold;
    copy_seen = copy;
    if (!gold.event_valid) begin
      gold_seen.event_record = '0;
      copy_seen.event_record = '0;
    end
    gold_seen.thread_bank = gold.thread_bank & gold.thread_busy;
    copy_seen.thread_bank = copy.thread_bank & gold.thread_busy;
  end

  always_comb begin
    if (!started_q) begin
      same_state_at_power_up : assume (same_state);
    end else if (rst_n) begin
      same_state_after_reset : assert (same_state);
      same_outputs : assert (gold_seen == copy_seen);
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // A search sent on bank 1, an event record and a verdict, each while a
  // thread that has not yet started holds another bank in the copy
  logic idle_bank_differs;

  assign idle_bank_differs = (u_gold.thread_bank_q != u_copy.thread_bank_q);

  always_comb begin
    if (rst_n) begin
      search_beside_other_idle_bank :
      cover (search_sent && (gold.search_bank == 1'b1) && idle_bank_differs);
      event_beside_other_idle_bank : cover (gold.event_valid && idle_bank_differs);
      verdict_beside_other_idle_bank : cover (gold.verdict_valid && idle_bank_differs);
    end
  end

endmodule
