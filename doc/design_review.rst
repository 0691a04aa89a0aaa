=============================
Ulysses-ODECC Design Review
=============================

1 Method
========

The plan was reviewed before any design work by reviewers who had no part in
it and who were given only the requirements and the plan. Each worked
concrete cases through it step by step, hunting one kind of fault: ordinary
operation, limits, errors and mode changes, and budgets. A second reading of
the plan against the requirements added the cases of table 2. Only faults
shown by a failing case are listed.

The x4 organization of release 1.1 changed the plan and was reviewed in the
same way before its design work, by one reviewer who had no part in it and
was given the requirements and the whole plan. The reviewer worked cases of
the x4 addition through the plan in ordinary operation, at limits and mode
changes, and against its budgets. Its findings are in section 3. No finding
eased a requirement.

2 Findings
==========

The table below lists every finding with its failing case, severity, fix and
the test or run that covers it. A test named here is in the test list and runs
under ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR-1
     - WR or WRM A to codeword C, then WRM B to C a few cycles later. B reads
       the array before A's write lands and writes back without A's bytes.
     - high
     - Array read latency 1, merge and check bits in one stage, write-back 4
       cycles after the read. A four-entry history of array writes feeds the
       youngest matching write into the WRM merge, the write issued in the
       same cycle included.
     - top ``wrm_gap_sweep`` (gaps 1 to 8), ``random_traffic``, ``uod_datapath_tb``, formal ``fwd_no_byte_lost``
   * - DR-2
     - Many-sided hammering with rows prepared at T-1 around the back-off
       targets overflows a 12-entry table. A dropped row comes back at T+1
       after the alert has fallen and reaches T+9.
     - high
     - Per-bank mitigation job with a pending list, processed highest first
       across slots, alert held while any bank has pending work, overflow
       flag and counter.
     - top ``hammer_t8``, ``alert_two_banks``, ``uod_mit_tb dr2_four_seeds``, ``dr2_region``, ``adversarial``
   * - DR-3
     - A row at T+8 is opened again by ECS or by its own counter-reset ACT
       before its victims are refreshed.
     - high
     - ECS never opens a row in a bank with pending work. Victims are
       refreshed before the aggressor's counter-reset ACT.
     - top ``t8_ecs_cursor``
   * - DR-4
     - A parity error on a row tracked at T+6 replaces its count by T.
     - medium
     - A bad field becomes the larger of T and the tracked count, and a
       table entry is never lowered except by mitigation.
     - top ``mit_parity``, ``uod_row_tb`` counter rules
   * - DR-5
     - A host that refreshes only with REFSB starves automatic ECS.
     - medium
     - ECS may run in REFSB slots that cover its bank, using read and write
       lane cycles that host traffic leaves free. A status bit reports a
       pass behind schedule.
     - top ``ecs_refsb_only``
   * - DR-6
     - The refresh timer and the host's REFs run at an unknown phase, so 4
       postponed REFs raised the flag and a fourth pull-in was skipped.
     - medium
     - Credit range -5 to +5, flag above +5, skip only at -5.
     - top ``refresh_credit``, ``refresh_phases``, ``uod_ref_tb`` credit phases
   * - DR-7
     - The pass counter cleared at each pass end.
     - medium
     - The pass counter clears only on command.
     - top ``ecs_manual``
   * - DR-8
     - A radius-2 mitigation step does not fit a DDR5-size RFM window.
     - medium
     - Slot-length floors that fit the work.
     - top ``rfm_floor``, ``uod_ref_tb`` floor spacing
   * - DR-9
     - ECS pacing with an integer cycle count per codeword runs 0.008 %
       fast, so a 12-hour pass ends early.
     - low
     - Fractional accumulator at exactly 2^28 codewords per programmed
       period, with no divider.
     - ``uod_ecs_tb`` pacing
   * - R2-1
     - A proactive step pushes a neighbour to T into the pending list, no
       table entry reaches T and the alert stays low, so the host may keep
       activating that row.
     - high
     - The alert rises on a hot count from either lane, so a maintenance
       activation that makes a row hot raises it.
     - ``uod_mit_tb case1_proactive``
   * - R2-2
     - Radius 2, three adjacent rows at T-1. Victim refreshes of the first two
       steps take the third to T+1, and 8 back-off ACTs then take it to T+9.
     - high
     - Pending work and the alert start at T - 2r, which absorbs the victim
       refreshes that a waiting hot row can receive.
     - ``uod_mit_tb case2_radius2_chain``
   * - R2-3
     - 32 RFM slots in consecutive cycles need 320 lane B operations, far
       more than fit in the slots, so steps overrun their slots.
     - high
     - A step starts only when it fits in its slot with lane B shared among
       every open slot. A step not started leaves its bank pending.
     - ``uod_ref_tb`` 32 RFMs in consecutive cycles, REFAB with 32 pending banks
   * - R2-4
     - The counter fields hold arbitrary values at power-up, so most first
       ACTs raise the alert.
     - high
     - A counter initialization sweep with REFCLR after the fuse load, before
       row commands are accepted, with a shortened test mode.
     - top ``reset_init`` (short sweep), ``uod_ref_tb`` full and short sweeps
   * - R2-5
     - Radius 2, a crafted region at T-1. The six-entry pending list must hold
       seven rows and drops one at T, which later reaches T+9.
     - high
     - A hot row takes a list entry or any free or cold table entry, and the
       wave is served one layer at a time, which bounds the hot rows of a
       bank to 17 of its 18 entries.
     - ``uod_mit_tb case5_list_overflow``

3 x4 Organization
=================

The table below lists the findings of the x4 review in the same form. Each
covering test is planned in section 8 of the Ulysses-ODECC Top-Level
Test Plan.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - X4-1
     - An x4 write onto an uncorrectable codeword keeps the other half, so it
       was poisoned whole, and the write of the other half, forwarded or
       through the array, poisoned it again. A poisoned codeword could never
       be cleared by x4 writes, and after power-up over random contents about
       46 % of codewords read uncorrectable once the host had written both
       halves.
     - high
     - Poison is a mark per half, with three reserved syndromes (P_lo, P_hi,
       P) of which no two differ by an even column. A half stays marked only
       while it was unknown and still holds an old byte, and an empty mark
       writes normal check bits. The write history carries the 2-bit mark,
       and an x4 read of an unmarked half has rue low. The rule holds in x8
       too.
     - top ``x4_double_gap_sweep`` (gaps 1 to 8), ``x4_random_init``,
       ``x8_wrm_clear_half``, ``uod_datapath_tb``, ``scripts/ecc_tables.py``
       (mark syndromes and their pairwise rule)
   * - X4-2
     - Override or injection on write A, then a write B to the same codeword.
       At gaps 1 to 4 B forwards A's data from before the planted error and
       the array ends clean. At 5 or more B reads the error and is marked or
       miscorrected, so the outcome depends on the gap.
     - low
     - None. Kept as released, with the window stated in the specification
       (1 to 4 forwarded, 5 or more through the array).
     - top ``x4_test_modes`` (gaps 1 to 8)
   * - X4-3
     - Bypass set, a single-bit error in the high half, then an x4 write of
       the low half. The merge took the uncorrected data and re-encoded it,
       so the error became a valid codeword with wrong data, silent once
       bypass is cleared.
     - medium
     - Bypass acts on the host read port and the capture registers only.
       Every write merges corrected old data, in both organizations.
     - top ``x4_bypass_merge``, ``x8_wrm_bypass_merge``
   * - X4-4
     - A double-bit error on a clean codeword whose syndrome equals a half
       mark. The decoder takes the other half as known, although it can hold
       one of the flipped bits. An x4 read of that half returns wrong data
       with rue low, and a write that keeps bytes of that half only writes it
       back with normal check bits. Found while the datapath was built, after
       the review.
     - medium
     - No full fix exists in an 8-bit code, because every even syndrome that
       is no column is reached by 64 double-bit errors. The generator picks
       the half marks with the fewest such errors (66 of 9,180), and the
       interface specification states the limit. In x4 the double-bit figure
       was 1,602 against the requirement's 1,536. Superseded by the fill of
       half marks (HM-1, section 4).
     - ``scripts/ecc_tables.py`` (counts), top ``ecc_double_all`` (x8 reads
       flag every one)

4 Qualified Half Marks and Self-Checking Trees
==============================================

HM-1 was found while building the x4 organization and led to the fill of
half marks. The plan that fixes it and the plan of the self-checking trees
were then reviewed by one reviewer who had no part in them, hunting faults in
ordinary operation, at limits and mode changes, and against the budgets. The
table below lists the findings in the same form.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - HM-1
     - A double error whose syndrome is P_lo or P_hi with a flipped bit in
       the half that the mark declares known. An x4 read of that half returns
       wrong data with rue low, and a write that keeps only that half writes
       the flip with normal check bits, in x8 as well. 1,602 of 9,180
       patterns are silent in x4, against 1,536.
     - high
     - x8 goes back to the rules of release 1.0 (P for any kept byte of an
       uncorrectable codeword, no half mark written or accepted). In x4 a
       half mark is written with a fixed fill in the marked half and
       accepted only when that half holds the fill.
     - ``scripts/ecc_tables.py`` (counts), top ``x4_double_sweep`` (all
       9,180 patterns, both halves read, then a write of one half),
       ``x8_wrm_mark_alias``, ``uod_datapath_tb``
   * - HM-2
     - A codeword whose half equals the fill (copied by software from a
       flagged half, which reads back as the fill) and a double error outside
       that half with the half's mark syndrome passes as a half mark. One
       more pattern passes for a half one bit from the fill. The reviewer
       proposed keeping half marks in the write history only.
     - medium
     - Not adopted. Without a stored half mark, an uncorrectable codeword
       whose halves are written more than 4 cycles apart stays flagged for
       ever, which after power-up leaves about 46 % of codewords unusable
       under a controller that writes the halves apart. The residual (3 and
       7 patterns for a low or high half equal to the fill, at most 1 for a
       half one bit from it) is stated in the interface specification and
       the known issues.
     - ``scripts/ecc_tables.py`` (residual counts), top
       ``x4_fill_residual``
   * - SC-2
     - The plan described the write history as four entries plus the write
       issued in the same cycle, which would forward at a gap of 5, against
       the window of gaps 1 to 4 that the specification states.
     - low
     - Wording only. Entry 0 is the write on the array port in the current
       cycle, so the four entries cover gaps 1 to 4, as the unit already
       works.
     - top ``x4_test_modes`` and ``wrm_test_modes`` (gaps 1 to 8)
   * - SC-1
     - With the read check skipped on uncorrectable results, a stuck result
       bit in the known half of a half-marked codeword returns wrong data
       with rue low and no report, and an expected syndrome of 0 would fire
       on every read of such a codeword.
     - high
     - The read check expects 0 for a clean or corrected result and the
       decoder's own registered syndrome for an uncorrectable one, and never
       skips. This also catches a syndrome-tree fault that turns a
       correctable codeword uncorrectable.
     - top ``chk_sc1`` (stuck result bit in the known half of a half-marked
       codeword, stuck syndrome bits that turn a correctable codeword
       uncorrectable or a clean one miscorrected), the fault pulse monitor of
       every top-level run, formal ``rd_check_quiet``

5 Errant-Address Log
====================

The plan of the errant-address log was reviewed before its design work by a
reviewer who had no part in it and was given the requirements and the whole
plan, hunting faults in ordinary operation, at limits, errors and mode
changes, and against the budgets. The table below lists the findings in the
same form. No finding eased a requirement.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run that covers it
   * - LG-1
     - A corrected soft error that is never written back (host reads do not
       write) is read 200 times. Each read hits the entry and its count
       reaches 200, the same as a stuck cell, so software spends a spare on
       a transient error.
     - high
     - The count counts occurrences. Every array write to an entry's
       codeword sets its written bit, and a hit adds one only when the bit
       is set. An event is applied before its own write-back in the same
       cycle.
     - top ``log_occurrence`` (200 reads count 1, a flip written back and
       planted again counts 2 by WRM, x4 write and ECS, both halves of one
       x4 codeword count 1, saturation at 255)
   * - LG-2
     - Reading a shifting log. With the log disabled, an uncorrectable
       codeword found by ECS during the scan is only counted as missed and
       its address is recorded nowhere. With it enabled, a hit moves entries
       under the scan, so one entry is read twice and another never.
     - medium
     - Entries stay in fixed slots with a 4-bit recency rank. Software scans
       with the log running and compares LOG_EVENTS and LOG_LOST before and
       after. Disabling stays available for a deliberate freeze.
     - top ``log_scan_running`` (scan under full-rate errant traffic, scan
       with the log disabled and LOG_MISSED counting)
   * - LG-3
     - A row with a logged uncorrectable error is repaired. A later
       correctable flip in the healthy spare at the same column merges into
       the old entry (uncorrectable bit set, count up), so software
       concludes that the repair failed.
     - low
     - An event after a repair of its row takes effect never merges with an
       entry from before the repair. Entries carry the tag of the physical
       row of their events, a repair marks the entries of the row's new
       physical row as no longer current (a release, those outside the soft
       spares), and old entries stay readable.
     - top ``log_repair`` (soft repair, hard repair, release back to the
       old mapping, a row still open on its old mapping), ``log_mission``
       (repair of a logged row by SPPR_ROW), ``log_ecs_spare`` (ECS errors
       on spare rows under their own tags)

6 Temperature-Scaled Thresholds
===============================

The plan of temperature scaling was reviewed in the same way before its
design work, by a reviewer who had no part in it. The table below lists the
findings. No finding eased a requirement.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run that covers it
   * - TS-1
     - Radius 2, a lowering from T1 = 200 to T2 = 100. Thirteen rows stand
       at 195 and 12 of them are tracked. The lowering makes all 12 hot,
       back-off ACTs onto untracked rows above the new hot threshold fill
       the pending list, and the 13th row overflows and is tracked only in a
       later episode, ending above T1 + 8. The plan claimed that the
       overflow flag reports every row left untracked.
     - high
     - Not closed by more storage. An 8-entry hot spill per bank (about
       7.5 kbit) was proposed and not adopted, because victim refreshes in
       the episode can make any number of untracked rows hot, so no fixed
       size closes the case. T_eff + 8 holds with T_eff constant. The
       interface specification (section 15.5) derives the bound across a
       lowering and states what the overflow flag and count report and what
       they do not. The known issues list the weakness.
     - top ``temp_lowering_worst`` (the example above and the case of 12
       entries just below the old hot threshold with 8 back-off ACTs onto
       new rows, measured maxima printed beside the derived bound),
       ``temp_bound_scales`` (T_eff + 8 at two scales, one at the floor,
       radius 1 and 2)
   * - TS-2
     - MIT_THR 64, radius 2, MIT_PTHR 56. At scale 7 both the hot and the
       proactive threshold land on 28, so no proactive step ever runs and
       every aggressor must raise the alert.
     - medium
     - The width of the proactive window (hot threshold minus MIT_PTHR) is
       scaled, kept at least 1, and subtracted from the effective hot
       threshold. The two effective thresholds change together.
     - top ``temp_proactive`` (scale 7 and scale 3), ``temp_arith``
       (worked examples), unit ``uod_temp_tb`` and the temperature proof
       (candidate against the formula)

7 Host-Directed Neighbor Refresh
================================

The plan of neighbor refresh was reviewed in the same way before its design
work, by a reviewer who had no part in it. The table below lists the
findings. No finding eased a requirement.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run that covers it
   * - NR-1
     - ``nrr(5, r1)`` meets pending work and is held. After the episode
       ``nrr(5, r2)`` finds r1 held and r2 is dropped, although its own slot
       could run a step. A host that cleared its own count for r2 never
       sends it again.
     - medium
     - An NRR slot with no pending work runs its own row and leaves a held
       request held. A row is dropped only when the bank has pending work
       and a request is already held, and the drop sets a sticky bit and
       records the bank (interface specification, sections 16.3 and 16.4).
     - top ``nrr_held_then_own`` (held request run in a REFAB slot and in a
       REFSB slot after the own NRR ran), ``nrr_drop`` (drop only with
       pending work and a full holder, bit and first bank, clear),
       unit ``uod_ref_tb`` test ``ref_nrr``
   * - NR-2
     - A held ``nrr(5, L)`` waits behind pending work, software soft-repairs
       L, and the step maps L to the spare. The spare's neighbours are
       refreshed, while the rows next to the physical row that took the
       activations never are.
     - medium
     - The NRR's row is mapped when the command is accepted, in the row
       lane's own lookup cycle, and the request holds the physical row
       (section 16.1).
     - top ``nrr_repair_held`` (old physical row's victims refreshed by the
       held step, a later NRR reaching the spare), ``nrr_repaired``
       (repair commit in the NRR's cycle and the cycle before), unit
       ``uod_row_tb``
   * - NR-3
     - A held request runs in an RFM slot, so the RFM that the host sent for
       the bank's highest entry does not mitigate it, and the next ACT
       raises the alert for all banks.
     - low
     - RFM slots stay as released. Held requests run only in REFAB and
       REFSB slots (section 16.3).
     - top ``nrr_rfm_held``, unit ``uod_ref_tb`` test ``ref_nrr``
   * - NR-4
     - With T_NRR above its floor, a victim of the directed step becomes
       hot and its wave step runs in the same slot, activating r again, so
       "exactly r's victims" and "r's counter at 1" both fail.
     - low
     - An NRR slot runs exactly one step, and wave entries wait for the
       bank's next slot as pending work (section 16.2).
     - top ``nrr_wave_long`` (T_NRR 600, a victim one below hot), unit
       ``uod_mit_tb`` test ``nrr``

8 Review of the Released Units of Releases 1.4 to 1.6
=====================================================

The RTL and tests of releases 1.4 to 1.6 were read again after release 1.6.
The reading found the case NR-5, and the tests and probes written for it
found TS-3 and TS-4, one with a unit test and one with a probe of the
mitigation unit. TS-5 was taken up after release 1.7 from its known issues.
The table below lists them. No finding eased a requirement.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run that covers it
   * - NR-5
     - A count update makes a row hot in the cycle between the go of an NRR
       or held step and its choice. The choice counted any hot entry as
       pending work, while the pending step took the registered highest
       entry, which was still cold, so the NRR slot ran no step and its row
       was held or dropped.
     - medium
     - Each bank keeps the entry that such an update left hot, and the
       choice takes it when the registered pick is cold. An NRR or held
       step that finds the bank hot runs a pending step from the chosen
       entry, as an RFM step does (interface specification, section 16.3).
       No host command sequence reaches this cycle, so the fix is tested in
       the mitigation unit.
     - unit ``uod_mit_tb`` test ``nrr_choice`` (fails on release 1.6), top
       ``nrr_choice_lowering`` (a lowering swept across the choice, one
       step at every offset), bound assertions of the choice
   * - TS-3
     - Two register writes one cycle apart lower and then raise the hot
       threshold. The rise is decided in the first cycle of the lower set,
       while ``alert`` and MIT_PEND, registered from the hot flags, do not
       yet show the rows that the lowering made hot, so the episode sees its
       threshold rise.
     - medium
     - A cycle counts as quiet only when the hot threshold in force was not
       lowered at the end of the cycle before (section 15.3).
     - unit ``uod_temp_tb`` test ``rise_after_lowering`` (fails on release
       1.6 with each cause of a change), the temperature proof
   * - TS-4
     - A lowering comes into force in the cycle of the count update that
       inserts a new row into a full table of cold rows. The insertion
       replaces the lowest cold entry of the cycle before, which the lowering
       has just made hot, so a hot row leaves the table unseen and uncounted.
     - medium
     - An insertion never replaces an entry whose hot flag is set in the
       insertion cycle. The table then counts as full, so a hot new row takes
       a pending list entry or counts as overflow (section 15.5).
     - unit ``uod_mit_tb`` test ``lowering_insert`` (fails on release 1.6),
       bound assertion ``a_insert_cold``, a check of the rows of every bank
       against the model in every mitigation unit test
   * - TS-5
     - A rise of the hot threshold is decided in the cycle of a count update
       that takes a row to a count at or above the H in force and below the
       raised one. The update raises the alert, the entry's hot flag is
       registered against the raised H, and the rise is applied at the end
       of that cycle, because the alert and MIT_PEND show the row only from
       the next cycles. The row is cold under the raised H and the alert
       stands for MIT_HOLD cycles with MIT_PEND at 0. Found from the known
       issues of release 1.7, which placed it one cycle later.
     - medium
     - A cycle with a count update on either lane is not quiet
       (section 15.3). ``uod_mit`` passes the OR of the update valids to
       ``uod_temp`` (``mit_upd_s2``), with no compare in front of the next
       hot threshold.
     - unit ``uod_mit_tb`` test ``rise_hot_update`` (the update 3 cycles
       before to 3 after the decision, on lane A and on lane B; fails on
       release 1.7 at offset 0 on both lanes, on lane A with "hot threshold
       rose from 146 to 196 at the end of cycle 878, in which a count update
       of 150 made a row of bank 5" and "alert high with MIT_PEND 0 in cycle
       880"), top ``temp_rise_hot_act`` (4 before
       to 4 after, by TEMP_SCALE0 and by MIT_THR), bound assertion
       ``a_rise_not_hot``, temperature proof ``temp_no_rise_hot``

9 Protected Hard-Repair Table
=============================

The plan of the protected hard-repair table was reviewed in the same way
before its design work, by a reviewer who had no part in it and was given
the requirements and the whole plan. The reviewer worked cases through it in
ordinary operation, at limits, errors and mode changes, and against its
budgets. The table below lists the findings. No finding eased a requirement.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run that covers it
   * - RT-1
     - An ACT's own lookup finds a double flip in the entry that maps row L
       to spare 3. The ACT opens the retired row L and the bank is lost. If
       a lost bank refused every command, its PRE would be dropped, every
       later REFAB too, refresh would stop for the die, and after a reload
       RD and WR would be served from the retired row with no flag.
     - high
     - A lost bank refuses only ACT, NRR and hard repair. PRE, PREA, REFAB,
       REFSB, RFM and ECSM are served. The detecting ACT's open row is
       marked untrusted, and every column command to it is dropped with the
       table flag until its PRE, whatever a reload does meanwhile
       (interface specification, section 13.3).
     - top ``rtab_act_double``
   * - RT-2
     - The scrub runs during the fuse load after reset and reads words not
       yet loaded. Their power-up contents make about half of the entries
       uncorrectable, so most banks come up lost, and the count depends on
       the RAM's initial values.
     - high
     - Nothing is checked, counted, marked or written back before the load
       after reset ends, the scrub timer starts at that end, and the lost
       vector clears at the end of every load (section 13.2 and 13.5).
     - top ``rtab_reset_slow_fuse`` (random RAM contents, one fuse bit
       every four cycles, two seeds)
   * - RT-3
     - A reload takes at least 4,608 cycles, about three refresh intervals.
       Refusing every row command meanwhile drops the host's REFs and RFMs,
       and the refresh credits pass +5 on every bank though the host broke
       no rule.
     - high
     - During a reload every bank counts as lost, so only ACT, NRR and
       repairs are refused. Refresh, RFM, PRE and ECSM slots are served
       (section 13.5).
     - top ``rtab_reload_traffic`` (REFAB, REFSB and RFM traffic at the
       slow fuse rate)
   * - RT-4
     - A reload or a new lost bank meets an ECS lookup that is waiting. It
       waits through the load, far past the row unit's answer bound of 64
       cycles, and its slot ends with the chunk still outstanding.
     - medium
     - No ECS chunk starts while any bank is lost or a reload runs. A
       lookup waiting or in flight when that happens, or whose own read
       finds the error, is answered as not served, and its chunk ends
       without advancing the position (section 13.3).
     - top ``rtab_ecs_lost`` (followed by a full row-limited pass), unit
       ``uod_ecs_tb``
   * - RT-5
     - An ACT reads word 5 in the cycle in which a hard repair commits
       entry 6 to it. The read returns the old word with a correctable flip,
       and its write-back, queued after the commit, erases entry 6. The same
       race lets a scrub rewrite a lost word during a reload with fresh
       check bits.
     - medium
     - A write-back is cancelled by any write to its word from the
       detecting read's own cycle onward, a word that holds an
       uncorrectable entry is never written back, and a reload cancels a
       waiting write-back (section 13.4).
     - top ``rtab_wb_commit_race`` (the read one cycle before, in and two
       cycles after the commit), unit ``uod_row_tb``

10 Self-Test and Self-Repair
============================

The plan of the self-test and self-repair was reviewed in the same way
before its design work. The table below lists the findings of the review
that concern the test period, with the tests that cover them. No finding
eased a requirement.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run that covers it
   * - ST-1
     - The start is accepted in the cycle in which an ACT to bank 1 is
       still in decode. The ACT opens the bank, its PRE is dropped in the
       period, and the march waits for a precharge that never comes. A
       REFAB accepted in that cycle runs an ECS chunk beside the march on
       the one column path, which gives false fails and burned fuses.
     - high
     - The start is decided in the command decode stage and refused when
       an ACT, NRR or slot command is accepted or a repair is taken in the
       same cycle. Commands are dropped from the cycle of acceptance, and
       the march starts after the pipeline has drained (interface
       specification, section 18.1).
     - top ``bist_start_sweep`` (ACT, REFAB and NRR at offsets -3 to +3,
       a hard repair at -3 to -1 and +1 to +3)
   * - ST-2
     - A mitigation step has a victim open on lane B when the march closes
       its last row. The period ends, and the host's ACT to that bank meets
       the open victim or, with the busy bits held, is dropped although the
       status showed the end.
     - high
     - At the end no new refresh job or step starts, running lane B jobs
       finish, and only then are the banks released and the end shown.
       Pending work stays in MIT_PEND for the host (interface
       specification, section 18.5).
     - top ``bist_end_inflight``, ``bist_abort_inflight`` (a host ACT in
       every cycle around the end)
   * - ST-3
     - The host gets its lanes back while repairs run. It writes listed row
       7000, the repair goes live, the next ACT opens an unwritten spare,
       and about half of its codewords read back wrong with no flag.
     - high
     - The repairs run inside the test period, which ends only when every
       listed repair is live or refused (interface specification,
       sections 18.4 and 18.5).
     - top ``bist_repair_period`` (host commands throughout, reset in the
       fuse program and in the march)
   * - ST-4
     - A repair takes the next free entry, whose spare was never tested and
       has a stuck cell, so the row stays faulty and the next test burns
       another fuse. A row failing in its soft spare gets a hard entry that
       the soft match still overrides.
     - medium
     - The march tests each bank's free hard spares by physical row. A
       repair takes a free entry whose spare passed, above every entry that
       maps the row already. A soft-mapped failing row is reported as a
       failing soft spare and gets no hard entry (interface specification,
       sections 18.2 and 18.4).
     - top ``bist_repair``
   * - ST-5
     - Rows just below the hot threshold in one bank start a wave that runs
       as one long job. With no slot end to hand the bank back, its
       refresh credit passes +5 after 5 tREFI.
     - medium
     - During the period a bank whose credit is above zero is refreshed
       before the march's next row in it and before its next mitigation
       step, and refresh goes ahead of everything on lane B (interface
       specification, section 18.6).
     - top ``bist_waves`` (waves in all 32 banks, T_REFI 200)

A reading of the first self-test RTL against the specification, and the
top-level tests written from the specification, found the faults below in
the implementation. Each is fixed, and its outcome is now stated in the
interface specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run that covers it
   * - ST-6
     - The repairs start in the cycle of the last row's release and read
       the fail list and the good spares before that row's result is
       written. A failing last row of bank 31 with a full bank gets no
       repair phase, and a passing free spare 7 tested last is not taken.
     - high
     - The march counts as over one cycle after the last release
       (interface specification, section 18.5).
     - unit ``uod_bist_tb bist_unit`` (``test_last_row``), checker
       assertion ``a_repair_after_rows``
   * - ST-7
     - An abort written in the cycle after an accepted start reaches the
       unit with the go and is dropped, so the test runs to its end.
     - medium
     - An abort is taken in the go cycle (interface specification,
       sections 18.1 and 18.5).
     - top ``bist_start_abort``, unit ``test_abort_start``
   * - ST-8
     - A BIST_CTL write in the cycle after the start write changes the
       repair bit, the background and the row limit of the starting test.
     - medium
     - The unit takes BIST_CTL as it stood in the decision cycle
       (interface specification, section 18.1).
     - unit ``test_ctl_start``, checker assertion ``a_go_ctl``
   * - ST-9
     - An abort while the march waits for a bank with pending work keeps
       the request up, so the period runs on through the bank's steps, up
       to 627 cycles and 22 step ACTs after the abort.
     - medium
     - An ungranted request is withdrawn in the cycle after the abort
       (interface specification, section 18.5).
     - top ``bist_abort_grant``, unit ``test_abort_grant``, checker
       assertion ``a_bank_withdrawn``
