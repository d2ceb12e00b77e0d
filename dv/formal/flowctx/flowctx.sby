[tasks]
bmc full props
cover full props
reach full props
rules whole
rulescover whole
port cut
portcover cut

[options]
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 16
reach: mode cover
reach: depth 17
rules: mode prove
rules: depth 1
rulescover: mode cover
rulescover: depth 23
port: mode prove
port: depth 1
portcover: mode cover
portcover: depth 20

[engines]
bmc: smtbmc yices
cover: smtbmc yices
reach: smtbmc yices
rules: smtbmc bitwuzla
rulescover: smtbmc yices
port: smtbmc yices
portcover: smtbmc bitwuzla

[script]
read_slang -D FORMAL \
  fakeram7_2048x39.sv \
  fakeram7_256x256.sv \
  fakeram7_64x256.sv \
  fakeram_256x128.sv \
  fakeram_256x64.sv \
  fakeram_512x8.sv \
  fakeregfile_128x64.sv \
  fakeregfile_32x46.sv \
  fakeregfile_64x64.sv \
  jm_pkg.sv \
  jm_ram_pkg.sv \
  jm_ram_sp.sv \
  jm_fifo.sv \
  jm_ram_1r1w.sv \
  jm_rr_arb.sv \
  jm_reg_slice.sv \
  jm_flowctx_pkg.sv \
  jm_flowctx_fill.sv \
  jm_flowctx_mem.sv \
  jm_flowctx_issue.sv \
  jm_flowctx_pick.sv \
  jm_flowctx_sets.sv \
  jm_flowctx_decide.sv \
  jm_flowctx_data.sv \
  jm_flowctx_context.sv \
  jm_flowctx_slice.sv \
  jm_flowctx.sv \
  jm_flowctx_shadow.sv \
  jm_flowctx_entries.sv \
  jm_flowctx_fv.sv \
  jm_flowctx_port_fv.sv \
  jm_flowctx_rules_fv.sv \
  --top jm_flowctx_fv --top jm_flowctx_port_fv --top jm_flowctx_rules_fv
full: delete jm_flowctx_port_fv jm_flowctx_rules_fv
full: prep -top jm_flowctx_fv
cut: delete jm_flowctx_fv jm_flowctx_rules_fv
cut: prep -top jm_flowctx_port_fv
whole: delete jm_flowctx_fv jm_flowctx_port_fv
whole: prep -top jm_flowctx_rules_fv
flatten
# The port tasks cut the set-update pipeline and the data stages at their
# outputs toward the fill entries, the write tracker, the write queue and the
# returned-bucket queue
cut: cutpoint w:u_flowctx.g_slice?0?.u_slice.fill_alloc w:u_flowctx.g_slice?0?.u_slice.fill_alloc_bucket
cut: cutpoint w:u_flowctx.g_slice?0?.u_slice.write_alloc w:u_flowctx.g_slice?0?.u_slice.write_alloc_bucket
cut: cutpoint w:u_flowctx.g_slice?0?.u_slice.write_push w:u_flowctx.g_slice?0?.u_slice.write_entry
cut: cutpoint w:u_flowctx.g_slice?0?.u_slice.head_pop
cover: delete c:reach_*
reach: delete c:cover_*
# The slice rules, which the port tasks assume, are proved by the rules task
props: chformal -remove c:fill_alloc_with_room c:fill_alloc_after_bucket_returned
props: chformal -remove c:write_alloc_with_room c:write_alloc_after_bucket_returned
props: chformal -remove c:write_push_of_held_entry c:head_pop_of_returned_fill c:buckets_in_table
rules: delete c:cover_* c:early_*
rulescover: delete c:cover_*
# Map the RAMs to flops and split wide cells, so that the data bits that no
# property reads are removed before the model is built
full: memory_map
full: opt -fast
full: splitcells
full: opt_clean
cut: memory_map
cut: opt -full
cut: splitcells
cut: splitnets -driver
cut: opt_clean
cut: opt -full
cut: splitcells
cut: opt_clean
whole: memory_map
whole: opt -full
whole: splitcells
whole: splitnets -driver
whole: opt_clean
whole: opt -full
whole: splitcells
whole: opt_clean

[files]
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram_256x128.sv
rtl/common/macros/fakeram_256x64.sv
rtl/common/macros/fakeram_512x8.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/jm_pkg.sv
rtl/common/jm_ram_pkg.sv
rtl/common/jm_ram_sp.sv
rtl/common/jm_fifo.sv
rtl/common/jm_ram_1r1w.sv
rtl/common/jm_rr_arb.sv
rtl/common/jm_reg_slice.sv
rtl/flowctx/jm_flowctx_pkg.sv
rtl/flowctx/jm_flowctx_fill.sv
rtl/flowctx/jm_flowctx_mem.sv
rtl/flowctx/jm_flowctx_issue.sv
rtl/flowctx/jm_flowctx_pick.sv
rtl/flowctx/jm_flowctx_sets.sv
rtl/flowctx/jm_flowctx_decide.sv
rtl/flowctx/jm_flowctx_data.sv
rtl/flowctx/jm_flowctx_context.sv
rtl/flowctx/jm_flowctx_slice.sv
rtl/flowctx/jm_flowctx.sv
dv/formal/flowctx/jm_flowctx_shadow.sv
dv/formal/flowctx/jm_flowctx_entries.sv
dv/formal/flowctx/jm_flowctx_fv.sv
dv/formal/flowctx/jm_flowctx_port_fv.sv
dv/formal/flowctx/jm_flowctx_rules_fv.sv
