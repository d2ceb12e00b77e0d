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
``jm_parse``        161,943     45,765      114,870     376         1      407       78      556
``jm_tcam``         632,882    119,313      101,862      32       180      828     -338      783
``jm_window``        17,186      3,649        4,661       8        12     -186        4    1,079
``jm_engine``       110,384     25,745       20,471      19       110       56     -105      342     775
``jm_dispatch``     237,546     65,324      132,541     408         1      340   -1,385      560     145
``jm_ingress``      102,263     26,034       39,107     108        48      165     -223      411
``jm_capdma``       169,339     42,861       99,875     296         3      200     -189      689
``jm_flowctx``      486,018    127,744      254,770     852        59   -1,011   -2,374     -874     599
``jm_pktbuf``       174,987     30,894      784,262     576        44      723   -1,601      941     124
================  =========  =========  ===========  ======  ========  =======  =======  =======  ======

Each ``jm_engine`` contains its own ``jm_window``, and the block has four
engines. The eleven units took 8 minutes with three units at a time on two
threads each. The ``jm_dispatch`` row was measured again on its own by
``make build/pnr/synth/jm_dispatch/status`` and ``make synth-summary``.

Five of the worst plain paths were traced. In ``jm_capdma`` it is the
descriptor pick of the host writer, in ``jm_ingress`` the bank scheduler into
the write window, and in ``jm_verdict`` the slot decode into the valid bits,
an unbuffered fan-out of 28. In ``jm_pktbuf`` the worst path ends at the
cell-list table address, which drives 64 RAM tiles unbuffered, and its logic
arrives at 1,355 ps. In ``jm_dispatch`` the worst plain path ends at a
read address of a slice's link RAM, which drives 16 RAM tiles unbuffered, and
the estimate's worst path runs from ``retire`` through the retirement
arbitration to ``retire_ready``. The worst paths of ``jm_tcam``,
``jm_window``, ``jm_engine`` and ``jm_flowctx`` were not traced on the
current RTL.

The whole block was synthesized once as one design at full size, with three
threads. After 37 minutes it had left word-level optimization and was in bit
blasting at 16.6 GB of memory, and it was stopped so as not to exhaust the
machine's 24 GB. It did not finish, so the largest pieces synthesized whole
are the units above (``jm_tcam`` at 632,882 cells).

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
      nine units                                   clock on every unit, by 1 to 180 ps
2     ``jm_capdma``, ``jm_ingress`` and            -189, -223 and -19 ps by ideal clocks, +3,
      ``jm_verdict`` logic paths                   +48 and +32 ps by estimate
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
