// =============================================================================
// jm_bank_tcam_sva.sv : program store bank update properties as assertions
// =============================================================================

// Bound into jm_tcam. The register block behaviour that the proof assumes,
// and the composition of the engine and register block properties, are
// checked here as assertions on the searches and updates.
// FULL_LOOKUP 0 checks each hit against its own entry only, without the
// search for a lower match, which keeps a full-size store fast.
module jm_bank_tcam_sva
  import jm_pkg::*;
#(
    parameter jm_cfg_t     CFG         = JM_CFG_PROOF,
    parameter int unsigned LATENCY     = 5,
    parameter bit          FULL_LOOKUP = 1'b1
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic          [CFG.num_engines-1:0]              search_valid,
    input search_key_t   [CFG.num_engines-1:0]              search_key,
    input bank_t         [CFG.num_engines-1:0]              search_bank,
    input thread_t       [CFG.num_engines-1:0]              search_tag,
    input logic                                          search_hold,
    input logic          [CFG.num_engines-1:0]              result_valid,
    input thread_t       [CFG.num_engines-1:0]              result_tag,
    input logic          [CFG.num_engines-1:0]              result_hit,
    input logic          [CFG.num_engines-1:0][ENTRY_W-1:0] result_index,
    input action_t       [CFG.num_engines-1:0]              result_action,
    input logic                                          update_valid,
    input logic                                          update_ready,
    input entry_update_t                                 update,
    input logic                                          update_done
);

  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned ENTRIES = CFG.tcam_entries;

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

  logic    [PROGRAM_BANKS-1:0][ENTRIES-1:0]            ref_valid;
  logic    [PROGRAM_BANKS-1:0][ENTRIES-1:0][KEY_W-1:0] ref_value;
  logic    [PROGRAM_BANKS-1:0][ENTRIES-1:0][KEY_W-1:0] ref_mask;
  action_t [PROGRAM_BANKS-1:0][ENTRIES-1:0]            ref_action;
  logic                                                applying;
  logic    [           NE-1:0]                         result_due;
  logic    [           NE-1:0]                         result_on_time;
  logic    [           NE-1:0]                         result_tag_ok;
  logic    [           NE-1:0]                         result_checked;
  logic    [           NE-1:0]                         result_whole;
  logic    [PROGRAM_BANKS-1:0]                         bank_in_flight;

  jm_bank_store_shadow #(
      .CFG        (CFG),
      .LATENCY    (LATENCY),
      .FULL_LOOKUP(FULL_LOOKUP)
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

  // ===========================================================================
  // Engine and register block contract
  // ===========================================================================

  update_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |-> (32'(update.index) < ENTRIES))
  else $error("%m: update of entry %0d past %0d entries", update.index, ENTRIES);

  // The composition of the engine and register block properties: a search
  // never runs beside an unordered update of its own bank
  for (genvar port = 0; port < NE; port++) begin : g_contract
    no_search_beside_unordered_update :
    assert property (@(posedge clk) disable iff (!rst_n) result_due[port] |-> result_checked[port])
    else $error("%m: search of port %0d ran beside an unordered update of its bank", port);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  update_done_for_taken_update :
  assert property (@(posedge clk) disable iff (!rst_n) done_known)
  else $error("%m: update done without an update taken");

  // Written by the sixth cycle after it is taken, so done by the seventh
  ordered_update_ends_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_taken && update.ordered |-> ##[1:LATENCY+2] update_done)
  else $error("%m: ordered update not done %0d cycles after it was taken", LATENCY + 2);

  ordered_update_after_searches_of_its_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      applying && taken.ordered |-> !bank_in_flight[taken.bank])
  else $error("%m: ordered update of bank %0d done with a search of it in flight", taken.bank);

  for (genvar port = 0; port < NE; port++) begin : g_port
    result_at_fixed_latency :
    assert property (@(posedge clk) disable iff (!rst_n) result_on_time[port] && result_tag_ok[port])
    else $error("%m: result of port %0d not %0d cycles after its search", port, LATENCY);

    search_sees_whole_entries :
    assert property (@(posedge clk) disable iff (!rst_n) result_whole[port])
    else $error("%m: result of port %0d differs from the entries of its bank", port);
  end

endmodule
