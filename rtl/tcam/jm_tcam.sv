// =============================================================================
// jm_tcam.sv : ternary program store with four search ports
// =============================================================================

module jm_tcam
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG      = JM_CFG_FULL,
    parameter type     key_t    = search_key_t,
    parameter type     result_t = action_t,
    parameter type     update_t = entry_update_t
) (
    input logic clk,
    input logic rst_n,

    // Search ports, one per engine, one key per cycle each
    input  logic    [CFG.num_engines-1:0] search_valid,
    input  key_t    [CFG.num_engines-1:0] search_key,
    input  bank_t   [CFG.num_engines-1:0] search_bank,
    input  thread_t [CFG.num_engines-1:0] search_tag,
    output logic                          search_hold,

    // Results at a fixed latency, in order per port
    output logic    [CFG.num_engines-1:0]              result_valid,
    output thread_t [CFG.num_engines-1:0]              result_tag,
    output logic    [CFG.num_engines-1:0]              result_hit,
    output logic    [CFG.num_engines-1:0][ENTRY_W-1:0] result_index,
    output result_t [CFG.num_engines-1:0]              result_action,

    // Entry updates
    input  logic    update_valid,
    output logic    update_ready,
    input  update_t update,
    output logic    update_done,

    // Retire barrier
    input  logic                                              barrier_request,
    input  logic [CFG.num_engines*CFG.threads_per_engine-1:0] thread_busy,
    output logic                                              barrier_busy,
    output logic                                              barrier_done
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned BANKS = PROGRAM_BANKS;
  localparam int unsigned ENTRIES = CFG.tcam_entries;
  localparam int unsigned THREADS = CFG.num_engines * CFG.threads_per_engine;
  localparam int unsigned IW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  // Search to result, in cycles
  localparam int unsigned SEARCH_LATENCY = 5;

  // ===========================================================================
  // Entry storage
  // ===========================================================================

  logic [BANKS-1:0][ENTRIES-1:0]            entry_valid_q;
  logic [BANKS-1:0][ENTRIES-1:0][KEY_W-1:0] entry_value_q;
  logic [BANKS-1:0][ENTRIES-1:0][KEY_W-1:0] entry_mask_q;

  // ===========================================================================
  // Update sequence
  // ===========================================================================

  typedef enum logic [1:0] {
    UPDATE_IDLE,
    UPDATE_DRAIN,
    UPDATE_WRITE
  } update_state_e;

  update_state_e                        state_q;
  update_t                              pending_q;
  logic                                 hold_q;
  logic                                 done_q;
  logic          [   NE-1:0][BANKS-1:0] port_busy;
  logic          [BANKS-1:0]            bank_busy;
  logic          [BANKS-1:0]            bank_searched;
  logic          [   NE-1:0]            search_take;
  logic                                 drained;
  logic                                 entry_write;
  logic          [   IW-1:0]            entry_index;

  // An engine keeps its search valid under the hold, so a search is taken
  // only while the hold is low
  assign search_take = hold_q ? '0 : search_valid;

  // Searches in flight per bank, and those taken this cycle
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_busy[bank]     = 1'b0;
      bank_searched[bank] = 1'b0;
      for (int unsigned port = 0; port < NE; port++) begin
        bank_busy[bank] |= port_busy[port][bank];
        bank_searched[bank] |= search_take[port] && (search_bank[port] == bank_t'(bank));
      end
    end
  end

  assign drained     = !bank_busy[pending_q.bank] && !bank_searched[pending_q.bank];
  assign entry_write = (state_q == UPDATE_WRITE);
  assign entry_index = pending_q.index[IW-1:0];

  // An ordered update raises the hold the cycle after it is taken and drops
  // it after the write, so a search issued in the accepting cycle still
  // drains. Only searches of the updated bank are waited for. An update of
  // the standby bank raises no hold and spends its drain cycle decoding the
  // row.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= UPDATE_IDLE;
      hold_q  <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        UPDATE_IDLE: begin
          if (update_valid) begin
            state_q <= UPDATE_DRAIN;
            hold_q  <= update.ordered;
          end
        end
        UPDATE_DRAIN: begin
          if (drained || !pending_q.ordered) begin
            state_q <= UPDATE_WRITE;
          end
        end
        default: begin
          state_q <= UPDATE_IDLE;
          hold_q  <= 1'b0;
          done_q  <= 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == UPDATE_IDLE) && update_valid) begin
      pending_q <= update;
    end
  end

  // Row select
  // The bank and row of the pending update are decoded into flops during
  // the drain cycle, so that the row load enables start at a register and a
  // single write strobe instead of at the index decode.
  logic [BANKS-1:0][ENTRIES-1:0] row_q;
  logic                          row_write;
  logic                          row_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        for (int unsigned row = 0; row < ENTRIES; row++) begin
          row_q[bank][row] <= (pending_q.bank == bank_t'(bank)) && (entry_index == IW'(row));
        end
      end
    end
  end

  assign row_write = entry_write && (pending_q.op == ENTRY_WRITE);
  assign row_clear = entry_write && (pending_q.op != ENTRY_WRITE);

  // Entry words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        for (int unsigned row = 0; row < ENTRIES; row++) begin
          if (row_q[bank][row] && row_write) begin
            entry_valid_q[bank][row] <= 1'b1;
          end else if (row_q[bank][row] && row_clear) begin
            entry_valid_q[bank][row] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned row = 0; row < ENTRIES; row++) begin
        if (row_q[bank][row] && row_write) begin
          entry_value_q[bank][row] <= pending_q.entry.value;
          entry_mask_q[bank][row]  <= pending_q.entry.mask;
        end
      end
    end
  end

  assign update_ready = (state_q == UPDATE_IDLE);
  assign update_done  = done_q;
  assign search_hold  = hold_q;

  // ===========================================================================
  // Search ports
  // ===========================================================================

  for (genvar port = 0; port < NE; port++) begin : g_port
    jm_tcam_port #(
        .ENTRIES (ENTRIES),
        .key_t   (key_t),
        .result_t(result_t)
    ) u_port (
        .clk           (clk),
        .rst_n         (rst_n),
        .search_valid  (search_take[port]),
        .search_key    (search_key[port]),
        .search_bank   (search_bank[port]),
        .search_tag    (search_tag[port]),
        .entry_valid   (entry_valid_q),
        .entry_value   (entry_value_q),
        .entry_mask    (entry_mask_q),
        .action_write  (row_write),
        .action_address({pending_q.bank, entry_index}),
        .action_data   (result_t'(pending_q.action)),
        .busy          (port_busy[port]),
        .result_valid  (result_valid[port]),
        .result_tag    (result_tag[port]),
        .result_hit    (result_hit[port]),
        .result_index  (result_index[port]),
        .result_action (result_action[port])
    );
  end

  // ===========================================================================
  // Retire barrier
  // ===========================================================================

  // A snapshot thread is struck off in any cycle its busy bit is low. A
  // request while a barrier is open adds the new busy threads to the wait.
  logic [THREADS-1:0] waiting_q;
  logic [THREADS-1:0] waiting_next;
  logic               barrier_busy_q;
  logic               barrier_done_q;

  assign waiting_next = (waiting_q | {THREADS{barrier_request}}) & thread_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q      <= '0;
      barrier_busy_q <= 1'b0;
      barrier_done_q <= 1'b0;
    end else begin
      waiting_q      <= waiting_next;
      barrier_done_q <= 1'b0;
      if (barrier_request) begin
        barrier_busy_q <= 1'b1;
      end else if (barrier_busy_q && (waiting_next == '0)) begin
        barrier_busy_q <= 1'b0;
        barrier_done_q <= 1'b1;
      end
    end
  end

  assign barrier_busy = barrier_busy_q;
  assign barrier_done = barrier_done_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  held_search_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n) search_hold |-> (bank_searched == '0))
  else $error("%m: search under the hold counted as taken");

  ordered_update_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == UPDATE_IDLE) && update_valid && update.ordered |-> ##[2:SEARCH_LATENCY+1] entry_write)
  else $error("%m: ordered update not written %0d cycles after it was taken", SEARCH_LATENCY + 1);

  ordered_write_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_write && pending_q.ordered |-> !bank_busy[pending_q.bank])
  else $error("%m: entry of bank %0d written with a search of it in flight", pending_q.bank);

  // Nothing here orders a standby write against searches of its own bank,
  // so none may be in flight: a swap ends only once the old bank is idle.
  standby_bank_unsearched :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_write && !pending_q.ordered |-> !bank_busy[pending_q.bank])
  else $error("%m: standby bank %0d written while a search of it is in flight", pending_q.bank);

  hold_through_ordered_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q != UPDATE_IDLE) && pending_q.ordered |-> search_hold)
  else $error("%m: hold dropped before the entry was written");

  hold_only_for_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_hold |-> (state_q != UPDATE_IDLE) && pending_q.ordered)
  else $error("%m: hold up without an ordered update");

  standby_update_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid && update_ready && !update.ordered |-> ##3 update_done)
  else $error("%m: standby update not done three cycles after it was taken");

  row_select_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_write |-> (row_q == ((BANKS * ENTRIES)'(1) << (32'(pending_q.bank) * ENTRIES
          + 32'(entry_index)))))
  else $error("%m: row select not settled at the entry write");

  done_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) update_done |-> $past(entry_write))
  else $error("%m: update done without a write");

  index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid && update_ready |-> (32'(update.index) < ENTRIES))
  else $error("%m: update index %0d past %0d entries", update.index, ENTRIES);

  logic [SEARCH_LATENCY-1:0][NE-1:0] issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[SEARCH_LATENCY-2:0], search_hold ? '0 : search_valid};
    end
  end

  fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid == issued_q[SEARCH_LATENCY-1])
  else $error("%m: results %b not %0d cycles after searches", result_valid, SEARCH_LATENCY);

  barrier_done_closes :
  assert property (@(posedge clk) disable iff (!rst_n) barrier_done |-> !barrier_busy)
  else $error("%m: barrier done while still busy");
`endif

endmodule
