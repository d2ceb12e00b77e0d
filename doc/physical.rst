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
Hold repair margin    20 ps (``HOLD_SLACK_MARGIN``)
Pin placement         ``-min_distance 1 -min_distance_in_tracks``
GDS of macros         left empty (``GDS_ALLOW_EMPTY = fake.*``)
Threads               4 (``PNR_CORES``), 2 for the figures of section 4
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

The units of ``PNR_LAYOUT_UNITS`` are laid out at the layout size,
``JM_CFG_LAYOUT`` in ``rtl/common/jm_pkg.sv``, and the others at full size.
It keeps the RTL, the pipelines and the beat width, and has two ports, one
engine, one flow cache slice of 64 sets, 1,024 cells, 128 IDs a port, 64
TCAM entries and four rings. Their netlists are synthesized into
``build/pnr/synth_layout``, and the unit testbenches, which run the full
size, are not run on them.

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

The table below was measured by ``make pnr`` and its steps, with two
layouts at a time on two threads each (``PNR_CORES=2``). Setup and hold
slack is from the routed layout with extracted parasitics, in ps. DRC counts
the violations that the detailed router leaves, and unrouted counts signal
nets of two or more pins without wire. Equivalence is that of the routed
netlist with the RTL, with the macros compared at their pins. Minutes are the
flow's own total of its stages, without synthesis and the checks.

===============  ======  ========  ========  ========  ========  ===  ========  ============  =======
Unit             Size    WC setup  WC hold   BC setup  BC hold   DRC  Unrouted  Equivalence   Minutes
===============  ======  ========  ========  ========  ========  ===  ========  ============  =======
``jm_csr``       full         6.9      67.1     780.0      20.2    0         0  proved              5
``jm_verdict``   full       -46.3      11.0     957.1       2.6    0         0  proved             18
``jm_window``    full       307.7      52.5     915.5      16.7    0         0  proved              3
``jm_engine``    full       -40.6      27.3     661.4       8.2    0         0  proved             12
``jm_ingress``   full       195.7      45.8     821.2       7.7    0         0  proved              8
``jm_parse``     full       -58.4      -2.1     727.0      -5.0    0         0  proved             33
``jm_capdma``    full      -458.5    -184.9     740.7    -133.6    0         0  proved             35
``jm_tcam``      layout     869.5      55.0   1,066.0      11.8    0         0  proved              2
``jm_dispatch``  layout     210.4    -309.4     547.9    -189.4    0         0  not proved          5
``jm_pktbuf``    layout      43.0      54.2     423.7       7.5    0         0  proved             15
``jm_flowctx``   layout      29.1      30.3     494.2      -3.0    0         0  proved             18
===============  ======  ========  ========  ========  ========  ===  ========  ============  =======

Seven units are laid out at full size and four at the layout size of
section 2.3. ``jm_tcam`` (635,262 cells) and ``jm_flowctx`` (485,196 cells
and 852 macros) are about three times the largest unit laid out at full size
(``jm_capdma``, 172,431 cells), and their full-size layout was not tried.
``jm_dispatch`` (237,546 cells and 408 macros) and ``jm_pktbuf`` (174,987
cells and 576 macros) were put at the layout size before the full-size
layouts of ``jm_parse`` and ``jm_capdma`` had shown their run time, and were
not laid out at full size afterwards (section 5).

``jm_window`` and ``jm_tcam`` were laid out before the hold repair margin
was set (0 ps), ``jm_csr`` and ``jm_pktbuf`` with a margin of 20 ps, and the
others with the 5 ps of section 2.3. The router left no violation in any
unit. ``jm_verdict`` had 4,997 before
the pin access settings of section 2.3, and routes clean with them.

Each unit with a miss took thousands of hold buffers. The input minimum
delay of 50 ps is counted from the ideal clock edge, while the registers see
the clock 150 to 550 ps later through the clock tree. An input that reaches a
register through a few gates therefore needs that much delay at the fast
corner, and about twice as much at the slow corner. Repair puts it at the
register's D pin, which the long paths into that register share, and stops
at its buffer limit of 20 % of the instances. Before hold repair 4,612
endpoints of ``jm_verdict`` missed hold (worst -253 ps), 10,133 of
``jm_dispatch`` and 12,162 of ``jm_capdma``, and repair reached the limit in
each (52,773 buffers in ``jm_capdma``). The worst setup paths of
``jm_engine`` and ``jm_parse`` run from an input through 29 and 52 of these
buffers, and the worst hold paths of ``jm_capdma`` and ``jm_dispatch`` start
at inputs where repair stopped. The failing paths are listed in section 5.

The three long paths that drive RAM addresses across many tiles were laid
out at the layout size only, where they are shorter. At the layout size the packet buffer's
cell-list address drives 40 tiles of ``fakeram_512x8`` and meets setup at WC
by 431 ps. The link RAM of a dispatch slice is 2,048 bits at the layout size
and is built of flip-flops, so its path into 16 tiles does not arise there.
The flow cache's read set drives the 23 tiles of its tag and state RAMs and
meets setup at WC by 154 ps. Whether the three paths close at full size is
not known (section 5).

The checks of the netlists are listed in the table below. The reset check
starts the synthesized netlist from unknown state with every input at zero,
holds ``rst_n`` low for eight cycles, and requires every control output
(one-bit outputs and those named as handshakes or status) to be known in
reset and in the four cycles after it. The unit test is the unit's own
testbench from ``dv/unit``, run on the synthesized netlist.

===============  ==================  ==========================================
Unit             Reset from unknown  Unit test
===============  ==================  ==========================================
``jm_csr``       pass                pass
``jm_verdict``   pass                none in ``PNR_UNIT_TESTS``
``jm_window``    pass                none in ``PNR_UNIT_TESTS``
``jm_engine``    pass                none in ``PNR_UNIT_TESTS``
``jm_ingress``   pass                none in ``PNR_UNIT_TESTS``
``jm_parse``     pass                pass
``jm_capdma``    fail                none in ``PNR_UNIT_TESTS``
``jm_tcam``      fail                not run, the testbench runs the full size
``jm_dispatch``  pass                not run, the testbench runs the full size
``jm_pktbuf``    pass                not run, the testbench runs the full size
``jm_flowctx``   pass                not run, the testbench runs the full size
===============  ==================  ==========================================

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
4     ``jm_verdict`` setup at WC                   -46.3 ps, from
                                                   ``g_source[3].u_slice.out_valid_q``
                                                   into
                                                   ``g_source[4].u_slice.out_data_q[399]``
                                                   (14 cells, then 9 hold buffers of 755 ps
                                                   at the D pin). The first layout, with no
                                                   hold margin, met setup by 483.7 ps
                                                   and missed hold at BC by 1.2 ps at
                                                   ``wdata_in[37]`` of a
                                                   ``fakeregfile_128x64`` from
                                                   ``g_port[1].write_entry_q[229]`` (macro
                                                   hold time 50 ps). Two layouts
5     ``jm_engine`` setup at WC                    -40.6 ps, from input ``handoff[945]``
                                                   through 29 hold buffers (1,052 ps) and 20
                                                   other cells into
                                                   ``u_window.request_q[0][0]``. One layout
6     ``jm_parse`` setup at WC, hold at both       -58.4 ps, from input ``frame_end[690]``
      corners                                      through 52 hold buffers (1,772 ps) and 6
                                                   other cells into ``oldest_time[201]``.
                                                   Hold -2.1 ps (WC) and -5.0 ps (BC) from
                                                   ``g_port[2].u_parser.s2_header_q[625]``
                                                   to ``s3_header_q[625]`` (one inverter,
                                                   18 ps of clock skew). One layout
7     ``jm_capdma`` setup at WC, hold at both      -458.5 ps, from
      corners                                      ``u_source.u_event_arb.pointer_q[1]``
                                                   through 20 cells into
                                                   ``u_admit.lane[755]``, with 550 ps of
                                                   clock insertion and 52,773 hold buffers
                                                   in the unit. Hold -184.9 ps (WC) and
                                                   -133.6 ps (BC) from input
                                                   ``event_record[847]`` into
                                                   ``u_source.g_event[3].u_queue``
                                                   ``.g_flops.entry_q[0][79]``, where repair
                                                   stopped at its buffer limit. One layout
8     ``jm_flowctx`` hold at BC, at the layout     -3.0 ps, from
      size                                         ``g_slice[0].u_slice.u_data``
                                                   ``.d_wdata_q[635]`` to ``wdata_in`` of a
                                                   ``fakeregfile_128x64`` of the data RAM
                                                   (macro hold time 50 ps). One layout
9     ``jm_dispatch`` hold at both corners, at     -309.4 ps (WC) and -189.4 ps (BC), from
      the layout size                              input ``handoff_ready[0]`` into
                                                   ``g_engine[0].u_slot.out_data_q[430]``.
                                                   Repair stopped at its buffer limit (15,532
                                                   buffers for 10,133 endpoints). One layout
10    Hold at the inputs, the common cause of      The input minimum delay (50 ps) is
      items 4 to 7 and 9                           counted from the ideal clock edge, while
                                                   the registers see the clock 150 to 550 ps
                                                   later (section 4). Neither the
                                                   constraint nor the input stages were
                                                   changed
11    Equivalence of the routed ``jm_dispatch``    No answer from the check. At one engine
      at the layout size                           synthesis drops the register files of the
                                                   second descriptor copy, whose read data
                                                   nothing uses, and the reference keeps them
                                                   as boxes with no partner
12    Reset check of ``jm_tcam`` and               ``result_hit`` and ``m_host_wlast`` are
      ``jm_capdma``                                unknown in reset. Each is a data field
                                                   qualified by a valid and is driven by a
                                                   register with no reset
                                                   (``result_hit_q``, the head of the write
                                                   queue), the same RTL at both sizes
13    ``jm_tcam``, ``jm_flowctx``,                 Laid out at the layout size only
      ``jm_dispatch`` and ``jm_pktbuf`` not laid   (section 4), so the three long RAM
      out at full size                             address paths were not laid out at full
                                                   size. ``jm_dispatch`` and ``jm_pktbuf``
                                                   are smaller than a layout of about two
                                                   hours and should be tried at full size
14    Unit testbenches not run on the netlists     They run the full size only
      at the layout size
====  ===========================================  ==========================================
