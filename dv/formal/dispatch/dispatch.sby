[tasks]
lock
order
bmc

[options]
lock: mode prove
order: mode prove
bmc: mode bmc
bmc: depth 16

[engines]
lock: abc pdr
order: abc pdr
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
  jm_reg_slice.sv \
  jm_dispatch_drain.sv \
  jm_dispatch_stage.sv \
  jm_dispatch_desc.sv \
  jm_dispatch_slice.sv \
  jm_dispatch.sv \
  jm_dispatch_shadow.sv \
  jm_dispatch_fv.sv \
  --top jm_dispatch_fv
prep -top jm_dispatch_fv
flatten
lock: chformal -remove c:handoff_in_arrival_order
order: chformal -remove c:no_flow_held_twice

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
rtl/common/jm_reg_slice.sv
rtl/dispatch/jm_dispatch_drain.sv
rtl/dispatch/jm_dispatch_stage.sv
rtl/dispatch/jm_dispatch_desc.sv
rtl/dispatch/jm_dispatch_slice.sv
rtl/dispatch/jm_dispatch.sv
dv/formal/dispatch/jm_dispatch_shadow.sv
dv/formal/dispatch/jm_dispatch_fv.sv
