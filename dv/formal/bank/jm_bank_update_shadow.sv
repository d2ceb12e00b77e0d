// =============================================================================
// jm_bank_update_shadow.sv : program store update in progress
// =============================================================================

module jm_bank_update_shadow
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Update port between the register block and the program store
    input logic          update_valid,
    input logic          update_ready,
    input entry_update_t update,
    input logic          update_done,

    // Update taken and not yet done, up to and with its done cycle
    output logic          update_taken,
    output logic          outstanding,
    output entry_update_t taken,

    // Done only for an update taken
    output logic done_known,

    // Per bank, an update offered, taken or outstanding in this cycle
    output logic [PROGRAM_BANKS-1:0] unordered_in_progress,
    output logic [PROGRAM_BANKS-1:0] write_in_progress
);

  logic          outstanding_q;
  entry_update_t taken_q;

  assign update_taken = update_valid && update_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
    end else if (update_taken) begin
      outstanding_q <= 1'b1;
    end else if (update_done) begin
      outstanding_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (update_taken) begin
      taken_q <= update;
    end
  end

  assign outstanding = outstanding_q;
  assign taken       = taken_q;
  assign done_known  = !update_done || outstanding_q;

  // An offer counts from its first cycle, so that a search issued while the
  // update waits to be taken is already set apart
  always_comb begin
    for (int unsigned bank = 0; bank < PROGRAM_BANKS; bank++) begin
      unordered_in_progress[bank] =
          (update_valid && !update.ordered && (update.bank == bank_t'(bank)))
          || (outstanding_q && !taken_q.ordered && (taken_q.bank == bank_t'(bank)));
      write_in_progress[bank] =
          (update_valid && (update.op == ENTRY_WRITE) && (update.bank == bank_t'(bank)))
          || (outstanding_q && (taken_q.op == ENTRY_WRITE) && (taken_q.bank == bank_t'(bank)));
    end
  end

endmodule
