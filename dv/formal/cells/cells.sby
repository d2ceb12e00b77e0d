[tasks]
unique
starve
bmc

[options]
unique: mode prove
unique: depth 1
starve: mode prove
starve: depth 6
bmc: mode bmc
bmc: depth 16

[engines]
unique: smtbmc yices
starve: smtbmc bitwuzla
bmc: abc bmc3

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
  jm_fifo.sv \
  jm_ram_1r1w.sv \
  jm_rr_arb.sv \
  jm_cell_pool.sv \
  jm_cells_shadow.sv \
  jm_cells_fv.sv \
  --top jm_cells_fv
prep -top jm_cells_fv
flatten
bmc: chformal -remove c:pool_never_starves_with_cells
unique: chformal -remove c:pool_never_starves_with_cells
starve: chformal -remove c:*taken_cell_is_free c:no_cell_taken_twice_at_once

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
rtl/common/jm_fifo.sv
rtl/common/jm_ram_1r1w.sv
rtl/common/jm_rr_arb.sv
rtl/ingress/jm_cell_pool.sv
dv/formal/cells/jm_cells_shadow.sv
dv/formal/cells/jm_cells_fv.sv
