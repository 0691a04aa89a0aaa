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
which was met by 12 ps in the same run, so the margin left for placement and
routing is small.

The libraries are the ASAP7 RVT standard cells at the SS corner (NLDM
Liberty of the AO, INVBUF, OA, SEQ and SIMPLE groups) and the platform's
register-file macros (32x46, 64x64 and 128x64). Arrays above 4,096 bits are
placed as these macros through ``rtl/lib/uod_ram_1r1w_macro.v``.

Note that small changes of the RTL moved the worst slack by more than 100 ps
in either direction while these figures were taken, because synthesis trades
spare time for area wherever a path has some. A later edit of any unit can
therefore bring a path back below zero, and ``make synth`` should be rerun
after every RTL change.

3 Not Run
=========

The checks below are part of the release flow but were not run for these
figures.

===============================  ===================================================
Check                            Status
===============================  ===================================================
Layout (``make pnr``)            not run on the block, so no routed setup slack,
                                 DRC or congestion figure exists
Hold at the fast corner          not timed, because synthesis times setup at the
                                 slow corner only
Equivalence of netlist and RTL   not run
Gate-level simulation            not run
===============================  ===================================================
