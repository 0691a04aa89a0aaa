=================================
Ulysses-ODECC Top-Level Test Plan
=================================

1 Testbench
===========

The top-level testbench (``tb_top``) instantiates the block (``uod_top``)
with models of everything outside it and checks every transfer against one
transaction-level reference model. The model and the tests are written from
the Ulysses-ODECC Interface Specification and the localparam include files,
never from the RTL. The testbench is module-based SystemVerilog with tasks,
and the same sources run in the simulator and in Verilator.

1.1 Components
--------------

The testbench is built from the modules below.

=====================  ==========================================================
Module                 Role
=====================  ==========================================================
uod_host_bfm           host tasks of the requirements (act, pre, prea, rd, wr,
                       wrm, ref_ab, ref_sb, rfm, ecs_manual, regw, regr), one
                       driver process per lane, minimum spacing kept from the
                       model's rules, violation injection, back-off with RFM to
                       the banks in MIT_PEND
uod_array_model        sparse cells, counter fields, adjacency, bit-flip
                       injection, remapped-row map, lane and row-timing
                       assertions, true activation counts for the T+8 check
uod_fuse_model         serial image with random pauses, program handshake with
                       a delay, entries kept across resets
uod_alert_monitor      alert latency, hold time, back-off counts per episode
uod_ref_model          code, expected array contents, bank and slot state,
                       spacing rules, drops, violation flags and first-violation
                       latch, register file, repair mirror, cover points
uod_scoreboard         every read result, register read and lane A operation
                       compared with the model in its exact cycle
uod_known_monitor      valid, enable, request and alert outputs never x or z
                       from the first clock after reset is released
uod_chk_monitor        no fault pulse without an enabled checker test or a
                       forced fault, pulse counts against the model, forcing
                       of stuck bits at the datapath's documented force points
=====================  ==========================================================

1.2 Checking
------------

The host driver asks the model for the outcome of every command in the cycle
it is driven. The scoreboard then expects read data in cycle 5 and only
then, zero read outputs in every other cycle, each register read one cycle
after its request, and each executed row command on lane A in cycle 4 with
the mapped physical row. At the end of a test every codeword that the model
knows is compared with the array. Outputs must be quiet in reset.

The array model asserts that the two row lanes never address one bank in a
cycle, that column operations reach open banks only, that an ACT finds its
bank closed, and that lane B keeps the array's row timing (ACT to PRE 13, PRE
to ACT 7, REF to ACT 20 cycles). Lane A follows the host, so a test that
breaks host minima on purpose turns the lane A timing check off. Bound unit
checkers are compiled in as well.

A test passes when it prints ``TEST PASSED``. Any ``$error`` of a model, the
scoreboard or a test, an expected read that never returned, or a difference
between array and model fails it. The cycle watchdog (``+UOD_MAX_CYCLES``,
400,000 by default) ends a test with ``$fatal``. Measured targets are printed
as ``METRIC <name> <value>`` and cover points as ``COVER <name> <count>``.

Each test resets the block, writes REF_INIT for a short counter sweep and the
longest refresh interval in the first accepted cycle, and waits for STATUS
bit 0. Rows in tests lie inside the swept groups, because the counter fields
of other rows hold random power-up values.

1.3 Settled readings of the specification
-----------------------------------------

The specification leaves the points below open. The testbench settles them
as stated, and a change of the specification changes the testbench.

* The latency from a command to its violation flag is not given. VIOL and
  the first-violation latch are compared only from 6 cycles after a predicted
  violation, and tests wait 8 cycles before reading them.
* Whether a RD counts as earlier than a PRE of the same bank in its own cycle
  (tRTP) is not given. The same-cycle test checks only that both execute.
* When one command meets several drop conditions, which flags are set is not
  given. No test issues such a command.
* The array's open rows at a block reset are not specified. The array model
  closes them and commits their pending counter fields.
* A WRM within four cycles of a write to its codeword takes that write's
  merged data and poison state. The testbench takes these as they were
  before check-bit override and injection, which act on the written
  codeword after the check bits are computed.
* A repair reaches the log within a window (section 14.5 of the
  specification). The model marks the entries at the last cycle of the
  window and leaves their current bit out of the compare before then.
* The phase of the refresh timer is not given. The phase test finds the tick
  from the first change of REF_CREDIT and places its REFABs at least 60
  cycles from it.

2 Tests
=======

The tests below run from ``dv/tests/tests.list`` on fixed seeds. Tests of
ECS and repair are listed in section 2.2.

2.1 Datapath, registers, violations and mitigation
--------------------------------------------------

=====================  ==========================================================
Test                   Checks
=====================  ==========================================================
reset_init             fuse load then sweep of groups 0 to 63 and the spare group
                       of all banks exactly once, fields zero, init violation
                       before init done, fuse-loaded repairs live on lane A, a
                       second reset loads and sweeps again
reg_access             every address against the model, two patterns on every
                       writable register, staging of multi-byte registers, WO
                       and undefined addresses, W1C timing, one access a cycle
rw_single              write, read, masked write and read of one codeword
rw_stream              eight phases of 512 reads or full writes at one codeword
                       a cycle across bank groups while ACT and PRE run on the
                       row lane
rl_fixed               64 reads on random banks, data exactly RL after RD
reset_traffic          reset in mid-traffic, commands during reset ignored, the
                       first accepted cycle (R+2) takes a register write and
                       refuses a row command, array contents kept
wrm_flip_example       single flip planted, masked write, read of the merged and
                       corrected data, written-back codeword clean (40 trials)
wrm_double_poison      masked write onto flagged double errors, with masks that
                       keep bytes of both halves or of one half only: poison
                       written whenever a byte is kept, reads flagged and
                       unaltered, all-zero mask not poisoned, a further masked
                       write keeping the low half stays poisoned
wrm_gap_sweep          WR or WRM then WRM to the same codeword at gaps 1 to 8
                       with complementary masks, then 3,000 random writes to six
                       codewords at full rate
ecc_single_all         all 136 single-bit errors through the top, against the
                       single table
ecc_double_all         all 9,180 double-bit patterns through the top, against
                       the double table and the model
ecc_test_modes         bypass, check-bit override, one- and two-bit injection,
                       positions above 135, capture registers
inject_rearm           ECC_CTL armed again 1 to 10 cycles after a WR that takes
                       the previous arming, a second WR at 4 and 3 cycles
                       before, in and 40 cycles after the arming cycle, a
                       third WR 40 cycles later: ECC_CTL read in each cycle
                       from 1 to 10 cycles after the first WR but the arming
                       cycle, array words and ECC_CTL after the writes
                       drain. Two-bit injection with ECC_POS1 equal to
                       ECC_POS0 at data and check-bit positions flips one
                       bit. x8 and x4
wrm_test_modes         WR then WRM to the same codeword at gaps 1 to 8, both with
                       check-bit override, or the WR with one-bit or two-bit
                       injection (flagged and miscorrected pairs), with the
                       error bytes kept: array word, read outcome, then an ECS
                       pass and reads after it
random_traffic         3,000 random row operations (ACT, PRE, PREA, REFAB, REFSB)
                       with reads, full and masked writes on all banks, random
                       legal minima, one or two bit flips planted in recently
                       written codewords of closed banks, no violation expected
violations             each of the 16 minima one cycle early (flag, executed),
                       state and slot drops, slot edges, same-cycle row and
                       column commands, first-violation priority, refresh flag
refresh_credit         five pulled-in REFABs refresh every bank and the sixth
                       skips, the timer takes the credit from -5 to +5 without
                       the refresh flag and sets it at the next tick
ref_sel_readback       REF_SEL written twice 1 or 4 cycles apart over six bank
                       pairs of different pointers, REF_CREDIT and both bytes
                       of REF_PTR read 1 to 3 cycles after the second write
                       with T_REFI 200 and with the timer stopped
viol_refresh_clear     T_REFI 200 with every credit at +5, VIOL cleared from 2
                       cycles before to 40 cycles after an overflowing tick,
                       read 3 and 4 cycles after the clear and before the next
                       tick, also with the banks of one ba below +5 and with
                       no bank at +5
refresh_phases         T_REFI 1,160 and T_RFCAB 136 from reset, REFABs ending
                       just before the timer tick or starting just after it
                       (one run a phase), 4, 5 and 6 postponed and pulled-in:
                       refresh flag, credit, and the group that every bank
                       refreshes or skips
alert_rfm_bank5        the requirement's alert and RFM example on bank 5
hammer_t8              four-seed hammering on all 32 banks with a compliant
                       host, neighbours preset to T-1 in half the banks
mit_parity             parity error on a tracked row above T and on an untracked
                       row, ACT_PERRCNT, highest-first mitigation order
rfm_floor              RFM and ECSM at their floor length with radius 2, host ACT
                       to the bank in the first cycle after the slot
alert_two_banks        two banks alerting with overlapping back-off
t8_ecs_cursor          ECS position on a row at T+8, then ECSM, REFAB and RFM
backoff_violation      eight ACTs in one bank after the alert pass, the ninth is
                       flagged as a back-off violation and executed
=====================  ==========================================================

2.2 ECS and repair
------------------

The tests below use the same testbench and model.

=======================  ========================================================
Test                     Checks
=======================  ========================================================
ecs_auto_example         the requirement's automatic-pass example
ecs_wrm_example          flip, masked write, read, then a clean pass
ecs_manual               one codeword per ECSM, passes, clear, latched snapshot
ecs_visit_once           each codeword once per pass despite slot ends and
                         mitigation
ecs_refsb_only           a pass completed with REFSB slots only
ecs_pullin_burst         ECS in a burst of pulled-in refreshes
repair_soft_example      the requirement's soft repair example
repair_spare_aggressor   aggressors on spare rows at both ends of the region
repair_hard              hard repair through the program handshake, kept across
                         a reset
repair_full_tables       full tables, priorities, soft clear
repair_refused           requests during the fuse load and during a program
repair_open_row          repair of an open row, commit in the cycle of an ACT
repair_during_ecs        repairs during an automatic pass
repair_soft_twice        a row repaired twice opens its newest spare
repair_reg_next_cycle    repair registers read in the cycle after a write
ecs_read_starved         ECS reads starved by host reads for a whole REFSB slot,
                         position kept for the withdrawn reads
ecs_bypass_abort         bypass set while ECS reads, dropped codewords read again
                         and counted once in the pass
ecs_clear_at_pass_end    ECS_CMD clear in mid-row, and swept over 64 cycles
                         across a pass end, the clear wins in the cycle of the
                         pass end and restarts the tally of the row in progress
ecs_clear_mid_chunk      ECS_CMD clear swept over 16 steps of 3 cycles across an
                         automatic REFAB chunk, the clear restarts the row tally
                         in mid-row
repair_commit_act        host ACT to another bank swept over 16 cycles across a
                         hard repair commit, every repaired row opens its spare
=======================  ========================================================

2.3 Self-checking trees
-----------------------

The model predicts CHK_FAULT from the checks of the specification's section
5.6. For every host command it records the codeword that each check sees
(the write on the array lane, the decoder result of the array read) with its
expected syndrome, and applies the checker test by the CHK_TEST and CHK_TPOS
values of the check's cycle and any fault forced by the test. The monitor
``uod_chk_monitor`` asserts in every run of every test that no pulse occurs
unless the checker test of that check was enabled (by the register writes
seen on the port, from the cycle after the write) or a test has declared a
forced fault, and at the end of the run it compares the pulses seen with the
model's. The forced-fault tests run with the plusarg ``+UOD_CHK_FORCED``,
which leaves out the properties of the bound checkers that take the trees as
fault-free.

Faults are forced with single-bit force and release on the encoder check-bit
outputs, the decoder syndrome bits, the array write register and the result
bus. The result bus feeds the checker and the merge but not the read port,
so a stuck result bit does not change the read data of the model or of the
block. The x4 lines run with ``+org_x4=1``.

=======================  ========================================================
Test                     Checks
=======================  ========================================================
chk_forced_faults        stuck-at 0 and 1 on all 8 encoder check-bit outputs,
                         all 8 syndrome bits, all 136 array write register bits
                         and all 136 result bus bits (576 faults, no sample),
                         each followed by three accesses of which the first two
                         differ at the forced bit, CHK_FAULT read after each
                         access, and the first altering access reported with
                         the check's sticky bit and a count of one; release and
                         clear between faults; x8 and x4
chk_sc1                  design review case SC-1: in x4, a stuck result bit in
                         the known half of a codeword half-marked by a WR of the
                         other half, reported by the read check with
                         ``host_rue`` low; in both organizations, a stuck
                         syndrome bit that makes a correctable codeword
                         uncorrectable, and one that makes a clean codeword
                         miscorrected in a check bit, both reported
chk_selftest             each checker tested at bits 128 to 135 and at data bits
                         5 and 100 over mixed RD, WR and WRM traffic, the count
                         equal to the checked accesses, read data compared with
                         the model throughout, the enable cleared at 12 offsets
                         in mid-traffic with no pulse after the cycle the model
                         places last, bit 136 inverting nothing; x8 and x4
chk_no_false             no write-check pulse for writes under check-bit
                         override or injection (positions above 135 included),
                         also with the write test enabled, where one plain write
                         fails alone; no read-check pulse for reads under bypass
                         of clean, corrected and flagged codewords; none over a
                         whole automatic ECS pass (2^0 rows a bank) over planted
                         single, check-bit and double errors
chk_count                count saturated at 255 after 260 failed reads, four WR
                         and RD pairs whose checks fall in one cycle adding two
                         each, CHK_CMD clears in cycles t+4 to t+8 of a failing
                         RD in cycle t, the pulse of cycle t+6 surviving a clear
                         in its own cycle
chk_reset                reset in mid-traffic with both checker tests enabled,
                         CHK_TEST, CHK_TPOS and CHK_FAULT reading 0 in the first
                         accepted cycle, no pulse during init, and the first
                         column access after init checked
=======================  ========================================================

In ``make test`` each chk_forced_faults line reported all 576 faults on the
first access that the fault altered, in x8 and in x4: 16 of 16 encoder
check-bit faults, 16 of 16 syndrome faults, 272 of 272 array write register
faults and 272 of 272 result bus faults. The test prints these counts as
``METRIC`` lines.

3 Requirements Mapping
======================

3.1 Examples
------------

Each example of the requirements maps to the tests below.

==============================================================  =================================
Example                                                         Test
==============================================================  =================================
ECS_CTL AUTO, ECS_RTHR 4, one pass, snapshot registers          ecs_auto_example
Bank 5 activated until alert, rfm(5), victims at 1 and 2,       alert_rfm_bank5
counter reset, alert drops
Single flip, wrm, rd returns merged corrected data, next        wrm_flip_example, ecs_wrm_example
ECS pass finds the codeword clean
SPPR_ROW, act to the row, spare opens, neighbour refresh at     repair_soft_example
the spare's neighbours
==============================================================  =================================

3.2 Targets
-----------

Each target is measured by the test named, which prints the metric.

=====================================================  ===========================  ==========================
Target                                                 Test                         Metric
=====================================================  ===========================  ==========================
Reads and full writes at one codeword per cycle        rw_stream                    codewords_per_cycle
Read data 2 cycles after array data (RL 5)             rl_fixed                     rl
Masked write holds a codeword at most 8 cycles         wrm_gap_sweep                data checked at gaps 1-8
All 136 single-bit errors corrected                    ecc_single_all               single_corrected
At most 1,536 of 9,180 double patterns miscorrected    ecc_double_all               double_miscorrected
No row above T+8 before its victims are refreshed      hammer_t8, alert_two_banks,  max_over_T
                                                       mit_parity, t8_ecs_cursor
=====================================================  ===========================  ==========================

The T+8 check uses the array model's own counts. For each row and each
neighbour within the radius the model counts the row's activations since
that neighbour was last activated or refreshed, and the largest count in
reach must stay at or below T+8 after every ACT on either lane.

3.3 Invariants and corner cases
-------------------------------

Each invariant and corner case maps to the tests below.

==============================================================  ====================================
Invariant or corner case                                        Test
==============================================================  ====================================
A codeword matching no column is never altered on read          wrm_double_poison, ecc_double_all
(array compared with the model at the end of every test)
Not written back by ECS                                         ecs_auto_example, ecs_visit_once
Each ECS pass visits every codeword exactly once                ecs_visit_once, repair_during_ecs
No counter wraps or under-counts                                mit_parity, hammer_t8
Masked write onto a double error                                wrm_double_poison
Masked write after an overridden or injected write              wrm_test_modes
Aggressor repaired to a spare row                               repair_spare_aggressor,
                                                                repair_soft_example
Victim-refresh activations counted on the victims               alert_rfm_bank5, hammer_t8
Alerts on two banks with overlapping back-off                   alert_two_banks, hammer_t8
ECS in a burst of pulled-in refreshes                           ecs_pullin_burst
Reset in mid-traffic and access in the first cycle after        reset_traffic, reset_init
Start from random initial state                                 reset_init, random_traffic,
                                                                reset_traffic (the test list's
                                                                random-state lines, section 7)
==============================================================  ====================================

4 Design Review Findings
========================

Each finding of the design review maps to the tests below.

=====  ======================================================  ==========================================
Id     Case                                                    Test
=====  ======================================================  ==========================================
DR-1   WRM to a codeword written 1 to 6 cycles earlier         wrm_gap_sweep
DR-2   many-sided hammering with rows at T-1                   hammer_t8 (neighbours at T-1 in half the
                                                               banks), alert_two_banks
DR-3   row at T+8 opened again by ECS or the counter reset     t8_ecs_cursor
DR-4   parity error on a tracked row above T                   mit_parity
DR-5   REFsb-only host and an ECS pass                         ecs_refsb_only
DR-6   refresh credit at both timer phases                     refresh_phases, refresh_credit (credit
                                                               limits)
DR-7   pass counter across passes and clear                    ecs_manual
DR-8   RFM and ECSM at floor length with radius 2              rfm_floor
DR-9   ECS pacing accumulator                                  ECS unit testbench
=====  ======================================================  ==========================================

5 Cover Points
==============

Cover points are of two kinds. The cover properties of the bound checkers
are counted by Verilator (``--coverage-user``) in the coverage data of every
run, and the testbench cover points are counted by the reference model and
the alert monitor and printed at the end of every top-level test.
``make coverage-report`` lists every cover point of both kinds with its count,
the checker cover points over the Verilator runs and the testbench cover
points over the top-level runs in both simulators (section 12.3). It fails
when one is neither hit nor named with its reason in
``dv/cover_excluded.list``. The list is written to ``cover_points.txt`` in the
coverage folder.

5.1 Bound checkers
------------------

The checker cover properties are listed below. Each bound instance counts as
a cover point of its own, which gives 42: the ECS and transparency checkers
in the top level and in the ECS unit testbench (which holds two transparency
units), the row checker in the top level and in the row unit testbench, and
the masked-write and decoder checkers in the top level and in the datapath
unit testbench.

======================  ============  ===============================================
Cover property          Checker       Event
======================  ============  ===============================================
c_manual_job            uod_ecs_sva   ECSM job that reads one codeword
c_full_row              uod_ecs_sva   job that reads all 64 codewords of a row
c_read_withdrawn        uod_ecs_sva   read request withdrawn ungranted, no abort
c_bypass_abort          uod_ecs_sva   ECS result dropped under bypass
c_pass_end              uod_ecs_sva   end of an ECS pass
c_clear_mid_row         uod_ecs_sva   ECS_CMD clear on a result in mid-row, tally set
c_clear_meets_end       uod_trn_sva   ECS_CMD clear in the cycle of a pass end
c_row_taken             uod_trn_sva   row event followed by a live worst row
c_ram_rd_wr             uod_row_sva   row RAM read and written in one cycle
c_mark_both_to_lo       uod_rmw_sva   both halves unknown, low half marked
c_mark_both_to_hi       uod_rmw_sva   both halves unknown, high half marked
c_mark_both_to_both     uod_rmw_sva   both halves unknown, both marked
c_mark_both_to_none     uod_rmw_sva   both halves unknown, no mark written
c_mark_lo_to_lo         uod_rmw_sva   low half mark kept
c_mark_lo_to_none       uod_rmw_sva   low half mark cleared
c_mark_hi_to_hi         uod_rmw_sva   high half mark kept
c_mark_hi_to_none       uod_rmw_sva   high half mark cleared
c_mark_forwarded        uod_rmw_sva   mark taken from the write history
c_x4_halves_gap1        uod_rmw_sva   x4 writes to both halves of one codeword at
                                      gap 1
c_x4_half_outside_mark  uod_dec_sva   x4 read of a known half of an uncorrectable
                                      codeword
======================  ============  ===============================================

In the top level, ``c_bypass_abort``, ``c_clear_meets_end`` and
``c_ram_rd_wr`` are reached only by the tests ``ecs_bypass_abort``,
``ecs_clear_at_pass_end`` and ``repair_commit_act``, which were written for
them. ``c_read_withdrawn`` is reached by ``ecs_refsb_only`` and
``ecs_read_starved``, and ``c_clear_mid_row`` by ``ecs_clear_mid_chunk`` and
the ECS unit testbench. The datapath unit testbench reaches every cover point
of its own ``uod_rmw_sva`` and ``uod_dec_sva`` instances, and the x4 tests
of section 8 reach their top-level instances.

5.2 Testbench
-------------

The reference model and the alert monitor count the cover points below. The
model starts every one of them at zero, so every top-level test prints all of
them.

==========================================  ==============================================
Cover point                                 Event
==========================================  ==============================================
read_clean, read_corrected,                 decoder outcome of a host read
read_uncorrectable
read_bypass                                 host read with bypass set
wrm_after_write_gap_1 ... _8                WRM to a codeword written 1 to 8 cycles before
wrm_onto_corrected                          WRM whose old codeword had a single error
wrm_poison                                  WRM onto an uncorrectable codeword, bytes kept
wrm_full_mask_onto_uncorrectable            WRM with all-zero mask onto an uncorrectable
check_override_write                        write with the check-bit override
inject_one_bit, inject_two_bits             armed injection taken by a write
violation_class_0 ... _4                    each violation class predicted
slot_op_3 ... _6                            REFAB, REFSB, RFM and ECSM slots opened
prea_open_banks, prea_no_bank_open          PREA with and without open banks
act_spare_row                               host ACT mapped to a spare row
row_and_column_same_bank_same_cycle         row and column command to one bank in a cycle
reset_with_reads_in_flight                  reset while reads are outstanding
alert_rise, alert_fall                      alert edges
alert_two_banks_pending                     MIT_PEND read with two or more banks
backoff_limit_reached                       a bank reaching MIT_BOLIM ACTs in back-off
chk_write_fail, chk_read_fail               a predicted write or read check failure
chk_both_fail_one_cycle                     both checks failing in one cycle
chk_clear_with_pulse                        a pulse in the cycle of a CHK_CMD clear
chk_count_saturated                         a pulse with the count already at 255
chk_write_skipped                           a host write skipped by the write check
chk_test_write, chk_test_read               a check made with its checker test enabled
nrr_hot_before_step_pending                 rows of an NRR's bank turned hot by a lowering
                                            after the NRR and before its step, then the
                                            pending step
nrr_hot_before_step_directed                the same, then the directed step
==========================================  ==============================================

The monitor ``uod_chk_monitor`` adds cover properties for pulses under a
checker test and under a forced fault, for both pulses in one cycle, and for
a pulse in the cycle of a CHK_CMD write.

The refresh class (VIOL bit 5) has no cover point, because the model does
not predict it. The refresh timer sets it, and the tests ``violations`` and
``refresh_credit`` read it directly with the model's check of that bit
turned off.

6 Known Issues
==============

A test that fails on the RTL stays in the suite and is listed with its
reason in ``dv/tests/known_issues.list``. No test of the list is known to
fail at present.

7 Random Start State
====================

A test-list line marked ``random-state=<module>`` runs from random initial
values in both simulators. The main simulator randomizes the flops of the
named module only. Verilator has no option for one module, so the whole
model, testbench variables without an initial value included, starts from
values drawn from the test seed (built with ``--x-initial unique`` and run
with ``+verilator+rand+reset+2``). Lines without the mark start from zero in
Verilator.

The top-level testbench and the unit testbenches with such lines hold rst_n
high at time zero and pull it low before the first clock edge, so that every
flop sees the falling edge of the asynchronous reset in both simulators.
Before that edge each of these testbenches prints the flops behind one
output as ``start state: <name> <value>`` (host_rdata, and reg_rdata in the
command unit testbench). In Verilator, two seeds of a random-state line
print different values and a line without the mark prints zero. In the main
simulator the value is random only where the printed flops lie in the named
module, as in the top-level lines, and unknown elsewhere.

8 x4 Organization
=================

8.1 Testbench
-------------

The x4 tests use the testbench of section 1 with ``org_x4`` driven by the
test. The strap is set before reset and the test checks STATUS bit 4 after
init done. The host BFM moves 64-bit bursts for x4 reads, writes and masked
writes, and the reference model predicts half placement, the keep mask, the
marks with the fill of a half marked alone, forwarding with the mark and
``host_rue`` per half from the
Ulysses-ODECC Interface Specification, sections 4.4 and 5. Every test of
section 2 runs with the strap low, and its expected values follow the rules
of the current release. x8 masked writes follow the poison rule of release
1.0 (interface specification, section 5.5), so ``wrm_double_poison``,
``wrm_test_modes``, ``x8_wrm_clear_half`` and the x8 steps of ``x4_strap``
expect the whole codeword poisoned whenever a WRM keeps a byte of an
uncorrectable codeword, half marked or not. ``ecc_test_modes`` expects the
masked write under bypass to merge corrected data, as in release 1.1. In x4
a half marked alone holds the fill, so the x4 tests expect the fill from a
read of a marked half.

8.2 Tests
---------

The x4 tests are listed below. The tests whose names start with ``x8_`` run
with the strap low and cover the x8 side of the review findings.

=======================  ========================================================
Test                     Checks
=======================  ========================================================
x4_rw_stream             phases of x4 reads, writes and masked writes at one
                         burst a cycle across bank groups, with sequential
                         streams that write both halves of a codeword in
                         consecutive cycles (T_CCD_L_WR and T_CCD_M at 1)
x4_wrm_flip_example      single flip planted in either half, x4 WR or WRM of
                         one half, both halves read back merged and corrected,
                         written-back codeword clean
x4_ignored_bits          random ``host_wdata[127:64]`` and ``host_wmask[15:8]``
                         ignored in x4, ``host_rdata[127:64]`` zero, and
                         ``col[6]`` ignored with the strap low
x4_double_gap_sweep      x4 write of one half onto a double error, then of the
                         other half at gaps 1 to 8: mark and ``host_rue`` of
                         each half in between, codeword clean after both
x4_random_init           random array contents, a sequential x4 write pass over
                         both halves of every codeword in the tested rows, every
                         read clean and an ECS pass with ECS_UE 0
x8_wrm_clear_half        x8 WRM onto a double error or a marked codeword
                         keeping bytes of one half only, then a WRM that
                         replaces every byte of that half: both poisoned, an
                         all-zero mask or an x8 WR clean
x4_test_modes            check-bit override and one- and two-bit injection on
                         an x4 write, then a write of the other half at gaps 1
                         to 8, and the capture registers after reads of either
                         half
x4_bypass_merge          bypass set, single-bit error planted in the other half,
                         x4 write, bypass cleared, both halves read back
                         correct
x8_wrm_bypass_merge      bypass set, single-bit error planted, x8 WRM, bypass
                         cleared, merged data read back correct
x4_random_traffic        random row operations with x4 reads, writes and masked
                         writes on all banks, random legal minima, one or two
                         bit flips planted, no violation expected
x4_reset_traffic         reset in mid x4 traffic, commands during reset ignored,
                         strap captured again, first accepted cycle, array
                         contents kept
x4_strap                 pin changed before, in and after the capture cycle,
                         STATUS bit 4 read in the first and second cycle after
                         reset, organization switched by a reset, codewords and
                         marks written in one organization read in the other
x4_ecs_refsb             ECS pass with REFSB slots only under x4 write traffic,
                         marked codewords counted uncorrectable and never
                         written
x4_double_sweep          all 9,180 double-bit patterns planted on codewords
                         whose halves each differ from the fill in two or more
                         bits, both halves read: patterns read wrong with
                         ``host_rue`` low at most 1,536 and equal to the
                         miscorrected lines of the double table, then an x4
                         WR of either half and a read of the other: silent
                         reads exactly those the table predicts. Four lines,
                         by pattern range (``+sweep_first``, ``+sweep_count``)
x8_wrm_mark_alias        every double error whose syndrome is P_lo or P_hi, an
                         x8 WRM keeping the low or the high half whole: every
                         write-back poisoned with P, every read flagged
x4_fill_residual         a half written as the fill and a double error of its
                         mark syndrome outside it, and a half one bit from the
                         fill with the double error that restores it: the
                         half reads as the fill with ``host_rue``, the other
                         half returns the flipped bits unflagged, 3 and 7
                         such patterns for the low and the high half
x4_marked_half_read      x4 WR or WRM onto a double error: the other half
                         reads exactly the fill with ``host_rue`` high, the
                         written half its data, and a write of the marked half
                         clears the mark
=======================  ========================================================

8.3 Mapping
-----------

The x4 targets and the findings of the x4 review map to the tests below.

=====================================================  =========================  ===============================
Target or finding                                      Test                       Check
=====================================================  =========================  ===============================
One 64-bit burst per cycle, both halves of a           x4_rw_stream               metric bursts_per_cycle
codeword in consecutive cycles
RL 5 and WL 4 in x4                                    x4_rw_stream               read data checked in cycle 5
x4 write holds its codeword at most 8 cycles           x4_double_gap_sweep        data checked at gaps 1-8
Every x8 target and test with the strap low            tests of section 2         as in section 3
X4-1 per-half marks                                    x4_double_gap_sweep,       marks, rue per half, clean
                                                       x4_random_init,            codewords, ECS_UE 0
                                                       x8_wrm_clear_half,
                                                       x4_marked_half_read,
                                                       datapath unit testbench
x4 half reads of double-bit patterns, at most 1,536    x4_double_sweep            metric
wrong with ``host_rue`` low                                                       x4_double_silent_reads
HM-1 x8 WRM onto a double error aliasing a half mark   x8_wrm_mark_alias          metric
                                                                                  x8_mark_alias_poisoned
HM-2 limit of half marks on data holding the fill      x4_fill_residual           metrics
                                                                                  x4_fill_equal_silent_lo
                                                                                  and _hi
X4-1 mark syndromes and their pairwise rule            table script               run by ``make test``
X4-2 override and injection window                     x4_test_modes              gaps 1-8
X4-3 bypass merges corrected data                      x4_bypass_merge,           data after bypass is cleared
                                                       x8_wrm_bypass_merge
=====================================================  =========================  ===============================

8.4 Cover points
----------------

The reference model counts the x4 cover points below in the same way as
those of section 5.2, so every top-level test prints them.

======================================  ===================================================
Cover point                             Event
======================================  ===================================================
mark_<old>_to_<new>                     write whose old codeword had the unknown halves
                                        <old> and whose written mark is <new> (none, lo,
                                        hi or both), for all 16 pairs, of which the 7
                                        that the mark rule cannot give are excluded with
                                        their reason
x4_other_half_gap_1 ... _8              x4 write of one half, then of the other half of
                                        the same codeword 1 to 8 cycles later
x4_read_unmarked_half                   x4 read of a half outside the mark of a marked
                                        codeword
write_forwarded_mark                    write that takes a nonempty mark by forwarding
strap_change_after_capture              ``org_x4`` differing from the captured value after
                                        the capture cycle
======================================  ===================================================

9 Errant-Address Log
====================

9.1 Model
---------

The reference model keeps the 16 slots, the three counters and the entry
latch of the Ulysses-ODECC Interface Specification, section 14, and applies
events, array writes, clears and repairs in cycle order, in that order
within a cycle. Events of host reads and masked-write-path reads come from
the model's own decode, with no event at forwarding gaps 1 to 4. ECS reads
and ECS write-backs are taken from the array ports through the array model:
an array read that is not the cycle-2 read of a host command is an ECS read,
and an array write that is not a host write is an ECS write-back. Both take
the logical row that the repair mirror gives for the physical row open in
the bank. A masked write whose array read is followed within four cycles by
an ECS write-back of its codeword makes no event.

A soft or hard repair marks the entries of the row whose tag is the row's
new physical row. A release marks, for each row that a released soft entry
mapped, every entry whose tag is not a soft spare's (tag 0 or 0x10 to
0x17). The marks are applied at the end of the fourth cycle after the
register write for a soft repair or a release, and at the end of the second
cycle after the fuse acknowledge for a hard repair.

Host writes take check-bit override and injection in their encoder cycle
(cycle 5), from the register values written up to the cycle before, as in
section 5.4 of the specification.

9.2 Tests
---------

The log tests are listed below. The scan task ``log_scan`` reads LOG_EVENTS
and LOG_LOST, every slot through LOG_IDX and LOG_ENTRY in ascending byte
order, and the two counters again, and the scoreboard checks every byte
against the model. The edge tests (log_repair to log_reset) also keep an
expected log of their own, worked step by step from section 14 of the
specification, and compare both the block and the model with it at every
check. Tests marked x4 have a second line with ``+org_x4=1`` in the test
list.

=======================  ========================================================
Test                     Checks
=======================  ========================================================
log_full_rate            52 reads at one a cycle across bank groups over 40
                         codewords with single flips and four flagged pairs:
                         LOG_EVENTS 52, LOG_LOST 24, the last 16 addresses read
                         with ranks by recency, ue by syndrome. x4
log_occurrence           200 reads of one flip count once, a write-back and a
                         new flip count twice (x8 WRM, x4 WR, ECS write-back),
                         both x4 halves of one codeword count once, a half mark
                         is no event and P_lo without the fill is an
                         uncorrectable one, a masked write forwarded at gap 4
                         is no event, a write-back with the log disabled sets
                         the written bit, 258 flip and write-back rounds
                         saturate the count at 255. x4
log_scan_running         scan under full-rate errant traffic (both counters move),
                         a quiet scan equal to the model, a scan with the log
                         disabled (LOG_MISSED counts 160, no entry moves),
                         re-enable, a LOG_CMD clear under traffic
log_mission              flips in two rows, the worst row found in the log and
                         soft repaired, the row read clean on its spare, old
                         entries kept, an error on the spare logged with its
                         tag, and the release marking the normal row's entries
                         current 0. x4
log_timing               LOG_EVENTS read in every cycle around an event (changes
                         in cycle 7 of the read), LOG_CTL cleared in cycle 5 or 6
                         of the read, LOG_CMD written 0 to 2 cycles before the
                         event, counters in cycles 1 and 2 after a clear, and
                         LOG_ENTRY bytes 1 to 7 from the latch while a masked
                         write hits the entry. x4
log_repair               soft repair, release, hard repair and a second soft
                         repair of a logged row, each committed with the row
                         open: reads before the precharge hit the old physical
                         row's entry, the first error after the next ACT makes
                         an entry with the new tag. A release with a hard entry
                         live marks the entries of tag 0 and of the hard spare,
                         keeps the soft spare's entry current, and the error
                         left on the hard spare then makes a new entry
log_sources              host read (source 0), x8 and x4 masked writes and x4 WR
                         onto a flip (source 1) with the written bit set in the
                         event's cycle, an x8 WR as no event, a second masked
                         write onto a poisoned codeword forwarded at gaps 1 to
                         4 (no event) and read from the array at gap 5, an ECS
                         pass over row 0 (source 2) with write-backs. x4
log_nonevents            planted qualified half marks and a clean codeword as no
                         event, a mark written over a double error (the write is
                         an event, the reads are not), P_lo without the fill and
                         P as events, and reads under bypass logged by the
                         decoder's flags. x4
log_same_cycle           LOG_CMD clear 0 to 2 cycles around an event and a write
                         with no event in the cycle of the clear, LOG_CTL set and
                         cleared one cycle before, in and after an event, a
                         masked write's event and own write-back, a write
                         landing one cycle before and after a hit, LOG_IDX then
                         the low byte in the next cycle, and the entry latch
                         across an event. x8 only
log_reset                reset with entries present and errant reads in flight,
                         the empty log, LOG_CTL 1 and LOG_IDX 0 in the first
                         accepted cycle, a refused RD to a closed bank with no
                         event, and the first errant read after the reset
ecc_mode_offsets         ECC_CTL, ECC_CHK and ECC_POS0 written from 6 cycles
                         before to 1 cycle after a host write's cycle 0: the
                         write takes the new value from c-4 on, and an injection
                         that it does not take goes to the next write. x4
log_ecs_spare            one ECSM each, from a preset position, over a flip on
                         soft spare 8, on the hard spare of a fuse-programmed
                         repair and on a normal row: each entry has source 2,
                         the logical row and column and the tag of the row
                         read (0x18, 0x10 plus the hard entry, 0), with no
                         entry under another tag. A host read of a new flip
                         on each spare hits the ECS entry as a second
                         occurrence. x4
=======================  ========================================================

9.3 Mapping
-----------

The findings of the log review map to the tests below.

=====  ======================================================  ==========================================
Id     Case                                                    Test
=====  ======================================================  ==========================================
LG-1   count of occurrences, not reads                         log_occurrence
LG-2   scan while the log runs, and frozen by disabling it     log_scan_running
=====  ======================================================  ==========================================

9.4 Cover points
----------------

The reference model counts the log cover points below.

======================================  ===================================================
Cover point                             Event
======================================  ===================================================
log_hit, log_miss_empty, log_evict      event hitting an entry, filling an empty slot,
                                        replacing the entry of rank 15
log_count_saturated                     counted occurrence with the count at 255
log_written_set, log_written_cleared    written bit set by an array write, cleared by a
                                        counted occurrence
log_event_with_clear                    event in the cycle in which a clear empties the log
log_event_disabled                      event with LOG_CTL bit 0 low
log_retire                              entry marked current 0 by a soft or hard repair
                                        of its row
log_retire_release                      entry marked current 0 by a release of the soft
                                        entries
log_forwarded_no_event                  masked write whose array read found an error but
                                        which took its old data by forwarding
log_qmark_no_event                      x4 read of a qualified half mark
======================================  ===================================================

10 Temperature Scaling
======================

10.1 Model
----------

The reference model keeps the temperature path of the Ulysses-ODECC
Interface Specification, section 15, cycle by cycle: two synchronizer flops
on the pin, the 16-cycle filter on the decoded range, the range in use, the
product and candidate stages and the change rule, with the reset set held
in the pipeline until the registers reach it. It predicts every TEMP_STAT
read through the low-byte latch. The model takes ``alert`` from the pin but
cannot see MIT_PEND, so where a rise could apply within 12 cycles of an ACT
or a lowering it keeps both possible sets in force and leaves the fields in
which they differ unchecked. A cycle in which either row lane writes a
counter field is never quiet, and the model takes it so without doubt. The host BFM drives the pin at any phase of the
clock (``temp_set``), with a separate delay per bit (``temp_set_skewed``),
and for a stay of a given length (``temp_pulse``).

The bound tests measure activations with the array model's own counts and
compare them with T_eff + 8 and with the bounds of section 15.5 of the
specification, printed beside the measured maximum.

10.2 Tests
----------

The temperature tests are listed below.

=======================  ========================================================
Test                     Checks
=======================  ========================================================
temp_sensor              pin changes at random phases, steps of one range, jumps
                         of several ranges, three-bit changes skewed across an
                         edge so that S shows an intermediate code for one
                         cycle, stays of 0, 1, 5 and 15 cycles ignored, a stay
                         of 16 accepted, acceptance 16 cycles and the set in
                         force 19 cycles after S settles, a distinct T_eff for
                         every range
temp_forced              TEMP_CTL bit 7 on and off, also during a filter count,
                         with the low byte read in every cycle
temp_arith               TEMP_STAT T_eff and P for the worked examples of
                         section 15.2 and random MIT_THR, MIT_PTHR, radius and
                         scale, the set in force from cycle w+4 of each write
temp_change_rule         a lowering in mid-episode raises the alert in the cycle
                         after it is in force, a rise in an episode waits with
                         TEMP_STAT bit 3 set and applies in the cycle after the
                         first quiet cycle, the parity replacement takes the
                         T_eff in force
temp_same_cycle          writes of MIT_THR, MIT_PTHR, MIT_CTL and the scales in
                         the cycle of an acceptance, a waiting rise made
                         allowed in the cycle of a lowering
temp_reset               reset with the filter counting and with a rise waiting,
                         TEMP_STAT in the first cycles after reset, the pin
                         accepted again, an ACT in the first cycle after reset
                         refused, one line from a random start state
temp_bound_scales        T_eff + 8 under hammering of 4 rows in every one of
                         the 32 banks at scale 1 (the floor 10 + 4r) and
                         scale 7, radius 1 and 2, one scale a line
temp_lowering_worst      the 13-row lowering from 200 to 100 at radius 2 with 6
                         back-off ACTs onto untracked rows and 2 onto the 13th,
                         and its later episode; 12 entries below the old hot
                         threshold with 8 back-off ACTs onto new rows; maxima
                         against the bounds of section 15.5, the overflow flag
                         and count
temp_proactive           MIT_THR 64, radius 2, MIT_PTHR 56 at scale 7 and 3: a
                         row at P gets a proactive step in a REFAB slot with no
                         alert, a row at P - 1 none
temp_rise_hot_act        a rise back from T_eff 150 to 200, radius 1, decided
                         from 4 cycles before to 4 cycles after the count update
                         of a host ACT that takes a row to 149, hot under H 148
                         only, by TEMP_SCALE0 (seed 1) or MIT_THR (seed 2): up to
                         offset 0 the alert in the cycle after the update,
                         MIT_PEND showing the bank, the RFM step on the row,
                         MIT_PEND 0 in the cycles before the alert falls after
                         MIT_HOLD; at a positive offset no alert and no step;
                         the rise-waiting bit in every cycle from the decision
                         to the first quiet cycle, found from the alert and the
                         counter write-backs, and the set in force after it
                         (design review TS-5)
=======================  ========================================================

The unit testbench ``uod_temp_tb`` checks the unit against a model of its
own: every MIT_THR at every scale and radius, the worked examples, every
range on the pin, glitches of 1 to 15 cycles, the software range during a
filter count, the change rule with alert and pending work driven by the
bench, and reset in mid-filter and with a rise waiting. Its test
``rise_after_lowering`` lowers the hot threshold and raises it back 0 to 6
cycles after the lowering is in force, with a model of the mitigation unit
giving the alert and MIT_PEND, and fails when the threshold rises after a
cycle in which a tracked row was hot, or when no rise is decided in the
first cycle of a lowering with the alert low.

10.3 Mapping
------------

The findings of the temperature review map to the tests below.

=====  ======================================================  ==========================================
Id     Case                                                    Test
=====  ======================================================  ==========================================
TS-1   bound across a lowering, and what the overflow          temp_lowering_worst, temp_bound_scales
       count reports
TS-2   proactive window kept after scaling                     temp_proactive, temp_arith, uod_temp_tb
TS-3   rise decided in the first cycle of a lowering           uod_temp_tb rise_after_lowering
TS-5   rise decided in the cycle of a count update that        temp_rise_hot_act, uod_mit_tb
       makes a row hot under the old H only                    rise_hot_update
=====  ======================================================  ==========================================

10.4 Cover points
-----------------

The bound checker ``uod_temp_sva`` counts the cover points below, at the top
level and in the unit testbench.

======================================  ===================================================
Cover point                             Event
======================================  ===================================================
c_temp_filter_reject                    a range held by S for fewer than 16 cycles
c_temp_filter_accept                    a new range accepted
c_temp_forced_range                     the software range in use and different from the
                                        accepted one
c_temp_lower_applied                    a lower hot threshold put in force
c_temp_rise_waiting                     a higher candidate held back by alert or pending
                                        work
c_temp_rise_applied                     a waiting rise put in force in a quiet cycle
c_temp_rise_update                      a rise held only by a count update in its cycle
c_temp_floor_clamp                      a scaled MIT_THR below 10 + 4r raised to the floor
c_temp_window_kept                      a scaled window of 0 raised to 1
======================================  ===================================================

11 Neighbor Refresh
===================

11.1 Model
----------

The reference model treats NRR as a slot command of its bank with the checks
of RFM, a slot of T_NRR and the spacing of section 9.1 of the
specification, and it predicts T_NRR and the rows of a directed step on the
physical row that it maps for each NRR. It does not track pending work or the
request holders, so NRR_PEND, NRR_DROP and MIT_STAT bit 1 are checked by the
tests themselves against section 16.3 of the specification. Victim refreshes and counter values are
taken from the array model, which records every lane B activation with its
cycle, so a test can list the rows that a slot activated and compare them
with the victims that section 16.2 gives for the physical row.

11.2 Tests
----------

The neighbor refresh tests are listed below.

=======================  ========================================================
Test                     Checks
=======================  ========================================================
nrr_idle                 radius 1 and 2 in an idle bank: exactly the victims
                         activated inside the slot, the row's counter 1, its
                         table entry removed (a later RFM takes another row)
nrr_region_ends          logical rows 0 and 131,071 and spare rows 0 and 11, no
                         victim across either end of either region
nrr_repaired             soft and hard repairs, the spare's neighbours refreshed
                         and its counter 1, a repair commit in the NRR's cycle
                         and the cycle before
nrr_repair_held          a request held across a soft repair of its row runs on
                         the old physical row, a later NRR reaches the spare, a
                         held request in neither MIT_PEND nor the alert
nrr_errors               NRR to an open bank, inside an RFM slot and an NRR
                         slot, before init done, and earlier than tRP, with the
                         flags, the first violation and no activation
nrr_regs                 T_NRR reset, write and floor, NRR_PEND latch, NRR_DROP
                         and MIT_STAT bit 1
nrr_reset                reset alone with requests held in two banks and a
                         directed step running in a third, an NRR in the first
                         cycle after reset ends and in the first cycle in which
                         row commands are accepted
nrr_slot_closed          an NRR slot at the T_NRR floor beside a running RFM
                         step: either its own step in the slot, or no
                         activation, the bank in NRR_PEND and the row run by the
                         next REFAB
nrr_held_then_own        a request held behind pending work, the own row of a
                         later NRR run in its slot, the held request run in the
                         next REFAB (seed 1) or REFSB (seed 2) slot
nrr_drop                 drops only with pending work and a full holder, the
                         first bank recorded, the clear, no drop in an idle bank
nrr_rfm_held             an RFM with a request held mitigates the highest entry
                         and the request stays held
nrr_wave_long            T_NRR 600 and a victim one below hot: the victim becomes
                         pending work, is not served in the NRR slot, and the
                         row's counter stays 1
nrr_bound                many-sided hammering on all 32 banks with NRRs to random
                         rows interleaved, the maximum true count before the
                         victims are refreshed against T + 8, every NRR run,
                         held or dropped with its report
nrr_ecs_share            an automatic row-limited ECS pass under REFAB (seed 1)
                         or REFSB (seed 2) traffic with and without NRRs, ECS
                         slots and reads per serving slot
nrr_choice_lowering      a lowering of T_eff committed from 8 cycles before to
                         24 cycles after an NRR, with three tracked rows turning
                         hot: exactly one step in every slot, the pending step
                         with the row held (or dropped with the holder full)
                         when the rows were hot at the NRR, the directed step
                         when they turned hot after its first activation, the
                         alert in the cycle after the lower set is in force
held_nrr_ref_slot        a request held behind a hot row in banks 28, 31, 16,
                         21, 2, 5 and 7, run in the next REFSB at 136 or REFAB
                         at 136 and 164 with radius 1 and 2: exactly the
                         model's victims and the row on lane B inside the slot,
                         every covered bank refreshed, the row's counter 1 and
                         NRR_PEND clear (+held_slot and +held_radius run one
                         kind)
nrr_back_to_back         NRRs to two idle banks 1, 2 and 3 cycles apart over five
                         bank pairs: the first slot's directed step, the second
                         slot's whole step or none with its row held and run by
                         the next REFAB, no drop and no pending work, with the
                         bound checkers on
=======================  ========================================================

The mitigation unit testbench adds two tests for the step choice and the
table insertion that release 1.7 changed, and checks the rows that every
bank holds against its model after every test. A third, ``rise_hot_update``,
runs the temperature unit in the bench for the rise rule against a count
update.

=======================  ========================================================
Test                     Checks
=======================  ========================================================
nrr_choice               a host ACT whose count update makes a row hot between
                         the go and the choice of an NRR step (a bank with a
                         colder tracked row, an empty bank) and of a held step:
                         the hot row mitigated, the NRR row held, the held
                         request kept (design review NR-5)
lowering_insert          a lowering in force one cycle before, in and after the
                         count update that inserts a row into a table of 12
                         cold rows: no hot entry replaced, the overflow count,
                         the alert and pending bit, every hot row mitigated
                         (design review TS-4)
rise_hot_update          the temperature unit in the bench, a rise from H 146 to
                         196 decided 3 cycles before to 3 cycles after the count
                         update that takes a row to 150, of a host ACT on lane A
                         and of a proactive step's victim refresh on lane B: no
                         rise with a hot
                         entry or a hot count update, every waiting rise
                         applied at the end of each quiet cycle and only then,
                         MIT_PEND set by the cycle after the alert rises, the
                         row mitigated up to offset 0 and left cold after it
                         (design review TS-5)
=======================  ========================================================

11.3 Cover points
-----------------

The bound checkers of the command unit, the row mapping, the mitigation unit
and the scheduler hold the cover points of neighbor refresh listed below.

======================================  ===================================================
Cover point                             Event
======================================  ===================================================
c_nrr_accepted                          an NRR dispatched with its slot and lookup
c_nrr_drop_init                         an NRR dropped before init done
c_nrr_drop_slot                         an NRR dropped inside a slot of its bank
c_nrr_drop_state                        an NRR dropped with its bank open
c_nrr_soft, c_nrr_hard, c_nrr_normal    an NRR lookup hitting a soft entry, a hard entry,
                                        no entry
c_directed_nrr                          a directed step on an NRR's own row
c_request_held                          an NRR row put in the holder
c_request_dropped                       an NRR row dropped
c_directed_wave                         a victim of a directed step becoming hot
c_directed_spare                        a directed step on a spare-region row
c_nrr_closed                            an NRR slot ending without a step
c_held_refab, c_held_refsb              a held request run in a REFAB or a REFSB slot
======================================  ===================================================

12 Regression Runs
==================

12.1 Selection
--------------

``make test``, and so every CI run, runs every line of
``dv/tests/tests.list`` in the simulator and in Verilator. Verilator gives
the line and branch coverage and the hits of the cover properties of the
bound checkers. The Verilator model compiles the design and Verilator's
runtime at ``-O2`` and the testbench's own class, which holds the tests and
most of the generated code but little of the run time, at ``-O0``
(``dv/verilator.mk``). Each generated file is compiled on its own, which
keeps a compiler under 3 GB. With everything at ``-O0``, as in release 1.6,
the four longest top-level lines took 1,089 CPU seconds in Verilator, and
this model takes 256, with identical logs and coverage data. The whole list
then fits the CI time on two cores (section 12.4), so no line is left to the
simulator alone. Release 1.9 marks 32 lines so (section 12.5).

The word ``ci=simulator`` keeps a line out of the Verilator half of ``make
test``. ``make regress`` runs every line in both simulators whatever its
marks, and then the coverage report.

==================  ==================  ==================================  ====================
Target              Simulator           Verilator                           Report
==================  ==================  ==================================  ====================
``make test``       every line          every line not marked               none
                                        ``ci=simulator``
``make regress``    every line          every line                          coverage report
``make coverage``   none                every line                          coverage report
==================  ==================  ==================================  ====================

``make ci`` runs ``make test`` and then ``make coverage-report`` on its data.

12.2 Order
----------

The Verilator builds start first. The top-level build holds half of the
cores, at least one, and compiles with at least two jobs, because its runs
cannot start before it ends. Each unit build holds one core. Runs then start
as cores free up, in the order below.

1. Lines marked ``long``, Verilator runs ahead of simulator runs.
2. The other lines, Verilator runs ahead of simulator runs.
3. Within each group, the order of the list.

The mark states the expected length in the list itself, so the order never
depends on the log of an earlier run. A line is marked ``long`` when its
Verilator run is among the longest of the list.

12.3 Cover points of both simulators
------------------------------------

The test runner writes ``runs.tsv`` in the tests folder of the build, one
row for each run with its simulator, result and log. The coverage report
reads the testbench cover points from the log of every top-level run in it
and adds them up over both simulators, so a line run in the simulator alone
would still count. The checker cover points come from the
Verilator coverage data only. A top-level log without a cover report, or a
Verilator run without its coverage data, fails the report unless the line is
a known issue.

12.4 Wall time
--------------

The table below gives the wall time of each step of ``bash .ci/run`` on a
clean clone with an empty HOME, before and after the changes of release
1.7. The runs after were made on the release 1.7 tree, one pinned to two
cores of an 8-core machine (``taskset``, so that ``nproc`` and the runner
saw two), the other on all eight, each while no other test work ran on its
cores. Every run started with the Python packages already installed, so the
installation took about a second.

=========================  ==================  ==============  ===============  ===============
Step                       2 cores before      2 cores after   8 cores before   8 cores after
=========================  ==================  ==============  ===============  ===============
``make lint``              13 s                15 s            not recorded     14 s
``make test``              stopped, see below  2,349 s         not recorded     761 s
``make coverage-report``   not reached         1 s             not recorded     2 s
``make elab``              not reached         under 1 s       not recorded     under 1 s
``make formal``            not reached         157 s           not recorded     152 s
``make mutants``           not reached         166 s           not recorded     80 s
``bash .ci/run``           over 3 hours        2,689 s         3,176 s          1,011 s
                           (estimate)          (44.8 min)      (52.9 min)       (16.9 min)
=========================  ==================  ==============  ===============  ===============

Before, on eight cores, the CI run that landed release 1.6 passed in
3,176 s, and a later clean-clone run of the same tree failed after 65
minutes in ``make test``, in which the top-level Verilator build had taken
16 minutes, the simulator's runs 11 minutes and the Verilator runs 53
minutes, with ``hammer_t8`` over the 900 s limit of a run. Neither run
recorded the time of each step.

Before, on two cores, ``make test`` was stopped after 1,175 s, when the
kernel ended the compiler of the top-level Verilator build for lack of
memory. That build compiled all 285 MB of generated C++ as one translation
unit, and other work on the machine held memory at the same time. The
simulator's runs of all 171 lines had taken 1,036 s and the Verilator runs of
the unit benches 368 s, one after another. The Verilator runs of the
top-level lines did not run. On eight cores they had taken 53 minutes, so on
two cores they alone would take more than three hours, which is the estimate
in the table.

After, on two cores, ``make test`` ran 358 runs (179 lines in each
simulator) and all passed, and so did the same runs on eight cores. The unit bench builds and the top-level build
took the first 18 minutes, because the top-level build holds one of the two
cores and the unit builds share the other. The longest runs were
``hammer_t8`` at 104 s in Verilator and ``temp_bound_scales`` at 13 s in the
simulator, far below the 900 s limit of a run. ``make formal`` runs its jobs
one after another with two engines each, so it takes as long on eight cores
as on two.

12.5 Lines left to the simulator in CI
--------------------------------------

Release 1.9 added 25 top-level lines, among them the self-test's long
runs, and its CI on two cores took 103 minutes for ``make lint``, ``make
test`` and ``make coverage-report`` alone, on the tree before the changes
below (a clean clone pinned to two cores, as in section 12.4). Two changes
bring it back within the limit of 120 minutes with margin.

The Verilator models are built with ``--unroll-count 4``, so that loops of
more than four passes stay loops. With the default of 64, the unrolling of
the testbench's loops took the top-level model to 15 GB, its conversion to
810 s and its C++ to 746 MB, compiled in 1,323 s on two cores. With 4 the
model needs 9.4 GB, its conversion 255 s and its C++ 173 MB, compiled in
426 s, on a machine that was running other simulations at the same time.
The top-level runs take about a fifth longer (``hammer_t8`` 173 s instead
of 139 s, ``temp_bound_scales`` 130 s instead of 106 s), and
``bist_stuck_table`` took 322 s with both.

The 32 lines below are marked ``ci=simulator``. They are the longest
Verilator runs of the list whose checker cover points the other lines'
Verilator runs also reach: with the coverage data of a full run, every
checker cover point hit by the whole list is still hit without them, and
they alone reach 1 of 1,430 line points and 5 of 2,478 branch points. CI
still runs each of them in the simulator, and ``make regress`` runs them in
both. The times are those of their Verilator runs in ``make test``, on the
two-core run above for the lines of earlier releases and on a four-job run
of the self-test lines.

=========================  =====  ====  ===================================  =======
Test                       Seed   Org   Plusargs                             Seconds
=========================  =====  ====  ===================================  =======
bist_abort_repair          1      x4                                           360.6
bist_stuck_table           1      x8                                           322.2
bist_stuck_table           1      x4                                           320.8
bist_random_stuck          2      x8                                           172.3
bist_random_stuck          1      x8                                           170.9
hammer_t8                  1      x8                                           139.3
hammer_t8                  2      x8                                           138.4
bist_throughput            1      x8                                           124.7
rtab_ecs_lost              2      x8    +ecs_part=scrub                        112.8
temp_bound_scales          2      x8    +radius=2 +scale_phase=0               106.0
temp_bound_scales          4      x8    +radius=2 +scale_phase=1               105.9
temp_bound_scales          3      x8    +radius=1 +scale_phase=1               105.9
rtab_ecs_lost              1      x8    +ecs_part=reload                       101.6
rtab_ecs_lost              3      x8    +ecs_part=refsb                         93.6
temp_bound_scales          1      x8    +radius=1 +scale_phase=0                87.4
rtab_random_flips          1      x8                                            71.3
chk_forced_faults          1      x4    +UOD_CHK_FORCED                         71.2
rtab_random_flips          2      x8                                            70.7
refresh_phases             1      x8    +refresh_phase=after                    70.1
refresh_phases             2      x8    +refresh_phase=before                   67.9
rtab_random_flips          3      x4                                            67.8
bist_repair_period         1      x8                                            63.4
rtab_code_table            1      x8    +code_first=0 +code_count=1             58.4
bist_waves                 1      x8                                            55.3
rtab_code_table            7      x8    +code_first=6 +code_count=1             54.8
rtab_code_table            3      x8    +code_first=2 +code_count=1             54.6
rtab_code_table            2      x8    +code_first=1 +code_count=1             53.9
rtab_code_table            4      x8    +code_first=3 +code_count=1             53.3
rtab_code_table            8      x8    +code_first=7 +code_count=1             53.1
rtab_scrub_sweep           1      x8                                            52.9
rtab_code_table            5      x8    +code_first=4 +code_count=1             52.7
rtab_code_table            6      x8    +code_first=5 +code_count=1             51.1
=========================  =====  ====  ===================================  =======

The marked lines took 3,485 s of Verilator runs in all.

With both changes, ``bash .ci/run`` on a clean clone with an empty HOME
passed in 70.4 minutes (4,221 s) pinned to two cores of an eight-core
machine, and in 27.4 minutes (1,643 s) on all eight, with 472 runs (252
lines in the simulator, 220 in Verilator). The top-level Verilator build
took 705 s of the two-core run. The 32 marked lines then passed in
Verilator as well, in a ``make test`` of their own list on the eight-core
run's build.

13 Protected Hard Table
=======================

13.1 Model
----------

The reference model keeps the word that the hard table RAM holds for every
bank. Every load writes all 32 words from the fuse image with the entry code
of section 13.1 of the specification, which the model computes on its own,
and a hard repair commit writes the word of its own read with the new entry.
Flips and whole words planted through the RAM backdoor of the testbench
(``rtab_flip``, ``rtab_flip_word_bit``, ``rtab_write``) reach the model in
the same call. Each lookup of a row command decodes the word in cycle 2,
ignores uncorrectable entries when it maps the row, counts a corrected read
in cycle 3 and takes the corrected word as written back, or marks the bank
lost from cycle 4. The detecting ACT opens its row and marks it untrusted
for column commands from cycle 3 until its PRE or PREA. A reload is
predicted from the write of RTAB_CMD bit 0 to the load end, which the model
takes from the fuse model as three cycles after the edge at which the last
bit is sent. The model also checks that ``fuse_load_req`` rises exactly in
cycle w+3 of a reload.

The table scrub and the ECS lookups read the table in cycles that the
specification bounds but does not give. A planted error in a word is
therefore a finding that can happen from the next cycle on while the scrub
or ECS runs, that has happened within 9,216 cycles while the scrub is
enabled, and that can no longer happen once the word is rewritten, a reload
starts, or both readers are off. RTAB_LOST, RTAB_FLOST, RTAB_STAT and
RTAB_CECNT are compared only where every allowed order gives the same
value. A background finding of a correctable word counts once, or up to
three times when its word found the write-back slot full. The testbench
task ``rtab_sync`` reads RTAB_LOST and the RAM and resolves the findings
that they show, and ``rtab_check_regs`` checks RTAB_CECNT against its whole
allowed range. The model fails a test that sends an ACT, NRR or hard repair
to a bank whose outcome still depends on an unresolved finding. Tests that
need exact counts turn the scrub off and keep ECS off.

The readings below settle points that the specification leaves open.

* A RTAB_CMD clear is a command, which reaches the table in the cycle after
  its write. A read of RTAB_CECNT or RTAB_STAT bit 0 in that cycle is not
  compared.
* A read of RTAB_STAT bit 1 in the load end cycle is not compared. From the
  next cycle it reads clear.
* During a reload every bank counts as lost. RTAB_LOST, RTAB_STAT bit 2 and
  RPR_STAT bit 2 are not compared from cycle w+1 to the load end.
* RPR_HARD of a bank with an uncorrectable entry is not compared.
* A hard repair whose own word read finds an uncorrectable entry marks the
  bank lost and is refused with RPR_STAT bit 1.
* The detecting ACT itself sets no violation flag.

13.2 Tests
----------

The table tests are listed below. The code table is split by entry over
eight runs (``+code_first`` and ``+code_count``), one entry position each, to
keep each run short.

======================  ==========================================================
Test                    Checks
======================  ==========================================================
rtab_code_table         all 24 single and 276 double flips of one entry in each
                        of the 8 entry positions, up to 32 bank words at a time:
                        the row of the flipped entry and of another entry on
                        lane A, RD data of the opened row, RTAB_CECNT (one for
                        each single flip), RTAB_STAT, the written-back word,
                        RTAB_LOST of every
                        flipped bank, RTAB_FLOST, the second ACT refused with
                        the table flag and the reload that brings every bank
                        back. The counts are printed.
rtab_act_double         a double flip found by an ACT's own lookup (design review
                        RT-1): column commands 1 to 6 cycles after it with tRCD
                        at its floor (1 and 2 executed with the spacing flag, 3
                        and more dropped with the table flag and no rvalid), a
                        reload with the row open leaving the mark, the PRE, a
                        REFAB and a REFSB refreshing the bank, an RFM step, a
                        later ACT refused, and the spare after a reload
rtab_reset_slow_fuse    random table RAM before and during reset and a fuse that
                        sends one bit every 4 cycles (design review RT-2): no
                        bank lost, RTAB_CECNT and RTAB_STAT 0 after the load
                        and after a scrub round, every word as the fuse image
                        gives it, repaired and unrepaired rows served, on two
                        seeds and on a third from a random start state of the
                        RAM wrappers
rtab_reload_traffic     a reload at one fuse bit every 4 cycles under REFAB,
                        REFSB and RFM traffic (design review RT-3): an ACT in the
                        write's cycle served with the old table, one in the next
                        cycle dropped, RTAB_STAT bit 1 in cycles w+1 and w+2,
                        ACTs and soft repairs refused during the load, ACTs in
                        every cycle across the load end, the lost vector and
                        RTAB_FLOST clear, the new mapping, soft entries kept,
                        every REF executed and no refresh flag
rtab_regs               RTAB_CTL reset and RW, a flip left alone for a scrub
                        round with bit 0 clear and found, counted and written
                        back within a round once it is set, a double flip found
                        by the scrub, RTAB_CMD reading 0, RTAB_CECNT
                        saturating at 255 after 300 corrected reads, the clear
                        and its same-cycle rule, RTAB_LOST latched by its low
                        byte, RTAB_FLOST with two banks lost in either order, a
                        hard repair of a lost bank refused, reloads refused
                        during a hard repair and during a reload, a hard repair
                        refused during a reload
rtab_nrr_lost           an NRR whose own lookup finds a double flip: with pending
                        work the pending step runs, the row is dropped with
                        MIT_STAT bit 1 and NRR_DROP and the held request stays;
                        with no pending work, with and without a held request,
                        no lane B activation and the drop reported; a later NRR
                        refused with the table flag
rtab_reload_map         hard repairs made since reset and a soft entry over a
                        fuse entry, then a reload at the normal fuse rate: an ACT
                        refused during it and every mapping unchanged after it,
                        RPR_HARD, RTAB_STAT, RTAB_CECNT and RTAB_LOST. It uses no
                        RAM backdoor and runs on the synthesized netlist.
======================  ==========================================================

The race, scrub, random and reset tests of the table are listed below. They
take their expected values from the reference model, and where the model
only bounds an outcome (the cycle of a scrub read or of an ECS lookup), from
the specification's rule applied in the test.

======================  ==========================================================
Test                    Checks
======================  ==========================================================
rtab_scrub_sweep        a single flip in a word that no command touches written
                        back within one scrub sweep, with RTAB_CECNT 1 and the
                        write-back bit low; flips in neighbouring words written
                        back 256 cycles apart; flips in two entries of one word
                        counted once; with the scrub disabled a flip kept for
                        two sweeps and written back once it is enabled again; a
                        double flip found by the scrub marking its bank lost and
                        never written, until a reload
rtab_wb_commit_race     a correctable flip in a bank's word read by an ACT
                        lookup one cycle before the commit of a hard repair of
                        that bank, in it and in the two cycles after it (design
                        review RT-5), and by the scrub's read at -1, 0 and +1
                        (``+race_source=scrub``): the repair survives, the word
                        holds the new entry with clean check bits, RTAB_CECNT
                        rises by one a race and no bank is lost, and the
                        repaired rows open their spares after a scrub sweep and
                        after a reload
rtab_ecs_lost           a reload and a scrub read of a double flip swept over
                        every offset around the lookup of an ECSM, a reload and
                        a bank found lost by a queued host lookup meeting an ECS
                        lookup held off the port in a REFSB slot, and an ECS
                        lookup that finds its own bank lost (design review
                        RT-4): each chunk served or not, consistently by offset,
                        an unserved one leaving ECS_POS unchanged, and a whole
                        row-limited pass in REFAB slots with a reload, a lost
                        bank and the scrub running that reads every codeword
                        once with ECS_EC and ECS_UE as planted, one line a part
                        (``+ecs_part=``)
rtab_random_flips       random row, column, refresh, RFM, ECSM and register
                        traffic on four banks with single and double table
                        flips and reloads, and a second phase with the scrub and
                        ECS off in which ACTs find double flips of their own
                        banks: every read, drop and lane A operation as the
                        model predicts, the T+8 bound, and a row-limited ECS
                        pass that visits every codeword once; two x8 seeds and
                        one x4
rtab_reset_reload       reset after 13, 2,305 and 4,606 fuse bits of a reload:
                        the next load runs all 4,608 bits, every word equals the
                        fuse image, the table registers read 0 and repaired rows
                        open their spares; in the first accepted cycle a
                        register read returns RTAB_STAT 0 and a row command is
                        refused by init
rtab_reset_scrub        reset in cycles 2 to 5 of an ACT whose lookup corrects
                        its word (the write-back pending before cycle 4 and
                        landed after it), and reset with a scrub read waiting
                        behind ACT lookups: after each reset the word is
                        rewritten by the load, the slot is empty and the count
                        is 0, and the first accepted cycle is checked as in
                        rtab_reset_reload
======================  ==========================================================

The unit benches add the tests below. ``uod_rtab_tb`` (test ``rtab_unit``)
runs all 24 single and 276 double flips of random entries through the RAM
model and the entry decoder, and encodes and decodes every one of the 2^18
data words, against the code table of the specification computed in the
bench. ``uod_row_tb`` test ``row_tab`` checks the row unit's table status
against a cycle model of the reads on the RAM port and the planted flips,
and every RAM write against the bench's own encoder, the commit race with
the read in each of its three cycles included. ``uod_cmd_tb`` test ``rtab``
covers the refusals, the untrusted mark at gaps 1 to 6, PRE and PREA, and
the table class in the first-violation latch. ``uod_ecs_tb`` covers the
not-served answer and the block, and ``uod_mit_tb`` test ``nrr_lost`` the
NRR whose lookup found the table uncorrectable.

13.3 Cover points
-----------------

The reference model counts the cover points below. The race tests add 13
more, counted by the model as well: ``rtab_race_commit_read_before``,
``_same`` and ``_after``, ``rtab_race_scrub_two_entries``,
``rtab_race_scrub_disabled_held``, ``rtab_race_scrub_double``,
``rtab_race_reset_in_reload``, ``rtab_race_reset_wb_waiting``,
``rtab_race_reset_scrub_waiting``, ``rtab_race_ecs_served``,
``rtab_race_ecs_not_served``, ``rtab_race_random_lost`` and
``rtab_race_random_corrected``. Each is counted only where its test showed the
race happening.

==========================  ======================================================
Cover point                 Event
==========================  ======================================================
rtab_flip_planted           a flip planted in the table RAM
rtab_corrected_read         a lookup or repair read with a corrected entry
rtab_read_uncorrectable     a lookup or repair read that marks its bank lost
rtab_act_detecting          an ACT whose own lookup marks its bank lost
rtab_act_refused_lost       an ACT dropped because its bank is lost
rtab_act_refused_reload     an ACT dropped during a reload
rtab_col_untrusted          a column command dropped at an untrusted row
rtab_col_early_executed     a column command 1 or 2 cycles after a detecting ACT
rtab_pre_clears_untrusted   a PRE or PREA that clears an untrusted mark
rtab_nrr_detecting          an NRR whose own lookup marks its bank lost
rtab_nrr_refused            an NRR dropped because its bank is lost or a reload
                            runs
rtab_hard_refused_lost      a hard repair refused for a lost bank
rtab_repair_refused_reload  a soft or hard repair refused during a reload
rtab_reload_done            the end of a reload
rtab_reload_refused         a reload refused during a hard repair or a load
rtab_cecnt_saturated        RTAB_CECNT read at 255
rtab_clear_cecnt            a RTAB_CMD clear
violation_class_6           a table violation predicted
==========================  ======================================================

14 Self-Test Period and tRCD Floor
==================================

14.1 Method
-----------

The tests of this section check the edges of the self-test period from the
outside: the start against same-cycle commands, the end with maintenance in
flight, the repairs inside the period, mitigation and refresh during the
march, lost banks and the register window. A monitor in the test file
records every lane A ACT, every array column operation and every lane B row
that takes column operations (a march row), with its read and write counts.
Counter fields are preset only in groups that the short counter sweep
clears, because a field with bad parity raises a row to the threshold.

The start of the sweep test is driven on the register pins just after the
row lane, so that the reference model sees the row command of the start's
own cycle first, as the block decides them together. The end window drives
an ACT and a BIST_STAT read on the pins in every cycle until a read returns
bit 0 clear, and then tells the model of the end and of the last two ACTs.
The dropped column commands of the tRCD floor test are driven on the pins as
well, and the model is given their state flag.

14.2 Tests
----------

The tests are listed below with what each checks.

====================  ========================================================
Test                  Checks
====================  ========================================================
bist_start_sweep      a start written in cycle t against an ACT, a REFAB and
                      an NRR of bank 1 at t-3 to t+3, and a hard repair
                      written at t-3 to t-1 and t+1 to t+3: the start runs
                      exactly for an offset of 1 or more (BIST_STAT bit 0 read
                      in t+3), and then the command sets the slot flag (the
                      ACT leaves the bank closed) or the repair sets RPR_STAT
                      bit 1 and programs no fuse; for an offset of 0 or less
                      the command is executed or the fuse is programmed and
                      the start is refused (bit 5); refusal before init done,
                      with a bank open and during a reload; a second start
                      during a period sets bit 5 and the test runs on to test
                      as many rows as the model predicts
bist_end_inflight     long mitigation waves in banks 24 to 30 and a hot spare
                      in bank 31 at the end, T_REFI at 200: every march row
                      takes 128 reads and 128 writes, the last is spare 7 of
                      bank 31, every bank is closed in the array when BIST_STAT
                      first reads bit 0 clear, the host ACT of that cycle is
                      served and every earlier one is not, no lane B operation
                      follows, the refresh flag is clear and MIT_PEND holds
                      the work left
bist_abort_inflight   as bist_end_inflight with an abort in the march's row of
                      bank 27: that row completes, no march row opens after
                      the abort, no column operation reaches banks 28 to 31,
                      and BIST_STAT reads done and aborted
bist_repair_period    stuck cells in row 0 of banks 3 and 7 with spares 6 and
                      7 free: host ACT, WR, RD and RFM every 37 cycles reach
                      neither array lane until the end, both repairs are
                      programmed before it, the counts and entries read
                      repaired with entry 6, and each row opens spare 6 and
                      reads back a write made there; a reset while the fuse
                      program handshake runs leaves the entry unprogrammed and
                      the row unrepaired, and a reset in the march; after each
                      reset a register write in the first cycle is kept, an
                      ACT in that cycle sets the init flag and BIST_STAT reads
                      0
bist_waves            every bank with a wave of seven rows from row 0 and a
                      hot spare 6, T_REFI at 200, threshold 40 with radius 2:
                      every credit read through REF_SEL lies in -5 to +5 during
                      and after the period, the refresh flag stays clear, the
                      T+8 bound holds in the array model, every wave reaches
                      its last row, and at the first write of each of the 96
                      march rows no watched row of its bank is hot
bist_lost_bank        bank 5 lost by a double flip found by an ACT: BIST_SKIP
                      reads 9, no column operation and no lane B ACT reaches
                      bank 5, and row 0 of the 31 other banks is tested
bist_regs             stuck cells in banks 2, 4 and 6: BIST_STAT 09 and
                      BIST_FAIL 2 live in bank 5, a BIST_IDX write applies to
                      the next BIST_ENTRY read and the upper bytes come from
                      the latch, a clear and a BIST_CTL write in the period
                      leave the test as started (one row a bank, zero
                      background, so bank 9 row 0 holds all ones), the counts
                      and entries at the end, and the clear after it
trcd_floor            RD, WR and WRM at gaps 0 to 3 after an ACT with T_RCD 3:
                      gap 0 sets the state flag, gaps 1 and 2 set it for RD,
                      WRM and an x4 WR with no array operation and no rvalid,
                      an x8 WR there is executed with the spacing flag, gap 3
                      is executed with no flag, and a RD at gap 3 after a
                      dropped RD at gap 1 sets no spacing flag with T_CCD_L 4;
                      x8 and x4 lines
bist_abort_repair     one row a bank, repair bit set, five banks failing row 0
                      with one to three good free spares: an abort 0 to 230
                      cycles after BIST_STAT first shows bit 1, in 18 periods
                      from a reset each, ends with BIST_STAT 1C, the entries
                      before the repair in progress final, at most one repair
                      started after the abort, the rest failing, the counts
                      and fuse programs matching the entries and each
                      repaired row opening its spare; an abort 3 cycles after
                      the last repair ends is ignored (0C), one in that
                      repair's last cycle is taken (1C); x8 and x4 lines
bist_abort_grant      two rows a bank, no free spare, rows of banks 0 to 3 one
                      activation below hot so that march ACTs start waves,
                      T_REFI at 200: an abort at 535 offsets from 1 to 1,100
                      cycles after the start, every cycle over the first row
                      and around bank 0's second grant, and at offsets 1 and
                      2 with pending work at the start: BIST_STAT 1C, the
                      rows tested in walk order with all three elements and
                      the inverse background, at most the row in progress
                      after the abort, untested rows unchanged, every credit
                      in range with no refresh flag, the end within 256
                      cycles of the abort with no row in progress and 512
                      with one, and a host ACT executed after the end
bist_start_abort      one row a bank, a stuck cell in bank 6 row 0: a BIST_CMD
                      write of 0x03 starts a test that runs to its end with
                      BIST_STAT 0C, with and without the repair bit (the
                      repair takes entry 6 and the next ACT opens its spare);
                      an abort written in the next cycle stops the test
                      before any row (BIST_STAT 14), and one written while
                      bank 12's row is open lets that row complete and tests
                      no later row; x8 and x4 lines
bist_lost_listed      rows 0 of banks 1 and 9 stuck and listed, repair bit
                      set; after the march has left bank 1 a double flip in
                      its stored hard entry, found by the repair's own read
                      with the table scrub off and by the scrub before the
                      repairs with it on: the entry reads lost with hard
                      entry 0, no fuse is programmed for bank 1, BIST_UNRPR
                      1, RTAB_LOST shows bank 1, bank 9's row is repaired and
                      opens its spare, and a later ACT to bank 1 is refused
                      with the table flag
====================  ========================================================

14.3 Limits
-----------

The single register port cannot carry a BIST_IDX write and a BIST_ENTRY read
in one cycle, so bist_regs checks the read in the next cycle only. The end
tests read VIOL about ten cycles after the end with T_REFI at 200, so a
credit at +5 that ticks in those cycles would set the refresh flag through
no fault of the period. The waves check looks only at the rows that the test
preset and their neighbours, not at rows that a step could make hot
elsewhere. The reset in the march checks the first cycles after reset and
the closed banks, not which codewords the march had written.

15 Self-Test March and Repair
=============================

15.1 Model
----------

The array model holds stuck cells beside its flips. A stuck cell is given by
bank, physical row, codeword and bit (0 to 135) with its value. A write
stores every bit, and every read, the backdoor included, returns the stuck
value in that bit, so the last write shows again when the fault is taken
away.

The reference model predicts a whole self-test when its start is taken,
from the hard table, the soft entries, the lost banks and the stuck cells as
they are then. It walks banks 0 to 31, maps each logical row as an ACT of
that cycle maps it, and then takes the free hard spares in index order. The
march writes every cell with both values and reads it back after each
write, so a row fails exactly when its physical row holds a stuck cell. The
model builds the fail list, the overflow bit, the counts and BIST_STAT bit
3 from this walk, and then makes the repair choice of the specification in
list order. Each repair that programs a fuse is queued, and the fuse
acknowledges must come in that order with the predicted bank, entry and row.
When the testbench sees the period end, every codeword of every tested row
is set in the model to the inverse of its background, with the stuck bits
applied, and the final array compare checks it.

The march's array reads and writes are kept out of the log and ECS
predictions, the period counts as a slot on every bank for the host lanes,
and register repairs from the cycle after the start are refused. The
self-test registers are compared only by the self-test tasks, after the end.

The readings below settle points that the specification leaves open.

* A lost bank's skipped spares are counted with an uncorrectable hard entry
  taken either as free or as in use, and BIST_SKIP may read either total.
* A start is predicted as taken from the model's bank, slot, reload and
  repair state at the register write. The same-cycle cases are left to
  bist_start_sweep.

15.2 Tests
----------

Every test below runs with MIT_THR and MIT_PTHR at 2,047 and the counter
field of every row that a run can test preset to zero, so that no march ACT
makes a row hot. Each run is row-limited (BIST_CTL bit 2) and its results
are read after the end: BIST_STAT, the five counts and all 16 entries, each
against the model.

=====================  =======================================================
Test                   Checks
=====================  =======================================================
bist_stuck_table       the 272 single stuck faults (136 bits, stuck at 0 and
                       at 1) of one codeword, each with the zero and the
                       checkerboard background, 544 cases in 34 runs of 16:
                       every hard entry is valid on a row outside the tested
                       range, so a run tests row 0 of each bank and no spare,
                       and each faulty row holds exactly one fault; each run
                       lists exactly its 16 faulty rows in bank order and
                       nothing else, and the array holds the inverse
                       background with the stuck bit; x8 and x4 lines
bist_random_stuck      random fuse images (some entries on tested rows), four
                       soft repairs and random stuck cells on mapped rows,
                       normal rows hidden by a mapping and spares, four rows
                       a bank; a sparse pass lists every faulty row in walk
                       order, a dense pass fails 20 banks or more and must
                       set the overflow bit; failing free spares are counted,
                       every tested row is opened exactly once and no other
                       row is opened, the alert stays low and every tested
                       codeword holds its inverse background; seeds 1 and 2
                       in x8 and 1 in x4
bist_repair            repair bit set, eight rows a bank: a failing row takes
                       entry 0; a stuck free spare 0 moves the repair to
                       entry 1 and is counted; a row on hard entry 2 that
                       fails in spare 2 takes entry 3; a row on entries 1 and
                       4 that fails in spare 4 takes entry 5; a soft-mapped
                       row that fails in its soft spare reads soft with no
                       fuse program; a full bank and a bank whose free spares
                       fail read no spare; two failing rows of one bank take
                       entries 0 and 1 in list order; a bank lost before the
                       start is skipped (BIST_SKIP 16 or 15) and not listed;
                       the fuse image holds every program, and each repaired
                       row opens its spare on the next ACT and reads back a
                       write made there
bist_throughput        a fault-free run over all 32 banks, eight rows and
                       eight free spares a bank, T_REFI at its reset value:
                       cycles from the start write to the read that saw the
                       end, per tested row, scaled to the full die
=====================  =======================================================

The unit bench of the self-test unit, ``uod_bist_tb`` (test ``bist_unit``,
seeds 1 to 3), is described in the Ulysses-ODECC Self-Test and Self-Repair,
section 7. It checks the walk, the fail list, the counts, the good masks
and the status with random grant delays, lost banks, list overflow, aborts,
a clear and a reset.

15.3 Throughput
---------------

The limit given in the Ulysses-ODECC Interface Specification, section 18.8,
is 2^30 cycles for a full-die test, 256 cycles a row on average. The
bist_throughput line of make test measured the figures below in the
simulator. Its Verilator run, which ``make regress`` makes, counted 108,181
cycles, 2 fewer, because the poll of BIST_STAT that sees the end fell
differently.

===================  ================  ==============================
Quantity             Value             Limit
===================  ================  ==============================
Rows tested          512
Cycles               108,183
Cycles a row         211.29            256
Full die (32 x       886,289,228       1,073,741,824 (2^30)
131,080 rows)        (2.22 s)
===================  ================  ==============================

The full-die figure is the measured rate times the row count. It assumes
that the rate of 512 rows holds for 131,080 rows a bank, and the poll of
BIST_STAT can add a few cycles to the measured count.

15.4 Limits
-----------

The model does not predict a bank that becomes lost during the march or the
repairs, an abort, or the state lost of a listed row, and these tests do not
cover them. The tests of section 14.2 that do (bist_abort_inflight,
bist_start_abort, bist_lost_listed and the abort tests) adjust the
prediction or check the outcome against expectations of their own. The tests place stuck cells only, so coupling and transition faults
that a real march also finds are not modelled. The stuck table uses one
random codeword a run, not every codeword of a row. The throughput run has
the alert quiet and no faults, so it does not measure the cost of
mitigation steps or repairs inside the period.

16 PRE and Slot Commands under the Array's Floors
=================================================

16.1 Method
-----------

A PRE reaches lane A in its cycle 4, ahead of the counter write-back of an
ACT and of the array write of a WR or WRM, which both fall in their own
cycle 6. A slot command soon after a PRE could let lane B open a row of the
bank sooner than the array's PRE-to-ACT time. The reference model drops a
PRE, a PREA and a slot command in the windows of section 9.5 of the
specification, with the state flag and the first-violation bank given there.
The host driver decides a PRE or PREA after the column command of the same
cycle, so the model counts a RD of that cycle for tRTP and drops the PRE
beside a write, as the block does.

The array model takes the codeword write and the counter writes of a cycle
before the row operations of that cycle. A write or counter write to a
closed bank, a lane B ACT less than 7 cycles after a PRE of its bank on
either lane, and two lanes addressing one bank in a cycle are errors of the
run. The tests below keep every spacing minimum at its floor and turn off
the array model's lane A timing check, because they break tRAS, tWR and tRP
on lane A on purpose. The cover points pre_dropped_write_owed,
prea_dropped_write_owed and slot_dropped_after_pre count the three drops.

16.2 Tests
----------

The tests are listed below with what each checks.

====================  ========================================================
Test                  Checks
====================  ========================================================
pre_write_floor       WR and WRM to bank 21 row 9, 21 cycles after its ACT,
                      then a PRE or a PREA (with bank 2 also open) at gaps 0
                      to 4. Gaps 0 and 1 set the state flag with VIOL_FBANK
                      21 and leave the banks open, so a RD returns the new
                      data and a PRE at tWR closes the bank. Gap 2 sets the
                      spacing flag and gaps 3 and 4 no flag, after which OPEN
                      reads clear, a second PRE is no operation and a RD is
                      dropped. The codeword is in row 9 of the array model
                      after every case and reads back when the row is opened
                      again. x8 and x4 lines
pre_act_floor         PRE and PREA at gaps 1 to 4 after an ACT of bank 14
                      row 37, twice. Gap 1 sets the state flag with
                      VIOL_FBANK 14 and leaves the bank open, and gaps 2 to 4
                      set the spacing flag and close it. The row's counter
                      field in the array model equals the number of executed
                      ACTs after every case. A PREA one cycle after an ACT of
                      bank 20 latches bank 20, and one that also follows a WR
                      to bank 14 by one cycle latches bank 14. x8 and x4 lines
slot_after_pre        MIT_THR 40 with radius 2, bank 8 opened 15 cycles before
                      a PRE or PREA, then an RFM, NRR, ECSM, REFSB or REFAB
                      covering bank 8 at gaps 1, 2 and 3. Gap 1 sets the
                      state flag with VIOL_FBANK 8 after a PRE and the lowest
                      covered bank after a PREA, nothing reaches lane B, and
                      the same command after tRP does the work. Gaps 2 and 3
                      set the spacing flag, and lane B's first ACT of bank 8
                      comes at least 7 cycles after the lane A PRE. The work
                      is the mitigation step of the table entry of row 50
                      (RFM), the directed step on the named row (NRR), one
                      ECS codeword with ECS_POS one column on (ECSM), and a
                      REF of bank 8 with REF_PTR one group on followed by the
                      step of a row that the ACT made hot (REFSB, REFAB). A
                      reset before each group of three cases gives the
                      refresh credit back
====================  ========================================================

16.3 Limits
-----------

The first-violation bank is not read after a spacing violation of a PREA or
of a slot command that covers several banks, which the specification does
not give. Each case uses one bank, so the windows are not combined with
slots of other banks, with ECS in automatic mode or with the self-test
period.
