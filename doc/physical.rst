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

The block holds about 2.5 million cells, so it is synthesized unit by unit.
Each of the eleven units is built once at full size (``JM_CFG_FULL``) from
the whole file list of ``rtl/jm_top.f`` with the same constraints. The top
level's own logic (the reset synchronizer and a few gates) is synthesized
with the units as black boxes, and the unit netlists are joined under it
into the block netlist. Each ``jm_engine`` contains its own ``jm_window``,
and the four engines share one engine netlist. The table below gives the
instances of the block netlist.

==================  ===========  =========  ======
Instance            Module       Instances  Macros
==================  ===========  =========  ======
``u_csr``           jm_csr       1          0
``u_ingress``       jm_ingress   1          108
``u_pktbuf``        jm_pktbuf    1          576
``u_parse``         jm_parse     1          376
``u_flowctx``       jm_flowctx   1          852
``u_dispatch``      jm_dispatch  1          408
``g_engine[*]``     jm_engine    4          19
``u_tcam``          jm_tcam      1          32
``u_verdict``       jm_verdict   1          80
``u_capdma``        jm_capdma    1          296
==================  ===========  =========  ======

The layout is made unit by unit from one configuration and one SDC, for all
eleven units (``PNR_UNITS`` in ``syn/pnr.mk``). Seven are laid out at full
size. ``jm_tcam``, ``jm_dispatch``, ``jm_flowctx`` and ``jm_pktbuf``
(``PNR_LAYOUT_UNITS``) are laid out at the reduced layout size
(``JM_CFG_LAYOUT``, section 3.3), because their full-size layouts were not
expected to finish on this machine in about two hours (section 5).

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

The timer cannot give a virtual clock's latency a different value at each
corner. It takes one early and one late source latency for all corners,
and uses the early value for hold at inputs and setup at outputs, and the
late one for setup at inputs and hold at outputs. With the early latency
set to the mean arrival at BC and the late one to the mean at WC, so that
no check is optimistic, 1,837 endpoints of ``jm_window`` at its outputs
missed hold at BC by up to 120 ps after the clock tree, against a capture
clock 138 ps later than the unit's own, and repair took 10,349 buffers. With the reference pin each corner is timed
against its own tree. What stays of the model's error is the following.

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
buffers. One factor on every estimate was raised until the first
connection was full (0.82 of the estimates), and each share was then placed midway between its least
and greatest value that keeps every rule. The packet buffer's write path
was set by hand, because its path through logic alone took 702 ps in the
last layout, more than the estimate. The table below gives the shares of
the paths through three units.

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
pnr`` run it first (``build/pnr/budgets.status``). On the present RTL it
finds 319 connections, the fullest at 100 % (the reset into each unit).

3 Flow
======

3.1 Targets
-----------

The targets below run outside the per-landing CI and write into
``build/pnr`` (``PNR_BUILD``). The commands of the tools are described in
``tools/README.rst``.

======================  ==============================================================
Target                  Steps
======================  ==============================================================
``make synth``          Synthesis of every unit and of the top level around them,
                        the port budget check (section 2.2), the block netlist
                        (``build/pnr/block/jm_top.v``) and the timing of the
                        whole block netlist. Writes
                        ``build/pnr/synth/summary.txt`` and
                        ``build/pnr/block/summary.txt``.
``make synth-gatesim``  The reset check and the top-level tests of ``BLOCK_TESTS``
                        (``smoke``) on the block netlist, then the reset check and
                        the unit test of each unit netlist, in the simulator with
                        the cell models
``make pnr``            The port budget check, then the OpenROAD flow scripts from
                        the unit netlist to GDS for each unit of ``PNR_UNITS``,
                        timing of the routed layout at both corners with the
                        reset paths apart, equivalence of the routed netlist with the
                        RTL, and simulation of the unit netlist
                        (``build/pnr/pnr_summary.txt``)
======================  ==============================================================

``make synth`` fails if the port budget check fails, if a unit, the top
level, the join or the block timing does not finish, or if a figure or a list of paths is missing from a log.
Negative slack is reported and does not fail it. ``make synth-gatesim``
fails on any check that does not pass. ``make pnr`` fails if the port budget
check fails or if any check of section 5 is not met or did not run, and the
sign-off fails without extracted parasitics.

3.2 Block timing
----------------

The block netlist is timed whole by OpenSTA with
``syn/jm_block_timing.tcl``, at the slow corner with ideal clocks. The
libraries have no wire load model and no parasitics are read, so a net is
loaded by the pins that it drives. Each path is given with the unit of its
start and of its end, which is the first level of the instance path
(``u_dispatch``, ``g_engine[2].u_engine``). The top level's own cells count
as ``top`` and the block ports as ``port``. A level is a cell on the path,
the launching register not counted.

The script writes three lists into ``build/pnr/block/timing.log``. The first
holds the paths from the synchronized reset into the data pins of the
block, for the 2,000 worst endpoints (``BLOCK_RESET_PATHS``). It is taken
before ``syn/jm_block.sdc`` is read, which sets a false path from the reset
synchronizer (``u_rst_sync``). That exception stands in for an ideal
network, because OpenSTA reads ``set_ideal_network`` and ignores it. The
reset leaves the synchronizer through one inverter that drives 28,954 pins,
and layout buffers it, so those paths are listed apart and remain real
paths for layout. The second list holds the worst paths of the block. The
third holds, for every endpoint below 200 ps of slack (``BLOCK_SLACK_MAX``),
its worst path where that path starts in another unit, the top level or a
port. A path between units can therefore be hidden at an endpoint behind a
worse path from inside the unit. One search serves all pairs of units,
because a query for each pair retimes the block. Queries through the input
pins of each unit were tried, and the second of 13 had not finished after
7 minutes.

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
                      ``jm_verdict``, ``jm_flowctx`` and ``jm_engine``,
                      30 ps for ``jm_parse``
Pin placement         ``-min_distance 1 -min_distance_in_tracks``
GDS of macros         left empty (``GDS_ALLOW_EMPTY = fake.*``)
Threads               4 (``PNR_CORES``), 2 for the figures of section 5
Size                  full, or ``JM_CFG_LAYOUT`` for ``PNR_LAYOUT_UNITS``
====================  ===================================================

The register file macros (``fakeregfile_128x64``, ``fakeregfile_64x64`` and
``fakeregfile_32x46``) have their M4 signal pins in one column at the macro
edge, 0.024 um wide. The macro's M4 supply straps start 0.024 um inside the
pins and its M4 obstruction 0.076 um inside them, and M5 is open above the
macro. Where an M5 track crosses the pin column, the router drops its via
onto the pin, and elsewhere it comes down from M5 into the gap between the
pins and the obstruction. In both cases the via's M4 enclosure breaks the
corner, end-of-line and wide-metal spacing to the straps, the obstruction
and the next pin. ``jm_verdict`` kept 4,997 violations, and ``jm_window``
still had 703 after several router passes with the pin column moved but V4
open, when that layout was stopped. With both settings a pin is reached by
an M4 stub from a via outside the macro, and the macros themselves are
unchanged.

Before the port clock of section 2.1, the input minimum delay counted from
the ideal clock edge while the registers saw the clock 150 to 1,100 ps
later, so every input that reached a register through a few gates needed
about that much hold delay. Repair put it at the register's D pin, which
long paths inside the unit share, and stopped at its limit of 20 % of the
instances. Those layouts therefore had a setup repair margin of 100 ps for
``jm_verdict``, ``jm_engine`` and ``jm_parse``, after misses of 46.3 ps,
40.6 ps and 58.4 ps at WC through hold buffers, and a second hold repair
after the clock tree with a buffer limit of 40 % for ``jm_capdma`` and 50 %
for ``jm_dispatch``. With the port clock neither is set.

The hold repair margin is 20 ps for ``jm_verdict``, ``jm_parse``,
``jm_flowctx`` and ``jm_engine`` (``HOLD_MARGIN_UNITS`` in
``syn/config.mk``), and 30 ps for ``jm_parse``. It stays for the first
three, because their paths lie inside the unit and do not depend on the
port clock. With the port budgets of section 2.2, the first layout of
``jm_engine`` missed hold at BC by 4.0 ps on its path through logic alone,
from ``search_hold`` to ``search_valid``, and the margin of 20 ps did not
close it (section 5.1). Such a path needs 20 ps plus the uncertainty at
the fast corner, because the input may change 20 ps after the edge and the
output must hold until 20 ps after it. With 5 ps the
layout of ``jm_verdict`` missed hold at BC by 5.1 ps, from the table write
register ``g_port[1].write_entry_q[256]`` through one inverter to
``wdata_in[0]`` of a ``fakeregfile_128x64``, whose hold time is 50 ps.
Repair at global routing had left every endpoint at 5.3 ps or more by its
estimate. The first layouts of ``jm_flowctx`` and ``jm_parse`` missed hold
at BC by 3.0 ps at the same kind of write data pin and by 5.0 ps on a
register to register path (section 6).

The units of ``PNR_LAYOUT_UNITS`` are laid out at the layout size,
``JM_CFG_LAYOUT`` in ``rtl/common/jm_pkg.sv``, and the others at full size.
It keeps the RTL, the pipelines and the beat width, and has two ports, one
engine, one flow cache slice of 64 sets, 1,024 cells, 128 IDs a port, 64
TCAM entries and four rings. Their netlists are synthesized into
``build/pnr/synth_layout``, and the unit testbenches, which run the full
size, are not run on them.

4 Synthesis results
===================

4.1 Units
---------

The table below was measured by the unit synthesis steps of ``make synth``
(``build/pnr/synth/<unit>/status``) on the RTL of commit 4e2cbee with the
port budgets of section 2.2, as ``make pnr`` ran them for the netlist
checks of section 5.1, each beside two layouts on three threads
(``SYNTH_THREADS=3``). Slack is in ps. The *estimate* column is the
synthesis tool's slack with an estimate of the layout (wires by placement,
clock tree and port buffers). The group columns take ideal clocks, wires
by fan-out and the port budgets, and count the wide nets left to layout as
buffered. An empty group has no path. Time is the wall time of the run,
and memory its peak, on a machine shared with other runs.

===============  =========  =========  ==========  ======  ========  ======  =======  =======  ======  ========  ===========
Unit             Cells      Registers  Area (um2)  Macros  Estimate  in2reg  reg2reg  reg2out  in2out  Time (s)  Memory (MB)
===============  =========  =========  ==========  ======  ========  ======  =======  =======  ======  ========  ===========
``jm_csr``          55,884     12,661       9,020       0         3     -15      117      502                 7          501
``jm_verdict``      53,602     14,903      30,318      80        31     562      267      448                 8          495
``jm_parse``       156,820     45,009     114,303     376         8     330       88      322                31        1,353
``jm_tcam``      1,262,489    238,055     204,237      64         1     251      534      428               138        5,532
``jm_window``       18,766      3,665       4,801       8        10      16      -33      980                 4          204
``jm_engine``      112,475     25,836      20,694      19        -5      58      -64      -40      90        15          795
``jm_dispatch``    245,022     65,508     132,987     408         9     229   -1,238      358     108        31        1,667
``jm_ingress``      99,850     26,871      39,172     108         6      61     -177      202                20          742
``jm_capdma``      174,289     44,959     100,726     296         7     324     -216      457                40        1,540
``jm_flowctx``     499,847    129,491     273,232     858        84  -1,104   -1,586      -41     175        51        3,116
``jm_pktbuf``      174,946     30,894     784,207     576        99     318   -1,507      572      81        36        1,634
===============  =========  =========  ==========  ======  ========  ======  =======  =======  ======  ========  ===========

Every unit but ``jm_engine`` meets the clock by the estimate, which is the
figure that layout follows. ``jm_engine`` misses by 5 ps by the estimate,
and its layout meets setup by 29.0 ps at WC (section 5.1). The reg2reg
paths that miss lie inside their units, and the block timing of section 4.2
times them without buffers on wide nets. Those of ``jm_pktbuf`` and
``jm_dispatch`` end in one gate that drives the address pins of 64 and 16
RAM tiles. ``jm_tcam`` holds two program banks and has twice the cells of
its netlist before them. The layout-size netlists of ``jm_tcam``,
``jm_dispatch``, ``jm_flowctx`` and ``jm_pktbuf`` are synthesized by the
same steps into ``build/pnr/synth_layout`` and are not listed.

4.2 Block
---------

The figures of this section and of section 4.3 were measured by the steps
of ``make synth`` on the block netlist of commit 2d76979, with the even
port budgets of 625 ps of that commit, whose ``jm_csr`` had 55,096 cells
and ``jm_capdma`` 171,586. Every unit has changed since. The block timing of the later
netlists was started four times by the target ``block/timing.status``,
once on the netlist of commit 2336a2c, once on that of commit ce8cd2a and
twice on that of commit 3c318bf. The kernel's out-of-memory killer ended
each run, at 15.2, 13.5, 15.2 and 18.3 GB, while other runs held the rest
of the machine's memory. None of them wrote more than the list of reset
paths' heading. The block figures below are therefore not of the present
RTL, and the block timing was not run with the port budgets of section
2.2, which leave the block's own ports at 625 ps as before.

The table below was measured by the steps of ``make synth``
(``summary.txt`` of the block folder). It gives the block netlist, in which
each engine counts once a place. The synthesis time of the units is the sum
of their wall times, and its memory the largest of any one run.

====================================  ================
Quantity                              Value
====================================  ================
Cells                                 3,164,110
Registers                             710,390
Area                                  1,752,710 um2
Macros                                2,836
Synthesis of the units                1,344 s, 5,058 MB
Synthesis of the top level            3 s, 281 MB
====================================  ================

The block timing of the table below was run by the target
``block/timing.status`` of ``make synth`` on this block netlist, with the
reset exception of section 3.2. The 35,341 load pins of the
synchronized reset and of the buffers and inverters that repeat it are
given an ideal transition, so that the slew of the unbuffered reset net
reaches no other path.

====================================  ================
Quantity                              Value
====================================  ================
Block timing, four threads            562 s, 17,955 MB
Worst setup slack                     -6,975 ps
Total negative setup slack            -56,208,380 ps
Worst hold slack                      30 ps
====================================  ================

The ten worst paths lie inside ``u_capdma``. They start at the read pointer
of the host writer's job queue (``u_host.u_wjobs``), and one ``AO32x1``,
the fifth cell after that register, drives 200 loads and takes 6,196 ps.
The worst path in ``u_flowctx``, at -5,423 ps, runs from a read address
register of a slice's data RAM to the address pins of its
``fakeregfile_128x64`` tiles. Both are nets that synthesis leaves to layout
(section 3.2).

4.3 Paths between units
-----------------------

The block timing of section 4.2 finds no path between units below 200 ps
of slack (``BLOCK_SLACK_MAX``). No endpoint within that limit has its worst
path from another unit, the top level or a port, so the pairs of units that
section 3.2 lists are empty, and no path between units misses the clock.
A path between units that ends at an endpoint whose worst path lies inside
its unit is not seen by this search (section 3.2). The run was ended three
times by the kernel's out-of-memory killer at 4.7 to 15.2 GB while other
runs held the rest of the memory, and passed the fourth time. The paths
between units of the present netlist, with the split ``jm_csr`` and the
changed ``jm_capdma``, have not been timed (section 4.2).

The path from the table size register of ``u_csr`` into the stored-word
count of a flow cache slice's write RAM missed by 194 ps at 6 endpoints in
the block netlist before the flow cache registered its settings at its
input, and the port path from ``m_mem_bvalid`` into an event counter of
``u_csr`` met by 11 ps. Neither is below 200 ps now.

In an earlier block netlist, timed without the ideal transition at the
reset's load pins, the dispatch slices missed by up to 1,161 ps into the
engines and by 556 ps into the flow cache, and the packet buffer by 518 ps
into the capture unit and 145 ps into the verdict unit. Each of those paths
started at an ``in_ready_q`` register, whose ready output is
``in_ready_q && rst_n``. The timer gives a gate output the worst slew of
its inputs whether or not the paths through an input are false, and with
the reset's slew taken off, none of those pairs has a path below 200 ps.

The paths from the synchronized reset into logic are listed apart, because
the block timing takes the reset as ideal (section 3.2). Each unit's layout
times them from its ``rst_n`` port with the buffered reset net (section 2),
and section 5.1 gives their slacks.

* The worst runs from ``u_rst_sync.stage_q[1]`` into
  ``slice_pending_time_q[235]`` of ``u_parse``, with a slack of
  -237,058 ps and 4 levels, almost all of it the delay of the unbuffered
  reset net.
* Each of the 2,000 worst reset endpoints lies in ``u_parse`` and misses,
  from -237,058 to -235,461 ps, so the reset paths into the other units are
  not listed.
* The ready outputs of ``jm_reg_slice`` and ``jm_fifo`` are
  ``in_ready_q && rst_n``. The reset leaves these paths if the ready is held
  low by the register alone, with ``in_ready_q`` reset to 0 and set in the
  first cycle after reset. That is a plain register change, and it is
  cycle-neutral for the handshake, because ready may be low in any cycle
  and only the first cycle after reset is lost.

4.4 Netlist simulation
----------------------

The checks below were run by the steps of ``make synth-gatesim`` on the
netlists of section 4.1, in the simulator with the cell models, in four
states with every register unknown at the start. The reset check holds
every input at zero and ``rst_n`` low for eight cycles, and requires every
control output (one-bit outputs and those named as handshakes, interrupts
or status) to be known in reset and in the four cycles after it. A unit
test runs the testbench of ``dv/unit`` on the unit netlist, with every
other unit that the testbench instantiates as RTL. Time is the wall time of
the run, with compilation, and memory its peak, on a machine shared with
other runs. The block checks and the unit checks (two at a time) were
started as separate targets and ran side by side.

The block netlist (``build/pnr/block/jm_top.v``) of the table below was
built by the unit, top-level and join steps of ``make synth`` from the RTL
of commit 53e0def, which holds every unit as ``main`` has it now. The units
were synthesized with two jobs and with the constraints that preceded the
port budgets of section 2.2, which change timing and not function. The
whole-block timing step was not run.

============  ============================================  ================
Check         Result                                        Run
============  ============================================  ================
Reset         passes, 18 control outputs known              16 s, 4,499 MB
``smoke``     passes                                        3,199 s, 6,103 MB
============  ============================================  ================

Every control output of the block netlist is known in reset and in the
four cycles after it. ``top/smoke`` runs as on the RTL: the table clear
ends at cycle 132,742, and the capture ring decodes as the input did. The
run prints a progress line every 10,000 cycles. The same test on the RTL
passes in the simulator in 148 s (``make test``). In an earlier block
netlist ``m_host_wlast`` was unknown in reset. It was the ``last`` field of
the head of the host writer's beat queue in ``jm_capdma``, which has no
reset, and is now that field gated by ``m_host_wvalid``.

The unit netlists of the same run gave the results in the table below. The
unit netlists synthesized with the port budgets pass the reset check and
their unit tests as well, by the unit steps of ``make pnr`` (section 5.1).

===============  ===========  ========  ========  ========================  ========  ========
Unit             Reset check  Time (s)  Mem (MB)  Unit test                 Time (s)  Mem (MB)
===============  ===========  ========  ========  ========================  ========  ========
``jm_csr``       pass              0.5       182  ``unit/csr`` passes            1.9       226
``jm_verdict``   pass              0.4       166  ``unit/verdict`` passes        3.6       228
``jm_parse``     pass              1.6       349  ``unit/parse`` passes           68       461
``jm_tcam``      pass              5.6     1,720  ``unit/tcam`` passes           251     2,335
``jm_window``    pass              0.3       106  none
``jm_engine``    pass              0.7       276  ``unit/engine`` passes          27       414
``jm_dispatch``  pass              1.3       427  ``unit/dispatch`` passes        31       508
``jm_ingress``   pass              1.3       244  none
``jm_capdma``    pass              1.8       385  ``unit/capdma`` passes         106       793
``jm_flowctx``   pass              4.9       757  not run
``jm_pktbuf``    pass              2.1       419  ``unit/pktbuf`` passes         202       864
===============  ===========  ========  ========  ========================  ========  ========

The reset check of the ``jm_engine`` netlist of commit 2336a2c failed on
the output ``search_bank``, which was unknown in reset and in each of the
four cycles after it. Its log read as follows.

.. code-block:: text

   FAIL: search_bank unknown in reset
   FAIL: search_bank unknown after reset
   FAIL: search_bank unknown after reset
   FAIL: search_bank unknown after reset
   FAIL: search_bank unknown after reset
   ERROR: build/pnr/gatesim/jm_engine//tb_reset.sv:99: 5 unknown control outputs

The output came with the second program bank. It was driven by
``out_bank_q`` of the issue stage (``u_issue``), which loaded with the
search key and tag when a search was issued and had no reset, in the RTL as
in the netlist. The reset check of the block netlist, in which the output is
internal, passed. ``main`` now resets that register (commit 8cb02d0), and
the netlist of commit 0cec314 passes the reset check and ``unit/engine``, as
the table gives. The layout of ``jm_engine`` was run on that change
(section 5.1) and the block checks were not.

The packet buffer's testbench also instantiates ``jm_ingress``, which runs
as RTL. ``jm_window`` and ``jm_ingress`` have no testbench of their own, and
``jm_window`` is part of the engine netlist, on which ``unit/engine`` runs.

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

The testbench of ``jm_flowctx`` times its aging, scanner and meeting cases
by registers inside the unit (the scan pointer, the issue stage of slice 0
and the fill and scan handshakes), so ``unit/flowctx`` is not run on the
netlist. Running it there would need those cases recast on the ports.

5 Layout results
================

5.1 Units
---------

The table below was measured by the steps of ``make pnr`` (layout,
sign-off timing, equivalence and the unit netlist checks) with the port
budgets of section 2.2, the timed reset of section 2, the port clock of
section 2.1 and the settings of section 3.3. Each unit was run by
``make pnr`` restricted to it (``PNR_UNITS``), two layouts at a time on
three threads each (``PNR_CORES=3``), on a machine shared with other runs.
Slack is from the routed layout with extracted parasitics, in ps, and the
setup and hold columns include recovery and removal. The reset columns give
the worst path from ``rst_n`` over both corners, into logic and through
the ready outputs (setup) and into the reset pins and logic (hold). DRC
counts the violations that the detailed router leaves, and unrouted counts
signal nets of two or more pins without wire. Equivalence is that of the
routed netlist with the RTL, with the macros compared at their pins.
Minutes are the flow's own total of its stages, without synthesis and the
checks.

===============  ======  ========  ========  ========  ========  =========  =========  ===  ========  ===========  =======
Unit             Size    WC setup  WC hold   BC setup  BC hold   Rst setup  Rst hold   DRC  Unrouted  Equivalence  Minutes
===============  ======  ========  ========  ========  ========  =========  =========  ===  ========  ===========  =======
``jm_csr``       full       153.2      30.9     508.8      13.7      462.0       29.2    0         0  proved             1
``jm_verdict``   full       219.6      32.8     296.7       1.3      219.6       23.3    0         0  proved             5
``jm_window``    full       449.7      19.2     917.5       7.7      800.4       23.9    0         0  proved             1
``jm_engine``    full        29.0      17.8      75.9      -4.0      255.2       67.2    0         0  proved             4
``jm_ingress``   full       107.2      28.0     243.6      10.0      216.0       85.1    0         0  proved             6
``jm_parse``     full       291.1      24.2     576.4       4.2      345.7      115.9    0         0  proved             9
``jm_capdma``    full       355.7      22.4     472.0       5.9      402.9       70.1    0         0  proved             9
``jm_tcam``      layout     551.1      26.6     634.0       7.3      948.4       44.9    0         0  proved             2
``jm_dispatch``  layout      52.9      24.7     146.3       8.2      179.4       38.5    0         0  proved             2
``jm_pktbuf``    layout      84.9      20.7     254.4       8.8       96.1       73.2    0         0  proved             6
``jm_flowctx``   layout      96.2      27.5     192.9       4.2      220.4       46.9    0         0  proved             4
===============  ======  ========  ========  ========  ========  =========  =========  ===  ========  ===========  =======

The next table gives the hold buffers that repair inserted after the clock
tree and after global routing, the arrival of the clock at the reference
pin of section 2.1 in the routed layout, in ps, and the unit netlist checks
of ``make pnr`` on the full-size netlist of the same RTL (section 4.4).
Every layout is of the RTL of commit 4e2cbee, that of ``main`` at commit
53e0def, which holds the changes of the flow cache, the parser and the
ingress.

===============  =========  =========  =======  =======  ===========  =========================
Unit             After CTS  After GRT  Port BC  Port WC  Reset check  Unit test
===============  =========  =========  =======  =======  ===========  =========================
``jm_csr``             116        531    134.6    238.5  pass         ``unit/csr`` passes
``jm_verdict``       3,794      2,531    161.2    295.2  pass         ``unit/verdict`` passes
``jm_window``          162        456    160.4    299.6  pass         none
``jm_engine``        2,191      1,552    208.9    393.3  pass         ``unit/engine`` passes
``jm_ingress``       4,115      3,094    255.9    467.8  pass         none
``jm_parse``        40,515      8,765    365.4    676.4  pass         ``unit/parse`` passes
``jm_capdma``       27,557      8,011    332.2    601.2  pass         ``unit/capdma`` passes
``jm_tcam``            125        355    152.9    273.7  pass         ``unit/tcam`` passes
``jm_dispatch``      1,794      1,229    210.2    402.9  pass         ``unit/dispatch`` passes
``jm_pktbuf``          493        732    252.8    432.9  pass         ``unit/pktbuf`` passes
``jm_flowctx``      14,508      3,648    211.1    379.7  pass         none
===============  =========  =========  =======  =======  ===========  =========================

Every unit but ``jm_engine`` meets setup, hold, recovery and removal at
both corners, with the paths from ``rst_n`` timed, and the unit sign-offs
bound every path between units by the rule of section 2.2. ``jm_engine``
misses hold at BC by 4.0 ps on its path through logic alone, from the
input ``search_hold`` through an input buffer, a NOR gate and an output
buffer to ``search_valid``, 31.6 ps in all. The path must take 20 ps for
the two minimum delays, 20 ps of uncertainty and the 15.6 ps by which the
reference pin's late arrival at BC exceeds its early one, since launch and
capture both count from that pin without common path credit (section
2.1). Repair inserted a hold buffer on it in the first layout, with a
margin of 5 ps, and none in the second, with 20 ps, and both missed by
4.0 ps. It is listed in section 6 after two layouts. The reset is the worst setup path
of ``jm_verdict``, from ``rst_n`` through the buffered reset net to
``verdict_ready[3]`` (219.6 ps at WC), and of ``jm_pktbuf`` among the port
paths, from ``rst_n`` to ``read_ready[0]`` (96.1 ps). The worst removal
check at WC of ``jm_window`` is at ``loading_q[5]`` (68.9 ps), and that of
``jm_tcam`` at ``row_q[119]`` (109.5 ps). Hold at BC is tightest in
``jm_verdict`` (1.3 ps), on a register file's write data as before.

The worst setup path of ``jm_ingress`` at WC is the output path from
``write_q[949]`` to ``write_data[949]`` (107.2 ps), whose share is 18 %, and
its write ready input reaches ``g_port[2].u_port.slot_q[202]`` with
163.1 ps to spare. In ``jm_csr`` the worst setup path runs from the input
``misc_stats[6]`` into an event counter (``u_counters.count_q[5215]``), in
``jm_parse`` from the level of a slice output queue to ``lookup_valid[2]``,
and in ``jm_capdma`` from the head of the copy stage's order queue to its
position register, as before. The worst setup path of ``jm_pktbuf`` runs
from ``u_capture.first_q[3]`` to ``u_capture.issued_q[12]`` (84.9 ps), and
that of ``jm_tcam`` from ``hold_q`` to the output ``search_hold``.

Four units were laid out twice. The first layout of ``jm_engine`` met
setup at WC by 25.9 ps on the same path. The first layout of ``jm_parse`` missed hold at BC by 1.2 ps
from ``g_port[2].u_parser.s6_desc_q[387]`` through one inverter to
``wdata_in[3]`` of a ``fakeregfile_128x64`` of the port's table, whose
clock arrives 56 ps after the register's, and met setup by 292.2 ps at WC.
The first layout of ``jm_dispatch`` missed setup by 67.7 ps at WC and
12.7 ps at BC, from ``line_event_valid[0]`` through one AND gate to
``line_event_ready[0]``, which had 62 ps between its port delays. The
shares of that path and of the dispatch unit's other two paths from a
valid input to a ready output were widened (section 2.2), at the expense of
the flow cache's ``line_event_valid`` and ``result_valid`` and the engines'
``retire_valid``, so ``jm_flowctx`` and ``jm_engine`` were laid out again
with the new table. The first layout of ``jm_flowctx`` met (110.7 ps setup
at WC and 9.4 ps hold at BC). The second layout of ``jm_dispatch`` meets,
with its worst setup path at WC through logic alone from
``lookup_valid[0]`` to ``lookup_ready[0]`` (52.9 ps) and its worst hold
path at BC from ``g_slice[0].u_slice.p1_q[551]`` to ``p2_write_entry_q[551]``
(8.2 ps). In the second layout of ``jm_flowctx`` the worst setup path runs
through logic alone from the block input ``m_mem_bvalid`` to ``stats[1]``
(96.2 ps), and its worst hold path at BC from ``u_data.d_wdata_q[173]`` of
slice 0 to a ``fakeregfile_128x64`` (4.2 ps).

The other eight layouts were made before that change of the table, which
leaves their own rows as they are. ``jm_pktbuf`` was laid out twice from
the same RTL and constraints, the second time when its sign-off target was
remade after the merge of ``main``, and the table gives the second layout.
``jm_tcam``, ``jm_dispatch``, ``jm_flowctx`` and ``jm_pktbuf`` were not laid
out at full size with the port budgets (section 5.3).

5.2 Layouts with even port budgets
----------------------------------

The layouts of this section were made before the port budgets of section
2.2, with 625 ps of input and output delay at every port, an input minimum
delay of 50 ps and every path from ``rst_n`` excepted, so that they timed
neither recovery and removal nor the paths from the reset. They are kept
for comparison. The table below was measured by the steps of ``make pnr``
(layout, sign-off timing and equivalence) with the port clock of section
2.1 and the settings of section 3.3, three layouts at a time on two threads each
(``PNR_CORES=2``), on a machine shared with other runs. The rows of
``jm_csr``, ``jm_engine`` and ``jm_capdma`` were measured by ``make pnr``
restricted to the unit (``PNR_UNITS``), one layout at a time on four
threads (``PNR_CORES=4``), beside the netlist simulation of section 4.4 or
a run of CI. Setup and hold slack
is from the routed layout with extracted parasitics, in ps. DRC counts the
violations that the detailed router leaves, and unrouted counts signal nets
of two or more pins without wire. Equivalence is that of the routed netlist
with the RTL, with the macros compared at their pins. Minutes are the flow's
own total of its stages, without synthesis and the checks.

===============  ======  ========  ========  ========  ========  ===  ========  ===========  =======
Unit             Size    WC setup  WC hold   BC setup  BC hold   DRC  Unrouted  Equivalence  Minutes
===============  ======  ========  ========  ========  ========  ===  ========  ===========  =======
``jm_csr``       full       267.4      30.2     873.5      15.1    0         0  proved             2
``jm_verdict``   full       947.3      21.7   1,205.4       7.3    0         0  proved            10
``jm_window``    full       420.4      40.3     944.5      16.1    0         0  proved             3
``jm_engine``    full       269.6      14.2     711.8       8.8    0         0  proved            18
``jm_ingress``   full       236.5      23.7     941.0      12.0    0         0  proved            15
``jm_parse``     full       313.9      19.2     931.7       2.9    0         0  proved            30
``jm_capdma``    full       363.4       7.8     926.9       7.4    0         0  proved             6
``jm_tcam``      layout   1,026.4      35.5   1,176.7      14.0    0         0  proved             7
``jm_dispatch``  layout     619.0      28.2     715.5       6.0    0         0  proved             2
``jm_pktbuf``    layout     111.3      43.7     456.0       8.2    0         0  proved            32
``jm_flowctx``   layout     271.5      20.5     669.0      13.4    0         0  proved             7
===============  ======  ========  ========  ========  ========  ===  ========  ===========  =======

The next table gives the hold buffers that repair inserted after the clock
tree and after global routing, beside the same count of the layout of
section 5.4 where it was recorded, the arrival of the clock at the
reference pin of section 2.1 in the routed layout, in ps, and the commit
that was laid out. A count marked (a) is every repair buffer of the
finished earlier layout, since its hold buffers alone were not recorded.

===============  ============  ============  ==========  ==========  =======
Unit             Hold buffers  Earlier       Port BC     Port WC     Commit
===============  ============  ============  ==========  ==========  =======
``jm_csr``                273  not recorded       130.7       234.0  3c318bf
``jm_verdict``          3,503        25,011       184.7       332.2  2d76979
``jm_window``             104  not recorded       142.4       272.6  39d6114
``jm_engine``           1,872  not recorded       223.3       401.0  0cec314
``jm_ingress``          2,866  not recorded       184.1       337.5  39d6114
``jm_parse``           24,488        42,224       313.1       567.8  50a5969
``jm_capdma``          11,118   158,122 (a)       268.7       504.6  857c000
``jm_tcam``                67     6,130 (a)       142.2       258.7  2d76979
``jm_dispatch``         2,527        56,636       220.5       412.1  dc4de93
``jm_pktbuf``             190  not recorded       270.3       464.7  39d6114
``jm_flowctx``         11,236  not recorded       261.5       481.5  2d76979
===============  ============  ============  ==========  ==========  =======

With the port clock an input needs hold delay only for the skew between its
register and the reference pin. After the clock tree at most 2,239
endpoints of a unit missed hold by repair's measure, which counts the hold
margin of section 3.3, and none by more than 37.0 ps, against thousands of
endpoints by up to 631 ps in the layouts of section 5.4. ``jm_parse`` is the
exception in count, with 15,058 endpoints inside its 20 ps margin, the
worst at -20.9 ps on the register to register path into its stage 6
descriptor (``s6_desc_q``), and ``jm_flowctx`` had 7,802, the worst at
-37.0 ps into a slice's fill data register (``u_data.f_data_q``). No unit
needs the second hold repair or the setup repair margin of the earlier
layouts, and every unit meets setup and hold at both corners.

``jm_parse`` meets hold at BC by 2.9 ps on the kind of path that missed by
2.2 ps before, here from ``g_port[0].u_parser.s6_desc_q[584]`` through one
inverter to ``wdata_in[8]`` of a ``fakeregfile_128x64`` of the port's
table. That path already starts at a register with no logic before the
macro's write data pins. The inverter is the output stage of the library's
flip-flop, which has an inverted output only, and synthesis keeps each
register's sense. A copy of the descriptor register for the table write was
tried in synthesis and left this path as it was, because the stage 6 bits
that only the table reads drove it alone already. The RTL of the parser is
therefore unchanged, and no test or proof was run for it.

``jm_flowctx`` is laid out from the RTL of ``main`` with its settings
registered at the flow cache's input (section 4.3). Its worst hold path at
BC runs from the memory reader's gather register (``u_mem.gather_data_q``)
to a ``fakeregfile_32x46`` of a slice's returned-line RAM, and its worst
setup path at WC from the input ``m_mem_arready`` to the read address
register ``u_mem.m_mem_araddr``. A change of the write data hold at its
register files had not reached ``main`` when the layout started and is not
in it.

``jm_verdict`` was first laid out from commit b85618c, before the program
bank change of its trailer flags reached ``main``. The router left 290
violations and nets without wire there, most over the register file macros
of the port tables (``g_port[0].u_table``), and the flow stopped. The
layout in the table is of the RTL of ``main`` and routes clean. The cause
of the difference was not looked into. Its worst setup path at WC is the
output path from ``g_source[0].u_input.hold_valid_q[1]`` to
``verdict_ready[0]``, and its worst hold path at BC runs from the table
write register ``g_port[0].write_entry_q[282]`` to a ``fakeregfile_128x64``.

The worst setup path of the layout-size ``jm_pktbuf`` at WC runs through
logic alone, from the input ``write_data[531]`` to the output
``write_ready[0]``. Both ends of such a path count from the reference pin,
so the port clock does not change it. In ``jm_engine`` the worst setup path
at WC is the output path from ``u_retire.u_event_arb.pointer_q[1]`` to
``event_record[100]``. In ``jm_capdma`` it runs from the head of the copy
stage's order queue (``u_copy.u_order_head.out_data_q[613]``) to its
position register (``u_copy.position_q[53]``), and its worst hold path at
BC from ``u_admit.lane[67]`` to ``u_admit.dec_record_q[67]``. Repair
inserted 3,613 hold buffers after the clock tree and 7,505 after global
routing. In ``jm_csr`` the worst setup path at WC runs from
the input ``ring_stats[183]`` into an event counter
(``u_counters.count_q[5087]``), and the worst hold path at BC between two
bits of ``enable_history_q``.

Every layout of the tables has the RTL that ``main`` held at commit 3c318bf
for its unit, but ``jm_engine`` and ``jm_capdma``, which were laid out
again from commits 0cec314 and 857c000, with the engine's search bank
register reset (commit 8cb02d0) and the capture unit's ring interrupt
count at the write response, one at a time on four threads beside a run of
CI. Their routed netlists pass the reset check and their unit tests. ``jm_window``, ``jm_ingress``, ``jm_pktbuf`` and ``jm_parse``
were laid out from commits 39d6114 and 50a5969, whose RTL is that of commit
63661a6, and ``main`` has not changed these units since. The others were
laid out after the program bank change of ``main`` had been merged,
``jm_csr`` from commit 3c318bf with its settings registers, staged entry and
globals in a submodule of their own and its ring read pointers restarted by
an enable, and ``jm_capdma`` with the count of records lost at its input
(commit ba85311), the fix of two races and the interrupt count. The earlier
layouts of the table below met as well, in ps. Those of commits 50a5969 and
b85618c predate the program bank change, and those of commits 2d76979 and
7356592 have the bank. Every one of them was proved equal to its RTL.

===============  ======  =======  ========  ========  ========  ========  ============
Unit             Size    Commit   WC setup  WC hold   BC setup  BC hold   Hold buffers
===============  ======  =======  ========  ========  ========  ========  ============
``jm_csr``       full    50a5969     213.6      30.1     841.8      16.4           342
``jm_csr``       full    2d76979     238.3      20.6     862.7      17.1           277
``jm_csr``       full    7356592     231.2      32.7     848.4      14.8           288
``jm_engine``    full    b85618c     235.7      20.4     738.9      14.1         2,194
``jm_engine``    full    f3e5327     228.8      34.0     742.8      10.9         2,259
``jm_dispatch``  layout  50a5969     581.3      23.6     695.7       6.6         2,244
``jm_capdma``    full    2d76979     429.5      20.4     935.1       6.0        11,515
``jm_capdma``    full    ce8cd2a     396.7      21.5     920.2       7.7         9,472
===============  ======  =======  ========  ========  ========  ========  ============

5.3 Full-size layouts
---------------------

``jm_dispatch`` and ``jm_pktbuf`` were laid out a second time at full size
with the port clock and the even port budgets of section 5.2, by the layout step of ``make pnr`` with the unit left
out of ``PNR_LAYOUT_UNITS`` on the command line and a build folder of their
own (``PNR_BUILD``). The table below gives what they reached, in ps. Slack
after global routing is read from the database of that stage with the wires
of the global route and propagated clocks.

===============  ==================  ========  ========  ========  ========  ==========
Unit             Stage reached       WC setup  WC hold   BC setup  BC hold   Violations
===============  ==================  ========  ========  ========  ========  ==========
``jm_dispatch``  detailed routing       148.5       5.0     466.7     -13.5         346
``jm_pktbuf``    global routing        -764.5      28.7    -499.9       9.8     not run
===============  ==================  ========  ========  ========  ========  ==========

``jm_dispatch`` was laid out from commit 2d76979, with the RTL of ``main``.
The flow took 32 minutes to the end of detailed routing and at most 6.7 GB.
After the clock tree 3,607 endpoints missed hold by repair's measure, the
worst by 53.1 ps, and repair inserted 6,913 hold buffers there and 6,381
after global routing, 13,294 in all against 88,705 when the earlier attempt
was stopped (section 5.4). The clock reaches the registers 495 to 807 ps
after the edge at WC, and the reference pin at 430 ps (BC) and 763 ps (WC).
After global routing the worst setup path at WC runs from the input
``retire[2954]`` to a ``fakeregfile_128x64`` of a slice's state RAM, and the
path that misses hold at BC from the write pointer of a slice's ready queue
(``g_slice[0].u_slice.u_ready.g_ram.write_pointer_q[4]``) to a
``fakeregfile_128x64`` of that queue. The core is 145,567 um2 at 43 %
utilization. Detailed routing ended with 346 violations, 155 of them open
nets, most over the register file macros of a slice's link RAM
(``g_slice[0].u_slice.u_link``), and the flow stopped there, so the layout
has no sign-off timing and no equivalence proof. Its earlier starts were
ended by the kernel's out-of-memory killer in detailed routing twice, at
4.7 GB and 5.2 GB, and once by a full disk, while the machine's other runs
held the rest, and it was started anew from global routing each time and
once from synthesis after ``main`` had changed.

``jm_pktbuf`` was laid out from the netlist of commit 39d6114, whose RTL is
that of ``main`` for this unit. Placement finished, with global placement
taking 24 minutes and 5.4 GB. The clock tree step was ended twice by the
out-of-memory killer at 7.4 GB and once by hand, to keep three layouts at a
time and the memory that the block timing needed, and its fourth start
finished in 5 minutes at 7.9 GB. The clock tree of 2,248 buffers reaches
the registers 1,100 to 1,150 ps after the edge at WC, and the reference pin
at 685 ps (BC) and 1,110 ps (WC). Before repair setup missed at WC by
1,408 ps at 9,269 endpoints, the worst at the output ``write_ready[3]``.
Repair left -517.9 ps at 456 endpoints by the placement estimate, the worst
at the capture port's row register (``u_capture.entry_row_q[167]``), and
inserted 371 hold buffers for 113 endpoints, against 53,915 in the first
attempt. Global routing took 27 minutes at 11.1 GB and inserted 2,039 more hold
buffers, 2,410 in all against 64,170 in the first attempt. After it setup
misses at WC by 764.5 ps and at BC by 499.9 ps, the worst path from the
write data register ``write_word_q[36]`` to a ``fakeram7_256x256`` of bank
5 (``g_bank[5].u_bank``), with a total of -40,080 ps at WC. Hold is met by
28.7 ps at WC and 9.8 ps at BC. The output paths into ``write_ready`` that
missed in the first attempt now count from the reference pin and are not
among the worst. Detailed routing was not run in the time that was left,
so the layout has no DRC count, sign-off timing or equivalence proof.
Neither full-size layout meets, so both units stay at the layout size.

5.4 Layouts with the ideal port clock
-------------------------------------

The layouts of this section were made before the port clock of section 2.1,
with the port delays counted from the ideal clock edge and the repair
settings that section 3.3 names for that time. They are kept for
comparison.


The table below was measured by ``make pnr`` and its steps, with two
layouts at a time on two threads each (``PNR_CORES=2``). Setup and hold
slack is from the routed layout with extracted parasitics, in ps. DRC counts
the violations that the detailed router leaves, and unrouted counts signal
nets of two or more pins without wire. Equivalence is that of the routed
netlist with the RTL, with the macros compared at their pins. Minutes are the
flow's own total of its stages, without synthesis and the checks. The
second layout of ``jm_parse`` ran alone on two threads, but on a machine
shared with other layouts, simulations and proofs, so its 133 minutes
against 33 for the first come from the load and not from the design.

===============  ======  ========  ========  ========  ========  ===  ========  ============  =======
Unit             Size    WC setup  WC hold   BC setup  BC hold   DRC  Unrouted  Equivalence   Minutes
===============  ======  ========  ========  ========  ========  ===  ========  ============  =======
``jm_csr``       full         6.9      67.1     780.0      20.2    0         0  proved              5
``jm_verdict``   full       765.6      61.8   1,078.2       5.8    0         0  proved              5
``jm_window``    full       307.7      52.5     915.5      16.7    0         0  proved              3
``jm_engine``    full        70.5      25.1     728.9      11.8    0         0  proved             32
``jm_ingress``   full       195.7      45.8     821.2       7.7    0         0  proved              8
``jm_parse``     full       214.0      22.6     765.5      -2.2    0         0  proved            133
``jm_capdma``    full        55.8      20.3     803.8       1.9    0         0  proved             58
``jm_tcam``      layout     863.0      54.2   1,067.6      12.5    0         0  proved              3
``jm_dispatch``  layout     447.3      29.5     637.2       4.6    0         0  proved             26
``jm_pktbuf``    layout      43.0      54.2     423.7       7.5    0         0  proved             15
``jm_flowctx``   layout      29.1      30.3     494.2      -3.0    0         0  proved             18
===============  ======  ========  ========  ========  ========  ===  ========  ============  =======

Seven units are laid out at full size and four at the layout size of
section 3.3. ``jm_tcam`` (635,262 cells) and ``jm_flowctx`` (485,196 cells
and 852 macros) are about three times the largest unit laid out at full size
(``jm_capdma``, 172,431 cells), and their full-size layout was not tried.
``jm_dispatch`` (237,546 cells and 408 macros) and ``jm_pktbuf`` (174,987
cells and 576 macros) were put at the layout size before the full-size
layouts of ``jm_parse`` and ``jm_capdma`` had shown their run time. Each was
laid out once at full size afterwards and missed, ``jm_pktbuf`` setup and
``jm_dispatch`` hold at its inputs, so both stay at the layout size (below).

``jm_window`` was laid out before the hold repair margin was set (0 ps),
``jm_csr``, ``jm_pktbuf``, ``jm_verdict`` and ``jm_parse`` with a margin of
20 ps, and the others with the 5 ps of section 3.3.
``jm_verdict``, ``jm_engine`` and ``jm_parse`` were also laid out with the
setup repair margin of 100 ps. The
router left no violation in any unit. ``jm_verdict`` had 4,997 before the
pin access settings of section 3.3, and routes clean with them.

Each unit with a miss took thousands of hold buffers. The input minimum
delay of 50 ps is counted from the ideal clock edge, while the registers see
the clock 150 to 550 ps later through the clock tree. An input that reaches a
register through a few gates therefore needs that much delay at the fast
corner, and about twice as much at the slow corner. Repair puts it at the
register's D pin, which the long paths into that register share, and stops
at its buffer limit of 20 % of the instances. Before hold repair 4,612
endpoints of ``jm_verdict`` missed hold (worst -253 ps) in its layouts
before the input stage change below, 8,407 of
``jm_dispatch`` and 12,162 of ``jm_capdma``, and repair reached the limit in
each (52,773 buffers in ``jm_capdma``). The worst setup path of the first
``jm_parse`` layout ran from an input through 52 of these buffers. The
failing paths are listed in section 6.

The second layout of ``jm_parse`` meets setup at both corners and hold at
WC, and misses hold at BC by 2.2 ps. Its frame end inputs now go straight
into registers (``arriving_q`` and ``arriving_time_q``), and the choice of
the oldest arrival time reads those registers a cycle later. The outputs
``oldest_valid`` and ``oldest_time`` keep their cycle, so no latency of the
interface specification changes. ``unit/parse`` and every top-level test
pass on the changed RTL in both simulators (``make test``), and so do the
parser proofs of ``make formal`` but for ``parse.order`` and
``parse.bound``, which are known to stay undecided. After the clock tree
18,014 endpoints missed hold, the worst by 631 ps at the new arrival
registers and at the parser input stage (``s1_packet_q``). Repair inserted
28,361 buffers there and stopped with rows full around those registers,
and repair at global routing added 13,863 more and closed hold by its
estimate with the 20 ps margin. The finished layout holds 72,426 repair
buffers and 12,030 repair inverters among 845,619 instances, and fills
44 % of the core. Its worst setup path at WC, with 214.0 ps to spare, runs
inside a slice queue (``g_port[0].g_slice_queue[2].u_queue``) from the
queue head register to ``in_ready_q``. The path that misses at BC runs from
``g_port[0].u_parser.s6_desc_q[510]`` through one inverter and 30.4 ps of
routed wire to ``wdata_in[62]`` of a ``fakeregfile_128x64`` of the port's
table (``g_port[0].u_table``), whose hold time is 50 ps.

The ``jm_tcam`` row is from its layout with the search hit registers
reset (section 4.4). It meets every check, as the layout before that change
did, and holds 142,786 instances, 6,130 repair buffers and 1,799 repair
inverters among them.

The ``jm_flowctx`` row is from the RTL before its memory writer took a
write-back only when no job is active, a cycle after the last burst ends,
so that the slices' write queues see no path from the AXI ready inputs.
That change leaves one idle cycle on the write channel after each burst
that a write-back follows. ``unit/flowctx``, the top-level tests and the
flow cache proofs pass on it, and it has not been laid out.

With the setup margin, ``jm_engine`` meets setup and hold at both corners.
Its layout without the margin missed setup at WC by 40.6 ps, from input
``handoff[945]`` through 29 hold buffers and 20 other cells into
``u_window.request_q[0][0]``. Its worst setup path at WC is now the output
path from ``u_retire.u_event_arb.pointer_q[1]`` to ``event_record[173]``,
with 70.5 ps to spare.

``jm_verdict`` missed setup at WC by 46.3 ps in three layouts, with and
without the setup margin, from ``g_source[3].u_slice.out_valid_q`` through
14 cells and 9 hold buffers (755 ps) into
``g_source[4].u_slice.out_data_q[399]``. Each verdict input reached that
register through one gate whose select came from the port grant, so the
hold buffers that the input needed sat on the grant's path. Each source now
registers its input in an arrival register with no logic before the D pin,
and a verdict that is not taken moves into one of two hold registers, which
only the grant selects. The capture and release lane registers are
two-entry FIFOs, so the lane ready inputs move only the read pointers and
the levels and select no data register. The handshakes, the latency and the
release bound of the interface specification are unchanged, and
``unit/verdict``, ``unit/verdict_bound`` and the verdict proofs pass. The
first layout of the changed unit met setup at both corners (776.4 ps at WC)
and hold at WC, and missed hold at BC by 5.1 ps at a register file's write
data (section 3.3). The second, with a hold margin of 20 ps, meets setup and
hold at both corners. Its worst setup path at WC is the output path from
``g_lane[1].u_capture.g_flops.read_pointer_q`` to ``capture[602]``, and its
worst hold path at BC runs from ``g_port[0].write_entry_q[102]`` to a
``fakeregfile_128x64``. Repair at clock tree synthesis stopped at its buffer
limit (14,622 hold buffers) with an arrival register 29.9 ps short, and
repair at global routing added 10,389 more and closed hold.

``jm_capdma`` meets every check in its second layout, in the table above.
Its event and flow-end records now enter a plain register at the port,
one register for each input bit where a queue had two entries. Before hold
repair 10,606 endpoints missed hold, against 12,162 in the first layout,
with the worst at -512 ps in the ring configuration copy
(``u_host.cfg_q``). The first repair after the
clock tree stopped at its limit with 53,077 buffers, and the second repair
of section 3.3 ended with no endpoint missing hold. It took 959 s. After
global routing 7,214 endpoints missed hold again and were repaired with
13,604 more buffers. The finished layout holds 158,122 repair buffers and
fills 47 % of the core, and the clock reaches the registers 307 to 573 ps
after the clock edge. Its worst setup path at WC runs from the read pointer
of the host writer's burst queue (``u_host.u_bursts``) into its write
address slice (``u_host.u_aw``). The worst hold paths are at the register
file macros of the copy engine, from a macro's read data at WC and into a
macro's write data at BC.

``jm_pktbuf`` was laid out once at full size by the target
``build/pnr/layout/jm_pktbuf/flow.status`` of ``make pnr``, with the unit
left out of ``PNR_LAYOUT_UNITS``, on three threads (``PNR_CORES=3``) beside
two other layouts. The stages up to global routing took 92 minutes, of which
global placement took 12, the clock tree 21 and global routing 48, and global
routing peaked at 11.4 GB. A first start of global placement was ended when
the machine ran out of memory, and the flow resumed at that stage. The layout
was stopped at the start of detailed routing, because it had missed setup
and detailed routing with the checks after it would not have finished in the
time left. No DRC count, extraction or equivalence exists for it. Its slacks
after global routing are given in the table below, in ps. They were read
with ``report_checks`` from the database of that stage, with propagated clocks
and the wires of the global route.

======  ========  ========  ========  ========
Size    WC setup  WC hold   BC setup  BC hold
======  ========  ========  ========  ========
full      -764.9      41.7     -68.4      -1.6
======  ========  ========  ========  ========

The core is 1,989,530 um2, about 1.41 mm a side, at 41 % utilization, and
the macros take 784,394 um2 of it. The clock tree has 20 levels and 2,218
buffers for 31,470 sinks, and reaches the registers 1,057 to 1,109 ps after
the clock edge, about twice as late as in the other units. The port budgets
of section 2 are counted from the ideal edge, so an output leaves about
1.1 ns into the period and an input needs nearly the clock latency in delay
before its register for hold. The pins were placed around the whole die.
After the clock tree the worst setup path ran from the input
``write_data[805]`` on the top edge to the output ``write_ready[3]`` on the
bottom edge. After global routing the worst setup path at WC runs from the
pointer of the write arbiter of bank 3
(``g_bank[3].u_write_arb.pointer_q[1]``) to ``write_ready[3]``, and by the
flow's report 1,920 endpoints miss setup at WC. At BC the worst setup path
is the path through logic alone from the input ``write_valid[1]`` to
``write_ready[3]``. The worst hold path at BC runs from the input
``capture_req[16]`` into the capture port's request queue
(``u_capture.u_resolve.u_request``), whose clock arrives 747 ps after the
edge at BC. Hold repair added 53,915 buffers after the clock
tree and 10,255 after global routing, and many of them sit on paths that
long paths share. The pointer loop of the write arbiter of bank 7 runs
through 67 of them and misses setup by 463.5 ps.

At full size the cell-list address of each port drives 64 tiles of
``fakeram_512x8`` in its low table (32 rows of two) and 16 in its high
table. The address meets setup and hold at every tile of the full-size
layout after global routing. The table below gives its slack by port, in ps.

====  ==================  ===================  ===========  ============
Port  Low table WC setup  High table WC setup  Low BC hold  High BC hold
====  ==================  ===================  ===========  ============
0                  275.4                560.8        130.8          96.5
1                  192.5                365.1        179.5         200.7
2                   24.7                145.6        328.9         308.4
3                  222.2                403.4         60.6          70.3
====  ==================  ===================  ===========  ============

The worst address path starts at the head of the request queue of engine 3's
read port (``g_reader[3].u_reader.u_resolve``) and runs through seven hold
buffers and 21 cells of the lookup request, the arbiter of port 2's table
and the select of the granted lookup, then through 24 repeaters across the
die to row 28 of the low table. The same lookup reads the cell count, a table of
512 words of six bits built of flip-flops, and that read misses setup at WC
by 228.5 ps at port 1 and by 162.1 ps at ports 2 and 3. It meets by 94.5 ps
at port 0.

``jm_dispatch`` was laid out three times at the layout size. In the first
layout the engine's ready input selected the load of the 1,000-bit hand-off
register, and hold missed by 309.4 ps at its data pins. The hand-off slot
is now a two-entry FIFO whose entries load on the registered match alone.
The second layout met setup by 258.6 ps and missed hold by 179.9 ps (WC) and
121.7 ps (BC), from input ``context_resp[226]`` through one input buffer
into ``wdata_in[42]`` of a ``fakeregfile_32x46`` of the staging RAM, an
endpoint that repair had not reached when it stopped at its limit. The third
layout adds the second hold repair of section 3.3, which inserted 34,266
buffers after the flow's 16,424, and global routing added 5,946. The layout
meets setup and hold at both corners with an area of 21,467 um2 (53 %
utilization), and the figures of the table are its own. It was run again
by the unit's steps of ``make pnr`` after the second repair was shared with
``jm_capdma`` (section 3.3), and gave the same slacks, buffer counts and
DRC, with the routed netlist proved equal to the RTL, in 10 minutes of
flow time.

The full-size layout of ``jm_dispatch`` was run once, with the RTL and
settings of the third layout, through the layout step of ``make pnr`` with
the unit left out of ``PNR_LAYOUT_UNITS`` on the command line. It ran on
three threads (``PNR_CORES=3``) beside the full-size layout of another
unit. Synthesis gave 244,624 cells with the
two-entry hand-off slots, against 237,546 in section 4.1. The layout was
stopped after 92 minutes in the second hold repair, when the hold miss
below was clear and the repair had stopped gaining. The figures below are
those that the flow reports after clock tree synthesis, at WC with wires
estimated from placement. No BC figure, routing, DRC or equivalence was
reached.

* The core is 340,815 um2, 45 % used after repair at the clock tree. The
  clock reaches the worst hold endpoint 731 ps after the clock edge.
* Before hold repair 31,510 endpoints missed hold. The flow's repair
  stopped at its buffer limit (78,840 buffers) with 21,108 endpoints left,
  the worst at -587.2 ps from input ``lookup[501]`` through one AO32 gate
  into ``u_desc.g_buffer[1].entry_q[3][186]``, the write queue of the
  record store. The second repair added 9,865 buffers in 15 passes and
  left -570.9 ps. Most of its passes were undone, because the rows near
  those endpoints were full and the cells that made way cost setup.
* Setup missed by 144.0 ps at 44 endpoints (total -787.5 ps), worst from
  ``g_slice[3].u_slice.u_stage.u_stage.g_ram.in_flight_q`` to output
  ``context_req_valid[3]``. Every path from a register or macro to a
  register or macro met setup by 2.6 ps or more, the link RAM address
  paths into 16 tiles included.

The input ``lookup`` reaches the record store's write queue through one
gate, so it needs about 600 ps of hold delay behind a clock tree of that
depth. A register at that input with nothing before its D pin, as in
``jm_verdict`` and ``jm_capdma``, would move the hold delay off the queue's
data pins, and was not tried.

The three long paths that drive RAM addresses across many tiles were laid
out at the layout size, where they are shorter. At the layout size the packet buffer's
cell-list address drives 40 tiles of ``fakeram_512x8`` and meets setup at WC
by 431 ps, and at full size it meets as given above. The link RAM of a
dispatch slice is 2,048 bits at the layout size and is built of flip-flops,
so its path into 16 tiles does not arise there. In the stopped full-size
layout of ``jm_dispatch`` the link RAM address paths met setup after the
clock tree (above), but they were not routed. The flow cache's read set
drives the 23 tiles of its tag and state RAMs and meets setup at WC by
154 ps. Whether the dispatch and flow cache paths close at full size is not
known (section 6).

The unit netlists are checked by the steps of ``make synth-gatesim`` on the
full-size netlists of ``make synth`` (section 4.4), and not on the netlists
of the layouts. Their results are listed in the table below.

===============  ==================  ==========================================
Unit             Reset from unknown  Unit test
===============  ==================  ==========================================
``jm_csr``       pass                ``unit/csr`` passes
``jm_verdict``   pass                ``unit/verdict`` passes
``jm_parse``     pass                ``unit/parse`` passes
``jm_tcam``      pass                ``unit/tcam`` passes
``jm_dispatch``  pass                ``unit/dispatch`` passes
``jm_window``    pass                none in ``PNR_UNIT_TESTS``
``jm_engine``    pass                ``unit/engine`` passes
``jm_ingress``   pass                none in ``PNR_UNIT_TESTS``
``jm_capdma``    pass                ``unit/capdma`` passes
``jm_pktbuf``    pass                ``unit/pktbuf`` passes
``jm_flowctx``   pass                none in ``PNR_UNIT_TESTS``
===============  ==================  ==========================================

6 Known issues
==============

The table below lists what ``make synth``, ``make synth-gatesim`` and
``make pnr`` did not meet or did not run, with the best figure measured.

====  ===========================================  ==========================================
No.   Issue                                        Best figure and reason
====  ===========================================  ==========================================
1     Paths between units, bounded by the port     Every connection within the period
      budgets                                      (section 2.2). Every unit meets its
                                                   budgets at both corners, but for the
                                                   hold miss of ``jm_engine`` (item 23).
                                                   The wire between unit pins at the top
                                                   level lies in no budget. The block
                                                   timing, last run on the netlist of
                                                   commit 2d76979, found no path between
                                                   units below 200 ps of slack (section
                                                   4.3) and was not run again
2     Paths from the synchronized reset through    Timed in every unit layout and met, the
      the ready of the register slices and FIFOs   worst at 96.1 ps into ``read_ready[0]``
                                                   of ``jm_pktbuf`` (section 5.1). The block
                                                   timing before buffering gave -237,058 ps
                                                   into ``u_parse`` (section 4.3)
3     Negative path-group slack inside eight       See section 4.1. The estimate meets the
      units                                        clock on every unit but ``jm_engine``
                                                   (-5 ps), by 1 to 99 ps, and the layout
                                                   of ``jm_engine`` meets setup
4     Paths inside units miss the clock in the     -6,975 ps in ``u_capdma`` and -5,423 ps
      block timing                                 in ``u_flowctx`` (section 4.2), on nets
                                                   that synthesis leaves to layout. An
                                                   ``AO32x1`` five cells after the read
                                                   pointer of the capture unit's job
                                                   queue drives 200 loads
5     Block timing counts no buffers on wide       A path through such a net is slower than
      nets                                         after layout, so block slacks of paths
                                                   with a large fan-out are pessimistic.
                                                   The reset net's load pins get an ideal
                                                   transition (section 4.2)
10    ``jm_parse`` hold at BC, met with a hold     4.2 ps at BC (section 5.1). The first
      repair margin of 30 ps                       layout with the port budgets missed by
                                                   1.2 ps from a stage 6 register through
                                                   the flip-flop's output inverter to
                                                   ``wdata_in`` of a ``fakeregfile_128x64``,
                                                   and earlier layouts by 2.2 ps there. The
                                                   RTL is unchanged, because the register
                                                   already drives the macro pins with no
                                                   logic between
11    ``jm_capdma`` layout, met                    Setup 355.7 ps and hold 22.4 ps at WC,
                                                   setup 472.0 ps and hold 5.9 ps at BC
                                                   (section 5.1)
12    ``jm_flowctx`` at the layout size, met       Setup 96.2 ps and hold 27.5 ps at WC,
                                                   setup 192.9 ps and hold 4.2 ps at BC
                                                   (section 5.1), the worst setup path from
                                                   ``m_mem_bvalid`` through logic alone to
                                                   ``stats[1]``. The earlier layouts met as
                                                   well
13    ``jm_dispatch`` at the layout size, met      Setup 52.9 ps and hold 24.7 ps at WC,
      after a second layout with wider shares      setup 146.3 ps and hold 8.2 ps at BC
                                                   (section 5.1). The first layout with the
                                                   port budgets missed setup by 67.7 ps at
                                                   WC from ``line_event_valid[0]`` through
                                                   one AND gate to ``line_event_ready[0]``
14    Hold at the inputs, the common cause of the  Removed by the port clock of section 2.1.
      earlier misses of items 11, 13, 17 and 18    The input minimum delay counted from the
                                                   ideal clock edge, while the registers saw
                                                   the clock 150 to 1,100 ps later. Repair
                                                   now inserts 67 to 24,488 hold buffers a
                                                   unit, against up to 158,122 repair buffers
                                                   before (section 5.2)
15    Equivalence of the routed ``jm_dispatch``    Proved in the third layout. With one
      at the layout size, met                      slice the record store now builds one
                                                   copy of each bank. Before, synthesis
                                                   dropped the register files of the second
                                                   copy, whose read data nothing used, the
                                                   reference kept them as boxes with no
                                                   partner, and the check gave no answer
16    Reset check of ``jm_tcam``, met after the    ``result_hit`` was unknown in reset,
      hit registers were given a reset             driven by ``result_hit_q``, which had no
                                                   reset. The search hit registers now reset
                                                   to 0, and the reset check and
                                                   ``unit/tcam`` pass on the new full-size
                                                   netlist (section 4.4)
17    ``jm_tcam`` and ``jm_flowctx`` not laid out  ``jm_tcam`` and ``jm_flowctx`` were not
      at full size, ``jm_dispatch`` misses at      tried at full size. The second full-size
      full size                                    layout of ``jm_dispatch`` misses: detailed
                                                   routing left 346 violations, 155 of them
                                                   open nets, over the link RAM macros, and
                                                   after global routing hold missed at BC by
                                                   13.5 ps and setup met by 148.5 ps at WC
                                                   (section 5.3). The first was stopped after
                                                   the clock tree at -570.9 ps hold. Two
                                                   layouts, so the unit stays at the layout
                                                   size
18    ``jm_pktbuf`` at full size misses setup,     Best figure -764.5 ps setup at WC and
      and stays at the layout size                 -499.9 ps at BC after global routing in
                                                   the second layout, with the port clock,
                                                   from the write data register
                                                   ``write_word_q`` to a bank macro across
                                                   the die (section 5.3). Hold is met. The
                                                   first layout missed by 764.9 ps at WC at
                                                   ``write_ready``. The second layout's clock
                                                   tree step was ended twice by the
                                                   out-of-memory killer before it finished.
                                                   Two layouts, neither routed in detail
19    ``jm_verdict`` from the RTL before the       290 violations and open nets left over the
      program bank change did not route            port tables' register file macros, and the
                                                   flow stopped. The layout of the RTL of
                                                   ``main`` routes clean and meets (section
                                                   5.1). The cause was not looked into
20    Capture unit changes of ``main`` laid        The count of records lost at the capture
      out, met                                     unit's input (commit ba85311) and the fix
                                                   of two races (commit ce8cd2a) and the
                                                   interrupt count at the write response
                                                   (commit 857c000) are in the layout of
                                                   ``jm_capdma`` (section 5.1)
21    Block netlist checks not run on the last     The reset check and ``top/smoke`` ran on
      changes of three units                       the block netlist of commit ce8cd2a
                                                   (section 4.4). The unit netlists of
                                                   ``jm_csr``, ``jm_engine`` and
                                                   ``jm_capdma`` at their present RTL pass
                                                   their reset checks and unit tests
22    Reset check of the ``jm_engine`` netlist,    ``search_bank`` was unknown in reset at
      met after the reset of its search bank       commit 2336a2c (section 4.4). With
                                                   ``out_bank_q`` reset (commit 8cb02d0) the
                                                   reset check passes, and the unit was laid
                                                   out again with it (section 5.1). The block
                                                   checks are of the RTL before that change
23    ``jm_engine`` misses hold at BC on its       -4.0 ps at BC in both layouts with the
      path through logic alone                     port budgets, with a hold repair margin
                                                   of 5 ps and of 20 ps (section 5.1), from
                                                   ``search_hold`` through an input buffer,
                                                   a NOR gate and an output buffer to
                                                   ``search_valid``. Both ends count from
                                                   the reference pin, and the path has
                                                   no register in the unit
24    Top level not laid out                       The top level's shares (20 % from the
                                                   reset synchronizer's register to each
                                                   unit's ``rst_n``, 5 % through its gates)
                                                   are budgets for a top-level layout that
                                                   has not been made (section 2.2)
====  ===========================================  ==========================================
