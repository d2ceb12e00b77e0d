# =============================================================================
# m35.sby : engine against the m35 copy, miter proof by induction
# =============================================================================

# The row changes the reset value of the threads' bank register, so the two
# engines differ in state from reset on and an equivalence check of matched
# state cannot pair them. jm_engine_m35_fv runs the design and the copy side
# by side on the same inputs at proof size (four threads), and proves by
# induction that their outputs agree and that their state differs only in
# the bank of threads that are not busy. make mutants renames the copy's
# engine module to jm_engine_mutant, and no other file of the copy may
# differ from the design's.

# Two outputs are compared only where they are read: an event record while
# it is offered, because the capture path queues it only with event_valid
# and event_ready, and a thread's bank while the thread is busy, because
# the swap's completion check reads it only then. The proof assumes reset in
# the first cycle, results returned with their tag five cycles after the
# program store takes the search, in a cycle with search_valid high and
# search_hold low (the store's fixed latency, proved by bank.tcam), and equal
# power-up values of the flops without a reset in the two engines. Every
# other input is free. The cover task shows a search sent on bank 1, an
# event record and a verdict, each while an idle thread's bank differs.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv jm_pkg.sv jm_ram_pkg.sv jm_ram_1r1w.sv jm_fifo.sv jm_rr_arb.sv jm_window.sv jm_engine_pkg.sv jm_engine_alu.sv jm_engine_regs.sv jm_engine_control.sv jm_engine_exec.sv jm_engine_issue.sv jm_engine_retire.sv jm_engine.sv jm_engine_mutant.sv jm_engine_m35_fv.sv --top jm_engine_m35_fv
prep -top jm_engine_m35_fv
flatten
memory_map
cover: chformal -remove -assert
opt_clean

[files]
@ROOT@/rtl/common/macros/fakeregfile_128x64.sv
@ROOT@/rtl/common/macros/fakeregfile_32x46.sv
@ROOT@/rtl/common/macros/fakeregfile_64x64.sv
@ROOT@/rtl/common/jm_pkg.sv
@ROOT@/rtl/common/jm_ram_pkg.sv
@ROOT@/rtl/common/jm_ram_1r1w.sv
@ROOT@/rtl/common/jm_fifo.sv
@ROOT@/rtl/common/jm_rr_arb.sv
@ROOT@/rtl/window/jm_window.sv
@ROOT@/rtl/engine/jm_engine_pkg.sv
@ROOT@/rtl/engine/jm_engine_alu.sv
@ROOT@/rtl/engine/jm_engine_regs.sv
@ROOT@/rtl/engine/jm_engine_control.sv
@ROOT@/rtl/engine/jm_engine_exec.sv
@ROOT@/rtl/engine/jm_engine_issue.sv
@ROOT@/rtl/engine/jm_engine_retire.sv
@ROOT@/rtl/engine/jm_engine.sv
@MUTANT@/jm_engine_mutant.sv
@ROOT@/dv/mutants/jm_engine_m35_fv.sv
