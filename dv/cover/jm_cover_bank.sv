// =============================================================================
// jm_cover_bank.sv : cover points of the program banks and swaps
// =============================================================================

// Flips seen at the register block's ports
module jm_cover_bank_csr
  import jm_pkg::*;
#(
    parameter  jm_cfg_t     CFG = JM_CFG_FULL,
    localparam int unsigned NE  = CFG.num_engines,
    localparam int unsigned TE  = CFG.threads_per_engine,
    localparam int unsigned NT  = NE * TE
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input bank_t                                 active_bank,
    input bank_t        [           NE-1:0]      engine_bank,
    input logic         [           NT-1:0]      thread_busy,
    input bank_t        [           NT-1:0]      thread_bank,
    input program_cfg_t [PROGRAM_BANKS-1:0]      programs
);

  bank_t              active_q;
  bank_t [NE-1:0]     engine_q;
  logic  [NE-1:0]     flipped_q;
  logic  [NT-1:0]     busy_q;

  // The flip with threads at work and with the numbers of the two banks
  // equal or not; hand-offs and retirements in the cycle an engine takes the
  // flip, a hand-off there on the old bank and one in the next cycle on the
  // new bank; threads of the old bank still running once every engine holds
  // the new one. A thread's bank is registered with its busy bit, so a
  // hand-off seen in the flip cycle took the engine's bank before the flip.
  covergroup cg_bank_flip with function sample (int unsigned kind);
    cp_kind : coverpoint kind {
      bins flip_busy          = {0};
      bins numbers_equal      = {1};
      bins numbers_differ     = {2};
      bins handoff_at_flip    = {3};
      bins retire_at_flip     = {4};
      bins handoff_old_bank   = {5};
      bins handoff_after_flip = {6};
      bins old_thread_waited  = {7};
    }
  endgroup

  cg_bank_flip flip_cov = new();

  always_ff @(posedge clk) begin
    active_q <= active_bank;
    engine_q <= engine_bank;
    busy_q   <= rst_n ? thread_busy : '0;
    for (int unsigned engine = 0; engine < NE; engine++) begin
      flipped_q[engine] <= rst_n && (engine_bank[engine] != engine_q[engine]);
    end
    if (rst_n) begin
      if (active_bank != active_q) begin
        if (thread_busy != '0) flip_cov.sample(0);
        flip_cov.sample((programs[0].number == programs[1].number) ? 1 : 2);
      end
      for (int unsigned engine = 0; engine < NE; engine++) begin
        if (engine_bank[engine] != engine_q[engine]) begin
          for (int unsigned thread = engine * TE; thread < (engine + 1) * TE; thread++) begin
            if (thread_busy[thread] && !busy_q[thread]) begin
              flip_cov.sample(3);
              if (thread_bank[thread] == engine_q[engine]) flip_cov.sample(5);
            end
            if (!thread_busy[thread] && busy_q[thread]) flip_cov.sample(4);
          end
        end
        if (flipped_q[engine]) begin
          for (int unsigned thread = engine * TE; thread < (engine + 1) * TE; thread++) begin
            if (thread_busy[thread] && !busy_q[thread] && thread_bank[thread] == engine_bank[engine]) flip_cov.sample(6);
          end
        end
      end
      if (engine_bank == {NE{active_bank}}) begin
        for (int unsigned thread = 0; thread < NT; thread++) begin
          if (thread_busy[thread] && thread_bank[thread] != active_bank) flip_cov.sample(7);
        end
      end
    end
  end

endmodule

// Swap situations that the tests reached, as the testbench saw them at the
// ports
module jm_cover_bank_tests
  import jm_tb_pkg::*;
(
    input logic clk
);

  covergroup cg_bank_situation with function sample (bank_situation_e situation);
    cp_situation : coverpoint situation {
      bins swap_line_rate      = {BANK_SWAP_LINE_RATE};
      bins restart             = {BANK_RESTART};
      bins continue_flow       = {BANK_CONTINUE};
      bins standby_write       = {BANK_STANDBY_WRITE};
      bins swap_refused        = {BANK_SWAP_REFUSED};
      bins swap_with_command   = {BANK_SWAP_WITH_COMMAND};
      bins old_write_refused   = {BANK_OLD_WRITE_REFUSED};
      bins old_budget_taken    = {BANK_OLD_BUDGET_TAKEN};
      bins old_invalidate      = {BANK_OLD_INVALIDATE_TAKEN};
      bins runaway_stopped     = {BANK_RUNAWAY_STOPPED};
      bins swap_entry_busy     = {BANK_SWAP_ENTRY_BUSY};
      bins reset_pending       = {BANK_RESET_PENDING};
      bins swap_after_done     = {BANK_SWAP_AFTER_DONE};
      bins swap_ring_full      = {BANK_SWAP_RING_FULL};
      bins loop_mixed          = {BANK_LOOP_MIXED};
      bins swap_after_load     = {BANK_SWAP_AFTER_LOAD};
    }
  endgroup

  cg_bank_situation situation_cov = new();

  always @(posedge clk) begin
    while (jm_bank_cover::seen.size() > 0) situation_cov.sample(jm_bank_cover::seen.pop_front());
  end

endmodule
