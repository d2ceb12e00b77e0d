[tasks]
known
bound
cover

[options]
known: mode prove
known: depth 1
bound: mode prove
bound: depth 1
cover: mode cover
cover: depth 12

[engines]
known: smtbmc bitwuzla
bound: smtbmc bitwuzla
cover: smtbmc bitwuzla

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
  jm_verdict_pkg.sv \
  jm_verdict_input.sv \
  jm_verdict.sv \
  jm_verdict_shadow.sv \
  jm_verdict_fv.sv \
  --top jm_verdict_fv
prep -top jm_verdict_fv
flatten
known: chformal -remove c:packet_released_within_bound c:*watched_wait_within_reach c:wait_within_bound
bound: chformal -remove c:*_packet c:one_outcome_per_packet_per_cycle
memory_map
opt -full
splitcells
splitnets -driver
opt_clean
opt -full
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
rtl/common/jm_fifo.sv
rtl/common/jm_ram_1r1w.sv
rtl/common/jm_rr_arb.sv
rtl/common/jm_reg_slice.sv
rtl/verdict/jm_verdict_pkg.sv
rtl/verdict/jm_verdict_input.sv
rtl/verdict/jm_verdict.sv
dv/formal/verdict/jm_verdict_shadow.sv
dv/formal/verdict/jm_verdict_fv.sv
