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
Cells                              235,163
Registers                          37,680
Area                               34,888.9 um\ :sup:`2`
Worst setup slack, clock ``clk``   +141.8 ps
Total negative setup slack         0 ps
=================================  ========================

The constraints (``syn/uod_top.sdc``) define one clock, so every timed path
falls in the single path group of ``clk``. This covers register to register
paths as well as paths from the inputs and to the outputs, whose external
delays are 30 % of the period. The worst path starts at the registered
step threshold of the slot scheduler (``ref_step_threshold``), runs through
the admission compare and the choice of the admitted bank, and ends at the
slack register of a running job (``ref_job_slack`` of bank 7), which every
later admission reduces. The path into the lane A hit register of the
mitigation unit (``mit_a_track_hit``), from the lane B update valid of the
activation counter unit through the forwarding of that update, was the worst
of the first release 1.9 synthesis with +82.0 ps and has +182.1 ps here. The
worst path of release 1.8, from the step state of a mitigation bank through
the lane B pick into the lane B row register of the mitigation unit
(``mit_lb_prow``), had +111.3 ps and has +184.4 ps here.
The lane B arbiter, whose grant feeds that pick, now also ranks the march and
puts refresh first in the test period. The self-test unit is kept as a module
of its own and holds 4,627 cells. Its worst path, +226.6 ps, runs from the
step threshold of the slot scheduler (``ref_step_threshold``) through the
admission of a job and the march's bank grant, which answers in the cycle of
the request, into the march's row register (``bist.rpt``).
Release 1.7's worst path, from the counter field input of lane A
(``arr_a_cnt_rdata``) into the parity error counter, now has more slack, and
such paths have traded places before when the RTL changed (see below). The
lookup stage of the hard table, from the RAM's read data through the eight
entry decoders, the row compares and the spare priority into the mapped-row
registers, has a slack of +726.4 ps into ``row_nrr_prow_p4`` (section 7).
The worst path into the log, +497.6 ps, runs from the released soft rows of
the repair unit (``row_log_rel_rows``) through the retire compares of the
entries and the rank update into ``log_rank``, which ``make synth`` reports on
its own (``log.rpt``). Release 1.9 adds 1,210 registers and 9,993 cells to
release 1.8, 4,627 of the cells in the self-test unit. Release 1.8
added 403 registers and 2,003 cells to release 1.7, most of them the entry decoders and encoders of the hard table, its
write-back slot, the lost vector and the untrusted marks. Release 1.7 added
193 registers and 1,530 cells to release 1.6, and release 1.6 added 1,463
registers and 6,576 cells to release 1.5 (215,061 cells and 34,411
registers).

The first synthesis of the release 1.6 RTL missed the clock by 19.7 ps on
the lane B pick path of the mitigation unit, whose enables of the lane B
request register and the round-robin start took the neighbour region
compare. The request fields now load on every pick and the request bit alone
takes the compare. The release 1.7, 1.8 and 1.9 RTL met the clock at their
first synthesis.

2 Conditions
============

Slacks are setup slacks with ideal clocks and with wire loads estimated from
fan-out, before placement. Synthesis also estimates the slack after layout,
which ``make synth`` gave as met by 37 ps, on a path from the stage-5 bank of
the column lane unit (``rmw_bank_p5``) into the array write data of the
encoder (``arr_wr_data``). The routed slack of section 3 is far larger, so
this estimate is pessimistic for this block.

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
Cells, without fillers         270,460         270,460
Area                           37,526.4 um2    37,526.4 um2
Setup WNS                      +638.4 ps       +1,247.2 ps
Setup TNS                      0 ps            0 ps
Hold WNS                       +45.4 ps        +18.3 ps
Hold TNS                       0 ps            0 ps
Recovery WNS                   +1,202.9 ps     +1,867.8 ps
Removal WNS                    +245.9 ps       +120.6 ps
Unrouted nets                  0               0
Router DRC violations          0               0
=============================  ==============  ==============

Cells count every placed instance but fillers, so they include taps, tie
cells, the clock tree and the buffers of timing repair. The area is that of
the same cells and the five register-file macros of the hard table, whose
192-bit word takes five 32x46 macros (230 bits, the top 38 tied to zero). The WNS row gives the worst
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

The exceptions are the false path from ``rst_n``, which reaches the
asynchronous clear of the reset synchronizer alone, and the false path from
``temp_code``, which reaches the first flop of its synchronizer alone and
comes from the sensor's own oscillator. The internal reset is
timed from the resizer after global placement on. Before that step the reset
net is not buffered, so the recovery and removal checks are cut during the
floorplan and global placement only (``syn/async_checks_off.tcl``), and the
floorplan takes the cut back before it writes its constraints.

3.3 Conditions
--------------

The core is sized for 40 % utilization and placed at a density of 0.60. The
register-file macros have one Liberty view only, at the typical corner, so
they are timed with the same figures at both corners. The fast corner's XOR2
and XNOR2 cells carry an extra timing arc that the slow corner's cells lack,
and the flow skips it with a warning. The conditional arcs of both corners
are timed as usual.

The layout of release 1.9 passed at the first attempt on the current RTL,
on six threads of a machine that was also running simulations. ``make pnr``
measured 252.7 s in the flow's own stages after synthesis and 5 min 36 s for
the whole call, synthesis included.
Release 1.8's layout had given WC setup +418.8 ps and hold +38.6 ps on
258,634 cells. The kept checker modules are placed and routed with the rest
of the block. The netlist is the one of section 1, which synthesis wrote in
the same ``make pnr`` call.

4 Equivalence
=============

``make eqcheck`` proves two netlists equal to the RTL: the synthesized
netlist of ``make synth`` and the routed netlist of a layout run, whose path
is the make variable ``PNR_NETLIST``. The reference is written from the
synthesis file list, so the five register-file macros of the hard table are
black boxes on both sides and are compared at their pins. Each proof covers
the whole block in one job, guided by the inner stages that synthesis writes beside the
netlist. Only a proof passes. A difference, a proof left open and a budget
that runs out all fail the target.

The proof starts from a reset, with ``rst_n`` held low for four clocks, and
then compares every output and every macro pin on every later clock.
Registers are not paired one to one, so registers that synthesis merged or
removed are allowed for. The results are given in the table below.

==============================  =======  =============  ==========  ==========
Netlist                         Cells    Register bits  Result      Proof time
==============================  =======  =============  ==========  ==========
Synthesized                     235,163  37,680         equivalent  128 s
Routed                          270,460  37,680         equivalent  147 s
==============================  =======  =============  ==========  ==========

Both proofs ran on the release 1.9 RTL in the build folder of the layout of
section 3, on a machine that was running the regression at the same time,
with the job of ``make eqcheck`` (the proof script of ``tools/`` called on
each netlist in turn) and its budget of 3,600 s. The routed row gives
the cells of section 3.1, among them 5,931 tap and 2,622 end cells, which
are physical only and are not written to the netlist. The self-test unit is a kept module, like
the tree checkers and the entry decoders.

Registers that synthesis merged into equal ones or removed make the
reference hold 38,021 register bits, more than the netlists. Each proof compared
every output bit and every macro pin on every clock.

The checker's rule against pulses on clocks and clears is turned off. With
it on, an earlier run of the synthesized netlist ended without an answer,
because the output flop of the reset synchronizer has no partner of its own
in the reference. The proofs therefore say nothing about glitches on ``clk``
or on the asynchronous clears.

To check that the proof can fail, a copy of the synthesized netlist in which
the inverter that drives ``host_rvalid`` was swapped for a buffer was run
once through the same job outside the project. The checker answered not
equivalent (exit 1) after 408 s.

5 Gate-Level Simulation
=======================

``make gls`` runs the top-level tests named in ``GLS_TESTS`` on the
synthesized netlist in the simulator, one after another on the netlist of one
synthesis run. Each name must be a top-level test of the test list, and any
plusargs of its own follow the name. The list holds ``wrm_flip_example``,
``rw_stream``, ``x4_rw_stream+org_x4=1``, which runs the x4 test with the
strap plusarg, the checker test ``chk_selftest``, the log test
``log_full_rate``, the temperature tests ``temp_change_rule`` and
``temp_sensor``, the neighbor refresh test ``nrr_idle`` and the table test
``rtab_reload_map``, which reloads the hard table from the fuses and reaches
into no RAM of the block, and the self-test test ``bist_regs``, which runs
self-tests with stuck cells in the array model and reads the self-test
registers during and after them. Every run is judged by
the test runner's judge and must also print the count of cycles in which the
control outputs were checked. The target fails if any run fails, and
``build/gls/summary.txt`` gives the result of each. The netlist is compiled
with the platform's RVT cell models without timing, so the run is zero-delay.
Each flop starts at x, because no random start state is asked for. The
register-file macro is replaced by a behavioral testbench model written from
its Liberty pins (``dv/gls/fakeregfile_32x46.v``), whose read data turns
unknown after a clock without a read. The bound assertion checkers are left
out, as they name RTL internals. The fault pulse monitor and the forced-fault
tests (``chk_forced_faults`` and ``chk_sc1``) force and watch nets inside the
block, so ``UOD_GLS`` leaves them out too. The rest of the testbench and the
tests reach into no DUT internals and run unchanged. ``chk_selftest`` then
checks every CHK_FAULT read against the reference model's prediction and
against the count of failing checks in its own traffic. The pulse count of the
monitor is not compared on the netlist.

Every control output of the block (``host_rvalid``, ``arr_a_valid``,
``arr_b_valid``, ``arr_a_cnt_wvalid``, ``arr_b_cnt_wvalid``, ``arr_rd_en``,
``arr_wr_en``, ``alert``, ``fuse_load_req``, ``fuse_prog_req`` and
``reg_rvalid``) is sampled on every clock edge from the first one after reset
is released, and an x or z on any of them fails the test. The check runs in
every top-level test, on the RTL in ``make test`` and on the netlist here.
The gate-level runs are given in the table below.

==========================  ====  ======  ======
Test                        Seed  Result  Cycles
==========================  ====  ======  ======
``wrm_flip_example``        1     pass    9,202
``rw_stream``               1     pass    12,002
``x4_rw_stream`` (x4)       1     pass    10,251
``chk_selftest``            1     pass    9,883
``log_full_rate``           1     pass    6,321
``temp_change_rule``        1     pass    10,035
``temp_sensor``             1     pass    10,394
``nrr_idle``                1     pass    8,754
``rtab_reload_map``         1     pass    11,944
``bist_regs``               1     pass    12,701
==========================  ====  ======  ======

The table gives the runs on the netlist of the release 1.9 RTL, all in one
``make gls`` call. The control outputs were known in all 9,193, 11,993,
10,242, 9,874, 6,312, 10,026, 10,385, 8,745, 11,935 and 12,692 cycles after
reset. ``bist_regs`` checked 3,160 register reads against the reference
model and the specification on the netlist.
``rtab_reload_map`` checked the mappings of hard repairs programmed since
reset across a reload at the normal fuse rate on the netlist.
``nrr_idle`` checked the lane B activations of two directed steps, radius 1
and 2, against the model on the netlist. ``rw_stream`` measured 1.000 codewords per cycle and
``x4_rw_stream`` 1.000 bursts per cycle on the netlist, and ``chk_selftest``
checked 451 register reads and 194 host reads. ``log_full_rate`` logged
52 errant reads issued in 52 cycles and checked 465 register reads, the
scan of the log among them, against the model. ``temp_change_rule`` and
``temp_sensor`` checked 748 and 1,264 register reads, TEMP_STAT among them,
against the model, with the pin driven at random phases of the clock. The
``make gls`` call synthesized the block again and wrote a netlist identical
to the one laid out in section 3.

To check that ``chk_selftest`` can fail without the monitor, a copy of the
RTL whose CHK_FAULT count leaves out the read check's pulses was compiled with
``UOD_GLS`` and run once outside the project. The test failed with 30 errors,
among them CHK_FAULT reads that differed from the model.

To check that the control-output check can fail, a copy of the netlist whose
``host_rvalid`` flop loads x after reset was run once outside the project. The
test failed, and the check reported ``host_rvalid`` unknown from cycle 12.

6 Tree Checkers
===============

The write and read checkers (``u_chk_wr`` and ``u_chk_rd``, both
``uod_eccchk``) are kept as levels of hierarchy of their own, each built where
it stands with the ports of the RTL, and synthesis optimizes nothing across
those ports. In a fault-free design each compare is constant, so a flat build
would remove the checkers. ``make synth`` reads the netlist after the run and
fails when either instance is missing from ``uod_top`` or is not a module of
its own, or when its weighted XOR count is below 128.

A network of XOR cells that reduces the 136 codeword bits to the 8 syndrome
bits needs at least 136 - 8 = 128 reductions, even where rows share terms,
because a cell of k inputs joins at most k signals into one. XOR2 and XNOR2
cells count one each. The full adder's sum output is a three-input XNOR, and
synthesis builds most of each parity tree from it, so a full adder whose sum
output is used counts two. The library has no other XOR cell. XOR formed from
other cells is not counted, which can only make the check stricter. The count
also includes the XOR cells of the test inversion and of the compare, so it
shows that the trees are present and not that every row is whole.

The figures that ``make synth`` measured are given in the table below.

============  =========  =====  =====  =====  ==========  ============
Instance      Module     Cells  XOR2   XNOR2  Full adder  Weighted XOR
============  =========  =====  =====  =====  ==========  ============
``u_chk_wr``  base       500    91     69     140         440
``u_chk_rd``  variant    497    74     81     142         439
============  =========  =====  =====  =====  ==========  ============

The two instances came out unlike, so the netlist holds the module
``uod_eccchk`` for the write checker and a variant of it for the read
checker. Together they hold 997 cells. They held 1,031 cells in release
1.3, when the block had 203,636 cells.

The paths into the checkers are met with about 1 ns to spare. The worst
ends at the fault register of ``u_chk_wr`` with a slack of +1,061.3 ps and
the worst of ``u_chk_rd`` with +1,074.0 ps (``checkers.rpt``). Both start at ``CHK_TPOS`` in the
register unit and pass through the decode of the test position.

Sections 4 and 5 were run on the kept hierarchy: ``make eqcheck`` proved
the synthesized and the routed netlists equal to the RTL with the job
unchanged, and ``make gls`` ran the hierarchical netlist, ``chk_selftest``
included.

7 Hard Table Decoders
=====================

The eight entry decoders of the hard table (``uod_rtab_dec`` in
``u_row.u_tab``) are kept as modules of their own, like the tree checkers,
so that their cells can be counted on the netlist. ``make synth`` fails when
one is missing or has a weighted XOR count below 23, which is what the
parity of an entry's 24 stored bits alone needs. The decoders sit in the
lookup stage, between the RAM's read data and the row compares, and the
table below gives what ``make synth`` measured.

==========  =====  ============
Decoder     Cells  Weighted XOR
==========  =====  ============
entry 0     88     62
entry 1     90     61
entry 2     88     64
entry 3     86     63
entry 4     87     62
entry 5     84     64
entry 6     82     64
entry 7     89     62
all eight   694
==========  =====  ============

The report ``lookup.rpt`` gives the three worst paths into the mapped-row
registers of the lookup (``arr_a_prow``, ``row_nrr_prow_p4`` and
``row_ecs_map_prow``). The worst ends at ``row_nrr_prow_p4`` with a slack
of +726.4 ps. It starts at the read-enable register of the RAM wrapper, whose
hold mux selects the macro's read data, and runs through the decoder of
entry 6 (the parity and the syndrome in full adders, the position decode and
the correcting XOR), the 17-bit compare with the looked-up row, the priority
of the spares and the output mux. The same report on the release 1.7 RTL,
which compared the raw word, gave +1,512.9 ps, so the decode costs about
790 ps of the stage and the word is still read in cycle 2.
