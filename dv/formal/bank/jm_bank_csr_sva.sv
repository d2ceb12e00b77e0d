// =============================================================================
// jm_bank_csr_sva.sv : register block bank swap properties as assertions
// =============================================================================

// Bound into jm_csr, on its ports and its swap and entry status. The engine
// and program store behaviour that the proof assumes is checked here as
// assertions on those units' outputs.
module jm_bank_csr_sva
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG = JM_CFG_PROOF
) (
    input logic                                                           clk,
    input logic                                                           rst_n,
    input bank_t                                                          active_bank,
    input bank_t         [                       CFG.num_engines-1:0]     engine_bank,
    input logic          [CFG.num_engines*CFG.threads_per_engine-1:0]     thread_busy,
    input bank_t         [CFG.num_engines*CFG.threads_per_engine-1:0]     thread_bank,
    input logic                                                           update_valid,
    input logic                                                           update_ready,
    input entry_update_t                                                  update,
    input logic                                                           update_done,
    input program_cfg_t  [                         PROGRAM_BANKS-1:0]     programs,
    input class_start_t  [PROGRAM_BANKS-1:0][CFG.num_classes-1:0]         class_start,
    input logic                                                           swap_done_flag,
    input logic                                                           entry_busy
);

  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned NT = CFG.num_engines * CFG.threads_per_engine;
  localparam int unsigned TPE = CFG.threads_per_engine;

  logic                     update_taken;
  logic                     outstanding;
  entry_update_t            taken;
  logic                     done_known;
  logic [PROGRAM_BANKS-1:0] unordered_in_progress;
  logic [PROGRAM_BANKS-1:0] write_in_progress;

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

  logic [PROGRAM_BANKS-1:0] held;
  logic                     threads_on_active;
  logic                     update_in_progress;

  always_comb begin
    held              = '0;
    threads_on_active = 1'b1;
    for (int unsigned thread = 0; thread < NT; thread++) begin
      if (thread_busy[thread]) begin
        held[thread_bank[thread]] = 1'b1;
        if (thread_bank[thread] != active_bank) begin
          threads_on_active = 1'b0;
        end
      end
    end
  end

  assign update_in_progress = update_valid || outstanding;

  // ===========================================================================
  // Engine and program store contract
  // ===========================================================================

  engines_reset_idle :
  assert property (@(posedge clk) !rst_n |-> (thread_busy == '0) && (engine_bank == '0))
  else $error("%m: busy threads or a bank other than 0 in reset");

  done_for_taken_update :
  assert property (@(posedge clk) disable iff (!rst_n) done_known)
  else $error("%m: program store done without an update taken");

  for (genvar engine = 0; engine < NE; engine++) begin : g_engine
    engine_follows_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        (engine_bank[engine] == $past(engine_bank[engine])) || (engine_bank[engine] == $past(active_bank)))
    else $error("%m: engine %0d bank moved away from the active bank", engine);
  end

  for (genvar thread = 0; thread < NT; thread++) begin : g_thread
    thread_keeps_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        thread_busy[thread] |=> !thread_busy[thread] || $stable(thread_bank[thread]))
    else $error("%m: thread %0d changed bank while busy", thread);

    thread_takes_engine_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        !thread_busy[thread] ##1 thread_busy[thread] |->
        thread_bank[thread] == $past(engine_bank[thread/TPE]))
    else $error("%m: thread %0d did not take its engine's bank", thread);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  update_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |-> (32'(update.index) < CFG.tcam_entries))
  else $error("%m: update of entry %0d past %0d entries", update.index, CFG.tcam_entries);

  swap_done_after_old_threads :
  assert property (@(posedge clk) disable iff (!rst_n) swap_done_flag |-> threads_on_active)
  else $error("%m: swap done while a busy thread holds the old bank");

  flip_outside_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_bank != $past(active_bank) |->
      !$past(update_in_progress) && !$past(entry_busy) && !update_valid)
  else $error("%m: active bank flipped with an entry update in progress");

  for (genvar bank = 0; bank < PROGRAM_BANKS; bank++) begin : g_bank
    unordered_update_on_unheld_standby :
    assert property (@(posedge clk) disable iff (!rst_n)
        unordered_in_progress[bank] |-> (active_bank != bank_t'(bank)) && !held[bank])
    else $error("%m: unordered update of bank %0d, active or held by a thread", bank);

    no_write_to_held_inactive_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_in_progress[bank] |-> (active_bank == bank_t'(bank)) || !held[bank])
    else $error("%m: entry write to bank %0d, inactive and held by a thread", bank);

    held_inactive_settings_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        held[bank] && (active_bank != bank_t'(bank)) |->
        $stable(programs[bank].number) && $stable(programs[bank].default_keep)
        && $stable(class_start[bank]))
    else $error("%m: settings of bank %0d changed while a thread holds it", bank);
  end

endmodule
