=======================================
Jember-DPI physical design
=======================================

1 Design
========

The block is built for the ASAP7 PDK at 480 MHz on one clock (``clk``, period
2,083 ps). Standard cells are the regular threshold voltage library. RAMs of
more than 4,096 bits are placed as the PDK's fakeram and fakeregfile macros
by the RAM wrappers, and smaller ones are built of flip-flops. Synthesis
times setup at the slow corner (WC). The layout is timed for setup and hold
at the slow and at the fast corner (BC).

The block is far past 40,000 cells, so it is synthesized and laid out unit by
unit. Every unit is built at full size (``JM_CFG_FULL``) from the whole file
list of ``rtl/jm_top.f``, with the same constraints and the same flow
settings. The units chosen for layout are ``jm_csr``, ``jm_verdict`` and
``jm_parse`` (``PNR_UNITS`` in ``syn/pnr.mk``). Only ``jm_csr`` has been laid
out to the end so far (section 5).

2 Flow
======

2.1 Targets
-----------

Both targets run outside the per-landing CI. They write into
``build/pnr`` (``PNR_BUILD``). The commands of the tools are described in
``tools/README.rst``.

================  ==============================================================
Target            Steps
================  ==============================================================
``make synth``    Synthesis of every unit at the slow corner, then a table of
                  cells, registers, area, macros and worst setup slack by path
                  group (``build/pnr/synth/summary.txt``)
``make pnr``      Synthesis, then the OpenROAD flow scripts from the netlist to
                  GDS for each unit of ``PNR_UNITS``, timing of the routed
                  layout at both corners, equivalence of the routed netlist
                  with the RTL, and simulation of the synthesized netlist
                  (``build/pnr/pnr_summary.txt``)
================  ==============================================================

``make synth`` fails only if a unit does not synthesize. ``make pnr`` fails if
any check of section 4 is not met or did not run. Each step of ``make pnr``
is a target of its own, so one unit can be taken through it alone, as was
done for the figures of section 4.

2.2 Constraints
---------------

The constraints are in ``syn/jm_top.sdc`` and hold for the block and for each
unit alone.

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

Before placement the reset net is not buffered, so synthesis reads
``syn/jm_synth.sdc``, which adds false paths to the asynchronous reset pins and
times data pins only. The layout reads ``syn/jm_top.sdc``, in which recovery
and removal at those pins are timed.

2.3 Layout settings
-------------------

The flow settings are in ``syn/config.mk``. The units have several thousand
ports (``jm_csr`` has 7,137 pins), so pins are placed on every track of M4
and M5.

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

3 Synthesis results
===================

The table below was measured by ``make synth``. Slack is in ps. The
*estimate* column is the synthesis tool's slack with an estimate of the
layout (wires by placement, clock tree and port buffers). The group columns
take ideal clocks and wires by fan-out, before any repair, so nets that
synthesis leaves to placement for buffering drive their whole load from one
small cell there. The estimate is the figure that layout follows, and every
unit meets the clock by it. An empty group has no path.

================  =========  =========  ===========  ======  ========  =======  =======  =======  ======
Unit              Cells      Registers  Area (um2)   Macros  Estimate  in2reg   reg2reg  reg2out  in2out
================  =========  =========  ===========  ======  ========  =======  =======  =======  ======
``jm_csr``           48,480     11,854        8,296       0         8        1       21    1,124
``jm_verdict``       48,522     13,362       29,572      80        32      607      -19    1,275
``jm_parse``        157,724     45,005      114,363     376        11      277       -1      695
``jm_tcam``         635,262    119,825      102,475      32       102      826      215      837
``jm_window``        18,798      3,665        4,805       8        11      -42      -38      971
``jm_engine``       111,402     25,797       20,584      19        27      163       25      270     775
``jm_dispatch``     237,546     65,324      132,541     408         1      340   -1,385      560     145
``jm_ingress``       93,864     25,930       38,370     108         4      266      -95      361
``jm_capdma``       172,431     42,877      100,091     296         0      397     -167      641
``jm_flowctx``      485,196    127,808      254,857     852        67   -1,043   -2,182      340     578
``jm_pktbuf``       174,987     30,894      784,262     576        44      723   -1,601      941     124
================  =========  =========  ===========  ======  ========  =======  =======  =======  ======

Each ``jm_engine`` contains its own ``jm_window``, and the block has four
engines. The eleven units took 8 minutes with three units at a time on two
threads each. The rows of ``jm_parse``, ``jm_window``, ``jm_engine``,
``jm_dispatch`` and ``jm_ingress`` were measured again, one unit at a time,
by the unit's own target (``make build/pnr/synth/jm_window/status`` for
``jm_window``) and ``make synth-summary``.

The worst plain path of every unit with a negative group slack was traced.
Those of ``jm_capdma``, ``jm_tcam``, ``jm_flowctx``, ``jm_window``,
``jm_engine`` and ``jm_ingress`` were changed in the RTL without a change of
cycle behaviour, and the others are listed as found.
The table below gives each path with its group, its logic levels (cells on
the path) and its slack in ps. The slack before a change was measured by
``make synth`` or by the unit's own target on the RTL before it, and the
slack after is that of the same group in the table above, which may be a
different path. The rows of ``jm_parse``, ``jm_tcam``, ``jm_window``,
``jm_engine``, ``jm_dispatch``, ``jm_ingress``, ``jm_capdma`` and
``jm_flowctx`` in that table were measured again, one unit at a time on one
or two threads, and the other rows are from the earlier run.

================  =======  =================================================  ======  ========  ========
Unit              Group    Path                                               Levels  Before    After
================  =======  =================================================  ======  ========  ========
``jm_capdma``     reg2reg  Descriptor queue head of one ring, through the     31      -254      -167
                           offset check and the descriptor pick, into the
                           level count of the popped queue
``jm_capdma``     in2reg   ``ring_irq_clear`` through the moderation count    25      -120      397
                           into the ring interrupt bit
``jm_tcam``       reg2reg  Pending update index, decoded into the load        10      -338      215
                           enables of the entry rows (fan-out 225 and 184)
``jm_flowctx``    reg2reg  Set of the stage C op, through the pass check and  12      -2,298    -2,182
                           the issue choice, into the stage B op register
``jm_flowctx``    reg2out  Set of the stage C op, through the pass check and  6       -847      340
                           the issue choice, to ``context_write_ready``
``jm_flowctx``    in2reg   ``cfg`` through the stage F write push into the    23      -1,057    -1,043
                           level count of the write-back queue
``jm_window``     in2reg   ``seek_valid`` (fan-out 69) into the beat data     20      -205      -42
                           registers
``jm_engine``     reg2reg  Response tag of the window into its beat data      25      -176      25
                           registers
``jm_dispatch``   reg2reg  Read address of a slice's link RAM, which drives           -1,385
                           16 RAM tiles unbuffered
``jm_ingress``    reg2reg  Bank scheduler into the write window               49      -223      -95
``jm_verdict``    reg2reg  Slot decode into the valid bits (fan-out 28)               -19
``jm_pktbuf``     reg2reg  Cell-list table address, which drives 64 RAM               -1,601
                           tiles, logic arriving at 1,355 ps
================  =======  =================================================  ======  ========  ========

In ``jm_tcam`` the row of an update is now decoded into a register while the
search ports drain, so that each row's load enable starts at that register
and one write strobe. In ``jm_flowctx`` the pass check compares against its
own copies of the stage B and C sets, which load only with a valid op so that
synthesis does not merge them with the stage registers. The set bits of those
registers still drive the tag and state RAM addresses and the forwarding
compares unbuffered (fan-out 63), and that net begins the new worst path into
stage D (42 cells). The flow cache's in2reg path after the change ends at the
pass check copy, through the issue choice (fan-out 42), because a context write
is an input of the unit. In ``jm_capdma`` the ring being gathered into a
descriptor beat is selected one-hot from the arbiter's grant, and the
interrupt moderation forms both outcomes of a clear before the clear picks
one. The descriptor path still ends in the ripple count of the queue's
level (32 cells). The estimate of ``jm_capdma`` was 67 ps before these
changes, with the host writer in one module or split in two, 2 ps with the
one-hot select alone and 0 ps with both. Each time its latest path was in
the admission or copy stage, which the changes do not touch.

The before figures of ``jm_window`` and ``jm_engine`` were measured on the
RTL just before the change, and were -186 and -105 ps on earlier RTL. In
``jm_window`` a response is compared with the offset of every thread, and
the seek chooses between the stored hit and the seek's own hit last, so that
neither ``seek_valid`` nor the response tag selects thread state ahead of the
compares. The past-end compare of a seek is split at the byte index of the
window, and the read request is formed from the arbiters' one-hot grants.
The window's in2reg path now runs from ``seek_select`` through the beat count
of the seeking thread and its in-packet compare into the beat data registers
(21 cells). Its reg2reg path lies inside the 32-way round-robin arbiter, from
the pointer through the grant back into the pointer (40 cells). That group
was -63 ps on the RTL before the change, and the arbiter is a common block
that was not changed. In ``jm_engine`` the window's beat data registers are
no longer among the 40 worst endpoints. With the window changed, the flags
of the ALU became the worst path (-122 ps, a ripple carry of 32 bits), so
the ALU adds its upper half for both carries of the lower half and forms the
zero flag of an add or subtract from the operands. The retirement stage's
pick arbiter was next (-20 ps, from ``pick_valid_q`` with a fan-out of 160
into the arbiter's pointer), so its requests are masked by one-hot copies of
the picked and the outgoing thread. Every group of the engine now meets the
clock, and its worst path is the window's arbiter named above. The engine's
estimate is 27 ps, on a path from the retirement event arbiter to
``event_record``.

In ``jm_ingress`` one schedule is formed for each first port from a table of
bank compares, and the rotation picks one. The write window finds its free
slot from the valid bits, the byte count of a beat is formed ahead of the
input register, and the owned-cell queue compares both places of the oldest
unwritten beat with the frame mark before it knows which is older. The worst path now runs from
the read pointer of a port's write queue through the drained check into the
ready of the owned-cell queue (32 cells), and the scheduler's path into the
write window is at -65 ps. The estimate of ``jm_ingress`` fell from 48 to
4 ps, and its latest path is the owned-cell path above.

The paths of ``jm_verdict`` and ``jm_pktbuf`` were traced
on earlier RTL and were not measured again. The ``jm_dispatch`` row is of
the shared packet record store's RTL, whose estimate's worst path runs from
``retire`` through the retirement arbitration to ``retire_ready``. The ``jm_pktbuf`` path was not
changed. Its fan-out is that of the address pins of the tiles inside the RAM
wrapper, so a register stage in the cell list would not remove it and would
add a cycle to every cell-list lookup.

The whole block was synthesized once as one design at full size, with three
threads. After 37 minutes it had left word-level optimization and was in bit
blasting at 16.6 GB of memory, and it was stopped so as not to exhaust the
machine's 24 GB. It did not finish, so the largest pieces synthesized whole
are the units above (``jm_tcam`` at 635,262 cells).

4 Layout results
================

The tables below were measured by the steps of ``make pnr``. Setup and hold slack is from
the routed layout with extracted parasitics, in ps. DRC counts the
violations that the detailed router reports. Unrouted counts signal nets of
two or more pins without wire.

==============  ========  ========  ========  ========  =====  ========
Unit            WC setup  WC hold   BC setup  BC hold   DRC    Unrouted
==============  ========  ========  ========  ========  =====  ========
``jm_csr``          55.9      59.3     784.8      16.4      0         0
``jm_verdict``         -         -         -         -  4,997         -
``jm_parse``           -         -         -         -      -         -
==============  ========  ========  ========  ========  =====  ========

The routed ``jm_csr`` has 64,889 cell instances and 9,636 um2 of cells on a
die of 144.9 um by 144.9 um (47 % utilization). Its GDS was written. The
``jm_verdict`` figure is the router's count after its tenth iteration. It
has the most setup slack after clock tree synthesis (612 ps at WC, with
estimated parasitics), but it was not routed clean (section 5). ``jm_parse``
was not laid out.

The checks of the netlists are listed in the table below.

==============  =======================  ===================  ==========
Unit            Equivalence with RTL     Reset from unknown   Unit test
==============  =======================  ===================  ==========
``jm_csr``      routed netlist, proved   pass                 pass
``jm_verdict``  synthesized netlist,     pass                 none
                proved
``jm_parse``    not run                  pass                 pass
==============  =======================  ===================  ==========

Equivalence is proved against the RTL on the routed netlist where one
exists, and else on the synthesized netlist, with the macros compared at
their pins. The reset
check starts the synthesized netlist from unknown state with every input at
zero, holds ``rst_n`` low for eight cycles, and requires every control output
(one-bit outputs and those named as handshakes or status) to be known in
reset and in the four cycles after it. The unit test is the unit's own
testbench from ``dv/unit``, run on the synthesized netlist.

5 Known issues
==============

The table below lists what ``make synth`` and ``make pnr`` did not meet or
did not run, with the best figure measured.

====  ===========================================  ==========================================
No.   Issue                                        Best figure and reason
====  ===========================================  ==========================================
1     Negative path-group slack before repair in   See section 3. The estimate meets the
      eight units                                  clock on every unit, by 0 to 102 ps
2     ``jm_capdma``, ``jm_ingress`` and            -167, -95 and -19 ps by ideal clocks, 0,
      ``jm_verdict`` logic paths                   +4 and +32 ps by estimate
3     The block is not synthesized whole at full   Stopped after 37 minutes in bit blasting
      size                                         at 16.6 GB (section 3)
4     ``jm_parse`` is not laid out                 Placement of 201,001 cells and 304 macros
                                                   had reached global placement after 17
                                                   minutes on two threads and was stopped to
                                                   stay within the run time
5     ``jm_verdict`` is not routed clean           4,997 router violations, 4,246 of them M4
                                                   spacing. They lie just inside the pin edge
                                                   of the ``fakeregfile_128x64`` macros,
                                                   between the pins and the macro's M4
                                                   obstruction. Two layouts were run: with a
                                                   tie cell per pin (6,582 after five
                                                   iterations) and with the tie net left to
                                                   repair (4,997 after ten). Both were
                                                   stopped to stay within the run time
6     Equivalence of the routed ``jm_verdict``     No routed netlist (item 5)
      and ``jm_parse`` not proved
====  ===========================================  ==========================================
