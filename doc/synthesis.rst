==================================
Ulysses-ODECC Synthesis Results
==================================

1 Results
=========

The whole block (``uod_top``) is synthesized for ASAP7 at the slow corner
against a 2,500 ps clock (400 MHz). The table below gives the figures that
``make synth`` measured on the current RTL.

=================================  ========================
Figure                             Value
=================================  ========================
Cells                              202,280
Registers                          32,774
Area                               30,020.8 um\ :sup:`2`
Worst setup slack, clock ``clk``   +109.3 ps
Total negative setup slack         0 ps
=================================  ========================

The constraints (``syn/uod_top.sdc``) define one clock, so every timed path
falls in the single path group of ``clk``. This covers register to register
paths as well as paths from the inputs and to the outputs, whose external
delays are 30 % of the period. In the run before the last change of the
refresh engine the worst path ran from a bank's step state through the choice
of the next lane B request into ``mit_lb_prow``, at +67.6 ps.

2 Conditions
============

Slacks are setup slacks with ideal clocks and with wire loads estimated from
fan-out, before placement. Synthesis also estimates the slack after layout,
which was met by 12 ps in the same run. The routed slack of section 3 is far
larger, so this estimate is pessimistic for this block.

The libraries are the ASAP7 RVT standard cells at the SS corner (NLDM
Liberty of the AO, INVBUF, OA, SEQ and SIMPLE groups) and the platform's
register-file macros (32x46, 64x64 and 128x64). Arrays above 4,096 bits are
placed as these macros through ``rtl/lib/uod_ram_1r1w_macro.v``.

Note that small changes of the RTL moved the worst slack by more than 100 ps
in either direction while these figures were taken, because synthesis trades
spare time for area wherever a path has some. A later edit of any unit can
therefore bring a path back below zero, and ``make synth`` should be rerun
after every RTL change.

3 Layout
========

3.1 Results
-----------

The whole block is placed and routed in one piece by the router under the
stock OpenROAD-flow-scripts, from the netlist of ``make synth`` and with
``syn/config.mk`` and the same constraints. The flow times the routed design
at two corners of the ASAP7 libraries, WC (slow, SS) and BC (fast, FF), with
parasitics extracted from the routing. The table below gives the figures that
``make pnr`` measured on the current RTL.

=============================  ==============  ==============
Figure                         WC              BC
=============================  ==============  ==============
Cells, without fillers         231,924         231,924
Area                           32,189.2 um2    32,189.2 um2
Setup WNS                      +610.7 ps       +1,239.0 ps
Setup TNS                      0 ps            0 ps
Hold WNS                       +36.7 ps        +17.7 ps
Hold TNS                       0 ps            0 ps
Recovery WNS                   +1,165.4 ps     +1,830.1 ps
Removal WNS                    +226.9 ps       +108.7 ps
Unrouted nets                  0               0
Router DRC violations          0               0
=============================  ==============  ==============

Cells count every placed instance but fillers, so they include taps, tie
cells, the clock tree and the buffers of timing repair. The area is that of
the same cells and the four register-file macros. The WNS row gives the worst
slack, which is positive where every path is met. Recovery and removal are
the checks of the synchronized reset at the flops' asynchronous pins.

3.2 Pass Criteria
-----------------

``make pnr`` runs ``scripts/pnr_report.py`` after the flow, which prints the
table above and fails the target on any of the following:

- a negative setup, hold, recovery or removal slack at either corner,
- a net without routing, or a DRC violation left by the router,
- a port other than the clock without both a minimum and a maximum delay,
- a timing exception in ``syn/uod_top.sdc`` without a comment that gives its
  reason,
- a missing report, metric or corner, or a line that it cannot read.

The only exception is the false path from ``rst_n``, which reaches the
asynchronous clear of the reset synchronizer alone. The internal reset is
timed from the resizer after global placement on. Before that step the reset
net is not buffered, so the recovery and removal checks are cut during the
floorplan and global placement only (``syn/async_checks_off.tcl``), and the
floorplan takes the cut back before it writes its constraints.

3.3 Conditions
--------------

The core is sized for 40 % utilization and placed at a density of 0.60. The
register-file macros have one Liberty view only, at the typical corner, so
they are timed with the same figures at both corners. The fast corner's XOR2 and XNOR2 cells carry an
extra timing arc that the slow corner's cells lack, and the flow skips it with
a warning. The conditional arcs of both corners are timed as usual.

The run took 32 minutes on six threads of a shared machine, with a peak
memory of 3.6 GB in detailed routing. The netlist is the one of section 1,
which synthesis wrote in the same ``make pnr`` call.

4 Not Run
=========

The checks below are part of the release flow but were not run for the
figures of this document.

===============================  ===================================================
Check                            Status
===============================  ===================================================
Equivalence of netlist and RTL   not run
Gate-level simulation            not run
===============================  ===================================================
