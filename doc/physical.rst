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
take ideal clocks and wires by fan-out, and nets that synthesis leaves to
placement for buffering drive their whole load from one small cell there. Every
negative group slack in the table but that of ``jm_ingress`` has such a stage
on its worst path, an x1 cell driving 15 to 48 loads for 180 to 1,460 ps. The
estimate is the figure that layout follows. The ``jm_ingress`` miss of 56 ps
is logic depth, an adder chain into ``seq_q``. An empty
group has no path.

================  =========  =========  ===========  ======  ========  =======  =======  =======  ======
Unit              Cells      Registers  Area (um2)   Macros  Estimate  in2reg   reg2reg  reg2out  in2out
================  =========  =========  ===========  ======  ========  =======  =======  =======  ======
``jm_csr``           47,892     11,819        8,170       0         1       51       64      869
``jm_verdict``       50,823     13,365       29,950      80        23      493      302    1,264
``jm_parse``        201,001     57,557      114,785     304        13      239       58      695
``jm_tcam``         632,882    119,313      101,862      32       180      828     -338      783
``jm_window``        18,516      3,835        4,835       8         8     -327      195      170
``jm_engine``       139,553     33,535       23,613      15         9      155     -340       -8     779
``jm_dispatch``     189,064     51,524      168,774     568      -679   -1,667   -1,571     -526    -774
``jm_ingress``       98,765     27,570       39,034     108         4      478      -56       98
``jm_capdma``       166,665     37,641       96,941     296         3     -214     -364      625
``jm_pktbuf``       132,622     19,725      810,712     768        34   -1,261      -80      795      22
``jm_flowctx``      476,427    126,082      277,432     508        28   -1,016   -2,515   -1,077     557
================  =========  =========  ===========  ======  ========  =======  =======  =======  ======

Each ``jm_engine`` contains its own ``jm_window``, and the block has four
engines.

The whole block was not synthesized as one design at full size, and this
was not attempted. At the proof size (``jm_top_proof``) it already has
615,289 cells and took 5 minutes and 4 GB, and at full size the units add up
to about 2.5 million cells, beyond the memory that this shared machine could
spare. The units are therefore synthesized one by one from the same file
list and constraints.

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
1     ``jm_dispatch`` misses 480 MHz in synthesis  Estimate -679 ps. The worst path is
                                                   combinational from ``bypass_valid`` to
                                                   ``bypass_ready`` across the slices.
2     Negative path-group slack at fan-out wires   See section 3. The estimate meets the
      on ``jm_tcam``, ``jm_window``,               clock on these units, by 3 to 180 ps.
      ``jm_engine``, ``jm_capdma``,
      ``jm_flowctx`` and ``jm_pktbuf``
3     ``jm_ingress`` adder path into ``seq_q``     -56 ps by ideal clocks, +4 ps by estimate
4     The block is not synthesized whole at full   Units are synthesized one by one
      size
5     ``jm_parse`` is not laid out                 Placement of 201,001 cells and 304 macros
                                                   had reached global placement after 17
                                                   minutes on two threads and was stopped
                                                   to stay within the run time
6     ``jm_verdict`` has no unit testbench         Only the reset check runs on its netlist
7     ``jm_verdict`` is not routed clean           4,997 router violations, 4,246 of them
                                                   M4 spacing. They lie just inside the pin
                                                   edge of the ``fakeregfile_128x64`` macros,
                                                   between the pins and the macro's M4
                                                   obstruction. Two layouts were run: with a
                                                   tie cell per pin (6,582 after five
                                                   iterations) and with the tie net left to
                                                   repair (4,997 after ten). Both were
                                                   stopped to stay within the run time
8     Equivalence of the routed ``jm_verdict``     No routed netlist (issue 7)
      and ``jm_parse`` not proved
====  ===========================================  ==========================================
