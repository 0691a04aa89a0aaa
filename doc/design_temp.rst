=====================================
Ulysses-ODECC Temperature Scaling
=====================================

``uod_temp`` turns the die's temperature range and the mitigation registers
into the effective alert threshold T_eff, the hot threshold H and the
proactive threshold P that mitigation uses, as the Ulysses-ODECC Interface
Specification, section 15, defines them. The range code is synchronized and
filtered, the range in use selects a scale, and a pipeline of two registered
stages computes a candidate set every cycle. The set in force takes the
candidate under the change rule, and the three values always change in the
same cycle.

1 Pipeline
==========

The stages are listed below. Cycle c is the first cycle in which the range in
use and the registers hold the values that the candidate is computed from.
For a code that S first shows in cycle k, c is k+16. For a register write in
cycle w, c is w+1.

=====  ========================================================================
Cycle  Step
=====  ========================================================================
c      range select, scale lookup, window W, and the two products of 11 by 5
       bits, registered (stage 1)
c+1    quotients, floor, H, scaled window Ws and P, registered as the
       candidate (stage 2)
c+2    candidate compared with the set in force, and the set in force loaded
       at the end of the cycle when the change rule allows
c+3    new set in force seen by ``uod_mit``, ``uod_act`` and TEMP_STAT
=====  ========================================================================

A settled code is therefore in force from cycle k+19 and a register write
from cycle w+4, as section 15.3 of the specification requires, unless the
change is a rise that the change rule holds.

2 Ports
=======

The ports of the unit are listed below. Every input but ``temp_code`` is
driven from a flop in ``uod_reg`` or ``uod_mit``, except ``mit_upd_s2``,
which ``uod_mit`` forms as the OR of the two update valids, flops of
``uod_act``.

=====================  ===  =====  ==============================================
Port                   Dir  Bits   Use
=====================  ===  =====  ==============================================
``temp_code``          in   3      sensor range in Gray code, asynchronous
``reg_temp_force``     in   1      TEMP_CTL bit 7, software range selected
``reg_temp_range``     in   3      TEMP_CTL bits 2:0, software range
``reg_temp_scale``     in   32     TEMP_SCALEi in bits 4i+3:4i
``reg_mit_thr``        in   11     MIT_THR
``reg_mit_pthr``       in   11     MIT_PTHR
``reg_mit_radius2``    in   1      blast radius 2
``alert``              in   1      alert of ``uod_mit``
``mit_pending``        in   32     banks with pending work (MIT_PEND)
``mit_upd_s2``         in   1      a count update reaches the tables of
                                   ``uod_mit`` in this cycle, on either
                                   lane
``temp_range_acc``     out  3      accepted range, registered
``temp_range_use``     out  3      range in use, combinational
``temp_rise_wait``     out  1      candidate H above the H in force,
                                   combinational
``temp_t_eff``         out  11     T_eff in force, registered
``temp_hot_thr``       out  11     H in force, registered
``temp_hot_thr_next``  out  11     D input of the H register, combinational
``temp_pro_thr``       out  11     P in force, registered
=====================  ===  =====  ==============================================

3 Synchronizer and Filter
=========================

Each bit of ``temp_code`` passes through its own two-flop synchronizer in the
wrapper ``uod_sync``, so the synchronized code S (``temp_code_sync``) can
show an intermediate code for one cycle when the pin changes several bits at
once. S is decoded from Gray code to the binary range ``temp_range_sync`` by
XOR gates in the same cycle, as listed below, with g the bits of S.

=====  ==============
Bit    Range bit
=====  ==============
2      g2
1      g2 ^ g1
0      g2 ^ g1 ^ g0
=====  ==============

The decode is one to one, so the filter counts the same runs as it would on
the code, and the accepted range register holds the binary range that
TEMP_STAT and the scale select read. The decode adds no register and no
cycle.

The filter holds the range it is counting (``temp_seen``), a 4-bit count
(``temp_held``) and the accepted range. In a cycle whose decoded range
differs from ``temp_seen``, the range is taken and the count cleared.
Otherwise the count steps up and saturates at 15. The count is 14 in the
sixteenth cycle of an unchanged S, and that cycle loads the decoded range
into the accepted range. A code that S shows in cycle k and holds through
cycle k+15 is therefore accepted as its range from cycle k+16, and a code
held for fewer than 16 cycles never reaches the accepted range.

4 Range Select
==============

The range in use is the software range when ``reg_temp_force`` is set and
the accepted range otherwise. It is combinational, so a write of TEMP_CTL
selects the range in the next cycle and a cleared bit 7 returns at once to
the range that the filter has accepted by then. The filter keeps running
while the software range is selected.

5 Arithmetic
============

The factor (s+1)/16 is a multiply by a 5-bit value and a shift right by 4,
so no divider is needed. Both products are at most 2047 x 16 = 32,752 and
are held in 15 bits. The quotient of MIT_THR x (s+1) is registered as its 11
high bits. The window product is registered whole, because its low bits
decide the raise of Ws.

The values are formed as listed below, with r the blast radius of the
stage.

========  ==================================================================
Value     Logic
========  ==================================================================
W         MIT_THR - MIT_PTHR - 2r in 13 bits, 0 when negative (stage 1)
T_eff     the larger of 10 + 4r and the threshold's quotient (stage 2)
H         T_eff - 2r (stage 2)
Ws        quotient of the window product, with bit 0 set when the quotient
          is 0 and the product is not (stage 2)
P         H - Ws, or 0 when Ws is at or above H (stage 2)
========  ==================================================================

A window of 1 or more gives a product of 1 or more, because the factor is at
least 1, so a nonzero product with a zero quotient is exactly the case that
section 15.2 raises to 1. The radius is registered in stage 1 with the
products, so that a candidate is always computed from one radius.

6 Change Rule
=============

The candidate is compared with the set in force every cycle. A candidate
whose H is at or below the H in force is applied at the end of the cycle.
Otherwise it is applied only at the end of a quiet cycle, and
``temp_rise_wait`` is set. A cycle is quiet when ``alert`` is low,
``mit_pending`` is zero, ``temp_live_lowered`` is clear and ``mit_upd_s2``
is low. The three registers of the set in force load together from the
candidate, so they never hold values of two candidates.

``temp_live_lowered`` is set in the cycle after a candidate whose H is below
the H in force, which is the first cycle of the lower H. ``uod_mit``
registers the alert and its pending bits from the hot flags, so in that
cycle neither shows the rows that the lowering has made hot, and a rise
decided then must not be taken. The rise waits at least one cycle more, and
for the whole episode when a row has become hot. A rise or a candidate with
the same H leaves the flag clear, because the alert and the pending bits
then show rows hot under an H at or below the new one, and such a rise keeps
its timing.

``mit_upd_s2`` covers the cycle of a count update. ``uod_mit`` compares the
update's count with the H in force for the alert and for the choice of the
update's entry, and registers the entry's hot flag against
``temp_hot_thr_next``. A rise applied at the end of the update's cycle
would leave a row at or above the old H and below the new one cold, with
the alert raised for it and no pending bit. The alert shows the update from
the next cycle, which holds the rise from then on, so only the update's own
cycle needs the term. The term is the update's valid and not its compare
with H, because that compare would lie in front of ``temp_hot_thr_next``. A
rise decided in a cycle with a count update of a cold row therefore waits
one cycle more than it needs to. A bit registered from the update, as the
lowering flag is, would cover the cycle after the update only, which the
alert already holds.

``temp_hot_thr_next`` is the D input of the H register. ``uod_mit`` compares
it with the count of every table entry to form the registered hot bits, so
the logic in front of it is kept to one 11-bit compare of two flops, the
quiet term (``alert``, the OR of the 32 ``mit_pending`` bits,
``temp_live_lowered`` and ``mit_upd_s2``, all flops or the OR of two flops)
and a two-way multiplexer. The flag's own
compare (candidate H below the H in force) runs between flops.

The rule compares H alone, as the specification does. A candidate with the
same H is therefore applied at once even when its T_eff or P is higher. This
happens after a write of MIT_PTHR that narrows the window, which raises P,
and after a change of radius from 1 to 2 while the floor holds T_eff, which
raises T_eff by 2 with H unchanged (a quotient of 16 gives T_eff 16 and H 14
with r = 1, and T_eff 18 and H 14 with r = 2).

7 Reset
=======

Every flop of the unit is reset, to the values listed below.

=====================================  ======  ===============================
Flops                                  Bits    Reset value
=====================================  ======  ===============================
synchronizer                           6       0
filter code, count and accepted range  10      0
stage 1 valid, products and radius     28      0
candidate T_eff, H and P               33      2047 each
set in force T_eff, H and P            33      2047 each
lowering flag                          1       0
=====================================  ======  ===============================

The RTL declares these 111 flops. The stage 1 valid flop is set in the first
cycle after reset, and the candidate keeps its reset value until stage 1 is
valid. With cycle 0 the cycle in which reset ends, the candidate computed
from the registers appears in cycle 2, where it is a lowering of the reset
set, and the set in force is the one the registers give from cycle 3. Before
that, the candidate equals the set in force, so ``temp_rise_wait`` reads 0.

8 Timing
========

Stage 1 holds the longest path of the unit. It runs from the TEMP_CTL flops
through the range multiplexer, the scale multiplexer of 8 inputs and the
increment of the scale into both multipliers. The subtraction and clamp of W
run beside the scale lookup. Stage 2 is a compare and multiplexer for the
floor followed by two subtractions of 11 bits and a clamp. The path into
``temp_hot_thr_next`` starts at flops and has the depth given in section 6.
The count-update term comes from the two update valids of ``uod_act``
through one OR in ``uod_mit`` and one input of the quiet AND. It settles
before the 11-bit compare of the candidate with the H in force, as the other
quiet terms do, so the select of the multiplexer still waits for that
compare alone. The Gray decode puts two XOR levels between the synchronizer and the
filter's compare.

9 Assertions
============

Two checkers are bound into ``uod_temp``. ``uod_temp_fv_sva`` holds the
properties that the formal proof reads (Formal Proofs, section 3.8): the
filter, the range select, the candidate against the formula of section 15.2
of the interface specification, the change rule and the set in force. The
unit testbench and the top level run it in simulation as well.
``uod_temp_sva`` adds the checks below, which the proof does not make, and the
cover points.

=====================  ======================================================
Property               Check
=====================  ======================================================
a_range_decode         decoded range, encoded again in Gray code, equal to S
a_cand_reset           candidate at 2047 until stage 1 is valid
a_live_reset           set in force at 2047 until a computed candidate is
                       applied
=====================  ======================================================

``uod_temp_sva`` also holds the cover points below.

======================  =====================================================
Cover point             Event
======================  =====================================================
c_temp_filter_reject    the decoded range leaves a range that it held for
                        fewer than 16 cycles and that is not the accepted
                        range
c_temp_filter_accept    accepted range changes
c_temp_forced_range     software range selected and different from the
                        accepted range
c_temp_lower_applied    candidate H below the H in force
c_temp_rise_waiting     candidate H above the H in force in a cycle that is
                        not quiet
c_temp_rise_applied     waiting rise followed by a quiet cycle
c_temp_rise_update      rise waiting in a cycle that only a count update
                        keeps from being quiet
c_temp_floor_clamp      threshold quotient below 10 + 4r in stage 1
c_temp_window_kept      window product below 16 and not 0, raised to 1
======================  =====================================================

10 Unit Testbench
=================

``uod_temp_tb`` drives the unit with its own cycle model of section 15 of
the specification, which samples the pin at every edge, and compares S, the
decoded range, the accepted range, the range in use, the rise-waiting bit,
the set in force and ``temp_hot_thr_next`` in every cycle. The bench drives
the pin with the Gray code of a range, and its model decodes S by its own
function. Its tests are listed below. The test list runs all but
``rise_after_lowering`` in one line a seed (``temp_unit``) and
``rise_after_lowering`` in lines of its own, each with seeds 1 and 2.

=====================  ========================================================
Test                   Content
=====================  ========================================================
examples               the seven worked examples of section 15.2 through the
                       software range, each checked against the table in cycle
                       w+4
ranges                 each of the eight ranges held on the pin in random
                       order, with a different scale in every TEMP_SCALE
                       register, and the accepted range, the range in use and
                       the set in force checked for each
filter                 pin steps at random phases of the clock, glitches of
                       every length from 1 to 15 cycles, and the cycles k+16
                       and k+19 of each step measured. One step in four goes
                       to the next range, one in four to a range whose code
                       differs in two or three bits with the bits changed a
                       cycle apart, one in four to such a range with the bits
                       changed at once, and one in four to any range. The set
                       in force is checked against the scale of the new range
force                  software range selected and released during a filter
                       count, before and after the acceptance
change_rule            lowerings under the alert or pending work, rises held by
                       each and by count updates and applied after the first
                       quiet cycle, a waiting rise replaced by a lower
                       candidate, and radius changes both ways
reset                  reset in mid-filter, and reset with a rise waiting
random                 40,000 cycles of random registers, pin, software range,
                       alert, pending work and count updates
sweep                  every MIT_THR at every scale and both radii, one a
                       cycle, with MIT_PTHR drawn near the hot threshold
rise_after_lowering    a lowering and the rise back, with the rise decided 0
                       to 6 cycles after the lowering is in force, through
                       TEMP_SCALE, MIT_THR, TEMP_CTL and MIT_CTL. A model of
                       the mitigation unit gives the alert and MIT_PEND one
                       cycle after the hot rows and runs the steps of the
                       host's RFMs. The test fails when the hot threshold
                       rises after a cycle in which a tracked row was hot or
                       under its step, and when no rise is decided in the
                       first cycle of a lowering with the alert low
=====================  ========================================================

With a gap of 0 the rise of ``rise_after_lowering`` is decided in the first
cycle of the lowering. It waits for the episode that the lowering starts and
is in force after the first quiet cycle that follows.

The rule against a count update needs the mitigation unit itself, so it is
tested in ``uod_mit_tb`` (test ``rise_hot_update``), which runs this unit
with the real alert and MIT_PEND (Ulysses-ODECC Mitigation Unit, section
10), and at the top level by ``temp_rise_hot_act``.
