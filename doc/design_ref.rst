==================================================
Ulysses-ODECC Refresh Scheduler, Slots and Lane B
==================================================

1 Structure
===========

``uod_ref`` owns the maintenance slots, the refresh credit and group pointer
of every bank, the busy vector, the counter initialization sweep and array
lane B. It is split into three units, each in its own file.

===================  ==========================================================
Unit                 Contents
===================  ==========================================================
``uod_ref_slot``     per-bank slot window, phase and job slack, job choice,
                     admission, go pulses, busy vector, march bank grant and
                     self-test idle
``uod_ref_credit``   tREFI timer, per-bank credit and group pointer, credit
                     above zero, overflow events, readback
``uod_ref_laneb``    refresh engine, counter initialization sweep, lane B
                     round-robin arbiter and output register
===================  ==========================================================

All cycle numbers below count from the cycle s in which the slot command is
on the host's row lane, so ``cmd_slot_*_p2`` is seen in cycle s+2.

2 Slots
=======

2.1 Windows
-----------

A slot of length L is loaded into every covered bank at the end of cycle s+2.
The bank's busy bit is high from s+3 to s+L, and lane B may address the bank
from s+4 to s+L+3. A host ACT accepted in cycle s+L reaches lane A in s+L+4,
so every job of the slot must end with its last PRE granted no later than
s+L+3-UOD_ARR_TRP and its REF granted no later than s+L+3-UOD_ARR_TREF. Cycle
s+L+3 is called the slot's deadline, and a job is said to end at the grant of
its last PRE plus UOD_ARR_TRP.

The table below gives the banks and the work of each slot kind. The lengths
are the effective register values, which are never below the floors of the
timing include file.

======  ==================  ===========  ========================================
Slot    Banks               Length       Jobs in each covered bank
======  ==================  ===========  ========================================
REFAB   all 32              T_RFCAB      REF, then mitigation steps and the ECS
                                         chunk
REFSB   ba in every group   T_RFCSB      as REFAB
RFM     one                 T_RFM        mitigation steps of kind RFM
ECSM    all 32              T_ECSM       in the ECS bank only: a pending step,
                                         or one manual ECS codeword
NRR     one                 T_NRR        exactly one step of kind NRR
======  ==================  ===========  ========================================

The host must close the covered banks at least tRP before the slot command,
as the command front end checks, because the first lane B operation can
follow in cycle s+5. Slots on the same bank never overlap, and a new slot on
a bank may start in cycle s+L of the previous one.

2.2 Bank phases
---------------

Each bank steps through the phases below (``ref_slot_phase``) while its slot
is open. A bank that skips its refresh, and every bank of an RFM, ECSM or NRR
slot, starts in PHASE_MAINTENANCE.

=================  =========================================================
Phase              Meaning
=================  =========================================================
PHASE_IDLE         no slot
PHASE_REF          waiting for the refresh engine to issue the bank's REF
PHASE_HOLD         REF issued, waiting until a maintenance ACT would reach
                   the array UOD_ARR_TREF cycles after it
PHASE_MAINTENANCE  a job may be admitted
PHASE_GO           go pulse issued
PHASE_RUN          job running, until ``mit_step_busy`` of the bank falls or
                   ``ecs_done`` pulses, then back to PHASE_MAINTENANCE
PHASE_MARCH        bank held by the self-test march, until
                   ``bist_bank_rel`` (section 9.2)
=================  =========================================================

The first admission after a REF grant in cycle g is decided in g+18, so its
go is in g+19 and its first lane B operation can reach the array in g+21.
More steps may follow in PHASE_MAINTENANCE while the slot has time, and the
ECS chunk runs at most once per bank and slot. An NRR slot admits one step
and no further job. A bank never runs two jobs at once.

An NRR slot whose step was never admitted, because other slots kept lane B
too busy for a whole step, pulses ``ref_nrr_close`` for its bank in its last
cycle, so that ``uod_mit`` can hold or drop the NRR's row. No job fits with
two cycles left, so the pulse never meets an admission.

3 Refresh Credit and Pointers
=============================

The tREFI timer starts in the first cycle e with ``ref_init_done`` high and
ticks in cycles e+k*T_REFI-1, so every bank's credit holds its k-th increment
from cycle e+k*T_REFI. A REF lowers the credit of its bank at the end of its
grant cycle. When a tick and a REF of the same bank meet in one cycle the
credit does not change, and no overflow is reported.

Whether a bank refreshes in a REFAB or REFSB slot is decided from its credit
in cycle s+2. A bank at -5 skips the refresh job and goes straight to
maintenance. A tick that would take a credit above +5 leaves it at +5. A tick
that does so for any bank gives one overflow event, on ``ref_ref_viol_valid``
in the cycle after the tick, and ``ref_ref_viol_bank`` names the lowest bank
that overflowed. A tick that overflows all 32 banks therefore sets the refresh
flag once, and a clear of VIOL after the event is not undone until the next
overflowing tick.

The group pointer runs 0 to 8,191 over the normal groups of 16 rows, then
8,192 for the spare group, then back to 0. A REF carries the pointer in
``arr_b_prow[13:0]`` with bits 17:14 zero, and the pointer advances at the
end of the grant cycle. ``ref_sel_credit`` (two's complement) and
``ref_sel_ptr`` are multiplexed from the credit and pointer flops by
``reg_ref_sel`` without a register. A read of REF_CREDIT or REF_PTR therefore
returns the bank written to REF_SEL in an earlier cycle, with its state at the
start of the read cycle.

4 Maintenance Jobs
==================

4.1 Choice
----------

A bank in PHASE_MAINTENANCE chooses its job from registered copies of
``mit_pending``, ``mit_proact``, ``mit_any``, ``mit_held``, ``ecs_want`` and
``ecs_bank``, which are one cycle old. The table below gives the choice.

===========  ===============================================================
Slot         Job of bank b
===========  ===============================================================
REFAB,       step of kind PENDING if b has pending work. Otherwise a step of
REFSB        kind HELD if b holds a request. Otherwise, in the ECS bank, the
             ECS chunk (manual 0) if ECS wants work, has not run in this slot
             and wins the share. Otherwise a step of kind PROACT if
             ``mit_proact[b]``
RFM          step of kind RFM if ``mit_any[b]``
ECSM         in the ECS bank only: step of kind PENDING if it has pending
             work, else one ECS codeword (manual 1), once per slot
NRR          one step of kind NRR, whose aggressor ``uod_mit`` chooses
===========  ===============================================================

ECS is never started in a bank with pending work. Where a proactive step and
ECS contend for the ECS bank, a two-bit count of proactive admissions decides.
The step is chosen while the count is below 3, and the count then rises by
one. ECS is chosen at 3, and the count then returns to 0. So ECS takes one of
every four contended admissions, which the unit testbench measures as 3 ECS
chunks and 9 proactive steps in 12 REFAB slots. An ECS chunk ends a bank's
claim on the ECS share for the slot, and the chunk is not repeated.

4.2 Refresh order
-----------------

The refresh engine holds one registered REF request. It picks the next bank
in REF phase from the first nonempty group of the list below, lowest bank
first, so that a bank with a step to run reaches maintenance early in the
slot.

1. Banks with pending mitigation work (``mit_pending``).
2. Banks with a held neighbor refresh request (``mit_held``).
3. Banks with a proactive candidate (``mit_proact``).
4. Every other bank in REF phase.

With nothing else on lane B the k-th REF of a slot is granted in s+3+k and
that bank decides its first job in s+21+k with left = L-18-k.

5 Admission
===========

5.1 Requester contract
----------------------

The admission rule relies on the following behaviour of the two job
requesters, which the bound checker asserts where it can see it.

* A mitigation step raises its first lane B request no later than two cycles
  after ``ref_mit_go``, raises every later request in the first cycle that
  its row timing allows (counted from grants), and issues at most 2r+1 ACT
  and 2r+1 PRE, where r is the radius that ``ref_mit_go_radius2`` carries
  with the go. ``uod_mit`` samples that radius with the go, so a MIT_CTL
  write after the decision never lengthens an admitted step.
* ``uod_mit`` presents a request whenever one of its steps has one ready.
* An ECS chunk issues one ACT and one PRE. It ends within
  ``ref_ecs_go_budget`` cycles of its go, not counting the cycles in which it
  holds a lane B request that has not been granted. ``ecs_bank`` must not
  change from ``ecs_done`` until the next go, because the chunk runs in the
  bank chosen one cycle before the go.
* Both hold a request until its grant, and request only while their step or
  chunk is busy.

5.2 Wait bound
--------------

Lane B grants one operation per cycle whenever any requester has one, so
every cycle in which a job waits is a grant to another requester. The
requesters are served round robin, so between two grants to the refresh
engine a waiting job's requester is served once. A job X with K own
operations therefore waits at most 2*N + K cycles in all, where N is the
number of lane B operations of the other jobs that run during X. Each other
operation can take one cycle from X and let one REF pass it. The bound holds
whatever order ``uod_mit`` gives its own steps.

5.3 Rule
--------

With the requester contract a step of radius r has 2r+1 rows and ends at
most 2 + (2r+1)*(UOD_ARR_TRAS + UOD_ARR_TRP) cycles after its go (62 at
radius 1, 102 at radius 2), plus its waits. A running step of radius r_i can
delay another job by D_i = 2*2*(2r_i+1) cycles (12 or 20), and a running ECS
chunk by 4. Let D be the sum of D_i over the running steps and e be 1 while
an ECS chunk runs. A job decided in cycle d, with its go in d+1, sees left =
deadline - d in its bank's ``ref_slot_left``. The table below gives the
admission rule for a step of radius r, in which B(r) = 25 + 44*r (69 or 113)
and every term is from the registered job state and may count a job that
ended in the previous cycle.

===========  =================================  ==============================
Job          Admitted when                      Slack kept for the job
===========  =================================  ==============================
step         left >= B(r) + D + 4*e, and        left - (B(r) + D + 4*e)
             every running job has slack
             >= 4 + 8*r
ECS chunk    left >= 47 + D, and every          20
             running job has slack >= 4
===========  =================================  ==============================

B(r) is the decision cycle, the step's own length and one cycle for each of
its own 4r+2 operations. An ECS chunk gets the budget left - 23 - D, which
is its decision cycle, 2 cycles for its own operations, the 20 cycles of
slack and the waits that running steps can cause, and the budget is never
below 24. The chunk's slack of 20 leaves room for one later step of either
radius. Each admission takes 4 + 8*r cycles (a step) or 4 cycles (a chunk)
from the slack of every running job. One job is admitted per cycle, the ECS
chunk first and otherwise the lowest bank.

The radius r is ``reg_mit_radius2`` registered in ``ref_step_radius2``
beside the thresholds, which are formed one cycle ahead for that radius. The
go carries ``ref_step_radius2`` of the decision cycle. Each bank keeps the
radius of its running step in ``ref_job_radius2`` for D, formed as
12*n + 8*n2 from the counts n of running steps and n2 of running radius-2
steps. The thresholds are registered, so no adder lies between
``ref_slot_left`` and the admission compare.

5.4 Capacity
------------

A job that cannot be admitted is not started, and its bank keeps its pending
work for a later slot. The unit testbench ``uod_ref_tb`` measured the
admissions below against its own model of section 5.3 (tests ``ref_unit``
and ``ref_nrr``, seeds 1, 2, 3 and 7 in the simulator).

=========================================================  ======  =========  =========
Case                                                       Radius  Admitted   Model
=========================================================  ======  =========  =========
RFM to 32 pending banks in consecutive cycles, 120         2       1          1
same, T_RFM 160                                            2       3          3
same, T_RFM 400                                            2       22         15 at once
RFM to 32 pending banks in consecutive cycles, 120         1       6          5 at once
same, T_RFM 160                                            1       9          8 at once
REFAB with 32 pending banks, T_RFCAB 136                   2       1
REFAB with 32 pending banks, T_RFCAB 400                   2       19
REFSB 136, held request of bank 28 or 31 only              1, 2    1          1
REFAB 136 and 164, held request of bank 31 only            1, 2    1          1
REFAB 136, held requests of banks 16 and 21                2       1          1
REFAB 136, held requests of banks 3 and 31                 1       2          2
REFAB 136, pending work in banks 7, 15, 23 and 31          1       4          4
same and bank 3                                            1       4          4
=========================================================  ======  =========  =========

Where the model counts the first wave only, banks whose steps start after
the first steps end are admitted as well.

6 Floors
========

The floors of the timing include file were checked against the rule of
section 5.3.

* RFM and ECSM, 120. The bank is in PHASE_MAINTENANCE in s+3 with left = L,
  and a lone step needs 113 at radius 2, which leaves 7 cycles of slack, so
  consecutive RFMs run one radius-2 step at a time. Two radius-2 steps in
  RFMs one cycle apart need L >= 133, because the first step must keep 20
  cycles of slack. At radius 1 the thresholds are 69, 81, 93, 105 and 117
  for the first five steps, so RFMs in consecutive cycles start five steps
  at once at the floor. A manual ECS codeword needs 47.
* REFAB, 136. The bank of the k-th REF decides in s+21+k with left =
  L-18-k (section 4.2). A lone radius-1 step fits for k <= L-87, which is
  every bank at the floor. A lone radius-2 step fits for k <= L-131, the
  first 5 banks at 136 and all 32 at the reset value 164. The refresh order
  puts a bank with a step to run among the first, so a lone step of any bank
  fits at 136 at both radii, and at k = 1 a radius-2 step keeps 4 cycles of
  slack, just enough for the ECS chunk beside it. The last of 32 REFs is
  granted by s+4+3*31 = s+97 even when a step and a chunk contend for lane
  B, and ends by s+117, inside the deadline from L = 114.
* REFSB, 136. The same as REFAB with 8 banks. When REFSBs on all four ba
  values overlap, the engine holds at most 32 REFs, so the bound above still
  applies.

No floor needs to change: a lone step of any bank, at either radius, fits in
every slot kind at every length at or above the floors. A floor of 136 for
T_RFM would let two consecutive RFMs both run a radius-2 step.

7 Lane B
========

Outside a self-test period three requesters share lane B: the refresh engine
(REF, and REFCLR during the sweep), ``mit_lb_*`` and ``ecs_lb_*``. The arbiter
serves them round robin in the order engine, mitigation, ECS, starting after
the last one served, so a held request is granted within three cycles. The
arbitration inside the period is given in section 9.3. The grant is combinational, and
the granted operation is registered onto ``arr_b_valid``, ``arr_b_op``,
``arr_b_bank`` and ``arr_b_prow`` in the next cycle. ``ref_lb_reset`` is high
with a granted mitigation ACT whose ``mit_lb_reset`` is set.

Lane A and lane B never address the same bank in one cycle. A host command to
a covered bank reaches lane A by s+3 or from s+L+4, and lane B addresses the
bank only from s+4 to s+L+3.

8 Counter Initialization Sweep
==============================

After reset the sweep waits for ``row_init_done``. In the next cycle it
latches the test mode (``reg_ref_init_short`` and ``reg_ref_init_k``) and
starts issuing REFCLR, groups in the outer loop and banks 0 to 31 in the
inner loop, so each bank sees one REFCLR every 32 cycles, above
UOD_ARR_TREF. After the spare group of bank 31 the sweep waits UOD_ARR_TREF
cycles and then raises ``ref_init_done``, which holds until the next reset.
No slot is served and the tREFI timer stands still until then.

The table below gives the sweep lengths, counted from the first cycle with
``row_init_done`` high to the first cycle with ``ref_init_done`` high, with
lane B to itself.

=============================  =====================  ====================
Mode                           REFCLR operations      Cycles
=============================  =====================  ====================
full                           8,193 x 32 = 262,176   262,198 (655.5 us)
short, k from 0 to 12          (2^k + 1) x 32         (2^k + 1) x 32 + 22
short, k of 13 or more         as full                as full
=============================  =====================  ====================

9 Self-Test Period
==================

9.1 Ports
---------

The self-test unit ``uod_bist`` drives the period. The ports below are added
to ``uod_ref``.

===================  ====  =====  ============================================
Port                 Dir   Width  Meaning
===================  ====  =====  ============================================
``bist_active``      in    1      the period runs
``bist_bank_req``    in    1      the march wants bank ``bist_bank_sel``
``bist_bank_sel``    in    5      bank of the march's next row
``ref_bist_gnt``     out   1      the bank is the march's until its release
``bist_bank_rel``    in    1      the march's row is closed and tRP has passed
``bist_end_req``     in    1      no further refresh or job may start
``ref_bist_idle``    out   1      no job, REF or REF hold left in any bank
``bist_lb_req``      in    1      march lane B request, held until its grant
``bist_lb_op``       in    3      UOD_AOP_ACT or UOD_AOP_PRE
``bist_lb_bank``     in    5      bank of the request
``bist_lb_prow``     in    18     physical row of the request
``ref_lb_bist_gnt``  out   1      the request is on lane B in the next cycle
===================  ====  =====  ============================================

9.2 Banks in the period
-----------------------

The period covers every bank like a slot of kind UOD_SLOT_TEST without an
end. ``uod_cmd`` starts it only with every slot closed, so every bank is in
PHASE_IDLE when ``bist_active`` rises, and in the next cycle every bank takes
the kind UOD_SLOT_TEST and PHASE_MAINTENANCE. ``ref_slot_left`` stays at zero.
No refresh, step or bank grant starts until ``bist_active`` has been high for
UOD_BIST_DRAIN cycles, because a host PRE executed just before the start can
still be on its way to the array.

A bank in PHASE_MAINTENANCE chooses its next job as below, in order of
priority. The credit is read live from ``uod_ref_credit``
(``ref_credit_above_zero``), and the pending work from both the live and the
registered copy of ``mit_pending``.

===========================================  ==================================
Condition                                    Job
===========================================  ==================================
credit above zero                            PHASE_REF, then PHASE_HOLD as in a
                                             REFAB slot
pending work                                 step of kind PENDING, PHASE_GO and
                                             PHASE_RUN
``bist_bank_req`` names the bank, no         ``ref_bist_gnt``, then PHASE_MARCH
pending work, credit at or below zero        until ``bist_bank_rel``
===========================================  ==================================

A step always fits, because the period has no end, so the admission budgets
and the job slack of section 5 are not applied. No proactive, held or NRR
step and no ECS chunk is chosen. One step is admitted per cycle, lowest bank
first, and a bank grant is not given in a cycle that admits a step.

A bank whose credit rises above zero while a job runs in it is refreshed when
the job ends, ahead of its next step or march row. With T_REFI at 200 and a
march row open for about 215 cycles, two ticks can fall inside one row, so a
bank leaves the row with a credit of at most 2 and refreshes twice before its
next row.

The march holds one bank at a time. A request for another bank waits until
the release of the held one, because ``bist_bank_rel`` carries no bank.
``ref_bist_gnt`` is combinational and answers the request of the same cycle,
as the lane B grants do, so the march can drop an ungranted request without
leaving a bank in PHASE_MARCH. The march must raise its first lane B request
no earlier than the cycle after the grant. A step's first ACT can reach the
array UOD_ARR_TREF cycles after the REF, and a march ACT one cycle sooner, so
a bank that leaves PHASE_HOLD waits one further cycle before a bank grant.

``ref_busy`` stays low during the period. ``uod_cmd`` drops every host
command by its own period flag.

9.3 Lane B in the period
------------------------

While ``bist_active`` is high the refresh engine is served first. Mitigation
and the march share the remaining cycles round robin through a one-bit
pointer that only their own grants move, so neither loses two grants in a
row to the other. ECS is served last, and it never asks in the period. A
mitigation step can thus wait for up to one REF per bank after a tick, and
the three-cycle service bound of section 7 holds only outside the period.

9.4 End
-------

From the first cycle with ``bist_end_req`` high no bank enters PHASE_REF,
no step is admitted and no bank is granted. A bank in PHASE_REF whose REF was
not granted in that cycle returns to PHASE_MAINTENANCE, and the refresh
engine drops a request whose bank no longer needs it, so the credit of that
bank does not change. ``ref_bist_idle`` is high while ``bist_active`` and
``bist_end_req`` are high and no bank is in PHASE_REF, PHASE_HOLD, PHASE_GO,
PHASE_RUN or PHASE_MARCH. A step stays in PHASE_RUN until its last PRE and
tRP are over, and a REF's hold ends 17 cycles after the REF reached the
array. A host ACT after the period reaches lane A at least four cycles after
the first idle cycle, so it finds the bank out of its row timing.

In the cycle in which ``bist_active`` falls no job or grant starts, and at its
end every bank returns to PHASE_IDLE with its kind reset. Pending work left
over stays with ``uod_mit`` for the host's RFM and REF.

9.5 Measured behaviour
----------------------

The unit testbench test ``ref_test``, run by ``make test`` with the
``uod_ref_tb`` lines, measured the figures below with T_REFI at its floor of
200. The checks behind them are listed in section 11.

=====================================================  =========================
Case                                                   Result
=====================================================  =========================
idle period of 20 intervals                            640 REFs, credit 0 to 1,
                                                       REF at most 34 cycles
                                                       after the tick
12 march rows with 2 steps raised in the march bank    credit 0 to 1
240 steps back to back in 8 banks beside 16 march      credit 0 to 2, no
rows                                                   overflow event
end request with a step, a march row and 32 REFs due   idle 40 cycles after the
                                                       request, 30 REFs
                                                       withdrawn
=====================================================  =========================

10 Reset
========

Every register of the unit is cleared by the active-low reset. During reset
lane B, the go pulses, the busy vector and ``ref_init_done`` are low. After
reset every credit and pointer is 0, every bank is idle and the sweep starts
again once ``row_init_done`` is high.

11 Verification
===============

The bound checker ``uod_ref_sva`` keeps its own slot windows and lane B row
state and asserts the busy vector, that no lane B operation leaves its slot
window, that every slot ends with its banks closed and out of row timing, the
array row timing on lane B, the go conditions, the requester contract, the
arbiter's three-cycle service and the sweep rules. The unit testbench
``uod_ref_tb`` drives the slot bus and stands in for ``uod_mit`` (steps of
the radius that the go carries, with the latest setup the contract allows)
and ``uod_ecs`` (manual codewords, and automatic chunks that spend their
whole budget). Its model
predicts busy windows, refresh execution and groups, credits, overflow events
and the sweep, and it checks every admission against section 5.3.

The table below lists the directed cases. Each ran and passed in the
simulator with seeds 1, 2, 3 and 7, and in Verilator with seed 1.

===========================================  ====================================
Case                                         Checked
===========================================  ====================================
full sweep, short sweeps k = 0, 1, 3         REFCLR count, order, spacing, done
                                             cycle
busy windows of every slot kind              busy s+3 to s+L, lane B window,
                                             host ACT at s+L on lane A
pointer advance in REFAB and REFSB           group of every REF, readback
pointer wrap (8,194 REFAB slots)             spare group, then 0
credit with 4 and 5 postponed and pulled-in  no flag and no skip for 4 at both
REFs at both phases                          phases, flag for 5 postponed, skip
                                             for 5 pulled in
RFM and ECSM at their floor spacing          every step ends inside its slot,
                                             host ACT at once after the last
32 RFMs in consecutive cycles, radius 1      admissions against the model, no
and 2                                        overrun
RFM burst with MIT_CTL bit 0 flipping in     go radius as admitted, steps of
every cycle                                  both radii, no overrun
REFAB with 32 pending banks                  no overrun
REFSB beside running RFM steps               no overrun
ECS and proactive share                      3 of 12, no run of 4 proactive
400 random slot bursts                       all of the above checks
reset during a running step                  quiet lane B, cleared state
self-test period, refresh only               one REF per bank and tick, credit
                                             at most 1, REF latency
march rows with pending work raised          step before the next row, REF
                                             between rows, no grant with credit
                                             above zero or pending work
steps back to back beside the march          240 steps of kind PENDING, credit
                                             range, no overflow, engine first
end request with jobs and REFs in flight     idle only after every job and
                                             hold, withdrawn REFs keep their
                                             credit, quiet after the fall
===========================================  ====================================

The radius-1 bursts and the flipping radius ran in the simulator only. The
refresh order cases of section 5.4 run at the end of ``ref_nrr``. The period
cases ran in the simulator with seeds 1, 2 and 3 (test ``ref_test``, and at
the end of ``ref_unit``). The bound checker adds the
period rules: the grant conditions, one march bank at a time, the march's
lane B requests only to its bank, steps of kind PENDING only when no REF is
due, no ECS, the end request, and the idle level with every bank closed and
out of its REF hold. The lane B proof (``make formal``) covers the engine's
priority, the refresh order and the share between mitigation and the march.

Sixteen single-line faults, each planted in a copy of the unit and never in
the product, were all caught by the testbench or the checker.

12 Limits
=========

* The admission bound is conservative. The testbench's stand-ins never came
  close to it, so a fault that only loosens the bound is caught by the
  admission model of the testbench and not by an overrun.
* The admission bound is a worst case for lane B and does not look at the
  operations that the running jobs have left, so a REF slot at 136 starts
  one radius-2 step even when two banks have work (section 5.4).
* A bank that enters a self-test period at a credit of +5 within about 40
  cycles of a tick can overflow before the engine reaches it, because all 32
  banks ask for their REF at once. The host allowance of section 3 keeps the
  credit below +5 in practice, and no test covers this case.
* The march holds one bank at a time, so a grant for its next bank cannot be
  fetched while a row runs in another bank.
* The march must not raise its first lane B request in the cycle of
  ``ref_bist_gnt``. Neither the unit testbench nor the bound checker sees a
  march that does.
* During a period a mitigation request can wait behind up to one REF per
  bank, and the three-cycle service bound is asserted outside the period
  only.
* The job choice reads inputs that are one cycle old. ``mit_pending`` cannot
  rise in a bank inside a slot except through that bank's own job, which has
  ended by then, so the delay never lets ECS into a pending bank.
