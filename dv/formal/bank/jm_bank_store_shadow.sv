// =============================================================================
// jm_bank_store_shadow.sv : reference program store and expected results
// =============================================================================

module jm_bank_store_shadow
  import jm_pkg::*;
#(
    parameter jm_cfg_t     CFG         = JM_CFG_PROOF,
    parameter int unsigned LATENCY     = 5,
    parameter bit          FULL_LOOKUP = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Search ports
    input logic        [CFG.num_engines-1:0] search_valid,
    input search_key_t [CFG.num_engines-1:0] search_key,
    input bank_t       [CFG.num_engines-1:0] search_bank,
    input thread_t     [CFG.num_engines-1:0] search_tag,
    input logic                              search_hold,

    // Results
    input logic    [CFG.num_engines-1:0]              result_valid,
    input thread_t [CFG.num_engines-1:0]              result_tag,
    input logic    [CFG.num_engines-1:0]              result_hit,
    input logic    [CFG.num_engines-1:0][ENTRY_W-1:0] result_index,
    input action_t [CFG.num_engines-1:0]              result_action,

    // Update in progress, from the update shadow
    input logic                     update_done,
    input logic                     outstanding,
    input entry_update_t            taken,
    input logic [PROGRAM_BANKS-1:0] unordered_in_progress,

    // Reference contents before the update done in this cycle
    output logic  [PROGRAM_BANKS-1:0][CFG.tcam_entries-1:0]            ref_valid,
    output logic  [PROGRAM_BANKS-1:0][CFG.tcam_entries-1:0][KEY_W-1:0] ref_value,
    output logic  [PROGRAM_BANKS-1:0][CFG.tcam_entries-1:0][KEY_W-1:0] ref_mask,
    output action_t [PROGRAM_BANKS-1:0][CFG.tcam_entries-1:0]          ref_action,
    output logic                                                       applying,

    // Per port: a result due in this cycle, its tag, and whether it is
    // checked and agrees with the reference
    output logic [CFG.num_engines-1:0] result_due,
    output logic [CFG.num_engines-1:0] result_on_time,
    output logic [CFG.num_engines-1:0] result_tag_ok,
    output logic [CFG.num_engines-1:0] result_checked,
    output logic [CFG.num_engines-1:0] result_whole,

    // Per bank, a search of the bank taken in the last LATENCY cycles
    output logic [PROGRAM_BANKS-1:0] bank_in_flight
);

  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned ENTRIES = CFG.tcam_entries;
  localparam int unsigned IW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  // ===========================================================================
  // Reference contents
  // ===========================================================================

  // An update takes effect in the cycle of its done pulse. The registers
  // below hold the contents before it, and every reader overlays the entry
  // being done, so the store is not copied each cycle.
  logic    [PROGRAM_BANKS-1:0][ENTRIES-1:0]            valid_q;
  logic    [PROGRAM_BANKS-1:0][ENTRIES-1:0][KEY_W-1:0] value_q;
  logic    [PROGRAM_BANKS-1:0][ENTRIES-1:0][KEY_W-1:0] mask_q;
  action_t [PROGRAM_BANKS-1:0][ENTRIES-1:0]            action_q;

  assign applying = update_done && outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (applying) begin
      valid_q[taken.bank][taken.index[IW-1:0]] <= (taken.op == ENTRY_WRITE);
    end
  end

  always_ff @(posedge clk) begin
    if (applying && (taken.op == ENTRY_WRITE)) begin
      value_q[taken.bank][taken.index[IW-1:0]]  <= taken.entry.value;
      mask_q[taken.bank][taken.index[IW-1:0]]   <= taken.entry.mask;
      action_q[taken.bank][taken.index[IW-1:0]] <= taken.action;
    end
  end

  assign ref_valid  = valid_q;
  assign ref_value  = value_q;
  assign ref_mask   = mask_q;
  assign ref_action = action_q;

  // One entry as it stands in this cycle
  typedef struct packed {
    logic             valid;
    logic [KEY_W-1:0] value;
    logic [KEY_W-1:0] mask;
    action_t          action;
  } entry_view_t;

  function automatic entry_view_t view(input bank_t bank, input logic [IW-1:0] index);
    entry_view_t result;
    result = '{
        valid: valid_q[bank][index],
        value: value_q[bank][index],
        mask: mask_q[bank][index],
        action: action_q[bank][index]
    };
    if (applying && (taken.bank == bank) && (taken.index[IW-1:0] == index)) begin
      result.valid = (taken.op == ENTRY_WRITE);
      if (taken.op == ENTRY_WRITE) begin
        result.value  = taken.entry.value;
        result.mask   = taken.entry.mask;
        result.action = taken.action;
      end
    end
    return result;
  endfunction

  function automatic logic entry_matches(input entry_view_t entry, input search_key_t key);
    return entry.valid && (((KEY_W'(key) ^ entry.value) & entry.mask) == '0);
  endfunction

  // ===========================================================================
  // Searches in flight
  // ===========================================================================

  // Stage k holds the search taken k + 1 cycles ago. A search is taken in a
  // cycle with its valid high and the hold low, and one that waits under the
  // hold is not in flight. A search is set apart when an unordered update of
  // its own bank was in progress in any cycle from the one it was taken in
  // to its result.
  logic        [NE-1:0][LATENCY-1:0] stage_valid_q;
  search_key_t [NE-1:0][LATENCY-1:0] stage_key_q;
  bank_t       [NE-1:0][LATENCY-1:0] stage_bank_q;
  thread_t     [NE-1:0][LATENCY-1:0] stage_tag_q;
  logic        [NE-1:0][LATENCY-1:0] stage_apart_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NE; port++) begin
        stage_valid_q[port] <= {
          stage_valid_q[port][LATENCY-2:0], search_valid[port] && !search_hold
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < NE; port++) begin
      stage_key_q[port][0]   <= search_key[port];
      stage_bank_q[port][0]  <= search_bank[port];
      stage_tag_q[port][0]   <= search_tag[port];
      stage_apart_q[port][0] <= unordered_in_progress[search_bank[port]];
      for (int unsigned stage = 1; stage < LATENCY; stage++) begin
        stage_key_q[port][stage]   <= stage_key_q[port][stage-1];
        stage_bank_q[port][stage]  <= stage_bank_q[port][stage-1];
        stage_tag_q[port][stage]   <= stage_tag_q[port][stage-1];
        stage_apart_q[port][stage] <= stage_apart_q[port][stage-1]
            || unordered_in_progress[stage_bank_q[port][stage-1]];
      end
    end
  end

  always_comb begin
    bank_in_flight = '0;
    for (int unsigned port = 0; port < NE; port++) begin
      for (int unsigned stage = 0; stage < LATENCY; stage++) begin
        if (stage_valid_q[port][stage]) begin
          bank_in_flight[stage_bank_q[port][stage]] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Expected results
  // ===========================================================================

  // The full lookup finds the lowest matching entry. Without it, only a hit
  // is checked, against its own entry, which keeps large stores fast.
  always_comb begin
    for (int unsigned port = 0; port < NE; port++) begin
      search_key_t     key;
      bank_t           bank;
      logic            hit;
      logic [IW-1:0]   index;
      action_t         action;
      entry_view_t     entry;
      key                  = stage_key_q[port][LATENCY-1];
      bank                 = stage_bank_q[port][LATENCY-1];
      result_due[port]     = stage_valid_q[port][LATENCY-1];
      result_on_time[port] = (result_valid[port] == result_due[port]);
      result_tag_ok[port]  = !result_due[port] || (result_tag[port] == stage_tag_q[port][LATENCY-1]);
      result_checked[port] = result_due[port] && !stage_apart_q[port][LATENCY-1]
          && !unordered_in_progress[bank];
      hit                  = 1'b0;
      index                = '0;
      action               = '0;
      if (FULL_LOOKUP) begin
        for (int entry_index = ENTRIES - 1; entry_index >= 0; entry_index--) begin
          entry = view(bank, IW'(entry_index));
          if (entry_matches(entry, key)) begin
            hit    = 1'b1;
            index  = IW'(entry_index);
            action = entry.action;
          end
        end
        result_whole[port] = !result_checked[port] || ((result_hit[port] == hit)
            && (!hit || ((result_index[port] == ENTRY_W'(index)) && (result_action[port] == action))));
      end else begin
        entry = view(bank, result_index[port][IW-1:0]);
        result_whole[port] = !result_checked[port] || !result_hit[port]
            || ((32'(result_index[port]) < ENTRIES) && entry_matches(entry, key)
                && (result_action[port] == entry.action));
      end
    end
  end

endmodule
