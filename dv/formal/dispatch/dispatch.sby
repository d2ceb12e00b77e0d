[tasks]
lock
order
place
handoff
cover
bmc

[options]
lock: mode prove
lock: depth 1
order: mode prove
order: depth 1
place: mode prove
place: depth 1
handoff: mode prove
handoff: depth 1
cover: mode cover
cover: depth 30
bmc: mode bmc
bmc: depth 16

[engines]
lock: smtbmc bitwuzla
order: smtbmc bitwuzla
place: smtbmc bitwuzla
handoff: smtbmc bitwuzla
cover: smtbmc yices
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
lock: chformal -remove c:handoff_of_waiting_packet_only c:handoff_in_arrival_order c:error_of_waiting_packet_only c:records_stored c:records_of_live_packets c:staged_packets_first_on_line c:lists_match_arrivals c:links_match_arrivals c:places_distinct c:ready_indexes_kept c:made_ready_in_arrival_order c:lists_of_watched_line c:link_of_watched_packet c:place_of_watched_packet c:lists_of_every_line_before
order: chformal -remove c:place_of_watched_packet c:lists_match_arrivals c:links_match_arrivals c:places_distinct c:ready_indexes_kept c:records_stored c:records_of_live_packets c:staged_packets_first_on_line c:handoff_of_waiting_packet_only c:handoff_in_arrival_order c:error_of_waiting_packet_only c:link_of_watched_packet c:packets_of_slice_lines c:staged_packets_with_flow c:one_owner_per_line c:owned_lines_locked c:held_lines_locked c:lines_in_transit_tracked c:no_flow_held_twice
order: chformal -assert2assume c:queues_in_step c:start_up_walk_clear c:lines_in_transit_owned c:no_fill_error_in_flight
handoff: chformal -remove c:lists_of_watched_line c:made_ready_in_arrival_order c:place_of_watched_packet c:links_match_arrivals
place: chformal -remove c:lists_of_watched_line c:made_ready_in_arrival_order c:link_of_watched_packet c:links_match_arrivals c:places_distinct c:handoff_of_waiting_packet_only c:handoff_in_arrival_order c:error_of_waiting_packet_only c:records_stored c:records_of_live_packets c:staged_packets_first_on_line
place: chformal -assert2assume c:queues_in_step c:packets_of_slice_lines c:staged_packets_with_flow c:start_up_walk_clear c:one_owner_per_line c:owned_lines_locked c:held_lines_locked c:lines_in_transit_tracked c:lines_in_transit_owned c:no_flow_held_twice c:lists_match_arrivals c:ready_indexes_kept c:no_fill_error_in_flight
handoff: chformal -assert2assume c:queues_in_step c:packets_of_slice_lines c:staged_packets_with_flow c:start_up_walk_clear c:one_owner_per_line c:owned_lines_locked c:held_lines_locked c:lines_in_transit_tracked c:lines_in_transit_owned c:no_flow_held_twice c:lists_match_arrivals c:places_distinct c:ready_indexes_kept c:no_fill_error_in_flight
cover: chformal -remove -assert
cover: chformal -remove c:lists_of_every_line_before
bmc: chformal -remove c:fill_done_only c:lines_in_transit_tracked c:lines_in_transit_owned c:queues_in_step c:packets_of_slice_lines c:staged_packets_with_flow c:start_up_walk_clear c:one_owner_per_locked_line c:records_stored c:records_of_live_packets c:staged_packets_first_on_line c:no_fill_error_in_flight c:lists_match_arrivals c:links_match_arrivals c:places_distinct c:ready_indexes_kept c:made_ready_in_arrival_order c:lists_of_watched_line c:link_of_watched_packet c:place_of_watched_packet c:lists_of_every_line_before
memory_map
opt_clean
bmuxmap
pmuxtree
demuxmap
opt_clean
splitcells
splitnets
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
rtl/common/jm_reg_slice.sv
rtl/dispatch/jm_dispatch_drain.sv
rtl/dispatch/jm_dispatch_stage.sv
rtl/dispatch/jm_dispatch_desc.sv
rtl/dispatch/jm_dispatch_slice.sv
rtl/dispatch/jm_dispatch.sv
dv/formal/dispatch/jm_dispatch_shadow.sv
dv/formal/dispatch/jm_dispatch_fv.sv
