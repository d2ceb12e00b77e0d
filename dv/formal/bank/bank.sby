[tasks]
engine engine_unit
enginecover engine_unit cover
csr csr_unit
csrcover csr_unit cover
tcam tcam_unit
timing tcam_unit
tcamcover tcam_unit cover

[options]
engine: mode prove
engine: depth 2
enginecover: mode cover
enginecover: depth 16
csr: mode prove
csr: depth 2
csrcover: mode cover
csrcover: depth 24
tcam: mode prove
tcam: depth 6
timing: mode prove
timing: depth 6
tcamcover: mode cover
tcamcover: depth 16

[engines]
engine: smtbmc bitwuzla
enginecover: smtbmc bitwuzla
csr: smtbmc bitwuzla
csrcover: smtbmc bitwuzla
tcam: smtbmc bitwuzla
timing: smtbmc bitwuzla
tcamcover: smtbmc bitwuzla

[script]
engine_unit: read_slang -D FORMAL fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv jm_pkg.sv jm_ram_pkg.sv jm_ram_1r1w.sv jm_fifo.sv jm_rr_arb.sv jm_window.sv jm_engine_pkg.sv jm_engine_alu.sv jm_engine_regs.sv jm_engine_control.sv jm_engine_exec.sv jm_engine_issue.sv jm_engine_retire.sv jm_engine.sv jm_bank_search_shadow.sv jm_bank_engine_fv.sv --top jm_bank_engine_fv
engine_unit: prep -top jm_bank_engine_fv
engine: chformal -remove c:read_data_for_read c:handoff_length_in_range
csr_unit: read_slang -D FORMAL jm_pkg.sv jm_reg_slice.sv jm_fifo.sv jm_csr_time.sv jm_csr_counters.sv jm_csr_ring.sv jm_csr_bus.sv jm_csr_command.sv jm_csr_programs.sv jm_csr_swap.sv jm_csr_registers.sv jm_csr.sv jm_bank_update_shadow.sv jm_bank_csr_fv.sv --top jm_bank_csr_fv
csr_unit: prep -top jm_bank_csr_fv
tcam_unit: read_slang -D FORMAL fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv jm_pkg.sv jm_ram_pkg.sv jm_ram_1r1w.sv jm_tcam_port.sv jm_tcam.sv jm_bank_update_shadow.sv jm_bank_store_shadow.sv jm_bank_tcam_fv.sv --top jm_bank_tcam_fv
tcam_unit: prep -top jm_bank_tcam_fv
timing: chformal -remove c:*update_index_in_range c:*search_sees_whole_entries c:*ordered_update_after_searches_of_its_bank c:*store_matches_reference c:*actions_match_reference
flatten
cover: chformal -remove -assert
memory_map
opt_clean
splitcells
splitnets
opt_clean -purge

[files]
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/jm_pkg.sv
rtl/common/jm_ram_pkg.sv
rtl/common/jm_ram_1r1w.sv
rtl/common/jm_fifo.sv
rtl/common/jm_rr_arb.sv
rtl/common/jm_reg_slice.sv
rtl/window/jm_window.sv
rtl/engine/jm_engine_pkg.sv
rtl/engine/jm_engine_alu.sv
rtl/engine/jm_engine_regs.sv
rtl/engine/jm_engine_control.sv
rtl/engine/jm_engine_exec.sv
rtl/engine/jm_engine_issue.sv
rtl/engine/jm_engine_retire.sv
rtl/engine/jm_engine.sv
rtl/csr/jm_csr_time.sv
rtl/csr/jm_csr_counters.sv
rtl/csr/jm_csr_ring.sv
rtl/csr/jm_csr_bus.sv
rtl/csr/jm_csr_command.sv
rtl/csr/jm_csr_programs.sv
rtl/csr/jm_csr_swap.sv
rtl/csr/jm_csr_registers.sv
rtl/csr/jm_csr.sv
rtl/tcam/jm_tcam_port.sv
rtl/tcam/jm_tcam.sv
dv/formal/bank/jm_bank_update_shadow.sv
dv/formal/bank/jm_bank_search_shadow.sv
dv/formal/bank/jm_bank_store_shadow.sv
dv/formal/bank/jm_bank_engine_fv.sv
dv/formal/bank/jm_bank_csr_fv.sv
dv/formal/bank/jm_bank_tcam_fv.sv
