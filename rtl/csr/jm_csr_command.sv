// =============================================================================
// jm_csr_command.sv : command pulses, done flags and program updates
// =============================================================================

module jm_csr_command
  import jm_pkg::*;
#(
    parameter type update_t = entry_update_t
) (
    input logic clk,
    input logic rst_n,

    // Accepted writes of COMMAND and ENTRY_COMMAND
    input logic          command_write,
    input logic          command_clear,
    input logic          command_flush,
    input logic          command_barrier,
    input logic          entry_write,
    input entry_update_t staged_update,

    // Flow table commands and barrier
    output logic table_clear,
    output logic cache_flush,
    output logic barrier_request,
    input  logic clear_done,
    input  logic flush_done,
    input  logic barrier_done,

    // Program store
    output logic    update_valid,
    input  logic    update_ready,
    output update_t update,
    input  logic    update_done,

    // Status bits
    output logic clear_done_flag,
    output logic flush_done_flag,
    output logic barrier_done_flag,
    output logic entry_busy
);

  logic clear_done_q;
  logic flush_done_q;
  logic barrier_done_q;
  logic entry_busy_q;
  logic update_valid_q;
  logic table_clear_q;
  logic cache_flush_q;
  logic barrier_request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_clear_q     <= 1'b0;
      cache_flush_q     <= 1'b0;
      barrier_request_q <= 1'b0;
      clear_done_q      <= 1'b0;
      flush_done_q      <= 1'b0;
      barrier_done_q    <= 1'b0;
      entry_busy_q      <= 1'b0;
      update_valid_q    <= 1'b0;
    end else begin
      table_clear_q     <= command_write && command_clear;
      cache_flush_q     <= command_write && command_flush;
      barrier_request_q <= command_write && command_barrier;

      // Done flags clear when their command is issued again
      if (clear_done) clear_done_q <= 1'b1;
      else if (table_clear_q) clear_done_q <= 1'b0;
      if (flush_done) flush_done_q <= 1'b1;
      else if (cache_flush_q) flush_done_q <= 1'b0;
      if (barrier_done) barrier_done_q <= 1'b1;
      else if (barrier_request_q) barrier_done_q <= 1'b0;

      if (update_valid_q && update_ready) begin
        update_valid_q <= 1'b0;
      end
      if (update_done) begin
        entry_busy_q <= 1'b0;
      end
      if (entry_write) begin
        update_valid_q <= 1'b1;
        entry_busy_q   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (entry_write) begin
      update <= update_t'(staged_update);
    end
  end

  assign table_clear       = table_clear_q;
  assign cache_flush       = cache_flush_q;
  assign barrier_request   = barrier_request_q;
  assign update_valid      = update_valid_q;
  assign clear_done_flag   = clear_done_q;
  assign flush_done_flag   = flush_done_q;
  assign barrier_done_flag = barrier_done_q;
  assign entry_busy        = entry_busy_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  update_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid && !update_ready |=> update_valid && $stable(
      update
  ))
  else $error("%m: program store update changed before it was taken");

  update_only_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |-> entry_busy_q)
  else $error("%m: update offered without an entry command");

  no_entry_write_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) entry_write |-> !entry_busy_q)
  else $error("%m: entry command accepted while an update is in progress");
`endif

endmodule
