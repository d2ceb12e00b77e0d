[tasks]
bmc
cover
reach

[options]
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 16
reach: mode cover
reach: depth 17

[engines]
bmc: smtbmc yices
cover: smtbmc yices
reach: smtbmc yices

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
  jm_flowctx_fv.sv \
  --top jm_flowctx_fv
prep -top jm_flowctx_fv
flatten
cover: delete c:reach_*
reach: delete c:cover_*
# Map the RAMs to flops and split wide cells, so that the data bits that no
# property reads are removed before the model is built
memory_map
opt -fast
splitcells
opt_clean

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
dv/formal/flowctx/jm_flowctx_fv.sv
