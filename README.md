# Jember-DPI

Jember-DPI is a four-port 100GbE stateful inspection and selective-capture
block in SystemVerilog. Frames from four MACs are stored whole in a 2 MiB
packet buffer, parsed, looked up in a flow table of up to 4M contexts held in
external memory behind a 4,096-entry cache, and inspected by 64 hardware
threads that run per-flow state machines out of a 512-entry ternary program
store. Kept packets are written with a trailer into 16 host capture rings. The
block runs on one 480 MHz clock.

## Release

This is release 1.0 with the second program bank added. It has every
feature of the requirements' first release and the second bank, and its
known issues hold no known data corruption or hang. The figures that it
misses are given in the results table and under known issues with their
best values: the full-size layouts of `jm_tcam`, `jm_flowctx`,
`jm_dispatch` and `jm_pktbuf`, which are laid out at a reduced size, and
paths inside units that miss in the timing of the whole block before
layout, on nets that synthesis leaves to layout. Every unit layout meets
its checks. The parser's 24-cycle bound is proved at 45 cycles, and at 24
only in a bounded form and in simulation.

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
- Two program banks, each a whole program with its class table, default
  verdict, search budget and program number, loaded under traffic and
  swapped by one command with no gap in service. Each packet runs wholly on
  one bank, and flows restart or continue across a swap by program number.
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

The checks that CI runs, from `.ci/run`:

```
make ci
```

`make ci` runs the six checks below as one `make -j` with as many jobs as
`nproc` gives, over every build, test run, proof and mutant, so that the
checks share the cores without taking more than there are. A proof asks for a
free job before it starts its second solver, and so does the equivalence
proof of a mutant for each partition. The simulator can run a model on more
than one thread, so its runs can take a little more than their job. The jobs
are listed longest chains first: the top-level Verilator build, the five
longest top-level tests, the four longest proofs, `lint` and `elab`, then the
other runs, and `coverage` last. make starts the jobs that can run in that
order, and a run that needs a Verilator model starts after its build, once a
job is free. The output keeps the order of the checks and closes with each
check's processor time and the minutes at which its jobs ran. Every check
runs whatever the others give.

The time limits are processor time for each process of a run, so that a
verdict does not depend on what else the machine runs. They are 1,800 s for
a test (`TEST_TIMEOUT`), 600 s for a proof (`FORMAL_TIMEOUT`), 300 s for a
mutant's run (`MUTANT_TIMEOUT`) and 1,800 s for an equivalence proof
(`MUTANT_EQY_TIMEOUT`). A wall-clock limit three to six times as long
catches a run that hangs without computing. A proof whose solver reaches the
limit is undecided and fails. The Verilator models compile the run-time
library once, through the compiler cache in the build folder, and the
simulator keeps each compiled model there for the other runs of the same
file list. The unmutated run that a mutant's kill is checked against is the
unit's simulator run of `make test`.

`.ci/run` on a clean clone of commit 615dae0, restricted to two cores
(`taskset -c 0,1`, so `make ci` ran 2 jobs), took 60 min 46 s and passed,
while the rest of the team's work ran on the other six cores at a load
average between 20 and 40. `make test` gave 84 passed and 2 failed (both
`top/bank_run`, a listed known issue), `formal` 23 passed and the three
listed proofs undecided at 600 s of processor time, and `mutants` 27 killed,
1 proved equivalent and 2 waived. The closing lines of that run give the
time of each check, as the table below shows. The mutants' line of that
commit left out the equivalence proof of m19, which took 167 s of processor
time.

| Check | Jobs | Processor time | Minutes from the start |
| --- | --- | --- | --- |
| `lint` | 1 | 43 s | 31.2 to 31.9 |
| `elab` | 1 | 3 s | 31.9 to 32.0 |
| `test` | 100 | 3,719 s | 0.0 to 57.6 |
| `coverage` | 1 | 3 s | 57.6 to 57.7 |
| `formal` | 26 | 2,658 s | 14.2 to 57.0 |
| `mutants` | 30 | 133 s | 57.3 to 59.1 |

On this machine with 8 cores, `.ci/run` on a clean clone of commit 4dc4829
passed, with 1,414 s for `make ci`, while unit layouts ran beside it for
part of the run. `make test` gave 120 passed and 0
failed, `formal` 41 passed (34 proofs and 7 simulation checks), `mutants`
31 killed, 3 proved equivalent and 2 waived, and coverage 98.5% of lines
and 97.2% of branches with all 120 cover points hit but the waived one.
Later commits change documents and fold two identical steps of the flow
cache unit test into one task. The closing lines of that run give the
time of each check, as the table below shows.

| Check | Jobs | Processor time | Minutes from the start |
| --- | --- | --- | --- |
| `lint` | 1 | 31 s | 3.2 to 4.5 |
| `elab` | 1 | 3 s | 4.5 to 4.6 |
| `test` | 134 | 6,614 s | 0.0 to 23.5 |
| `coverage` | 1 | 2 s | 23.5 to 23.5 |
| `formal` | 41 | 2,018 s | 0.0 to 20.1 |
| `mutants` | 39 | 599 s | 18.3 to 23.1 |

The checks took 154 min of processor time, and half of that, 77 minutes, is
the estimate for two cores. The two-core run above was of an earlier commit,
and the two-core time of this one was not measured.

`.ci/run` on a clean clone of commit 408a4ee, whose later changes are one
sentence of the interface specification and one more flush task in the flow
cache unit test, passed with 3,055 s for `make ci` and nothing else running.
It gave the same counts as the run above: 120 passed and 0 failed, `formal`
41 passed, `mutants` 31 killed, 3 proved equivalent and 2 waived, coverage
98.5% of lines and 97.2% of branches. Its processor times, in the table
below, are two to three times those of the same checks above; the cause was
not looked into.

| Check | Jobs | Processor time | Minutes from the start |
| --- | --- | --- | --- |
| `lint` | 1 | 50 s | 5.3 to 6.2 |
| `elab` | 1 | 4 s | 6.3 to 6.3 |
| `test` | 134 | 17,716 s | 0.0 to 50.8 |
| `coverage` | 1 | 5 s | 50.8 to 50.9 |
| `formal` | 41 | 4,595 s | 0.0 to 45.8 |
| `mutants` | 39 | 1,174 s | 40.6 to 50.6 |

`lint` runs Verilator `-Wall` and slang on the full-size and proof-size
builds. `test` runs every unit and top-level test in Verilator and in the
simulator and prints `N passed, N failed`. The Verilator builds carry line,
branch and cover-point coverage (`COVERAGE=0` builds without), and the
top-level build binds the formal checkers of `dv/formal` into the units.
`elab` reads the whole design in the synthesis tool and refuses latches,
combinational loops, undriven and multiply driven nets, and any path on which
an x written in the sources, such as the output of a RAM macro model after an
idle cycle, can reach two-state logic, which simulation would read as zero. `coverage` merges the
data that the Verilator runs of `make test` left, prints line and branch
coverage by unit and every cover point with its hit count, and fails below
90% or on a cover point never hit. Its exclusions, each with a reason, are in
`dv/cover/waivers.txt`. `formal` runs the proofs at proof size (section 2
of `doc/formal.rst`) and the simulation checks of their properties, and fails
on a proof that fails, times out or ends undecided. `mutants` applies each row
of `dv/mutants/mutants.tsv` (deliberate test bugs) to a copy of the RTL and
runs the row's unit test on it in the simulator, and for a row that is proved
equivalent runs its equivalence proof as well.

Tests, proofs, mutants and cover points listed in `dv/known_issues.txt` are
run and reported but do not fail their target.

Other targets, outside CI: `make model` (Murphi models of the flow cache
protocol, checked by the model checker Rumur, Debian package `rumur`),
`make synth` (synthesis of each unit, the block netlist and its timing) and
`make pnr` (layout of each unit with its sign-off, equivalence and netlist
checks, and the reset check and `top/smoke` on the block netlist). Run
`make synth`, then `make pnr`, on a machine with what `.ci/run` installs:
`top/smoke` decodes its capture ring with tshark, as in `make test`, and
fails where tshark is missing. The tools that run each step and their
versions are listed in `tools/README.rst`, and `doc/physical.rst` gives
what each target checks and when it fails.

`make test-seeds`, also outside CI, runs every unit and top-level test of
`make test` on seeds 1 to 10 (`SEEDS`) in Verilator and in the simulator,
one seed after the other with three jobs (`SEED_JOBS`). Its Verilator models
are built without coverage. Each seed has a build folder of its own,
`build/seeds/<seed>`, so that the results of `make test` stay in place. The
target prints a line `N passed, N failed` for each seed and simulator with
the names of the failing tests, and fails on a failure that is not a listed
known issue. A test that fails on some seeds only is listed as `name@seed`.

## Results

Every figure below was measured by the make target named beside it. Targets
are the requirements' figures.

| Figure | Target | Measured | Target of make |
| --- | --- | --- | --- |
| Ingress drops, 4 x 100 Gb/s of 64-byte frames, two-search paths, 10% misses, 400 ns memory | none | 0 frames | `make test` (`top/target_64b`) |
| The same with 40% of the packets on one flow cache slice | none | 0 frames | `make test` (`top/target_64b_skew`) |
| Ingress drops, 4 x 100 Gb/s of 512-byte frames, 16-search paths, 40% misses | none | 0 frames | `make test` (`top/target_512b`) |
| Kept 1,500-byte frames offered on four ports above the host bus, 1 us write response | 200 Gb/s delivered at 90% write-data utilization | 233.04 Gb/s at 100.00% (simulator and Verilator) | `make test` (`top/target_capture`) |
| Kept 1,500-byte frames at 200 Gb/s on the wire, two ports | no drop | no drop, 197.22 Gb/s of frame bytes delivered | `make test` (`top/capture_200g`) |
| Capture unit alone, 400 Gb/s of kept 1,500-byte frames offered into four rings | 90% write-data utilization | 100.0%, 236.9 Gb/s delivered | `make test` (`unit/capdma`) |
| Capture reads of the packet buffer with ingress at line rate | 0.95 beat pairs per cycle | 0.981 (simulator), 0.974 (Verilator) | `make test` (`unit/pktbuf`) |
| Search to the same thread's next search, window in the first cell or prefetch | at most 12 cycles | 11 cycles at most in each bank and with both banks busy (unit), 11.00 cycles, the worst of each bank alone and both banks busy across a swap (top, both simulators) | `make test` (`unit/engine`, `top/search_loop`) |
| The same under full ingress and capture load | at most 12 cycles | 11 cycles at most (simulator and Verilator) | `make test` (`top/far_seek_load`) |
| Search to next search after a far seek, unit packet-buffer model | stated | 23 cycles | `make test` (`unit/engine`) |
| The same under full ingress and capture load | stated | 19.96 cycles mean, 34 at most (simulator), 19.94 and 36 (Verilator) | `make test` (`top/far_seek_load`) |
| Window read latency of the packet buffer, stated bound 5 to 47 cycles | at most 47 cycles | 17 cycles at most (simulator), 18 (Verilator) | `make test` (`unit/pktbuf`) |
| Bank wait and write runs with returned cells of few start banks and frames back to back on four ports | bank wait at most 24 cycles | longest run of writes to one bank 4 cycles, read latency at most 27 cycles over 5,282 reads, no drop (both simulators) | `make test` (`top/bank_run`) |
| Program store search latency | at most 6 cycles | 5 cycles, with a random bank on every port in every cycle | `make test` (`unit/tcam`) |
| Flow packets per cycle per flow cache slice, all hits | 0.45 | 0.500 | `make test` (`unit/flowctx`) |
| Hand-offs to threads with every source offering | 1.24 per cycle | 2.00 per cycle | `make test` (`unit/dispatch`) |
| Insert failures at 12.5, 25, 37.5 and 50% of records in use | stated curve | 0.5, 2.3, 5.6 and 10.1% | `make test` (`top/insert_curve`) |
| Packet releases, single-cell packets | 1.3 per cycle | 2.93 per cycle | `make test` (`unit/pktbuf`) |
| Murphi models of the flow cache | no error, no deadlock | 4 runs pass, 24,118 to 2,522,966 states, 1 to 154 s, and the 6 planted faults are caught | `make model` |
| Proofs at proof size | unbounded | all 34 proofs and 7 simulation checks pass in the CI run of commit 4dc4829: the five properties and property 6 of the program banks proved unbounded (5 for the parser at 45 counted cycles); `parse.bound`, a bounded check of 27 cycles that holds the parser's tighter figure of 24 cycles only while every output stays ready, is listed | `make formal` |
| Mutants, 36 deliberate test bugs (30, and 6 over the program bank's lines) | every one killed, proved equivalent or waived (at most 2) | 31 killed, 3 proved equivalent (m19, m34, m35), 2 waived (m04, m28) | `make mutants` |
| Line and branch coverage of the RTL, cover points of the test plan | 90% each, every cover point hit | 98.5% of lines, 97.2% of branches, every one of the 120 cover points hit but one waived (`ring_unknown`, full size) | `make coverage` |
| Worst setup slack by unit, synthesis estimate at the slow corner | no negative slack | every unit meets the clock by the estimate, by 3 to 99 ps (`doc/physical.rst`, section 4.1) | `make synth` |
| Paths between units, bounded by the unit layouts through port budgets that add up to the period over every connection | every connection within the period, no negative slack | 319 connections checked, the fullest at 100 %; every unit layout meets its budgets for setup and hold at both corners, so every path between units fits the cycle but for the wire between unit pins at the top level, which no budget holds (`doc/physical.rst`, sections 2.2 and 5.1). The timing of the whole block netlist before layout finds no path between units below 200 ps of slack (sections 4.2 and 4.3) | `make pnr`, `make synth` |
| Gate-level checks of the block netlist | `top/smoke` passes, every control output known after reset | both pass on the block netlist of `make synth` (@SMOKE@ for `top/smoke`); every unit netlist passes the reset check and its unit test where it has one (`doc/physical.rst`, sections 4.4 and 5.2) | `make pnr` |
| Layout of the eleven units, both corners | every net routed, no DRC, no negative slack, routed netlist equal to the RTL | all eleven routed with no DRC violation, no unrouted net and no wiring fault, meet setup, hold, recovery and removal at WC and BC, the paths from the synchronized reset included, and are proved equal to the RTL, four at the layout size; the tightest figure is 1.3 ps of hold at BC in `jm_verdict` (`doc/physical.rst`, section 5.1). Full-size layouts of `jm_dispatch` and `jm_pktbuf`, made with earlier port budgets, missed (section 5.3) | `make pnr` |

The whole block is synthesized unit by unit at full size and joined into
one netlist, which is timed whole and runs the reset check and `top/smoke`.
The layout is made unit by unit from one configuration, one SDC and one
table of port budgets: seven units at full size, and `jm_tcam`,
`jm_dispatch`, `jm_flowctx` and `jm_pktbuf`, each past 40,000 cells, at
the reduced layout size (`JM_CFG_LAYOUT`). The figures of the synthesis and
layout rows come from one run of plain `make synth` and then plain
`make pnr` on a clean clone, on this machine with 8 cores (@RUNTIME@).
Later commits change no file that those targets read but documents and
formal proofs. No script or patch of an ECO or metal change exists, so none
is kept outside the build.

`make test-seeds` ran seeds 1 and 2 on commit cd66982, before the second
program bank, and seeds 3 to 10 on commit 2336a2c, with the results in the
table below. A seed took 18 to 37 minutes with three or four jobs on this
machine beside other work, and seeds 8 to 10 ran side by side, each in a
build folder of its own (`BUILD`). One run of the top-level test `insert_curve` in
the simulator on seed 6 was ended by the kernel's out-of-memory killer and
passed when run again on its own. The tests added since commit 2336a2c
(`top/ring_churn`, `top/bank_swap_random`) were run on seeds 1 to 5 in both
simulators. The fixes of the flow memory reader, the table clear, the
parser's TCP rule and the drop-class order came after these runs. With them,
the whole suite ran on seed 1 (`make ci`), and their four top-level tests
and the unit tests of the flow cache, the parser and the packet buffer on
seeds 2 and 3 in both simulators, where all 28 runs passed (commit
4325a26, built without coverage).

| Seed | Commit | Verilator | Simulator |
| --- | --- | --- | --- |
| 1 | cd66982 | 44 passed, 0 failed | 44 passed, 0 failed |
| 2 | cd66982 | 44 passed, 0 failed | 44 passed, 0 failed |
| 3 | 2336a2c | 53 passed, 1 failed: `unit/capdma` | 54 passed, 0 failed |
| 4 | 2336a2c | 54 passed, 0 failed | 54 passed, 0 failed |
| 5 | 2336a2c | 54 passed, 0 failed | 54 passed, 0 failed |
| 6 | 2336a2c | 54 passed, 0 failed | 54 passed, 0 failed |
| 7 | 2336a2c | 54 passed, 0 failed | 54 passed, 0 failed |
| 8 | 2336a2c | 54 passed, 0 failed | 54 passed, 0 failed |
| 9 | 2336a2c | 54 passed, 0 failed | 53 passed, 1 failed: `unit/capdma` |
| 10 | 2336a2c | 54 passed, 0 failed | 54 passed, 0 failed |

The failures of `unit/capdma` on seed 3 in Verilator and on seed 9 in the
simulator, the second seen also in an earlier run on commit 1414109, were
races of the capture unit, fixed
since: a record admitted in the last cycle before a ring's drain was
written after the drain flush had closed the ring's block, and a ring
disabled within two cycles of its enable drained with the pointers of its
last configuration. `unit/capdma` passes seeds 1 to 10 in both simulators
with the fixes and a directed case for each. In Verilator a seed does not
give the same stimulus in the build with coverage, which `make test` uses,
and in the build without, which `make test-seeds` uses, because the order
of the testbench's processes, and so the random numbers each one draws,
changes with the build. The race of seed 3 was seen in the build without
coverage only.

## Known issues

Failing tests, surviving mutants and cover points never hit are listed with
their reasons in `dv/known_issues.txt`; they run and are reported. The
other known issues are:

- Formal: the five properties are proved unbounded by induction at the
  proof size: 1 (cell pool and release lane), 2 (flow lock in dispatch),
  3 (the parser's lookup order, and the dispatch waiting lists and
  hand-offs), 4 (flow cache, with the scanner, expiry, flush, clear and
  context reads off) and 5 (verdict unit, and the parser at 45 counted
  cycles). The parser's tighter figure of 24 cycles is held by
  `parse.bound` only for waits in which every output stays ready (a bounded
  check of 27 cycles), which is listed in `dv/known_issues.txt`, so that
  figure under back-pressure rests on the simulation checker. The dispatch
  proofs leave out fill errors. `doc/formal.rst` section 9 gives the rest.
- The release bound of the verdict unit, 1,038 cycles at full size
  (interface specification, section 8.1), is derived and checked in
  simulation on one packet slot a port, and proved only at the proof size.
- The 24-cycle bank wait of a window read (interface specification, section
  12.7) holds for cells taken from the port's offer. It is not established
  while a port takes a stash cell because its offered class is empty, or
  while a frame pauses for 13 cycles or more within a cell. The bank-wait
  assertion runs in every test.
- A frame of *n* cells is accepted with *n* + 6 free cells only when it
  starts alone, at least 17 cycles after a port last took a cell. A class
  gives at most three cells in four cycles, so two-beat frames back to back
  on all four ports can be dropped as `no_cell` while the free cells lie in
  two start-bank classes or fewer, however many are free (interface
  specification, section 3.2).
- Timing of the whole block (`make synth`, `doc/physical.rst` sections 4.2
  and 4.3): the joined netlist is timed whole at the slow corner before
  layout, with no buffers on wide nets and the load pins of the
  synchronized reset at an ideal transition. No path between units has less
  than 200 ps of slack. Paths inside units miss there on nets that
  synthesis leaves to layout (worst -6,979.9 ps in `jm_capdma`, through a
  gate that drives 200 loads), and hold misses by 9.4 ps inside `jm_capdma`
  before repair. The unit layouts time and meet both.
- Paths between units (`make pnr`, `doc/physical.rst` section 2.2): they
  are bounded by the unit layouts through port budgets that add up to the
  period over every connection, checked on the top level's netlist. The
  wire between two unit pins at the top level lies in no budget, because
  the top level has no floorplan, and the top level's own shares (20 % from
  the reset synchronizer to each unit, 5 % through its gates) are budgets
  for a top-level layout that has not been made.
- Reset (`make pnr`, `doc/physical.rst` sections 2 and 5.1): the false path
  on `rst_n` holds for the block's own input only. Every unit layout times
  recovery and removal at the reset pins and the paths from its `rst_n`
  port, which leaves a register of the top level, through the ready of the
  register slices and FIFOs, and meets them. Synthesis and the block timing
  still except the reset, which is not buffered before placement.
- Layout (`make pnr`, `doc/physical.rst` sections 5 and 6): `jm_tcam`,
  `jm_dispatch`, `jm_flowctx` and `jm_pktbuf` are laid out at the reduced
  layout size only. `jm_tcam` and `jm_flowctx` were not tried at full size.
  Full-size layouts of `jm_dispatch` and `jm_pktbuf`, made with earlier
  port budgets of 625 ps at every port, missed: `jm_dispatch` ended
  detailed routing with 346 violations after a hold miss of 13.5 ps at BC,
  and `jm_pktbuf` missed setup by 764.5 ps at WC after global routing, on a
  path from a register to a bank macro across the die. No full-size layout
  was tried with the present port budgets. The macros have one timing
  library, which both corners read.
- Gate level (`make pnr`, `doc/physical.rst` sections 4.4 and 5.2): the
  netlist checks run on the full-size netlists of `make synth`, so for the
  four units laid out at the reduced size the checked netlist is not the one
  laid out, which the equivalence proof ties to the RTL instead. `jm_window`
  and `jm_ingress` have no testbench of their own, and the testbench of
  `jm_flowctx` times its cases by registers inside the unit, so it is not
  run on the netlist.
- `make test-seeds` changes the stimulus of the top-level tests only. The
  unit testbenches draw from seeds of their own and get no `+SEED` from
  make, so on every seed a unit test runs the same stimulus, and only the
  random initial state and the simulator's own seed differ.
- Second program bank: property 6 is proved in four parts on the engine,
  the register block and the program store at the proof size, and the step
  from the parts to the whole block is an argument checked by assertions in
  every top-level test (`doc/formal.rst`, sections 4.8 and 9). That a thread
  takes its class entry, default verdict, budget and program number from
  its own bank is checked in simulation only. A thread writes its context
  back with the program number that its bank holds at retirement, so a
  write of `PROGRAM[b].NUMBER` to the active bank reaches packets in flight.
  Mutant m35 changes the reset value of a thread's bank, and is proved
  equivalent by a miter proof of the engine and its copy at the proof size
  (`dv/mutants/m35.sby`). The proof compares `thread_bank` only for busy
  threads and `event_record` only while `event_valid`, as their receivers
  read them, and takes the program store's result five cycles after the
  store takes its search, as `bank.timing` proves.
- The pre-repair register-to-register slack of `jm_ingress` is -183 ps, on a
  path in the cell pool from the rotation counter through the refill slot
  search into a class FIFO. The synthesis estimate meets the clock by 7 ps.
- `top/bank_swap_random` compares every record with the reference model,
  and to do so it runs with each port at a third of line rate, captures
  snapped to 64 bytes and no event of the mark path's own. At line rate
  over half of the event records were dropped as overload (about 0.1 events
  a cycle offered), which the interface specification allows, and a packet
  whose records were all dropped leaves nothing that tells its bank. Swaps
  at line rate are covered by `top/bank_swap_line_rate`. Its swap bound of
  521 cycles holds a margin of 400 cycles that the test chose, because the
  specification gives no figure for the hand-off and update time, and its
  writes to the active or old bank are only those that no packet sees.
- `top/ring_churn` writes registers one access at a time, so a disable
  comes at least four cycles after an enable. A disable within two cycles
  is covered by the unit test of `jm_capdma`. No capture was dropped as
  overload in its runs.
- The flow memory model interleaves read data between IDs only in
  `top/fill_interleave` (`+MEM_INTERLEAVE` turns it on in any test), and
  the event records that test loses as overload are counted but not compared
  one by one. The unit test of the flow cache interleaves in its own case.
- `top/clear_cached` has no line that is certainly unchanged at the clear,
  because every context write-back changes its line. The clear invalidates
  the cache by the slices' set walk and relies on `STATUS.READY`, which the
  register block enforces, so the assertion that a slice is quiet at a clear
  is checked in simulation only. The flow cache proofs do not clear.
- `top/drop_class_order` cannot tell whether a long frame ran out of cells
  at its first beat or at a later one, and does not send a frame that meets
  both an empty ID pool and a full buffer. The proof configuration's case (a
  12,000-byte frame, then a bad-FCS frame into a full buffer) is not run,
  because the top-level testbench builds the full configuration only, and
  the drop-class case of the packet buffer's unit test runs at full size
  only.
- The same test on the same seed runs for a different number of cycles in
  Verilator and in the simulator (`top/bank_refusals` by 41 cycles),
  because the two draw different random numbers for the testbench's memory
  latency and ready signals.
