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

The layout is made unit by unit from one configuration. The units chosen
for layout are ``jm_csr``, ``jm_verdict`` and ``jm_parse`` (``PNR_UNITS`` in
``syn/pnr.mk``).

2 Constraints
=============

The constraints are in ``syn/jm_top.sdc`` and hold for the block and for
each unit alone. They are listed in the table below.

==================  =========  ==================================================
Constraint          Value      Note
==================  =========  ==================================================
Clock period        2,083 ps   480 MHz
Clock uncertainty   20 ps
Input delay, max    625 ps     30 % of the period outside the block
Input delay, min    50 ps      keeps hold checks on the input registers
Output delay, max   625 ps
Output delay, min   -20 ps     hold time of the register outside
Input drive         BUFx2
Output load         2 fF
``rst_n``           false      enters the reset synchronizer only
==================  =========  ==================================================

Before placement the reset net is not buffered, so synthesis and the block
timing read ``syn/jm_synth.sdc``, which adds false paths to the asynchronous
reset pins and times data pins only. The block timing also reads
``syn/jm_block.sdc``, which takes the synchronized reset as an ideal network
(section 3.2). The layout reads ``syn/jm_top.sdc``, in
which recovery and removal at those pins are timed. A unit alone sees the
port budgets at every port. In the block a port between two units has no
budget, and the path is timed from the register in one unit to the register
in the other.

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
                        the block netlist (``build/pnr/block/jm_top.v``) and the
                        timing of the whole block netlist. Writes
                        ``build/pnr/synth/summary.txt`` and
                        ``build/pnr/block/summary.txt``.
``make synth-gatesim``  The reset check and the top-level tests of ``BLOCK_TESTS``
                        (``smoke``) on the block netlist, then the reset check and
                        the unit test of each unit netlist, in the simulator with
                        the cell models
``make pnr``            The OpenROAD flow scripts from the unit netlist to GDS for
                        each unit of ``PNR_UNITS``, timing of the routed layout at
                        both corners, equivalence of the routed netlist with the
                        RTL, and simulation of the unit netlist
                        (``build/pnr/pnr_summary.txt``)
======================  ==============================================================

``make synth`` fails if a unit, the top level, the join or the block timing
does not finish, or if a figure or a list of paths is missing from a log.
Negative slack is reported and does not fail it. ``make synth-gatesim``
fails on any check that does not pass. ``make pnr`` fails if any check of
section 5 is not met or did not run.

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
and M5. The settings are listed in the table below.

====================  ===================================================
Setting               Value
====================  ===================================================
Platform              ``asap7``
Corners               ``CORNER = WC``, ``CORNERS = WC BC``
Libraries per corner  ``WC_LIB_FILES`` and ``BC_LIB_FILES`` with the macros
Core utilization      40 %
Placement density     0.60
Macro halo            2 um by 2 um
Pin placement         ``-min_distance 1 -min_distance_in_tracks``
GDS of macros         left empty (``GDS_ALLOW_EMPTY = fake.*``)
Threads               4
====================  ===================================================

4 Synthesis results
===================

4.1 Units
---------

The table below was measured by ``make synth`` with two units at a time on
two threads each. Slack is in ps. The *estimate* column is the synthesis
tool's slack with an estimate of the layout (wires by placement, clock tree
and port buffers). The group columns take ideal clocks, wires by fan-out
and the port budgets of section 2, and count the wide nets left to layout
as buffered. An empty group has no path. Time is the wall time of the run,
and memory its peak.

===============  =======  =========  ==========  ======  ========  ======  =======  =======  ======  ========  ===========
Unit             Cells    Registers  Area (um2)  Macros  Estimate  in2reg  reg2reg  reg2out  in2out  Time (s)  Memory (MB)
===============  =======  =========  ==========  ======  ========  ======  =======  =======  ======  ========  ===========
``jm_csr``        48,480     11,854       8,296       0         8       1       21    1,124                17          439
``jm_verdict``    48,522     13,362      29,572      80        32     607      -19    1,275                15          426
``jm_parse``     157,724     45,005     114,363     376        11     277       -1      695                89        1,223
``jm_tcam``      635,262    119,825     102,475      32       102     826      215      837               284        2,689
``jm_window``     18,798      3,665       4,805       8        11     -42      -38      971                16          210
``jm_engine``    111,297     25,797      20,568      19         6      68      -28      231     779        50          708
``jm_dispatch``  237,546     65,324     132,541     408         1     340   -1,385      560     145       126        1,488
``jm_ingress``    93,864     25,930      38,370     108         4     266      -95      361                69          630
``jm_capdma``    172,431     42,877     100,091     296         0     397     -167      641               180        1,323
``jm_flowctx``   485,196    127,808     254,857     852        67  -1,043   -2,182      340     578       361        2,835
``jm_pktbuf``    174,987     30,894     784,262     576        44     723   -1,601      941     124       201        1,436
===============  =======  =========  ==========  ======  ========  ======  =======  =======  ======  ========  ===========

Every unit meets the clock by the estimate, which is the figure that layout
follows. The reg2reg paths that miss lie inside their units, and the block
timing of section 4.2 times them again without buffers on wide nets. Those of ``jm_pktbuf`` and ``jm_dispatch`` start at a RAM
address register that drives the address pins of 64 and 16 RAM tiles.

4.2 Block
---------

The table below was measured by ``make synth``. The cells, registers, area
and macros are those of the block netlist, in which each engine counts
once a place. The synthesis time of the units is the sum of their wall
times, and its memory the largest of any one run.

====================================  ================
Quantity                              Value
====================================  ================
Cells                                 2,499,222
Registers                             586,069
Area                                  1,647,100 um2
Macros                                2,804
Synthesis of the units                1,407 s, 2,835 MB
Synthesis of the top level            5 s, 277 MB
Block timing, six threads             378 s, 14,485 MB
Worst setup slack                     -6,981 ps
Total negative setup slack            -83,340,032 ps
Worst hold slack                      30 ps
====================================  ================

The block timing was run by the target ``build/pnr/block/timing.status`` of
``make synth`` on the block netlist of the synthesis runs above, with the
reset exception of section 3.2. The ten worst paths lie inside
``u_capdma``. They start at the read pointer of the host writer's job queue
(``u_host.u_wjobs``), and one ``AO32x1`` on them drives 198 loads and takes
6,191 ps. The next ones, at -5,428 ps, run in ``u_flowctx`` from a read
address register of a slice's data RAM to the address pins of its
``fakeregfile_128x64`` tiles. Both are nets that synthesis leaves to layout
(section 3.2).

4.3 Paths between units
-----------------------

The table below was measured by ``make synth``
(``build/pnr/block/summary.txt``). It lists, for each pair of units with a
path below 200 ps of slack, the worst path, its logic levels and the
number of endpoints whose worst path comes from the source and misses the
clock. The engines are ``g_engine[0]`` to ``g_engine[3]``, and a port of the
block is given as the source. Slack is in ps.

==================  ==================  ======  ======  =================
From                To                  Slack   Levels  Endpoints missing
==================  ==================  ======  ======  =================
``u_dispatch``      ``g_engine[2]``     -1,161      15                 84
``u_dispatch``      ``g_engine[0]``     -1,152      14                 84
``u_dispatch``      ``g_engine[1]``       -979      13                 84
``u_dispatch``      ``g_engine[3]``       -978      12                 84
``u_dispatch``      ``u_flowctx``         -556      13                 14
``u_pktbuf``        ``u_capdma``          -518       3                 42
port                ``u_flowctx``         -370      13                 17
``u_pktbuf``        ``u_verdict``         -145       7                 60
port                ``u_csr``               15      36                  0
``u_pktbuf``        each engine             33      13                  0
==================  ==================  ======  ======  =================

The paths are these.

* Dispatch to the engines. They start at the ``in_ready_q`` register of a
  dispatch slice's output stage (``g_slice[1].u_slice.u_ready``) and end in
  the thread choice of the engine's retirement (``u_retire.pick_thread_q``).
* Dispatch to the flow cache. It starts at the same kind of register and
  ends at the ``in_ready_q`` of a flow cache slice's output stage.
* Packet buffer to the capture unit and to the verdict unit. They start at
  the ``in_ready_q`` of a release request stage of ``jm_pktbuf`` and end in
  the release slices of ``jm_capdma`` and ``jm_verdict``.
* Port to the flow cache. It runs from ``m_mem_wready`` into the count of
  stored words of a slice's write RAM (``u_write.g_ram.stored_q``).

Every pair that misses but the port path starts at an ``in_ready_q``
register, whose ready output is ``in_ready_q && rst_n``. The timer gives a
gate output the worst slew of its inputs whether or not the paths through an
input are false, so the slew of the unbuffered reset net may still slow
these paths. Their cells were not traced.

The paths from the synchronized reset into logic are listed apart, because
the block timing takes the reset as ideal (section 3.2). They remain paths
of the layout, where the reset is buffered.

* The worst runs from ``u_rst_sync.stage_q[1]`` through the top level's
  inverter, which drives 28,954 pins, and a ``BUFx24`` in ``u_parse`` with
  2,939 loads, into ``in_ready_q`` of a slice queue in ``u_parse``
  (``g_port[3].g_slice_queue[3].u_queue``). Its slack is -233,886 ps with 19
  levels, almost all of it the delay of those two unbuffered nets.
* Each of the 2,000 worst reset endpoints lies in ``u_parse`` and misses,
  down to -233,408 ps, so the reset paths into the other units are not
  listed.
* The ready outputs of ``jm_reg_slice`` and ``jm_fifo`` are
  ``in_ready_q && rst_n``. The reset leaves these paths if the ready is held
  low by the register alone, with ``in_ready_q`` reset to 0 and set in the
  first cycle after reset. That is a plain register change, and it is
  cycle-neutral for the handshake, because ready may be low in any cycle
  and only the first cycle after reset is lost.

4.4 Netlist simulation
----------------------

The checks below were run by ``make synth-gatesim`` with the cell models, in
four states with every register unknown at the start. The reset check holds
every input at zero and ``rst_n`` low for eight cycles, and requires every
control output (one-bit outputs and those named as handshakes, interrupts
or status) to be known in reset and in the four cycles after it. The
results on the block netlist are given in the table below, with the wall
time and peak memory of each run.

============  ============================================  ================
Check         Result                                        Run
============  ============================================  ================
Reset         fails, ``m_host_wlast`` unknown in reset and  36 s, 3,643 MB
              in the four cycles after it
``smoke``     did not finish, stopped by hand while still   3,587 s (43 min
              in the table clear at the start of the test   of CPU),
                                                            5,187 MB
============  ============================================  ================

``m_host_wlast`` is the ``last`` field of the head of the host writer's beat
queue in ``jm_capdma`` (``jm_capdma_host.sv``), which has no reset.
``m_host_wvalid`` is known and low, and AXI4 reads ``WLAST`` only with
``WVALID``, so the value has no effect at the port, but the check requires
every one-bit output to be known. Every other control output of the block
is known in reset and after it.

The same test on the RTL passes in the simulator in 177 s at 1,801 MB, and
its table clear runs from cycle 1,430 to cycle 132,714. The simulator holds
the block netlist, but it had not reached the end of the clear after an
hour on a loaded machine, so each unit netlist is also run with the reset
check and with its own testbench from ``dv/unit`` where that testbench
drives the unit alone through its ports (``PNR_UNIT_TESTS`` in ``syn/pnr.mk``). The
results are given in the table below.

===============  ============================  ==========================
Unit             Reset check                   Unit test
===============  ============================  ==========================
``jm_csr``       pass                          ``unit/csr`` passes
``jm_verdict``   pass                          ``unit/verdict`` passes
``jm_parse``     pass                          ``unit/parse`` passes
``jm_tcam``      pass                          ``unit/tcam`` passes
``jm_window``    pass                          not run
``jm_engine``    pass                          not run
``jm_dispatch``  pass                          ``unit/dispatch`` passes
``jm_ingress``   pass                          not run
``jm_capdma``    fails, ``m_host_wlast``       not run
``jm_flowctx``   pass                          not run
``jm_pktbuf``    pass                          not run
===============  ============================  ==========================

The testbenches of ``jm_engine`` and ``jm_capdma`` read signals inside the
RTL, those of ``jm_flowctx`` and ``jm_pktbuf`` also instantiate
``jm_dispatch`` and ``jm_ingress``, and ``jm_ingress`` and ``jm_window`` have
none, so these netlists get the reset check alone.

5 Layout results
================

The tables below were measured by the steps of ``make pnr``. Setup and hold
slack is from the routed layout with extracted parasitics, in ps. DRC counts
the violations that the detailed router reports. Unrouted counts signal
nets of two or more pins without wire.

==============  ========  ========  ========  ========  =====  ========
Unit            WC setup  WC hold   BC setup  BC hold   DRC    Unrouted
==============  ========  ========  ========  ========  =====  ========
``jm_csr``          55.9      59.3     784.8      16.4      0         0
``jm_verdict``         -         -         -         -  4,997         -
``jm_parse``           -         -         -         -      -         -
==============  ========  ========  ========  ========  =====  ========

The routed ``jm_csr`` has 64,889 cell instances and 9,636 um2 of cells on a
die of 144.9 um by 144.9 um (47 % utilization), and its GDS was written. The
``jm_verdict`` figure is the router's count after its tenth iteration, and
its setup slack after clock tree synthesis is 612 ps at WC with estimated
parasitics. ``jm_parse`` was not laid out.

The checks of the netlists are listed in the table below.

==============  =======================  ===================  ==========
Unit            Equivalence with RTL     Reset from unknown   Unit test
==============  =======================  ===================  ==========
``jm_csr``      routed netlist, proved   pass                 pass
``jm_verdict``  synthesized netlist,     pass                 pass
                proved
``jm_parse``    not run                  pass                 pass
==============  =======================  ===================  ==========

Equivalence is proved against the RTL on the routed netlist where one
exists, and else on the synthesized netlist, with the macros compared at
their pins. The reset check is that of section 4.4 on the unit netlist. The
unit test is the unit's own testbench from ``dv/unit``, run on the unit
netlist.

6 Known issues
==============

The table below lists what ``make synth``, ``make synth-gatesim`` and
``make pnr`` did not meet or did not run, with the best figure measured.

====  ===========================================  ==========================================
No.   Issue                                        Best figure and reason
====  ===========================================  ==========================================
1     Paths between units miss the clock           -1,161 ps, dispatch to ``g_engine[2]``,
                                                   -556 ps, dispatch to flow cache, and
                                                   -518 ps, packet buffer to capture unit
                                                   (section 4.3), not traced
2     Paths from the synchronized reset through    -233,886 ps into ``u_parse`` (section
      the ready of the register slices and FIFOs   4.3), before the reset net is buffered
3     Negative path-group slack inside nine        See section 4.1. The estimate meets the
      units                                        clock on every unit, by 0 to 102 ps
4     Paths inside units miss the clock in the     -6,981 ps in ``u_capdma`` and -5,428 ps
      block timing                                 in ``u_flowctx`` (section 4.2), on nets
                                                   that synthesis leaves to layout
5     Block timing counts no buffers on wide       A path through such a net is slower than
      nets                                         after layout, so block slacks of paths
                                                   with a large fan-out are pessimistic.
                                                   The reset net's slew can still reach
                                                   the paths of items 1 and 4
6     Reset check of the block netlist fails       ``m_host_wlast`` unknown after reset
                                                   (section 4.4)
7     ``top/smoke`` on the block netlist does not  Stopped after 3,587 s in the table
      finish                                       clear, which the RTL run ends at cycle
                                                   132,714. The unit netlists are checked
                                                   with their own tests (section 4.4)
8     ``jm_parse`` is not laid out                 Placement of 201,001 cells and 304 macros
                                                   had reached global placement after 17
                                                   minutes on two threads
9     ``jm_verdict`` is not routed clean           4,997 router violations, 4,246 of them M4
                                                   spacing, just inside the pin edge of the
                                                   ``fakeregfile_128x64`` macros, between the
                                                   pins and the macro's M4 obstruction
10    Equivalence of the routed ``jm_verdict``     No routed netlist (items 8 and 9)
      and ``jm_parse`` not proved
====  ===========================================  ==========================================
