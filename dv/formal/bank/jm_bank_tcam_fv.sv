// =============================================================================
// jm_bank_tcam_fv.sv : program store bank update proof harness
// =============================================================================

module jm_bank_tcam_fv
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          [JM_CFG_PROOF.num_engines-1:0] search_valid,
    input search_key_t   [JM_CFG_PROOF.num_engines-1:0] search_key,
    input bank_t         [JM_CFG_PROOF.num_engines-1:0] search_bank,
    input thread_t       [JM_CFG_PROOF.num_engines-1:0] search_tag,
    input logic                                         update_valid,
    input entry_update_t                                update
);

  localparam jm_cfg_t CFG = JM_CFG_PROOF;
  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned NT = CFG.num_engines * CFG.threads_per_engine;
  localparam int unsigned ENTRIES = CFG.tcam_entries;
  localparam int unsigned BANKS = PROGRAM_BANKS;
  localparam int unsigned IW = $clog2(ENTRIES);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                           search_hold;
  logic    [NE-1:0]               result_valid;
  thread_t [NE-1:0]               result_tag;
  logic    [NE-1:0]               result_hit;
  logic    [NE-1:0][ENTRY_W-1:0] result_index;
  action_t [NE-1:0]               result_action;
  logic                           update_ready;
  logic                           update_done;
  logic                           barrier_busy;
  logic                           barrier_done;

  // The barrier is not part of the property and is left idle
  jm_tcam #(
      .CFG(CFG)
  ) u_tcam (
      .clk            (clk),
      .rst_n          (rst_n),
      .search_valid   (search_valid),
      .search_key     (search_key),
      .search_bank    (search_bank),
      .search_tag     (search_tag),
      .search_hold    (search_hold),
      .result_valid   (result_valid),
      .result_tag     (result_tag),
      .result_hit     (result_hit),
      .result_index   (result_index),
      .result_action  (result_action),
      .update_valid   (update_valid),
      .update_ready   (update_ready),
      .update         (update),
      .update_done    (update_done),
      .barrier_request(1'b0),
      .thread_busy    (NT'(0)),
      .barrier_busy   (barrier_busy),
      .barrier_done   (barrier_done)
  );

  // ===========================================================================
  // Shadows
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  logic                   update_taken;
  logic                   outstanding;
  entry_update_t          taken;
  logic                   done_known;
  logic       [BANKS-1:0] unordered_in_progress;
  logic       [BANKS-1:0] write_in_progress;

  jm_bank_update_shadow u_updates (
      .clk                  (clk),
      .rst_n                (rst_n),
      .update_valid         (update_valid),
      .update_ready         (update_ready),
      .update               (update),
      .update_done          (update_done),
      .update_taken         (update_taken),
      .outstanding          (outstanding),
      .taken                (taken),
      .done_known           (done_known),
      .unordered_in_progress(unordered_in_progress),
      .write_in_progress    (write_in_progress)
  );

  logic    [BANKS-1:0][ENTRIES-1:0]            ref_valid;
  logic    [BANKS-1:0][ENTRIES-1:0][KEY_W-1:0] ref_value;
  logic    [BANKS-1:0][ENTRIES-1:0][KEY_W-1:0] ref_mask;
  action_t [BANKS-1:0][ENTRIES-1:0]            ref_action;
  logic                                        applying;
  logic    [   NE-1:0]                         result_due;
  logic    [   NE-1:0]                         result_on_time;
  logic    [   NE-1:0]                         result_tag_ok;
  logic    [   NE-1:0]                         result_checked;
  logic    [   NE-1:0]                         result_whole;
  logic    [BANKS-1:0]                         bank_in_flight;

  jm_bank_store_shadow #(
      .CFG(CFG)
  ) u_store (
      .clk                  (clk),
      .rst_n                (rst_n),
      .search_valid         (search_valid),
      .search_key           (search_key),
      .search_bank          (search_bank),
      .search_tag           (search_tag),
      .search_hold          (search_hold),
      .result_valid         (result_valid),
      .result_tag           (result_tag),
      .result_hit           (result_hit),
      .result_index         (result_index),
      .result_action        (result_action),
      .update_done          (update_done),
      .outstanding          (outstanding),
      .taken                (taken),
      .unordered_in_progress(unordered_in_progress),
      .ref_valid            (ref_valid),
      .ref_value            (ref_value),
      .ref_mask             (ref_mask),
      .ref_action           (ref_action),
      .applying             (applying),
      .result_due           (result_due),
      .result_on_time       (result_on_time),
      .result_tag_ok        (result_tag_ok),
      .result_checked       (result_checked),
      .result_whole         (result_whole),
      .bank_in_flight       (bank_in_flight)
  );

  // Cycles since the last update was taken, held at the first value past
  // the limit of an ordered update, which is written within WRITE_LIMIT
  // cycles of being taken and done one cycle later
  localparam int unsigned WRITE_LIMIT = 6;

  logic [2:0] update_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_age_q <= '0;
    end else if (update_taken) begin
      update_age_q <= 3'd1;
    end else if (update_age_q <= 3'(WRITE_LIMIT)) begin
      update_age_q <= update_age_q + 3'd1;
    end
  end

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

  // The register block names only entries that exist. The searches are
  // free, under the hold too.
  always_comb begin
    if (rst_n && update_valid) begin
      update_index_in_range : assume (32'(update.index) < ENTRIES);
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // The stored entries and the action copy of every port equal the
  // reference with the update done in this cycle applied. The update
  // sequence holds the update taken while it runs, its row is decoded by
  // the write, and the hold is up exactly while an ordered update runs.
  logic [1:0] state;
  logic       busy_state;

  assign state      = u_tcam.state_q;
  assign busy_state = (state != 2'd0);

  logic store_ok;
  logic actions_ok;
  logic drain_ok;

  action_t [NE-1:0][BANKS*ENTRIES-1:0] port_actions;

  for (genvar port = 0; port < NE; port++) begin : g_copy
    for (genvar word = 0; word < BANKS * ENTRIES; word++) begin : g_word
      assign port_actions[port][word] = u_tcam.g_port[port].u_port.u_action.g_flops.mem_q[word];
    end
  end

  always_comb begin
    store_ok   = 1'b1;
    actions_ok = 1'b1;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        logic             valid;
        logic [KEY_W-1:0] value;
        logic [KEY_W-1:0] mask;
        action_t          action;
        valid  = ref_valid[bank][entry];
        value  = ref_value[bank][entry];
        mask   = ref_mask[bank][entry];
        action = ref_action[bank][entry];
        if (applying && (taken.bank == bank_t'(bank)) && (taken.index[IW-1:0] == IW'(entry))) begin
          valid  = (taken.op == ENTRY_WRITE);
          value  = taken.entry.value;
          mask   = taken.entry.mask;
          action = taken.action;
        end
        if (u_tcam.entry_valid_q[bank][entry] != valid) begin
          store_ok = 1'b0;
        end
        if (valid && ((u_tcam.entry_value_q[bank][entry] != value)
                      || (u_tcam.entry_mask_q[bank][entry] != mask))) begin
          store_ok = 1'b0;
        end
        for (int unsigned port = 0; port < NE; port++) begin
          if (valid && (port_actions[port][bank*ENTRIES+entry] != action)) begin
            actions_ok = 1'b0;
          end
        end
      end
    end
  end

  // The hold stops new searches from the cycle after the update is taken,
  // so stage k of every search port is empty from age k + 2
  logic [NE-1:0][3:0] stage_busy;

  for (genvar port = 0; port < NE; port++) begin : g_stage
    assign stage_busy[port] = {
      u_tcam.g_port[port].u_port.encode_valid_q,
      u_tcam.g_port[port].u_port.group_valid_q,
      |u_tcam.g_port[port].u_port.match_select_q,
      |u_tcam.g_port[port].u_port.key_select_q
    };
  end

  always_comb begin
    drain_ok = 1'b1;
    for (int unsigned port = 0; port < NE; port++) begin
      for (int unsigned stage = 0; stage < 4; stage++) begin
        if (search_hold && (32'(update_age_q) >= stage + 2) && stage_busy[port][stage]) begin
          drain_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      store_matches_reference : assert (store_ok);
      actions_match_reference : assert (actions_ok);
      sequence_runs_taken_update :
      assert (busy_state == (outstanding && !update_done)
              && (!busy_state || (u_tcam.pending_q == taken))
              && (u_tcam.done_q == update_done));
      row_decoded_at_write :
      assert ((state != 2'd2) || (u_tcam.row_q
              == ((BANKS * ENTRIES)'(1) << (32'(u_tcam.pending_q.bank) * ENTRIES
                  + 32'(u_tcam.pending_q.index[IW-1:0])))));
      hold_while_ordered_update : assert (search_hold == (busy_state && u_tcam.pending_q.ordered));
      state_known : assert (state != 2'd3);
      held_stages_drain : assert (drain_ok);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      update_done_for_taken_update : assert (done_known);
      ordered_update_ends_in_time :
      assert (!(outstanding && taken.ordered && !update_done) || (update_age_q <= 3'(WRITE_LIMIT)));
      ordered_update_after_searches_of_its_bank :
      assert (!(applying && taken.ordered) || !bank_in_flight[taken.bank]);
    end
  end

  for (genvar port = 0; port < NE; port++) begin : g_port
    always_ff @(posedge clk) begin
      if (rst_n) begin
        result_at_fixed_latency : assert (result_on_time[port] && result_tag_ok[port]);
        search_sees_whole_entries : assert (result_whole[port]);
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // An ordered update that waits for a search of its bank, one done with a
  // search of its bank valid in every cycle of its hold, one done in the
  // last cycle that its time limit allows, an unordered update taken while
  // a search of the other bank runs, and checked hits of both banks
  logic [BANKS-1:0] hit_checked;
  logic             held_throughout_q;
  logic             bank_search_valid;

  always_comb begin
    bank_search_valid = 1'b0;
    for (int unsigned port = 0; port < NE; port++) begin
      if (search_valid[port] && (search_bank[port] == taken.bank)) begin
        bank_search_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_throughout_q <= 1'b0;
    end else if (update_taken) begin
      held_throughout_q <= 1'b1;
    end else if (search_hold && !bank_search_valid) begin
      held_throughout_q <= 1'b0;
    end
  end

  always_comb begin
    hit_checked = '0;
    for (int unsigned port = 0; port < NE; port++) begin
      if (result_checked[port] && result_hit[port]) begin
        hit_checked[u_store.stage_bank_q[port][4]] = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      ordered_update_drains : cover (busy_state && taken.ordered && bank_in_flight[taken.bank]);
      ordered_update_past_held_search :
      cover (update_done && taken.ordered && held_throughout_q);
      ordered_update_done_at_limit :
      cover (update_done && taken.ordered && (update_age_q == 3'(WRITE_LIMIT + 1)));
      unordered_update_beside_search :
      cover (update_taken && !update.ordered && bank_in_flight[!update.bank]);
      bank0_hit_checked : cover (hit_checked[0]);
      bank1_hit_checked : cover (hit_checked[1]);
      result_after_unordered_update : cover (|(result_checked & result_hit) && applying
                                             && !taken.ordered);
    end
  end

endmodule
