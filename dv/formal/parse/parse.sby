[tasks]
stamps
waitout wait
waitstage wait
waitqueue0 wait
waitqueue1 wait
order
known
bound
bmc
cover

[options]
stamps: mode prove
stamps: depth 1
order: mode prove
order: depth 1
wait: mode prove
wait: depth 1
known: mode prove
known: depth 1
bound: mode bmc
bound: depth 27
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 24

[engines]
stamps: smtbmc bitwuzla
order: smtbmc bitwuzla
wait: smtbmc bitwuzla
known: smtbmc bitwuzla
bound: smtbmc yices
bmc: abc bmc3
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
  jm_crc32c.sv \
  jm_parse_port.sv \
  jm_parse.sv \
  jm_parse_shadow.sv \
  jm_parse_fv.sv \
stamps: -D ORDER_INVARIANTS \
order: -D ORDER_INVARIANTS \
cover: -D ORDER_INVARIANTS \
wait: -D ORDER_INVARIANTS -D WAIT_INVARIANTS -G BOUND=45 \
waitout: -D WAIT_PLACES=11 \
waitstage: -D WAIT_PLACES=4 \
waitqueue0: -D WAIT_PLACES=16 \
waitqueue1: -D WAIT_PLACES=32 \
bound: -D ORDER_INVARIANTS -D ANY_START \
  --top jm_parse_fv
prep -top jm_parse_fv
flatten
bmc: chformal -remove c:packet_leaves_within_bound c:ports_consistent c:slice_output_consistent c:slice_issue_consistent
cutpoint w:u_parse.g_port?*?.u_parser.parse
stamps: chformal -remove c:packet_leaves_within_bound c:lookup_in_arrival_order c:*of_waiting_packet c:ports_consistent c:slice_output_consistent c:slice_issue_consistent c:watched_pair_* c:first_bypassed_after_second_lookup c:lookup_of_pair_in_arrival_order c:stamp_ages_ordered
stamps: chformal -assert2assume c:slice_queues_in_step c:slice_push_taken
order: chformal -remove c:packet_leaves_within_bound c:lookup_in_arrival_order c:stamp_ages_of_watched_slot c:stamp_ages_before
order: chformal -assert2assume c:ports_consistent c:slice_output_consistent c:slice_issue_consistent c:slice_queues_in_step c:slice_push_taken c:*of_waiting_packet c:stamp_ages_ordered
known: chformal -remove c:lookup_in_arrival_order c:packet_leaves_within_bound
wait: chformal -remove c:lookup_in_arrival_order c:stamp_ages_of_watched_slot c:stamp_ages_before c:watched_pair_* c:first_bypassed_after_second_lookup c:lookup_of_pair_in_arrival_order
wait: chformal -assert2assume c:*of_waiting_packet c:ports_consistent c:slice_output_consistent c:slice_issue_consistent c:slice_queues_in_step c:slice_push_taken c:stamp_ages_ordered
bound: chformal -remove c:lookup_in_arrival_order c:stamp_ages_of_watched_slot c:stamp_ages_before c:watched_pair_* c:first_bypassed_after_second_lookup c:lookup_of_pair_in_arrival_order
bound: chformal -assert2assume c:*of_waiting_packet c:ports_consistent c:slice_output_consistent c:slice_issue_consistent c:slice_queues_in_step c:slice_push_taken c:stamp_ages_ordered
cover: chformal -remove -assert
cover: chformal -remove c:stamp_ages_before
memory_map
opt -full
splitcells
splitnets -driver
opt_clean
opt -full
splitcells
opt_clean
bmuxmap
pmuxtree
demuxmap
opt_clean
splitcells
splitnets -driver
opt_clean
opt -full
splitcells
splitnets -driver
opt_clean -purge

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
rtl/parse/jm_crc32c.sv
rtl/parse/jm_parse_port.sv
rtl/parse/jm_parse.sv
dv/formal/parse/jm_parse_shadow.sv
dv/formal/parse/jm_parse_fv.sv
