// =============================================================================
// jm_csr_swap.sv : active program bank, swap command and bank write rules
// =============================================================================

module jm_csr_swap
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG = JM_CFG_FULL
) (
    input logic clk,
    input logic rst_n,

    // Decode of the register write in this cycle
    input  logic  write_fire,
    input  logic  command_swap,
    input  logic  command_refused,
    input  logic  entry_command,
    input  logic  entry_write_op,
    input  bank_t entry_bank,
    input  logic  bank_register,
    input  bank_t register_bank,
    output logic  entry_ordered,
    output logic  entry_refused,
    output logic  register_refused,

    // Entry updates: one in progress, or one accepted in this cycle
    input logic entry_busy,
    input logic entry_start,

    // Banks held by the engines and their threads
    input bank_t [                       CFG.num_engines-1:0] engine_bank,
    input logic  [CFG.num_engines*CFG.threads_per_engine-1:0] thread_busy,
    input bank_t [CFG.num_engines*CFG.threads_per_engine-1:0] thread_bank,

    // Bank state and events
    output bank_t active_bank,
    output logic  swap_pending,
    output logic  swap_done_flag,
    output logic  swap_done_event,
    output logic  swap_rejected_event,
    output logic  bank_rejected_event
);

  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned NT = CFG.num_engines * CFG.threads_per_engine;

  bank_t          active_q;
  bank_t          old_q;
  logic           pending_q;
  logic           flip_wait_q;
  logic           done_q;
  logic           swap_request;
  logic           flip;
  logic  [NE-1:0] engine_moved;
  logic  [NT-1:0] thread_on_old;
  logic           settled;

  // ===========================================================================
  // Write rules
  // ===========================================================================

  // While a swap is pending the old bank takes only the writes that the
  // ordered update rules cover: its SEARCH_BUDGET and INVALIDATE of its
  // entries. Before the flip the old bank is still the active one.
  assign entry_ordered = (entry_bank == active_q) || (pending_q && (entry_bank == old_q));
  assign entry_refused = pending_q && (entry_bank == old_q) && entry_write_op;
  assign register_refused = pending_q && bank_register && (register_bank == old_q);

  assign swap_request = write_fire && command_swap && !command_refused && !pending_q;
  assign swap_rejected_event = write_fire && command_swap && pending_q;
  assign bank_rejected_event = write_fire && ((entry_command && entry_refused) || register_refused);

  // ===========================================================================
  // Flip and completion
  // ===========================================================================

  // An entry update accepted in the flip cycle would be checked against one
  // bank and ordered against the other, so the flip waits for a cycle with
  // no update in progress and none starting.
  assign flip = (swap_request || flip_wait_q) && !entry_busy && !entry_start;

  for (genvar engine = 0; engine < NE; engine++) begin : g_engine
    assign engine_moved[engine] = (engine_bank[engine] == active_q);
  end

  for (genvar thread = 0; thread < NT; thread++) begin : g_thread
    assign thread_on_old[thread] = thread_busy[thread] && (thread_bank[thread] == old_q);
  end

  assign settled = pending_q && !flip_wait_q && (&engine_moved) && !(|thread_on_old);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      old_q       <= 1'b0;
      pending_q   <= 1'b0;
      flip_wait_q <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      if (swap_request) begin
        old_q     <= active_q;
        pending_q <= 1'b1;
        done_q    <= 1'b0;
      end
      if (flip) begin
        active_q    <= ~active_q;
        flip_wait_q <= 1'b0;
      end else if (swap_request) begin
        flip_wait_q <= 1'b1;
      end
      if (settled) begin
        pending_q <= 1'b0;
        done_q    <= 1'b1;
      end
    end
  end

  assign active_bank     = active_q;
  assign swap_pending    = pending_q;
  assign swap_done_flag  = done_q;
  assign swap_done_event = settled;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Bank and ordering of the update in progress
  bank_t update_bank_q;
  logic  update_ordered_q;

  always_ff @(posedge clk) begin
    if (entry_start) begin
      update_bank_q    <= entry_bank;
      update_ordered_q <= entry_ordered;
    end
  end

  no_flip_during_update :
  assert property (@(posedge clk) disable iff (!rst_n) entry_busy || entry_start |=> $stable(
      active_q
  ))
  else $error("%m: active bank flipped while an entry update was in progress");

  swap_done_after_old_threads :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      done_q
  ) |-> !(|thread_on_old) && $past(
      !(|thread_on_old)
  ))
  else $error("%m: swap done while a busy thread held the old bank");

  unordered_update_on_standby :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_busy && !update_ordered_q |->
      (update_bank_q != active_q) && !(pending_q && (update_bank_q == old_q)))
  else $error("%m: unordered update of the active bank or the old bank of a swap");

  request_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) swap_request |-> !pending_q)
  else $error("%m: swap accepted while one is pending");

  flip_only_when_pending :
  assert property (@(posedge clk) disable iff (!rst_n) flip_wait_q |-> pending_q)
  else $error("%m: flip waiting without a pending swap");

  old_bank_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_q && !flip_wait_q |-> active_q != old_q)
  else $error("%m: active bank is the old bank after the flip");

  pending_or_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(pending_q && done_q))
  else $error("%m: swap pending and done together");
`endif

endmodule
