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
reset pins and times data pins only. The layout reads ``syn/jm_top.sdc``, in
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
                        the block netlist (``build/pnr/block/jm_top.v``), the
                        interface model of every unit and its check, and the
                        timing of the block. Writes ``build/pnr/synth/summary.txt``
                        and ``build/pnr/block/summary.txt``.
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

``make synth`` fails if a unit, the top level, the join, a model or the
block timing does not finish, or if a figure is missing from a log.
Negative slack is reported and does not fail it. ``make synth-gatesim``
fails on any check that does not pass. ``make pnr`` fails if any check of
section 5 is not met or did not run.

3.2 Block timing
----------------

The block netlist is too large to be read whole by the timer within the
memory of the machine (section 6). The block is therefore timed on the
interface model of each unit, made by ``syn/interface_model.py`` from the
unit netlist. A model keeps every cell between the unit's inputs and its
first registers or macros, every cell between its last registers or macros
and its outputs, the whole fan-in of the inputs of those cells back to
registers, ports and tie cells, and every load of the nets that they drive.
The other cells are left out, and cells without connections (``BUFx24`` and
the macros left out) give the model the unit's area, because the wire
estimate of the timer follows the area of the design. Asynchronous set and
reset pins on the reset port are held inactive in the model, so that the
reset net loads only the logic that reads it. The models are joined under
the top level as the unit netlists are.

Every path that crosses a unit port is timed in the model as in the whole
netlist, but for the slew that the reset net brings to gates that read it. Paths inside a unit are left to the unit's own synthesis run. Each
model is timed alone at its unit's ports and compared with its whole unit,
and section 4.3 gives the result.

The block timing takes the netlist as it is written, with wires estimated
by fan-out and ideal clocks. Unlike the synthesis reports of section 4.1,
it does not count as buffered the wide nets that synthesis leaves to layout,
so a path through such a net is timed with its full load on one cell.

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
follows. The reg2reg paths that miss lie inside their units and are the
same in the block. Those of ``jm_pktbuf`` and ``jm_dispatch`` start at a RAM
address register that drives the address pins of 64 and 16 RAM tiles.

4.2 Block
---------

The table below was measured by ``make synth``. The cells, registers, area
and macros are those of the block netlist, in which each engine counts
once a place. The run times are the sum over the units of their wall times,
and the memory is the largest of any one run.

====================================  ================
Quantity                              Value
====================================  ================
Cells                                 2,499,222
Registers                             586,069
Area                                  1,647,100 um2
Macros                                2,804
Synthesis of the units                1,407 s, 2,835 MB
Synthesis of the top level            5 s, 277 MB
Interface models of the units         191 s, 886 MB
Cells of the joined models            1,664,932
Block timing on the models            436 s, 4,649 MB
Worst in2reg of the block             -677 ps
Worst reg2out of the block            347 ps
====================================  ================

The worst in2reg path of the block runs from ``m_mem_awready`` into the
level count of a slice's write queue in ``jm_flowctx``, where one inverter
drives 32 loads and takes 919 ps of the path.

4.3 Interface model check
-------------------------

The table below was measured by ``make synth`` and compares the worst slack
of each model with that of its whole unit, both timed alone at the unit's
ports as written (section 3.2). The whole unit's figure differs from the
group columns of section 4.1 in six units, because those count as buffered
the wide nets that synthesis leaves to layout. In ``jm_window`` the in2reg
path runs from ``seek_valid``, which drives 72 loads. Slack is in ps.

===============  =======  ==========  ==========
Unit             Group    Whole unit  Model
===============  =======  ==========  ==========
``jm_csr``       in2reg         0.83        0.82
``jm_csr``       reg2out    1,124.42    1,124.42
``jm_verdict``   in2reg       477.15      479.85
``jm_verdict``   reg2out    1,244.80    1,274.65
``jm_parse``     in2reg       277.06      277.06
``jm_parse``     reg2out      620.92      620.92
``jm_tcam``      in2reg       826.05      826.05
``jm_tcam``      reg2out      836.60      836.60
``jm_window``    in2reg      -342.93     -342.93
``jm_window``    reg2out      971.24      971.24
``jm_engine``    in2reg        68.17       68.17
``jm_engine``    reg2out      230.50      230.50
``jm_engine``    in2out       778.96      778.96
``jm_dispatch``  in2reg       202.89      202.89
``jm_dispatch``  reg2out      432.68      432.68
``jm_dispatch``  in2out       -16.15      -16.15
``jm_ingress``   in2reg       197.05      197.05
``jm_ingress``   reg2out      360.54      360.54
``jm_capdma``    in2reg       352.14      397.39
``jm_capdma``    reg2out      359.01      359.01
``jm_flowctx``   in2reg    -1,042.72   -1,042.72
``jm_flowctx``   reg2out      340.42      340.42
``jm_flowctx``   in2out       577.91      577.91
``jm_pktbuf``    in2reg       722.56      722.56
``jm_pktbuf``    reg2out      940.64      940.64
``jm_pktbuf``    in2out       123.76      123.76
===============  =======  ==========  ==========

The models agree within 0.01 ps but in ``jm_verdict`` and ``jm_capdma``. In
``jm_verdict`` the whole unit's path to ``error_ready`` passes a gate whose
other input is the inverted ``rst_n``, and the slew of the unbuffered reset
net of about 13,000 loads makes the gate slower. The model leaves the reset pins
off that net, as layout does once it buffers the reset, and is 30 ps
faster. The 45 ps of ``jm_capdma`` were not traced, and there the model's
figure equals that of the synthesis report (397 ps).

4.4 Paths between units
-----------------------

The table below was measured by ``make synth``
(``build/pnr/block/summary.txt``) and lists, for each source and destination
instance, the worst slack of the endpoints in the destination whose worst
path from another instance starts in the source, and how many of them miss
the clock. A path from one source can be hidden at an endpoint behind a
worse path from another. The top level's registers are the reset
synchronizer, and its paths are listed apart, so that they hide no other.
Slack is in ps.

===============  ===============  =====  =================
From             To               Worst  Endpoints missing
===============  ===============  =====  =================
``u_dispatch``   ``u_flowctx``     -620                178
``u_csr``        ``u_flowctx``     -571                 22
top (reset)      ``g_engine[0]``   -398                 24
top (reset)      ``g_engine[2]``   -380                 22
top (reset)      ``u_parse``        -96                  2
top (reset)      ``g_engine[3]``    -82                 17
top (reset)      ``g_engine[1]``    -75                 17
top (reset)      ``u_capdma``       -35                  1
``u_dispatch``   ``g_engine[2]``     19                  0
``u_dispatch``   ``g_engine[0]``     24                  0
top (reset)      ``u_flowctx``      215                  0
top (reset)      ``u_dispatch``     249                  0
``u_flowctx``    ``u_csr``          289                  0
``u_pktbuf``     ``u_ingress``      300                  0
``g_engine[2]``  ``g_engine[3]``    315                  0
``u_dispatch``   ``g_engine[3]``    316                  0
``u_dispatch``   ``g_engine[1]``    320                  0
``u_capdma``     ``u_csr``          332                  0
``u_ingress``    ``u_parse``        370                  0
``u_flowctx``    ``u_dispatch``     481                  0
``u_tcam``       each engine        628                  0
each engine      ``u_capdma``       741                  0
``u_capdma``     ``u_pktbuf``       782                  0
``u_capdma``     ``u_verdict``      852                  0
``u_ingress``    ``u_pktbuf``     1,110                  0
``u_csr``        ``u_tcam``       1,334                  0
``g_engine[0]``  ``u_pktbuf``     1,335                  0
``g_engine[2]``  ``u_tcam``       1,336                  0
===============  ===============  =====  =================

The paths that miss, and the closest one that meets, are given in the table
below with the logic cells on each side (the launching register not
counted) and the largest fan-out on the path. The reset synchronizer's
output inverter is counted in the top.

============================  =====  ======  =====  ===  ===========  =======
Path                          Slack  Source  Other  Top  Destination  Fan-out
============================  =====  ======  =====  ===  ===========  =======
dispatch to flow cache         -620       2      0    0           13       42
register block to flow cache   -571       1      0    0           15       42
reset to ``g_engine[0]``       -398       0     11    1            5      246
reset to ``u_parse``            -96       0      0    1            9    2,939
reset to ``u_capdma``           -35       0      0    1           13       30
dispatch to ``g_engine[2]``      19      12      0    0            5      246
============================  =====  ======  =====  ===  ===========  =======

The paths are these.

* Dispatch to flow cache. It starts at the level count of a slice's
  context-write queue in ``jm_dispatch``
  (``g_slice[0].u_slice.u_write.g_flops.level_q``), whose not-empty compare
  is ``context_write_valid`` two gates later. In ``jm_flowctx`` it runs
  through the issue choice into the stage B set register
  (``g_slice[0].u_slice.u_issue.b_set_q``). One ``INVx1`` on it drives 42
  loads (220 fF) and takes 1,411 ps of the path, so a buffer tree of a few
  hundred ps on that net alone would let the path meet. It is the in2reg
  path of ``jm_flowctx`` alone (section 4.1), now with the real arrival of
  the dispatch queue in place of the port budget. The dispatch side is already
  a register and a compare, so the register belongs in ``jm_flowctx``, on
  ``context_write`` ahead of the issue choice. That moves a write one cycle
  later against the lookups of its slice, so it is not plainly
  cycle-neutral and must be checked against the write-back order of the
  flow protocol.
* Register block to flow cache. ``TABLE_SIZE`` (``u_csr.table_size_q``)
  leaves ``jm_csr`` through one inverter as ``cfg`` and runs through 15
  cells of the flow cache's set selection, the same fan-out of 42 included,
  into ``b_set_q``. Its cells were read from a query of the same model
  outside the target. A copy of the table size registered in ``jm_flowctx``
  removes it, and is cycle-neutral if ``TABLE_SIZE`` never changes while
  lookups run. The write rules of the register map do not state that.
* Reset to the engines, the parser and the capture unit. The synchronized
  reset leaves ``u_rst_sync.stage_q[1]`` through one inverter of the top
  level and reaches the ready outputs of ``jm_reg_slice`` and ``jm_fifo``,
  which are ``in_ready_q && rst_n``. In ``g_engine[0]`` the path runs
  from such a FIFO in a dispatch slice through the slice's room check and
  the retirement arbitration of ``jm_dispatch`` (11 cells, a fan-out of 246
  on ``retire_ready``) into the engine's pick arbiter
  (``u_retire.u_pick_arb.pointer_q``). In the model the reset net carries
  the logic that reads it, and in the block it carries every reset pin as
  well. It is not buffered before layout, so this slack is not that of the
  layout. The reset leaves the path if the ready is held low by the
  register alone, with ``in_ready_q`` reset to 0 and set in the first cycle
  after reset. That is a plain register change, and it is
  cycle-neutral for the handshake, because ready may be low in any cycle
  and only the first cycle after reset is lost.
* Dispatch to ``g_engine[2]`` meets the clock by 19 ps. It starts at the
  level count of a context-write queue, passes the room check of its slice
  and the retirement arbitration of ``jm_dispatch`` to ``retire_ready``, and
  ends in the engine's pick arbiter with the same fan-out of 246.

4.5 Netlist simulation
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
their pins. The reset check is that of section 4.5 on the unit netlist. The
unit test is the unit's own testbench from ``dv/unit``, run on the unit
netlist.

6 Known issues
==============

The table below lists what ``make synth``, ``make synth-gatesim`` and
``make pnr`` did not meet or did not run, with the best figure measured.

====  ===========================================  ==========================================
No.   Issue                                        Best figure and reason
====  ===========================================  ==========================================
1     Paths between units miss the clock           -620 ps, dispatch to flow cache, and
                                                   -571 ps, register block to flow cache
                                                   (section 4.4)
2     Paths from the synchronized reset through    -398 ps into ``g_engine[0]`` (section
      the ready of the register slices and FIFOs   4.4), before the reset net is buffered
3     Negative path-group slack inside nine        See section 4.1. The estimate meets the
      units                                        clock on every unit, by 0 to 102 ps
4     The block netlist is not timed whole         Reading it passed 8 GB and was stopped
                                                   to stay within the memory given. The
                                                   block is timed on interface models,
                                                   which agree with their units within
                                                   0.01 ps but in ``jm_verdict`` (30 ps) and
                                                   ``jm_capdma`` (45 ps, not traced)
5     Block timing counts no buffers on wide       A path through such a net is slower than
      nets                                         after layout, so block slacks of paths
                                                   with a large fan-out are pessimistic
6     Reset check of the block netlist fails       ``m_host_wlast`` unknown after reset
                                                   (section 4.5)
7     ``top/smoke`` on the block netlist does not  Stopped after 3,587 s in the table
      finish                                       clear, which the RTL run ends at cycle
                                                   132,714. The unit netlists are checked
                                                   with their own tests (section 4.5)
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
