=====================================
Ulysses-ODECC Mitigation Unit
=====================================

1 Tracking
==========

``uod_mit`` keeps, for each of the 32 banks, 18 entries of a physical row
and its count. Entries 0 to 11 form the aggressor table and take any row.
Entries 12 to 17 form the pending list and take hot rows only. A row is hot
when its count is at or above the pending threshold T\ :sub:`p` of section 2.
The counts themselves live in the array. An entry is a copy that lets the
unit find the rows that need a step, so losing a cold entry is harmless and
losing a hot entry is an overflow.

Every ACT on either lane looks up its bank in the cycle of the ACT (cycle a)
and returns the tracked count in cycle a+1. The new count from the counter
unit arrives in cycle a+2 and is applied by the rules below, in this order.

==========================================  ===================================================
Update                                      Result
==========================================  ===================================================
Counter-reset ACT of a step                 the row's entry is removed
Row already tracked                         count becomes the larger of the entry and the
                                            new count, so an entry is never lowered
New hot row from lane B                     first free list entry, else the free or lowest
                                            cold table entry, else overflow
New hot row from lane A                     free or lowest cold table entry, else first free
                                            list entry, else overflow
New cold row                                free or lowest cold table entry, if that entry's
                                            count is lower than the new count
==========================================  ===================================================

A hot entry is never replaced. Among equal candidates the lower entry index
is taken. A hot count written by a victim refresh of the bank's own step
marks the entry as a wave entry and gives it the step's layer bit (section
3). This applies to a tracked entry that the step touches as well as to a
new one. An ACT that lane B carries for ECS does not mark its row.

The lowest cold table entry is picked from the hot flags of the cycle before
the update. A lower threshold that comes into force in the cycle of the
update can have made that entry hot, and then every table entry is hot, so
the update treats the table as full whenever the picked entry's hot flag is
set. The mitigation checker asserts that no insertion writes an entry that
is hot under the threshold in force.

The lookup of an ACT sees an update applied to the same bank in the same
cycle. Two ACTs to one bank, on either lane, are at least two cycles apart.
The slot rules and the host ACT spacing guarantee this, and the bound
checker asserts it.

The update of a tracked row takes the entry's count from the row's own
lookup, carried for two cycles, and not from a read of the entry. This is
exact because of the two-cycle spacing, and the bound checker compares the
two on every hit.

2 Thresholds
============

Pending work starts below the alert threshold T, which is the effective
threshold T_eff that the temperature unit ``uod_temp`` derives from MIT_THR
and the scale of the range in use (interface specification, section 15).
The pending threshold is T\ :sub:`p` = T - 2r, where r is the blast radius
(1 or 2), so T - 2 with radius 1 and T - 4 with radius 2. The margin is the
number of victim refreshes that a hot row can still receive from its
neighbours' steps before its own step (section 7). The alert, the MIT_PEND
bits and the overflow rules all use T\ :sub:`p`.

``uod_mit`` holds no threshold register of its own and does no arithmetic on
the thresholds. It takes the values in force from ``uod_temp``, as listed
below.

=====================  ==============================================================
Input                  Meaning
=====================  ==============================================================
temp_hot_thr           T\ :sub:`p` in force (the hot threshold H), from a register
temp_hot_thr_next      D input of that register, combinational
temp_pro_thr           proactive threshold P in force, from a register
=====================  ==============================================================

Every entry's hot flag is registered from its count compared with
``temp_hot_thr_next``, so that in every cycle the flags equal the compare
with ``temp_hot_thr`` (section 3). A lower threshold therefore makes the
tracked rows at or above it hot in the cycle in which it is in force, and
the alert rises in the next cycle. The mitigation checker asserts that
``temp_hot_thr`` follows ``temp_hot_thr_next`` by one register. The set in
force changes by the rule of the specification's section 15.3, which keeps a
rise waiting while the alert is high, any bank has pending work, a lower
threshold has just taken effect or a count update reaches the tables, so a
threshold never rises under a running episode. The update's count is
compared with ``temp_hot_thr`` for the alert and the insertion, while its
entry's hot flag is registered against ``temp_hot_thr_next``, so a rise in
the update's cycle would leave the alert raised for a row that is cold
under the new threshold. ``uod_mit`` therefore passes ``mit_upd_s2``, the OR
of ``act_a_upd_valid`` and ``act_b_upd_valid``, to ``uod_temp``, which takes
no cycle with a count update as quiet. The bound checker asserts that the
threshold never rises in a cycle with a hot entry in any bank or with a
count update (``a_rise_not_hot``). With every TEMP_SCALE register at its reset value the values are
those of earlier releases, T\ :sub:`p` = MIT_THR - 2r and P = MIT_PTHR while
MIT_PTHR is below T\ :sub:`p`. A register write in cycle w now takes effect
from cycle w+4, where the hot threshold took it from cycle w+2 and the
proactive compare from cycle w+1 in earlier releases.

3 Steps
=======

``uod_ref`` starts a step with ``ref_mit_go``. The step chooses one
aggressor A of the bank two cycles later, from the registered result of a
comparison over all 18 entries. The comparison runs in two rounds, within
groups of three entries and then among the six group winners, so that it
fits in one cycle. Among equal keys the lower entry index wins. The entries are ranked in this order:

1. wave entries that are hot, those of the layer being served first, then
   the highest count;
2. every other entry, by count.

The registered pick does not see a count update written in the cycle after
the go. When such an update leaves its entry hot and the pick is cold, the
updated entry is chosen instead, so that the choice always agrees with the
entries' hot flags. A step of kind ``UOD_MJOB_RFM`` takes the chosen entry
whatever its count. ``UOD_MJOB_PENDING`` takes it only if it is hot.
``UOD_MJOB_PROACT`` takes it if it is hot or at least the proactive
threshold P in force. Otherwise no step is run and the bank stops being busy
after the two selection cycles. Choosing a hot wave entry
makes its layer the one being served, and a step gives its own victims the
other layer bit. The wave of victim refreshes is therefore served one layer
at a time, oldest first, which keeps it compact (section 8).

The step then issues, on lane B, ACT and PRE of each victim (distance 1, or 1
and 2 with radius 2, in the order -2, -1, +1, +2), and last the counter-reset
ACT of A and its PRE. The neighbours and their valid bits come from
``uod_row``, so a victim outside A's region (normal or spare rows, no wrap)
is skipped. The radius comes with the go from the slot scheduler, which
sized the step for it, and is latched with the go. A's entry is removed by
the update of the reset ACT.

The row timing of each bank is counted from the grants, as below.

=====================================  =========================================
Interval                               Minimum
=====================================  =========================================
ACT grant to PRE grant                 ``UOD_ARR_TRAS`` (13 cycles)
PRE grant to next ACT grant            ``UOD_ARR_TRP`` (7 cycles)
Last PRE grant to busy low             exactly ``UOD_ARR_TRP``
=====================================  =========================================

``mit_step_busy`` is high from the cycle after the go until the row timing
of the last PRE has run out. A radius-2 step with no wait for lane B takes
2 + 5 x 20 = 102 cycles, and a radius-1 step 62 cycles.

A directed step, of kind ``UOD_MJOB_NRR`` or ``UOD_MJOB_HELD``, takes its
aggressor from a register of the bank instead of an entry, and runs the same
sequence. It is chosen in the same cycle as any other step, from the same
choice. When the bank has a hot entry, the step runs as a pending step
instead (section 3.1).

Every bank can run a step at the same time. The unit presents one lane B
request at a time from a register, choosing among the banks whose next
operation is due by round-robin from the bank after the last one loaded. A
new request is loaded in the cycle of a grant, so lane B can take a
mitigation operation every cycle. A victim found outside the region costs
one idle cycle of the request register.

3.1 Neighbor refresh
--------------------

Each bank has two row registers for NRR. The NRR row is written from
``row_nrr_prow_p4`` in cycle 4 of an accepted NRR, the physical row that
``uod_row`` found in the lookup of the command. The request holder keeps one
row that met pending work. ``mit_held`` shows the holders and feeds NRR_PEND.

The NRR slot's one step has kind ``UOD_MJOB_NRR``. Its earliest go is in
cycle 4, the cycle in which the NRR row is written, and the choice falls two
cycles later, so the row is always there when it is read. The choice in
``STEP_SELECT2`` is as follows.

=======================  ==============================  =====================================
Kind                     Bank has a hot entry            Bank has none
=======================  ==============================  =====================================
``UOD_MJOB_NRR``         step from the chosen entry,     directed step on the NRR row, holder
                         NRR row to the holder if        unchanged
                         empty, else dropped
``UOD_MJOB_HELD``        step from the chosen entry,     directed step on the held row, holder
                         holder kept                     released
=======================  ==============================  =====================================

The test for a hot entry and the step's aggressor both come from the
choice of section 3, which sees a row that turned hot in the cycle after
the go, so a directed step never starts beside a hot row and the slot
always runs one step. The live hot flags are also tested, and a bank that
they show hot runs a step from the chosen entry whatever its count, as an
RFM does. The bound checker asserts that the choice and the flags agree in
every choice cycle. ``ref_nrr_close`` ends an NRR slot that started no step, and
the NRR row then goes to the holder or is dropped in the same way. A
directed step is never hot itself. Its victims are counted and enter the
pending list as wave entries exactly as those of a proactive step, and A's
entry, if it has one, is removed by the update of the reset ACT.

An NRR whose own lookup found an uncorrectable entry in its bank's hard
table arrives with ``row_nrr_lost_p4`` beside ``row_nrr_valid_p4``. Its row
is not written to the bank. It is dropped in cycle 4 instead, as a drop of
its bank, and the holder keeps what it held. ``uod_mit`` remembers the lost
row per bank in ``mit_lost_wait`` until the bank's next go or
``ref_nrr_close``, and passes an NRR go of that bank to the bank as kind
``UOD_MJOB_PENDING``. The slot then runs the pending step that a REFab slot
would run if the bank has a hot entry, and no step otherwise. The bank
itself never sees an NRR go without its row, so its choice table above and
the holder proof hold as they are. The lost row is visible in the drop flag
from cycle 5 of the NRR, which is earlier than the outcome of an NRR that
reaches its bank.

A drop of any bank sets the sticky drop flag. The lowest dropping bank of a
cycle is recorded while the flag is clear, and also in the cycle in which the
clear from MIT_STAT bit 1 arrives, so a drop in that cycle survives the
clear. Drops of lost rows and drops at a choice or a close of the same cycle
are ranked together.

4 Alert and Back-Off
====================

The alert rises in the cycle after any update with a count at or above
T\ :sub:`p`, from either lane, and is also held high while any entry is hot.
From a host ACT in cycle 0 it is high in cycle 7 (lane A in cycle 4, update
in cycle 6). It stays high for at least max(MIT_HOLD, 1) cycles and until no
bank has pending work. A bank has pending work while it holds a hot entry or
runs a step whose aggressor was hot.

A host ACT is counted for the back-off when the alert was high in the cycle
before the ACT was on the host row lane, which is the value the host saw when
it sent the command. The per-bank counts restart at zero when that delayed
alert rises. Every counted ACT that finds its bank's count already at
MIT_BOLIM or above pulses ``mit_bo_viol_valid`` with the bank, one cycle
after lane A, so the ninth ACT and every later one are reported with the
reset limit of 8. The counts saturate at 255.

5 Overflow
==========

A hot row that finds no room sets ``mit_ovf_flag`` and adds one to
``mit_ovf_cnt``. Both lanes can overflow in one cycle, which adds two. The
flag is cleared by ``reg_mit_ovf_clr``, and an overflow in the same cycle
wins. The counter saturates at 65,535 and is cleared by ``reg_mit_cnt_clr``,
after which the overflows of that cycle are counted.

6 Registers and Outputs
=======================

The unit's status outputs are registered and have the meaning below.

========================  ============================================================
Output                    Meaning
========================  ============================================================
``alert``                 section 4
``mit_pending[b]``        bank b holds a hot entry or runs a step of a hot aggressor
``mit_upd_s2``            a count update reaches the tables in this cycle, on either lane
                          (the OR of the two update valids, not registered in the unit)
``mit_proact[b]``         the first-ranked entry of bank b is at or above P
``mit_any[b]``            bank b holds any entry
``mit_step_busy[b]``      section 3
``mit_*_track_hit/cnt``   tracked count of the lane's ACT, cycle a+1
========================  ============================================================

7 Bound
=======

With alert threshold T, no row exceeds T + 8 activations before its victims
are refreshed, under these conditions, where T is T_eff and stays constant:

* the host keeps ACTs to one bank at least tRC (20 cycles) apart, sends no
  command to a bank inside its slot, and issues at most 8 ACTs per bank
  while it sees the alert high;
* the host sends RFM to the banks in MIT_PEND until the alert falls, and ECS
  opens no row in a bank with pending work;
* T is at least 10 + 4r (14 with radius 1, 18 with radius 2);
* no counter field of the row has a parity error, because the parity rule
  only ever raises a count;
* no overflow occurs, which section 8 shows for these conditions.

Take a row X at count T\ :sub:`p` - 1 just before it becomes hot. From then
until its own step X is hot, so it is tracked and the alert is high. If a
host ACT made X hot, the next host ACT to the bank comes at least 20 cycles
later, after the alert rose in cycle 7. If a lane B ACT made X hot, the bank
is inside a slot and the alert rises before the slot ends. So every later
host ACT to X is counted, and there are at most 8, plus possibly the one that
made X hot while the alert was low.

Every step chooses a hot row while the bank has one, because hot entries
rank above cold ones. A row that has been reset can reach at most
1 + 8 + 2r while X is hot, which is below T\ :sub:`p` by the condition on T,
so it is never chosen again before X. Each of X's 2r neighbours is therefore
stepped at most once before X, and X receives at most 2r victim refreshes.
Before its own step X holds at most

   (T\ :sub:`p` - 1) + 1 + 8 + 2r = T + 8

activations. The bound does not depend on the order among hot rows, so the
ranking of section 3 is free to serve the size limits.

8 Table and List Sizes
======================

A hot row of a bank is either a seed (made hot by the host or by ECS, never
touched by a step since) or a wave entry.

Seeds. The host makes at most 8 rows hot with counted ACTs in one alert
period and one more with the ACT that raised the alert. ECS and a step on a
cold aggressor can only make rows hot while the bank has no hot row, and
their first hot row makes the bank pending. A bank therefore holds at most 9
seeds.

Wave. A step's new hot rows lie within r rows of its aggressor, and the
aggressors are the wave's own rows, so the wave grows outward from the first
step in two fronts. Serving the oldest layer first keeps each front to at
most r rows of the layer being served and r rows of the next one, so a bank
holds at most 4r wave entries (8 with radius 2). Served by count alone, a
row that lags behind its front stays hot while the front runs on, and such
rows pile up. A model search found 20 hot rows in one bank that way.

In total a bank holds at most 9 + 4r = 17 hot rows with radius 2, against 18
entries, and the table keeps at least one cold candidate for proactive
steps. With radius 1 the total is 13. The wave bound is argued, not proved:
it was checked by a randomized search of a behavioural model of these rules
over about 50,000 adversarial episodes (at most 14 hot rows, 8 of them wave
entries, with radius 2) and by the randomized episodes of the unit
testbench, which found no overflow.

9 Review Cases
==============

The three cases of the second reading of the plan are settled as follows.

======  =================================================  ==========================
Case    Settlement                                         Test in ``uod_mit_tb``
======  =================================================  ==========================
R2-1    The alert rises on a hot count from either lane,   ``case1_proactive``
        so a proactive step that makes a victim hot
        raises it.
R2-2    Pending work starts at T - 2r, which absorbs the   ``case2_radius2_chain``
        victim refreshes of section 7.
R2-5    A hot row takes a list entry or any free or cold   ``case5_list_overflow``
        table entry, and the wave is served one layer at
        a time, which bounds the hot rows to 17.
======  =================================================  ==========================

10 Verification
===============

The unit testbench ``uod_mit_tb`` drives both lanes, stands in for the
counter unit, the slot scheduler and the temperature unit at the reset
scales (section 2), computes the neighbours as row mapping
does, and keeps a model of the array with true activation counts and its own
model of the entries, the ranking and the step choice. It checks every
tracked count, the rows and counts that each bank's entries hold once the
bank has settled, every step's aggressor and victims, the lane B row timing, the
busy window, the status outputs, the back-off pulses, the overflow count, the
alert latency and hold, and that no true count passes T + 8. The host obeys
the back-off rule and sends RFM to the pending banks. Each test prints
``METRIC max_over_T`` (the largest true count minus T) and
``METRIC alert_latency_max`` (host ACT to alert high, in cycles, -1 where no
host ACT raised it).

The results below were measured with seed 1 by the simulator. Seeds 2 to 5
passed as well, with no max_over_T above 6.

==========================  ==============  ==================  =====================
Test                        max_over_T      alert latency       Case
==========================  ==============  ==================  =====================
``replace``                 -159            7                   replacement rules
``alert_hold`` (64, 600)    -2              7                   latency, hold
``backoff``                 -4              7                   limit and one past,
                                                                two banks
``victims`` (r2, r1)        -5              -1                  region edges, counts
                                                                on victims
``case1_proactive``         6               6                   R2-1
``case2_radius2_chain``     5               7                   R2-2
``case5_list_overflow``     -2              7                   R2-5
``dr2_four_seeds``          -3              7                   DR-2
``dr2_region``              -3              7                   DR-2
``adversarial``             -1              7                   DR-2, both radii
``hammer32``                -4              7                   all 32 banks
``radius1_random``          -2              7                   radius 1, lane B
                                                                back-pressure
``lowering``                -8              -1                  lower threshold in
                                                                force (section 2)
==========================  ==============  ==================  =====================

The ``lowering`` test tracks three rows, lowers MIT_THR at the stand-in so
that one row is at the new hot threshold, and checks that the threshold, the
bank's pending bit and the alert change in the cycles given in section 2 with
no ACT to the rows, and that the pending step then mitigates that row. It was
added with the temperature unit and run with seeds 1 and 2.

The test ``nrr_choice`` starts two NRR steps and a held step each one cycle
after a host ACT that makes a row of the bank hot, so that the count update
lands between the go and the choice. It checks that each slot mitigates the
hot row, that the NRR rows go to the empty holders and the held request
stays held, and that the registered pick had not seen the row in each of
the three choices. It was run with seeds 1 and 2.

The test ``lowering_insert`` fills a bank's table with 12 cold rows and
lowers the hot threshold so that the lower value is in force one cycle
before, in or one cycle after the count update of a lane A ACT that inserts
a new row. The lowering makes the 12 rows hot, and the new row is hot only
under the lower value. The test checks that the lowering fell in the cycle
meant, which rows the bank holds afterwards, the overflow count, the alert
and the pending bit, and that pending steps then mitigate every hot row that
the bank tracks. It was run with seeds 1 and 2.

The test ``nrr_lost`` sends NRRs whose lookup found the table
uncorrectable into a bank with no pending work and an empty holder, with a
held request, with pending work, and with pending work and a held request.
It checks that no directed step runs on the lost row, that the pending step
runs where there is pending work, that the holder is unchanged and its
request later runs as a held step, and that each lost row is reported as a
drop, including a lost row of a lower bank in the cycle of a close drop and
one in the cycle of the drop clear. It was run with seeds 1 and 2.

The test ``rise_hot_update`` runs the temperature unit ``uod_temp`` in the
bench in place of the stand-in, with the unit's alert and MIT_PEND, and
lowers TEMP_SCALE0 from 15 to 11 (hot threshold 196 to 146). It then raises
it back so that the rise is decided from 3 cycles before to 3 cycles after
a count update that takes a row from 149 to 150, hot under 146 only: that of
a host ACT on lane A, then that of a victim refresh of a proactive step on
lane B, whose cycle from the go a first round measures. A monitor checks in every cycle that the threshold never rises
with a hot entry or a hot count update, that a waiting rise is applied at
the end of every quiet cycle and only then, and that MIT_PEND is set by the
cycle after the alert rises. The row is mitigated, and the rise is in force
from the cycle after the alert falls, at every offset up to 0, and at a
positive offset the rise is in force first and the row stays cold. On the
RTL of release 1.7 the test failed at offset 0 (design review, TS-5). It
was run with seeds 1 and 2.

The target is the specification's limit of T + 8, so every max_over_T must
be 8 or less. These figures are from the unit testbench only. The top-level
test of the bound with the real counter unit and slot scheduler was not run
with this unit.
