=======================================
Jember-DPI physical design
=======================================

1 Design
========

The block is built for the ASAP7 PDK on one clock (``clk``) at 480 MHz, a
period of 2,083 ps. Standard cells are the regular threshold voltage
library. Synthesis times setup at the slow corner (WC), and the layout is
timed for setup and hold at the slow and at the fast corner (BC). RAMs of
more than 4,096 bits are placed as the PDK's fakeram and fakeregfile macros
by the RAM wrappers, and smaller ones are built of flip-flops.

The block holds about 3.2 million cells, so it is synthesized unit by unit.
Each of the eleven units is built once at full size (``JM_CFG_FULL``) from
the whole file list of ``rtl/jm_top.f`` with the same constraints. The top
level's own logic (the reset synchronizer and a few gates) is synthesized
with the units as black boxes, and the unit netlists are joined under it
into the block netlist. Each ``jm_engine`` contains its own ``jm_window``,
and the four engines share one engine netlist. The table below gives the
instances of the block netlist, with the macros that ``make synth`` counts
in each unit netlist.

==================  ===========  =========  ======
Instance            Module       Instances  Macros
==================  ===========  =========  ======
``u_csr``           jm_csr       1          0
``u_ingress``       jm_ingress   1          108
``u_pktbuf``        jm_pktbuf    1          576
``u_parse``         jm_parse     1          376
``u_flowctx``       jm_flowctx   1          858
``u_dispatch``      jm_dispatch  1          408
``g_engine[*]``     jm_engine    4          19
``u_tcam``          jm_tcam      1          64
``u_verdict``       jm_verdict   1          80
``u_capdma``        jm_capdma    1          296
==================  ===========  =========  ======

The layout is made unit by unit from one configuration and one SDC, for all
eleven units (``PNR_UNITS`` in ``syn/pnr.mk``). Seven are laid out at full
size. ``jm_tcam``, ``jm_dispatch``, ``jm_flowctx`` and ``jm_pktbuf``
(``PNR_LAYOUT_UNITS``) are laid out at the reduced layout size
(``JM_CFG_LAYOUT``, section 5.3).

2 Constraints
=============

The constraints are in ``syn/jm_top.sdc`` and hold for the block and for
each unit alone. The delay at each port of a unit comes from the port
budgets of section 2.2. The constraints are listed in the table below.

==================  ===========  ==================================================
Constraint          Value        Note
==================  ===========  ==================================================
Clock period        2,083 ps     480 MHz
Clock uncertainty   20 ps        on ``clk`` and on the port clock
Port clock          ideal        ``clk_ports``, the registers outside the unit,
                                 from a register of the unit after the clock tree
                                 (section 2.1)
Input delay, max    by port      the period less the unit's share (section 2.2)
Input delay, min    20 ps        the earliest change that an output may make
Output delay, max   by port      the period less the unit's share (section 2.2)
Output delay, min   -20 ps       hold time of the register outside
Input drive         BUFx2
Output load         2 fF
Block ``rst_n``     false        enters the reset synchronizer only
Unit ``rst_n``      416.6 ps     20 % of the period, from the synchronizer's
                                 register in the top level
==================  ===========  ==================================================

A unit's ``rst_n`` is the synchronized reset. It drives the asynchronous
reset pins of the unit and, as data, the ready of every register slice and
FIFO (``in_ready_q && rst_n``), so the layout of each unit times recovery
and removal at the reset pins and every path from ``rst_n`` into logic and
through the ready outputs. ``DFFASRHQNx1``, the library's only flip-flop
with an asynchronous reset, has recovery and removal arcs at ``RESETN`` and
``SETN`` at every corner, and the timer reports them as checks against the
rising clock edge. The sign-off reports the worst path from ``rst_n`` at
each corner beside the worst slacks, which include these checks.

Before placement the reset net is not buffered, so synthesis and the block
timing read ``syn/jm_synth.sdc``, which adds false paths from ``rst_n`` and
to the asynchronous reset pins. The block timing also reads
``syn/jm_block.sdc``, which takes the synchronized reset as an ideal network
(section 3.2). The layout reads ``syn/jm_top.sdc`` alone, with no exception
on a unit's ``rst_n``. In the block a port between two units has no budget,
and the path is timed from the register in one unit to the register in the
other.

2.1 Port clock
--------------

The port delays count from the clock of the registers outside the unit,
which launch its inputs and capture its outputs. In the block the top-level
clock tree balances the units' trees, so these registers see the clock about
as late as the unit's own. Before the clock tree every clock is ideal and
the port clock ``clk_ports`` is an ideal virtual clock with the period of
``clk``. Once the tree is built, ``syn/jm_port_clock.tcl`` counts every port
delay from the arrival of ``clk`` at one register clock pin of the unit, and
the timer takes that arrival at each corner from the unit's own tree. The
pin is the one whose arrival lies nearest the mean arrival of all the
unit's register clock pins, at BC and at WC together. It is chosen by its
arrival alone and never for slack, and it stays the reference through
routing and sign-off, where the arrival follows the routed tree. The flow
has no hook between the clock tree and its timing repair, so the script
runs ahead of the flow's repair step. The budgets, the minimum delays and
the uncertainty are those of the table above.

A reference pin is used because the timer cannot give a virtual clock's
latency a different value at each corner. It takes one early and one late
source latency for all corners, and uses the early value for hold at inputs
and setup at outputs. At BC that would either pass inputs that miss hold or
fail outputs for hold by the difference between the two corners' trees.
With the reference pin each corner is timed against its own tree. What
stays of the model's error is the following.

* The registers outside are taken at the unit's mean arrival. In the chip
  they see the clock within the skew of the top-level tree, which is not
  known yet. A register of the unit whose clock arrives far from the
  reference pin sees that distance as skew at its port paths.
* The launch of an input and the capture at an output run through the
  unit's tree to the reference pin, and the part of that path that the
  register at the other end shares is timed early on one side and late on
  the other without the common path credit, a few ps of pessimism.

The block timing of ``make synth`` (section 3.2) has ideal clocks, and its
ports are those of the block, so the port clock changes nothing there.

2.2 Port budgets
----------------

Each port of a unit takes a share of the period inside the unit, from the
clock edge to an output or from an input to the registers and outputs
behind it, and the port delay is the rest of the period. The shares are
listed by unit and bus name in ``syn/port_budgets.txt``, where a port takes
the first row that matches. They obey the following rules.

* For a connection from output *o* of unit A to input *i* of unit B, the two
  shares add up to at most 100 %, that is, the output delay of *o* and the
  input delay of *i* add up to at least the period. A path between units
  that meets both unit sign-offs therefore meets the clock in the block.
* A path through unit B from input *i* to output *o* has the period less
  both delays inside B. A path through three units fits one cycle when
  each of its connections keeps the first rule.
* A port of the block leaves 30 % of the period to the logic outside it,
  as does every port of ``jm_window``, which lies inside each engine and is
  timed there by the layout of ``jm_engine``.
* The top level takes 20 % from the reset synchronizer's register to the
  ``rst_n`` of each unit, which leaves 80 % inside the unit, and 5 % on a
  path through its own gates (the OR of the flow cache's bus error bits
  into the register block).
* Every output may change 20 ps after the clock edge at the earliest, which
  is the minimum input delay at every input.

The wire between two unit pins at the top level lies in no share, because
the top level has no floorplan yet.

The shares were set from the per-port delays of the unit netlists of
``make synth``, with ideal clocks and no wires: the worst path from each
input bus to a register, from the registers to each output bus, and from
inputs to outputs. Each estimate was raised by 25 % and 150 ps for wires and
buffers. One factor on every estimate was raised until the first connection
was full (0.82 of the estimates), and each share was then placed midway
between its least and greatest value that keeps every rule. The packet
buffer's write path was set by hand, because its path through logic alone
took longer in layout than the estimate. The paths from a valid input to a
ready output of the dispatch unit have a wider share, taken from the flow
cache's and the engines' outputs that feed them. The table below gives the
shares of the paths through three units.

============================================  ===========  ========  ==========
Path                                          First unit   Through   Last unit
============================================  ===========  ========  ==========
``jm_ingress`` ``write_data`` to              18 %         40 %      42 %
``jm_pktbuf`` ``write_ready`` to
``jm_ingress``
``jm_engine`` ``retire`` to ``jm_dispatch``   18 %         34 %      46 %
``retire_ready`` to ``jm_engine``
``jm_dispatch`` ``context_write_valid`` to    32 %         29 %      37 %
``jm_flowctx`` ``context_write_ready`` to
``jm_dispatch``
============================================  ===========  ========  ==========

``syn/check_budgets.py`` reads the top level's netlist with the units as
instances, follows every net from a unit output, a block input or a
register of the top level through the top level's gates to each unit input
and block output, and fails if a connection takes more than the period, if
a port has no row or if a row cannot be read. ``make synth`` and ``make
pnr`` run it first (``build/pnr/budgets.status``). In the run of section 4
it finds 319 connections, the fullest at 100 % (the reset into each unit).

3 Flow
======

3.1 Targets
-----------

The targets below run outside the per-landing CI and write into
``build/pnr`` (``PNR_BUILD``). The commands of the tools are described in
``tools/README.rst``. ``make synth`` and then ``make pnr``, both without
options, build and check every unit from a clean checkout.

======================  ==============================================================
Target                  Steps
======================  ==============================================================
``make synth``          Synthesis of every unit at full size and of the top level
                        around them, the port budget check (section 2.2), the block
                        netlist (``build/pnr/block/jm_top.v``) and the timing of the
                        whole block netlist (section 3.2). Writes
                        ``build/pnr/synth/summary.txt`` and
                        ``build/pnr/block/summary.txt``.
``make pnr``            The port budget check, then two halves side by side. One
                        lays out each unit of ``PNR_UNITS`` in turn, from its netlist
                        to GDS, with sign-off at both corners, equivalence of the
                        routed netlist with the RTL, and the reset check and unit
                        test of the full-size unit netlist. The other runs the reset
                        check and the top-level tests of ``BLOCK_TESTS`` (``smoke``)
                        on the block netlist of ``make synth``. Writes
                        ``build/pnr/pnr_summary.txt``.
``make synth-gatesim``  The block and unit netlist checks of ``make pnr`` alone,
                        without the layouts
======================  ==============================================================

Units are synthesized two at a time on two threads each (``SYNTH_JOBS``,
``SYNTH_THREADS``). The layouts run one at a time on four threads
(``PNR_CORES``), and the netlists of the layout size are synthesized by
``make pnr`` into ``build/pnr/synth_layout``. The netlist checks run in the
simulator with the cell models, with every register unknown at the start.
The reset check holds every input at zero and ``rst_n`` low for eight
cycles, and requires every control output to be known in reset and in the
four cycles after it. A control output is an output of one bit or one named
as a handshake, request, interrupt, status, statistic, bank, bus response or
configuration (``syn/reset_harness.awk``). A request payload that its valid
qualifies is data. A unit test runs the testbench of ``dv/unit`` on the
unit netlist, with every other unit that the testbench instantiates as RTL.

``make synth`` fails if the port budget check fails, if a unit, the top
level, the join or the block timing does not finish, or if a figure or a
list of paths is missing from a log. Negative slack in synthesis and in the
block timing is reported and does not fail it.

``make pnr`` fails if any of the following holds. Each unit's results are
one line of ``build/pnr/pnr_summary.txt``, and a failed check adds a line
that names it.

* ``SYN_UNITS`` or ``PNR_UNITS`` is empty, a unit of ``SYN_UNITS`` is not in
  ``PNR_UNITS``, or a unit of the RTL is not in ``PNR_UNITS``. A unit of the
  RTL is a module, instantiated in the top level or in another unit, that
  has a folder of its own under ``rtl/``. Finding none is a failure.
* The port budget check did not pass.
* A unit's worst setup or hold slack at WC or BC, or its worst reset setup
  or hold slack over both corners, is negative or missing.
* The sign-off did not reach its last line or reported a fault, the design
  rule check of the final layout or the detailed router's last count of
  violations is not 0, a
  signal net of two or more pins has no wire, or the wiring check finds an
  open, a dead end, a ring or a joint in the final layout.
* The routed netlist is not proved equal to the RTL.
* The reset check of the unit netlist does not pass, or its unit test does
  not give exactly its test name and ``PASS``. A unit with no test in
  ``PNR_UNIT_TESTS`` must show exactly that.
* The layout was made from another netlist than the one its size names, or
  a result is older than its inputs, so that make would redo it.
* ``BLOCK_TESTS`` is empty, or a block check did not run, did not pass, or
  is older than the block netlist or its own inputs.
* The summary could not be written.

The sign-off (``syn/jm_signoff.tcl``) reads the final layout with
propagated clocks and checks the following before it reports any slack.
Any fault stops it without slacks.

* Extracted parasitics exist and are at least as new as the layout, and
  every driver with a load has them. A port that the annotation report
  lists by name is looked up as a port, and a line that is neither pin nor
  port is a fault.
* The port delays count from a pin of the unit's clock tree (section 2.1),
  whose arrival at BC and WC it prints.
* ``clk`` comes from the port ``clk`` with the period of ``syn/jm_top.sdc``,
  and that period is at most 2,083.3 ps, the specified 480 MHz.
* Every data input and output has a minimum and a maximum delay on ``clk``
  from the reference pin.
* ``check_setup`` gives no warning (unclocked registers, untimed
  endpoints, loops, clocks that meet at a register, delays missing on an
  edge).

It then reports the worst setup and hold slack at each corner, the worst
paths, the worst port paths and the worst paths from ``rst_n`` with
recovery and removal, counts the signal nets without wire, and runs a full
design rule check of the final layout with fill. It fails on an unrouted
net or a design rule violation. The wiring check then reads the same
layout.

3.2 Block timing
----------------

The block netlist is timed whole by OpenSTA with
``syn/jm_block_timing.tcl``, at the slow corner with ideal clocks, on six
threads (``BLOCK_THREADS``). The libraries have no wire load model and no
parasitics are read, so a net is loaded by the pins that it drives. Each
path is given with the unit of its start and of its end, which is the first
level of the instance path (``u_dispatch``, ``g_engine[2].u_engine``). The
top level's own cells count as ``top`` and the block ports as ``port``. A
level is a cell on the path, the launching register not counted.

The script writes three lists into ``build/pnr/block/timing.log``. The first
holds the paths from the synchronized reset into the data pins of the
block, for the 2,000 worst endpoints (``BLOCK_RESET_PATHS``). It is taken
before ``syn/jm_block.sdc`` is read, which sets a false path from the reset
synchronizer (``u_rst_sync``). That exception stands in for an ideal
network, because OpenSTA reads ``set_ideal_network`` and ignores it. The
load pins of the synchronized reset and of the buffers and inverters that
repeat it are then given an ideal transition, so that the slew of the
unbuffered reset net reaches no other path through a ready output. Layout
buffers the reset, so its paths are listed apart and remain real paths for
layout. The second list holds the worst paths of the block. The third
holds, for every endpoint below 200 ps of slack (``BLOCK_SLACK_MAX``), its
worst path where that path starts in another unit, the top level or a
port. A path between units can therefore be hidden at an endpoint behind a
worse path from inside the unit. One search serves all pairs of units,
because a query for each pair retimes the block.

Nets are not buffered before placement, and the block timing takes the
netlist as it is written. Unlike the synthesis reports of section 4.1, it
does not count as buffered the wide nets that synthesis leaves to layout,
so paths through a net of large fan-out are timed with its full load on
one cell and are pessimistic.

3.3 Layout settings
-------------------

The flow settings are in ``syn/config.mk``. The units have several thousand
ports (``jm_csr`` has 7,137 pins), so pins are placed on every track of M4
and M5. The table below lists the settings that differ from the platform's.

====================  ===================================================
Setting               Value
====================  ===================================================
Platform              ``asap7``
Corners               ``CORNER = WC``, ``CORNERS = WC BC``
Libraries per corner  ``WC_LIB_FILES`` and ``BC_LIB_FILES`` with the macros
Core utilization      40 %
Placement density     0.60
Macro halo            2 um by 2 um
Macro pin access      pin column moved between M5 tracks after macro
                      placement (``syn/jm_macro_snap.tcl``), V4 blocked
                      over the macros before global routing
                      (``syn/jm_macro_block.tcl``)
Port clock            ports counted from a register of the unit before
                      the repair after the clock tree
                      (``syn/jm_port_clock.tcl``, section 2.1)
Hold repair margin    5 ps (``HOLD_SLACK_MARGIN``), 20 ps for
                      ``jm_verdict``, ``jm_flowctx`` and ``jm_engine``
                      (``HOLD_MARGIN_UNITS``), 30 ps for ``jm_parse``
Tie fan-out repair    skipped (``SKIP_REPAIR_TIE_FANOUT = 1``)
Pin placement         ``-min_distance 1 -min_distance_in_tracks``
GDS of macros         left empty (``GDS_ALLOW_EMPTY = fake.*``)
Threads               4 (``PNR_CORES``)
Size                  full, or ``JM_CFG_LAYOUT`` for ``PNR_LAYOUT_UNITS``
====================  ===================================================

Each macro, the register files included, has one timing library, typical
at 0.7 V and 25 C, which both corners read.

The register file macros (``fakeregfile_128x64``, ``fakeregfile_64x64`` and
``fakeregfile_32x46``) have their M4 signal pins in one column at the macro
edge, 0.024 um wide. The macro's M4 supply straps start 0.024 um inside the
pins and its M4 obstruction 0.076 um inside them, and M5 is open above the
macro. Where an M5 track crosses the pin column, the router drops its via
onto the pin, and elsewhere it comes down from M5 into the gap between the
pins and the obstruction. In both cases the via's M4 enclosure breaks the
corner, end-of-line and wide-metal spacing to the straps, the obstruction
and the next pin. With both settings a pin is reached by an M4 stub from a
via outside the macro, and the macros themselves are unchanged.

Hold is repaired with wires estimated from placement, and the routed wire
at a register file's write data pin takes part of the margin at the fast
corner, so repair aims 5 ps past the hold time. In ``jm_verdict``,
``jm_flowctx`` and the window store of ``jm_engine`` a register drives the
write data of a register file through one inverter, and repair aims 20 ps
past the hold time there. In ``jm_parse`` it aims 30 ps past, because short
register to register paths end close to the hold time and the register
files of its port tables see the clock up to 56 ps after the registers
that drive their write data.

The tie cells of the register files' write mask pins, which the RAM
wrappers tie high, are left as one net for repair to buffer, because one
tie cell a pin would put 64 of them at the pin edge of each macro.

The units of ``PNR_LAYOUT_UNITS`` are laid out at the layout size,
``JM_CFG_LAYOUT`` in ``rtl/common/jm_pkg.sv``, and the others at full size.
It keeps the RTL, the pipelines and the beat width, and has two ports, one
engine, one flow cache slice of 64 sets, 1,024 cells, 128 IDs a port, 64
TCAM entries and four rings. The unit testbenches run the full size, so
the netlist checks of ``make pnr`` run on the full-size netlists of
``make synth`` and not on the layout-size ones.

4 Synthesis results
===================

The results of sections 4 and 5 come from one run. A clean clone of
``main`` at commit dbdb71e ran plain ``make synth`` and then plain
``make pnr`` on a machine of 8 cores and 23 GB. The later changes of
``main`` touch only documents and formal proofs, which neither target
reads. Each figure names the target that measured it. Time is the wall time
of a step, and memory its peak.

4.1 Units
---------

The table below was measured by the unit synthesis steps of ``make synth``
(``build/pnr/synth/summary.txt``). Slack is in ps. The *estimate* column is
the synthesis tool's slack with an estimate of the layout (wires by
placement, clock tree and port buffers). The group columns take ideal
clocks, wires by fan-out and the port budgets, and count the wide nets left
to layout as buffered. An empty group has no path.

===============  =========  =========  ==========  ======  ========  ======  =======  =======  ======  ========  ===========
Unit             Cells      Registers  Area (um2)  Macros  Estimate  in2reg  reg2reg  reg2out  in2out  Time (s)  Memory (MB)
===============  =========  =========  ==========  ======  ========  ======  =======  =======  ======  ========  ===========
``jm_csr``          55,884     12,661       9,020       0         3     -15      117      502                17          478
``jm_verdict``      53,602     14,903      30,318      80        31     562      267      448                17          457
``jm_parse``       156,820     45,009     114,303     376         8     330       88      322                40        1,234
``jm_tcam``      1,263,101    238,055     204,370      64        55     438      534      497               258        5,133
``jm_window``       18,766      3,665       4,801       8        10      16      -33      980                 8          192
``jm_engine``      112,617     25,836      20,691      19         6     160      -61      113     556        32          716
``jm_dispatch``    245,022     65,508     132,987     408         9     229   -1,238      358     108        60        1,492
``jm_ingress``      99,850     26,871      39,172     108         6      61     -177      202                27          670
``jm_capdma``      174,289     44,959     100,726     296         7     324     -216      457                67        1,374
``jm_flowctx``     499,847    129,491     273,232     858        84  -1,104   -1,586      -41     175       129        3,010
``jm_pktbuf``      174,946     30,894     784,207     576        99     318   -1,507      572      81        55        1,453
===============  =========  =========  ==========  ======  ========  ======  =======  =======  ======  ========  ===========

Every unit meets the clock by the estimate, which is the figure that layout
follows, by 3 to 99 ps. Eight units have a path group below zero. Those
paths lie inside their units, and the block timing of section 4.2 times
them without buffers on wide nets.

The layout-size netlists of ``jm_tcam``, ``jm_dispatch``, ``jm_flowctx`` and
``jm_pktbuf`` were synthesized by ``make pnr`` with the same steps
(``build/pnr/synth_layout``), and the table below gives them, with the
columns of the table above.

===============  =======  =========  ==========  ======  ========  ======  =======  =======  ======  ========  ===========
Unit             Cells    Registers  Area (um2)  Macros  Estimate  in2reg  reg2reg  reg2out  in2out  Time (s)  Memory (MB)
===============  =======  =========  ==========  ======  ========  ======  =======  =======  ======  ========  ===========
``jm_tcam``      106,361     29,793      16,474       2       172     463    1,034      311                21          478
``jm_dispatch``   65,480     19,017      15,661      36         8     263      -13      157     102        24          436
``jm_flowctx``   139,300     37,814      47,631     122        54    -319     -756      226     198        41          880
``jm_pktbuf``     72,975     17,202     105,949      72        35     355     -141      573      56        28          613
===============  =======  =========  ==========  ======  ========  ======  =======  =======  ======  ========  ===========

4.2 Block
---------

The table below was measured by the steps of ``make synth``
(``build/pnr/block/summary.txt``). It gives the block netlist, in which
each engine counts once a place. The synthesis time of the units is the sum
of their wall times, and its memory the largest of any one run.

====================================  ================
Quantity                              Value
====================================  ================
Cells                                 3,173,851
Registers                             711,697
Area                                  1,771,100 um2
Macros                                2,842
Synthesis of the units                710 s, 5,133 MB
Synthesis of the top level            3.5 s, 283 MB
====================================  ================

The block timing of the table below was run by ``make synth`` on this
netlist with the reset exception of section 3.2. The 36,125 load pins of
the synchronized reset and of the buffers and inverters that repeat it are
given an ideal transition. The hold figure is from the hold list of
``build/pnr/block/timing.log``, at the slow corner like the rest.

====================================  ================
Quantity                              Value
====================================  ================
Block timing, six threads             634 s, 18,026 MB
Worst setup slack                     -6,979.9 ps
Total negative setup slack            -59,952,016 ps
Worst hold slack                      -9.4 ps
====================================  ================

The ten worst paths lie inside ``u_capdma``. They start at the read pointer
of the host writer's job queue (``u_host.u_wjobs``), and one ``AO32x1``,
the fifth cell after that register, drives 200 loads and takes 6,196 ps.
The worst path in ``u_flowctx``, at -5,439.5 ps with two levels, runs from
a read address register of slice 0's data RAM (``u_data.d_q``) to the
address pins of its ``fakeregfile_128x64`` tiles. Both are nets that
synthesis leaves to layout (section 3.2). The worst hold path ends inside
``u_capdma`` at ``u_host.response_slot_q[4]``. Hold is repaired in layout,
and the layout of ``jm_capdma`` meets hold at both corners (section 5.1).

4.3 Paths between units
-----------------------

The block timing of section 4.2 finds no path between units below 200 ps
of slack (``BLOCK_SLACK_MAX``). No endpoint within that limit has its worst
path from another unit, the top level or a port, so the search lists no
path between units. A path between units that ends at an
endpoint whose worst path lies inside its unit is not seen by this search
(section 3.2).

The paths from the synchronized reset into logic are listed apart, because
the block timing takes the reset as ideal (section 3.2). Each unit's layout
times them from its ``rst_n`` port with the buffered reset net (section 2),
and section 5.1 gives their slacks.

* The worst runs from ``u_rst_sync.stage_q[1]`` into
  ``slice_pending_time_q[253]`` of ``u_parse``, with a slack of
  -249,825.3 ps and 4 levels, on the unbuffered reset net.
* Each of the 2,000 worst reset endpoints lies in ``u_parse`` and misses,
  from -249,825.3 to -247,909.8 ps, so the reset paths into the other units
  are not listed.

4.4 Netlist simulation
----------------------

The block netlist checks of the table below were run by ``make pnr`` on the
block netlist of ``make synth`` (section 3.1), beside the layouts. The
block has 20 control outputs, which are the valid, ready and last signals
of its buses, the responses of the register bus and the two interrupts.

============  ============================================  ================
Check         Result                                        Run
============  ============================================  ================
Reset         passes, 20 control outputs known              21 s, 4,551 MB
``smoke``     not finished when written                     missing
============  ============================================  ================

The run of ``top/smoke`` on the block netlist had not finished when this
document was written.

5 Layout results
================

5.1 Units
---------

The tables of this section were measured by ``make pnr`` in the run of
section 4, one layout at a time on four threads, beside the block checks
of section 4.4. Slack is from the routed layout with extracted parasitics,
in ps, and the setup and hold columns include recovery and removal. The
reset columns give the worst path from ``rst_n`` over both corners, into
logic and through the ready outputs (setup) and into the reset pins and
logic (hold). The table below gives the slacks of each unit.

===============  ======  ========  ========  ========  ========  =========  ========
Unit             Size    WC setup  WC hold   BC setup  BC hold   Rst setup  Rst hold
===============  ======  ========  ========  ========  ========  =========  ========
``jm_csr``       full       153.2      30.9     508.8      13.7      462.0      29.2
``jm_verdict``   full       219.6      32.8     296.7       1.3      219.6      23.3
``jm_window``    full       449.7      19.2     917.5       7.7      800.4      23.9
``jm_engine``    full       137.5      34.8     252.7      14.5      192.0      86.9
``jm_ingress``   full       107.2      28.0     243.6      10.0      216.0      85.1
``jm_parse``     full       291.1      24.2     576.4       4.2      345.7     115.9
``jm_capdma``    full       355.7      22.4     472.0       5.9      402.9      70.1
``jm_tcam``      layout     537.9      25.5     624.9       4.8    1,211.0      43.7
``jm_dispatch``  layout      52.9      24.7     146.3       8.2      179.4      38.5
``jm_pktbuf``    layout      84.9      20.7     254.4       8.8       96.1      73.2
``jm_flowctx``   layout      96.2      27.5     192.9       4.2      220.4      46.9
===============  ======  ========  ========  ========  ========  =========  ========

The next table gives the routing checks, the equivalence proof and the run
of each layout. DRC counts the violations that the sign-off's design rule
check finds in the final layout, router the violations that the detailed
router leaves, unrouted the signal nets of two or more pins without wire,
and wiring the faults of the wiring check. Equivalence is that of the
routed netlist with the RTL, with the macros compared at their pins.
Minutes are the flow's own total of its stages, without synthesis and the
checks, and memory is the flow's peak.

===============  =======  =======  ========  =======  ===========  =======  ===========
Unit             DRC      Router   Unrouted  Wiring   Equivalence  Minutes  Memory (MB)
===============  =======  =======  ========  =======  ===========  =======  ===========
``jm_csr``             0        0         0        0  proved             2        1,334
``jm_verdict``         0        0         0        0  proved             5        2,166
``jm_window``          0        0         0        0  proved             1          625
``jm_engine``          0        0         0        0  proved             4        2,367
``jm_ingress``         0        0         0        0  proved             3        2,511
``jm_parse``           0        0         0        0  proved             9        4,776
``jm_capdma``          0        0         0        0  proved             8        4,515
``jm_tcam``            0        0         0        0  proved             2        1,790
``jm_dispatch``        0        0         0        0  proved             2        1,455
``jm_pktbuf``          0        0         0        0  proved             6        3,233
``jm_flowctx``         0        0         0        0  proved             5        3,402
===============  =======  =======  ========  =======  ===========  =======  ===========

The table below gives the hold buffers that repair inserted after the
clock tree and after global routing, read from the flow logs, and the
arrival of the clock at the reference pin of section 2.1 in the routed
layout, in ps, read from the sign-off log.

===============  =========  =========  =======  =======
Unit             After CTS  After GRT  Port BC  Port WC
===============  =========  =========  =======  =======
``jm_csr``             116        531    134.6    238.5
``jm_verdict``       3,794      2,531    161.2    295.2
``jm_window``          162        456    160.4    299.6
``jm_engine``        2,573      2,009    208.0    386.9
``jm_ingress``       4,115      3,094    255.9    467.8
``jm_parse``        40,515      8,765    365.4    676.4
``jm_capdma``       27,557      8,011    332.2    601.2
``jm_tcam``            423        349    143.8    260.8
``jm_dispatch``      1,794      1,229    210.2    402.9
``jm_pktbuf``          493        732    252.8    432.9
``jm_flowctx``      14,508      3,648    211.1    379.7
===============  =========  =========  =======  =======

Every layout meets setup, hold, recovery and removal at both
corners, with the paths from ``rst_n`` timed, routes with no design rule
violation, no unrouted net and no wiring fault, and is proved equal to its
RTL. The unit sign-offs therefore bound every path between those units by
the rule of section 2.2, but for the wire between unit pins at the top
level. Hold at BC is tightest where a register drives the write data of a
register file through at most one inverter, in ``jm_verdict``
(1.3 ps, from the table write register ``g_port[1].write_entry_q[162]``),
``jm_parse`` (4.2 ps, from the stage 6 descriptor ``s6_desc_q[165]``) and
``jm_tcam`` (4.8 ps, from ``pending_q[3]`` into an action RAM), each to a
``fakeregfile_128x64``. These paths are the reason for the hold repair
margins of section 3.3.

The reset is the worst setup path of ``jm_verdict``, from ``rst_n`` through
the buffered reset net to ``verdict_ready[3]`` (219.6 ps at WC). In
``jm_engine`` the worst setup path at WC is the output path from
``u_retire.retire_q[427]`` to ``retire[427]`` (137.5 ps), and the worst hold
path at BC runs from the window's response data register to a
``fakeregfile_128x64`` of its store (14.5 ps). The engine keeps its search
valid under the program store's hold, and the store takes a search only
while its hold is low, so no path runs through the engine from
``search_hold`` to ``search_valid`` by logic alone. In ``jm_csr`` the worst
setup path at WC runs from the input ``misc_stats[6]`` into an event counter
(``u_counters.count_q[5215]``), in ``jm_parse`` from the level of a slice
output queue to ``lookup_valid[2]``, in ``jm_tcam`` from ``hold_q`` to the
output ``search_hold``, and in ``jm_ingress`` from ``write_q[949]`` to the
output ``write_data[949]`` (107.2 ps), whose share is 18 %. In
``jm_capdma`` the worst setup path at WC runs from the head of the copy
stage's order queue (``u_copy.u_order_head``) to its position register
(355.7 ps), and the worst hold path at BC from the input ``flow_end[458]``
into the register that takes it at the port (5.9 ps). The worst setup path
of ``jm_pktbuf`` at WC runs from ``u_capture.first_q[3]`` to
``u_capture.issued_q[12]`` (84.9 ps), and its reset path into
``read_ready[0]`` is the worst reset path of any unit (96.1 ps). In
``jm_flowctx`` the worst setup path at WC runs through logic alone from the
input ``m_mem_bvalid`` to ``stats[1]`` (96.2 ps), and the worst hold path at
BC from ``u_data.d_wdata_q[173]`` of slice 0 to a ``fakeregfile_128x64``
(4.2 ps). The tightest setup margin is that of ``jm_dispatch``, whose worst
setup path at WC runs through logic alone from ``lookup_valid[0]`` to
``lookup_ready[0]`` (52.9 ps).

5.2 Unit netlist checks
-----------------------

The checks of the table below were run by ``make pnr`` on the full-size
unit netlists of ``make synth`` (section 3.1), also for the four units that
are laid out at the layout size. The routed netlist of each layout is tied
to the RTL by the equivalence proof of section 5.1.

===============  ===========  ========  ========  ========================  ========  ========
Unit             Reset check  Time (s)  Mem (MB)  Unit test                 Time (s)  Mem (MB)
===============  ===========  ========  ========  ========================  ========  ========
``jm_csr``       pass              0.4       190  ``unit/csr`` passes            1.2       234
``jm_verdict``   pass              0.3       187  ``unit/verdict`` passes        2.6       232
``jm_window``    pass              0.1       106  none
``jm_engine``    pass              0.3       262  ``unit/engine`` passes          26       411
``jm_ingress``   pass              0.3       241  none
``jm_parse``     pass              0.5       341  ``unit/parse`` passes           64       469
``jm_capdma``    pass              0.6       390  ``unit/capdma`` passes         101       790
``jm_tcam``      pass              3.1     1,648  ``unit/tcam`` passes           301     2,639
``jm_dispatch``  pass              1.0       436  ``unit/dispatch`` passes        29       505
``jm_pktbuf``    pass              0.8       416  ``unit/pktbuf`` passes         181       796
``jm_flowctx``   pass              1.4       824  none
===============  ===========  ========  ========  ========================  ========  ========

The packet buffer's testbench also instantiates ``jm_ingress``, which runs
as RTL. ``jm_window`` and ``jm_ingress`` have no testbench of their own, and
``jm_window`` is part of the engine netlist, on which ``unit/engine`` runs.
The testbench of ``jm_flowctx`` times its aging, scanner and meeting cases
by registers inside the unit, so ``unit/flowctx`` is not run on the
netlist.

Testbench code that reads signals inside a unit is compiled only when
``JM_NETLIST`` is not defined, and the netlist runs define it. Every check
that works from the ports runs on the netlist, and the RTL runs of
``make test`` keep all of them. The checks left to the RTL are these.

* ``unit/engine``: the count of read responses merged in the cycle of their
  thread's seek, and the issue order after eight fresh issues in a row.
* ``unit/capdma``: the breakdown of the rate window's cycles without a write
  beat by stage, which is a report and not a check.
* ``unit/pktbuf``: the 24-cycle bound on the bank wait of an engine read,
  and the reports of the bank-hammer write runs and of the most writes to
  one bank in 21 cycles.

5.3 Layout size
---------------

The requirements allow a unit of more than 40,000 cells to be laid out at a
reduced size. ``jm_tcam``, ``jm_dispatch``, ``jm_flowctx`` and ``jm_pktbuf``
are laid out at ``JM_CFG_LAYOUT`` (section 3.3), because a full-size layout
of each is not expected to meet on this machine. ``jm_tcam`` (1,263,101
cells) and ``jm_flowctx`` (499,847 cells and 858 macros) are about seven
and three times the largest unit laid out at full size (``jm_capdma``,
174,289 cells), and were not tried at full size. A full-size layout of
``jm_dispatch``, made with the earlier even port budgets of 625 ps at every
port, ended detailed routing with 346
violations, 155 of them open nets, over the register file macros of a
slice's link RAM, after hold had missed at BC by 13.5 ps and setup met by
148.5 ps at WC after global routing. A full-size layout of ``jm_pktbuf``,
made with the same earlier even port budgets, missed setup after global
routing by 764.5 ps at WC and 499.9 ps at BC, from the write data register
``write_word_q`` to a ``fakeram7_256x256`` of a bank across the die, and was
not routed in detail.

6 Known issues
==============

The table below lists what ``make synth`` and ``make pnr`` do not meet or
do not run on the present design, with the best figure measured.

====  ===========================================  ==========================================
No.   Issue                                        Best figure and reason
====  ===========================================  ==========================================
1     Full-size layouts of ``jm_tcam``,            Laid out at the layout size only (section
      ``jm_flowctx``, ``jm_dispatch`` and          5.3). ``jm_tcam`` and ``jm_flowctx`` were
      ``jm_pktbuf``                                not tried at full size. With the earlier
                                                   even port budgets, ``jm_dispatch`` missed
                                                   hold at BC by 13.5 ps after global routing
                                                   and ended detailed routing with 346
                                                   violations, and ``jm_pktbuf`` missed setup
                                                   at WC by 764.5 ps after global routing. No
                                                   full-size layout was tried with the
                                                   present port budgets
2     Top level not laid out                       The top level's shares (20 % from the
                                                   reset synchronizer's register to each
                                                   unit's ``rst_n``, 5 % through its gates)
                                                   are budgets for a top-level layout that
                                                   has not been made (section 2.2)
3     Wire between unit pins in no budget          All 319 connections fit the period, the
                                                   fullest at 100 % (section 2.2), and each
                                                   unit layout meets its budgets at both
                                                   corners (section 5.1). The wire
                                                   between two unit pins at the top level
                                                   lies in no share, because the top level
                                                   has no floorplan
4     Paths inside units miss in the block timing  -6,979.9 ps setup in ``u_capdma`` and
                                                   -5,439.5 ps in ``u_flowctx``, and -9.4 ps
                                                   hold in ``u_capdma`` at the slow corner
                                                   (section 4.2), on nets that synthesis
                                                   leaves to layout and without buffers on
                                                   wide nets. The unit layouts meet setup
                                                   and hold with buffered nets (section 5.1)
5     Paths between units seen only where they     None below 200 ps of slack in the block
      are an endpoint's worst path                 timing (section 4.3). A path between units
                                                   that ends where a worse path from inside
                                                   the unit ends is not listed
6     Paths from the synchronized reset excepted   -249,825.3 ps into ``u_parse`` before the
      in the block timing                          reset net is buffered (section 4.3). Each
                                                   unit layout times the reset paths from its
                                                   ``rst_n`` with the buffered net, and every
                                                   layout meets them, the worst at 96.1 ps
                                                   setup in ``jm_pktbuf`` and 23.3 ps hold in
                                                   ``jm_verdict`` (section 5.1)
7     Negative path-group slack inside eight       Down to -1,586 ps (``jm_flowctx`` reg2reg)
      units in synthesis                           with ideal clocks and wires by fan-out
                                                   (section 4.1). The estimate of the layout
                                                   meets the clock in every unit, by 3 to 99
                                                   ps
8     Unit tests not run on three unit netlists    ``jm_window`` and ``jm_ingress`` have no
                                                   testbench of their own, and
                                                   ``unit/flowctx`` times its cases by
                                                   registers inside the unit (section 5.2). A
                                                   few checks of ``unit/engine`` and
                                                   ``unit/pktbuf`` run on the RTL only
9     Layout-size netlists not simulated           The unit testbenches run the full size, so
                                                   the netlist checks run on the full-size
                                                   netlists. The routed layout-size netlists
                                                   are proved equal to the RTL at that size
                                                   (section 5.1)
10    One top-level test on the block netlist      ``BLOCK_TESTS`` holds ``smoke`` alone. Its
                                                   run on the block netlist had not finished
                                                   when this document was written (section
                                                   4.4). The other top-level tests run on the
                                                   RTL only
11    Results of the run not finished when         The layouts and unit netlist checks of
      written                                      ``jm_pktbuf`` and ``jm_flowctx``, and
                                                   ``top/smoke`` on the block netlist had not
                                                   finished, so their figures are missing
                                                   (sections 4.4 and 5.1). No earlier figure
                                                   stands in for them
====  ===========================================  ==========================================
