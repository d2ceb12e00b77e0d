# Jember-DPI

Jember-DPI is a four-port 100GbE stateful inspection and selective-capture
block in SystemVerilog. Frames from four MACs are stored whole in a 2 MiB
packet buffer, parsed, looked up in a flow table of up to 4M contexts held in
external memory behind a 4,096-entry cache, and inspected by 64 hardware
threads that run per-flow state machines out of a 512-entry ternary program
store. Kept packets are written with a trailer into 16 host capture rings. The
block runs on one 480 MHz clock.

## Block diagram

```
 AXI4-S x4 --> jm_ingress --beats--> jm_pktbuf <--reads-- jm_window (in each jm_engine)
                 |   \--headers--> jm_parse                        |    ^
                 |                    | slice queues         search |    | result
                 |                    v                             v    |
                 |               jm_flowctx <--AXI4 512--> flow memory  jm_tcam
                 |                    | lines, fills, contexts           ^
                 |                    v                                  |
                 |               jm_dispatch --packet, context--> jm_engine x4
                 |                    ^ retire <-------------------------+
                 v                    |
             jm_verdict <-------------+ verdicts (per-port order, post-discard, trailer)
                 | kept records, event and flow-end records
                 v
             jm_capdma --AXI4 512--> PCIe bridge            jm_csr <--AXI4-Lite-- host
```

## Features

- Four 256-bit AXI4-Stream ingress ports with nanosecond timestamps, frames of
  60 to 9,600 bytes, runt, giant, bad-FCS, overload and resynchronization
  drops with counters.
- 8,192 cells of 256 bytes in 16 single-port banks, two-beat capture reads.
- Parser for Ethernet with two VLAN tags, IPv4 with options, the IPv6 base
  header, TCP and UDP, with a CRC-32C table hash and a symmetric ring hash.
- Per-flow inspection strictly in arrival order, one packet of a flow at a
  time, each starting from the context its predecessor left.
- 512 x 112-bit ternary program store with four search ports, lowest-index
  priority, 96-bit actions and updates that never leave a gap.
- Four engines of 16 threads: three-address ALU over flow, thread and global
  registers, call stack four deep with a resumable flow layer, keep, drop,
  snap length, event record and timeout actions, search budget.
- Two-way hashed flow table of 64K to 4M records, 4,096-line cache with 256
  outstanding fills, write-back ordering, table clear, flush and aging.
- 16 host capture rings with 4 KB bursts, ordered descriptors, ring-full and
  overload drops without stalls, drain on disable, interrupt moderation.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, file lists `rtl/jm_top.f` (full size) and `rtl/jm_top_proof.f` (proof size) |
| `dv/` | unit testbenches, top-level testbench, reference model, programs, traffic cases, formal harnesses, Murphi models |
| `doc/` | interface specification, design review, flow protocol note, formal and physical notes |
| `syn/` | constraints and layout settings |
| `sw/` | C register header |
| `tools/` | commands of the synthesis, simulation, layout and equivalence tools, with their versions |

## Build and test

The checks that CI runs:

```
make lint test elab
```

`lint` runs Verilator `-Wall` and slang on the full-size and proof-size
builds. `test` runs every unit and top-level test in Verilator and in the
simulator and prints `N passed, N failed`; tests listed in
`dv/known_issues.txt` are run and reported but do not fail the target.
`elab` reads the whole design in the synthesis tool and refuses latches,
combinational loops, undriven and multiply driven nets.

Other targets: `make model` (Murphi models of the flow cache protocol),
`make formal` (proofs at proof size), `make synth` and `make pnr` (synthesis
and layout). The tools that run each step and their versions are listed in
`tools/README.rst`.

## Results

Every figure below was measured by the make target named beside it. Targets
are the requirements' figures.

| Figure | Target | Measured | Target of make |
| --- | --- | --- | --- |
| Ingress drops, 4 x 100 Gb/s of 64-byte frames, two-search paths, 10% misses, 400 ns memory | none | 0 frames at 399.6 Gb/s offered (test fails on an assertion, see known issues) | `make test` (`top/target_64b`) |
| Ingress drops, 4 x 100 Gb/s of 512-byte frames, 16-search paths, 40% misses | none | 0 frames at 400.0 Gb/s offered (test fails on an assertion) | `make test` (`top/target_512b`) |
| Kept 1,500-byte frames with 1 us host write latency | 200 Gb/s at 90% write-data utilization | 198.08 Gb/s, 83.1% (missed) | `make test` (`top/target_capture`) |
| Capture unit alone, 1,500-byte frames at 0.87 of the bus | 90% write-data utilization | 88.0% (missed) | `make test` (`unit/capdma`) |
| Search to the same thread's next search, window in the first cell or prefetch | at most 12 cycles | 12 cycles (unit), 9.59 cycles mean over a 410-search packet (top) | `make test` (`unit/engine`, `top/search_loop`) |
| Search to next search after a far seek, 8-cycle packet-buffer model | stated | 23 cycles | `make test` (`unit/engine`) |
| Program store search latency | at most 6 cycles | 5 cycles | `make test` (`unit/tcam`) |
| Insert failures at 12.5, 25, 37.5 and 50% of records in use | stated curve | 0.5, 2.3, 5.6 and 10.1% | `make test` (`top/insert_curve`) |
| Packet releases, single-cell packets | 1.3 per cycle | 2.9 per cycle | `make test` (`unit/pktbuf`) |
| Flow cache lookups, full size, all hits | 1.24 per cycle | 1.243 per cycle, up to 660 packets queued before a slice | unit test of `jm_flowctx` at full size (not in CI) |
| Murphi models of the flow cache | no error, no deadlock | 4 runs pass, 24,118 to 2,522,966 states, 1 to 179 s | `make model` |
| Proofs at proof size | unbounded | properties 2 and 3 to depth 16, property 4 to depth 12, properties 1 and 5 undecided | `make formal` |
| Worst setup slack by unit, synthesis estimate at the slow corner | no negative slack | met in ten units, `jm_dispatch` -679 ps | `make synth` |
| Layout of `jm_csr` | routed, no DRC, no negative slack | 0 DRC, +55.9/+59.3 ps setup/hold (WC), +784.8/+16.4 ps (BC), equivalent | `make pnr` |

The block is far past 40,000 cells, so `make synth` and `make pnr` work unit
by unit at full size from one configuration and one SDC (`doc/physical.rst`).

## Known issues

Failing tests are listed with their reasons in `dv/known_issues.txt`; they
run in `make test` and are reported there. The other known issues are:

- Capture throughput misses its target (198.08 Gb/s and 83.1% at the top,
  88.0% in the unit's rate phase, against 200 Gb/s and 90%).
- Timing at 480 MHz is closed only by the synthesis tool's estimate in ten
  units. `jm_dispatch` misses by 679 ps on the combinational path from
  `bypass_valid` through the hand-off allocator to `bypass_ready`. The plain
  unit reports still show -248 ps in `jm_capdma` and -56 ps in `jm_parse`.
- Layout: only `jm_csr` is laid out clean. `jm_verdict` keeps 4,997 router
  DRC violations at the register-file macro pins after two attempts, and
  `jm_parse` and the other units were not laid out. The whole block (about
  2.5 M cells) was not synthesized in one piece.
- Formal: no property is proved unbounded, so `make formal` fails. Properties
  1 (cells) and 5 (verdict bound) have no completed proof at any depth.
- `make coverage` is not built. `make mutants` fails: of 30 deliberate test
  bugs, 21 are killed, 7 survive (2 of them waived with reasons), 1 row's
  line is gone and 1 has no unit test (`jm_verdict`). The mutation run is
  not part of CI yet.
- The `no_flow` and `fill_error_verdict` counters take one event per cycle,
  so simultaneous events are undercounted. Ring counters buffer up to seven
  pending events per field and lose counts beyond that.
- `STATUS.READY` reflects enable, clear and flush only, not the absence of
  packets and memory transactions that the specification requires.
- `DATA_WRITE` and `DESC_WRITE` report delivered offsets, not the admission
  pointer that the specification states.
- Packets for a ring number at or above the configured ring count are
  dropped without a count.
- A scanner visit that finds a fill outstanding for its bucket ends without
  visiting the bucket instead of waiting.
- A flow cache slice issues one operation per cycle and a flow packet takes
  three (lookup, context read, context write), so uneven traffic saturates a
  slice near 1.24 lookups per cycle at full size.
- Packet-buffer reads of the engines have the lowest priority, so the
  far-seek latency and the verdict bound have no proven upper limit. The
  far-seek latency at the top is not measured.
- The window changes a packet-buffer read request before it is taken, which
  the packet buffer's handshake assertion refuses under load.
- Under Verilator the verdict unit's `released_in_sequence` assertion fires
  on port 1 in most top-level tests, so those tests fail there while the
  records reach the host in order in both simulators.
- The cell-list table has 64 entries per packet ID where 38 are needed, and
  dispatch keeps a descriptor RAM per slice indexed by packet ID.
- `jm_verdict` has no unit testbench. The formal checkers run only in their
  own testbenches. Flow cache cases T3, T5, T7, T8 and T9 of the protocol
  note are covered only by random traffic. Host write errors and the ring
  interrupt timer are not tested at the top.
