=====================================
Ulysses-ODECC ECS and Transparency
=====================================

1 Sequencer
===========

``uod_ecs`` holds one position over all 2^28 codewords, laid out as in
``ECS_POS`` (column in bits 5:0, bank in 10:6, row in 27:11). The column is
innermost, then the bank, then the row, so the next position is the current
one plus one, except that the last column of bank 31 in the last row of the
pass goes back to 0. That wrap is the end of the pass.

The position moves only when the decoded result of a codeword has been
accepted. A read that was issued but whose result is dropped (section 5)
leaves the position on that codeword, and the next job reads it again.
Slot ends, preemption and repairs therefore never skip or repeat a codeword.

The last row of a pass is 131,071. With ``reg_ecs_tmode_en`` set it is
2^k - 1, where k is ``reg_ecs_tmode_k``, and a k of 17 or more gives the full
bank. The pass ends after the last codeword of bank 31 in any row at or above
the last row, so a position preset above the test-mode limit ends the pass
after that row. The limit is registered, so a change takes effect one cycle
later.

The per-row tally counts the codewords of the current logical row that
returned corrected or uncorrectable. It is kept across jobs and slots and
restarts at the start of each row, at a preset and at a transparency clear
(section 6). The tally is 7 bits wide and reaches at most 64.

2 Jobs
======

2.1 Start
---------

``uod_ref`` starts a job with a one-cycle ``ref_ecs_go`` while ``ecs_busy`` is
low or in the cycle of ``ecs_done``. The job is refused when bypass is set,
when the repair table blocks ECS (section 2.4) or when the mode does not
match the kind of go, as the table below lists. A
refused job pulses ``ecs_done`` in the next cycle and issues nothing.

========================  ==============================  ============================
Go                        Accepted when                   Codewords asked for
========================  ==============================  ============================
manual                    mode is manual                  exactly one
automatic                 mode is automatic, and credit   up to the end of the row,
                          is nonzero or test mode is set  and at most the credit
                                                          (no limit in test mode)
========================  ==============================  ============================

``ecs_want`` is high when bypass is clear, the repair table does not block
ECS and the mode is automatic with credit or test mode. It stays low in manual mode, because the slot scheduler
offers a manual go in every ECSM slot whether or not ECS asks, and a request
in manual mode would only take REFab and REFsb slots for refused jobs.

2.2 Row cycle
-------------

A job works inside one logical row. Cycle numbers below count from the go
(cycle 0). A grant is combinational and an operation granted in cycle t is
on lane B in cycle t+1.

=====================================  =========================================
Step                                   Cycle
=====================================  =========================================
Mapping request                        1, held until ``row_ecs_map_valid``
ACT request on lane B                  cycle after the mapping answer, held
                                       until the grant (cycle a)
First codeword read request            a + 8 (``UOD_ARR_TRCD`` + 1)
Further reads                          one per cycle, while granted
PRE request                            latest of a + ``UOD_ARR_TRAS``, last
                                       read + 5, and end of reads + 2
``ecs_done``                           PRE grant + ``UOD_ARR_TRP``
=====================================  =========================================

The mapping is asked for at the start of every job, so a repair that lands
during a pass moves the remaining codewords of the row to the spare. The ACT
and PRE carry the physical row of the answer. Every read carries the logical
row, which ``uod_rmw`` uses as the codeword tag.

A PRE waits five cycles after the last granted read because the corrected
write-back reaches the array four cycles after its read. A read is on the
array port in its grant cycle, while the ACT reaches lane B one cycle after
its grant. The first read therefore waits ``UOD_ARR_TRCD`` + 1 cycles from
the ACT grant, so that the array sees the full ``UOD_ARR_TRCD``. The end of
reads is the cycle in which the last read of the chunk is granted or the
budget rule below stops the reads.

2.3 Budget
----------

``ref_ecs_go_budget`` is the number of cycles from the go to ``ecs_done``. The
job keeps the remaining budget in a down counter and stops on three rules:

* The ACT is requested only if at least 20 cycles remain
  (``UOD_ARR_TRAS`` + ``UOD_ARR_TRP``, which equals one read at the earliest
  slot plus its PRE). Otherwise the job ends one cycle after the mapping
  answer without opening a row.
* A read may be granted only while at least 12 cycles remain
  (5 + ``UOD_ARR_TRP``).
* The job asks for no more reads than its chunk.

The budget is met when lane B grants the ACT and the PRE in the cycle they
are requested. A late grant on lane B adds its delay to the job, because the
job cannot see it coming. ``uod_ref`` accounts for the lane it shares.

Reads are granted only in cycles without host column traffic, so a chunk in
a REFsb slot may finish fewer codewords than it asked for. When the budget
rule ends the reads, a pending read request is withdrawn without a grant.
This is the one case in which ``ecs_col_req`` falls before its grant. The
column lane keeps no state for an ungranted request, so nothing is lost.

2.4 Repair table
----------------

The row unit raises ``row_rtab_block_ecs`` while any bank is lost or a
reload of the hard-repair table runs. It is a registered level, and
``uod_ecs`` uses it in the cycle of the go. A go that meets it is refused like
any other refused go, with ``ecs_done`` in the next cycle and no request, and
``ecs_want`` is low while it is high, so the slot scheduler gives the
maintenance job to mitigation instead. A job that has already started is not
affected by a later rise of the block. Its lookup is then answered as not
served by the row unit.

A mapping answer comes with ``row_ecs_map_served``. An answer with the bit
low ends the job in the next cycle, exactly as an answer that leaves no room
for the ACT. No ACT, read or PRE is requested, the position and the tally
stay, and no credit is consumed, so the next job starts on the same
codeword and every pass still visits every codeword once. This holds in
every kind of job: an automatic chunk of a REFab or REFsb slot and the single
codeword of an ECSM slot. The other work of the slot is not affected,
because the job ends through ``ecs_done`` like any short job.

3 Pacing
========

In automatic mode a credit of one codeword is earned at exactly 2^28
codewords per ``ECS_HOURS`` hours of 400 MHz cycles. One hour is 1.44e12
cycles, so one codeword takes H x 1.44e12 / 2^28 cycles, about 5,364.4 x H.
Dividing both terms by 2^14 gives H x 87,890,625 / 16,384 cycles, which is
built in two steps without a divider:

1. A 27-bit fraction gains 16,384 every cycle and wraps at 87,890,625. Each
   wrap is an hour step, one every 5,364.4 cycles.
2. A 6-bit counter of hour steps earns one credit on every H-th step.

After n counted cycles the credit earned is floor(n x 2^14 / 87,890,625 / H),
which equals floor(n x 2^28 / (H x 1.44e12)), so the rate is exact and no
error builds up. ``ECS_HOURS`` below 12 or above 48 is used as 12 or 48. A
new value applies from the next hour step, and if the steps since the last
credit already reach it, that step earns a credit, so a change never stalls
the credit.

The fraction runs only in automatic mode with test mode clear, from the
cycle after the mode register says so. Manual mode, off and test mode hold it
with its remainder.

The credit counter is 10 bits wide and saturates at 1,023 codewords, which is
16 rows. A credit is consumed by each accepted codeword of a paced automatic
job. ``ecs_behind`` (``ECS_STAT`` bit 0, ``STATUS`` bit 2) is set when the
credit reaches 1,023 and stays set until the credit has drained to zero, so
it reports a pass that has fallen behind until it has caught up again.

4 Mode Changes
==============

A mode change never moves the position or the tally, so no change can skip
or repeat a codeword. A running job always finishes under the mode it
started in. The table gives the outcome of each change.

====================================  ==========================================
Change                                Outcome
====================================  ==========================================
automatic to manual                   credit and fraction held, next ECSM
                                      checks the next codeword
manual to automatic                   fraction resumes, held credit is kept
automatic or manual to off            nothing new starts (a go is refused),
                                      ``ecs_active`` low, position and tally
                                      held
off to automatic or manual            the pass resumes at the held position
test mode set                         pacing bypassed, row limit from the
                                      next cycle
test mode cleared                     pacing resumes, the pass now ends at
                                      row 131,071
``ECS_HOURS`` changed                 applies from the next hour step
bypass set                            no new job, running job stops reading
                                      (section 5), ``ecs_want`` low
preset                                position loaded, tally restarts, credit
                                      kept, pass end is still the wrap to 0
transparency clear                    sequencer and position unaffected,
                                      tally restarts (section 6)
reset                                 position 0, tally, credit and fraction
                                      cleared, any job abandoned
====================================  ==========================================

A preset (``reg_ecs_preset``) that arrives while a job runs is held and
applied in the cycle of ``ecs_done``. The slot scheduler picks the ECS job
from a bank it sampled a few cycles earlier, so a go that arrives in the cycle
in which a preset lands, or in the three cycles after it, is declined with an
immediate ``ecs_done``, and ``ecs_want`` is low over the same cycles. This
keeps a chunk out of a bank that its slot does not cover. After a preset in the
middle of a pass the pass is partial. It ends at the wrap to position 0 and
is counted like any other.

5 Bypass
========

The decoder applies bypass in its correction stage and ``uod_rmw`` reads it
one cycle later at its write-back decision. A result is accepted only if
bypass was low in every cycle from the go to the result, so that no
codeword is counted whose write-back saw a different bypass value from its
correction. Once bypass is seen in a job, every later result of that job is
dropped, no further read is requested, and the row is precharged as usual.
The position stays on the first dropped codeword.

6 Transparency
==============

``uod_ecs`` reports every accepted codeword one cycle after its result. A
row event with bank, row and tally comes with the codeword event of column
63, and ``ecs_ev_pass_end`` comes with the last row event of the pass.

``uod_trn`` keeps the live values below and copies them to the snapshot at a
pass end.

==================  ========  ==============================================
Value               Width     Rule
==================  ========  ==============================================
corrected count     24        +1 per corrected codeword, saturating
uncorrectable       24        +1 per uncorrectable codeword, saturating
worst row           5 + 17    row event with tally at or above ``ECS_RTHR``
                              and above the held tally, so the first row in
                              scan order keeps a tie
worst row tally     7         tally of the worst row, 0 when there is none
pass counter        16        +1 per pass end, saturating
==================  ========  ==============================================

With ``ECS_RTHR`` at 0 every row qualifies, and the first row of the pass is
taken even with a tally of 0.

At a pass end the snapshot takes the live values including the events of
that same cycle, the pass counter increments, and the live values restart
from zero in the next cycle. The snapshot pass count is the pass counter
itself, which only a clear resets.

``reg_trn_clear`` zeroes the live values, the snapshot and the pass counter.
A clear wins over every event in its cycle, including a pass end, so every
value reads 0 afterwards and that pass is not counted.

``uod_ecs`` also takes ``reg_trn_clear`` and restarts the tally, keeping
only the result of the clear's own cycle. That result reaches ``uod_trn`` as
an event one cycle later and is counted after the clear there too, while the
result of the cycle before arrives as an event in the clear's cycle and is
dropped. A row event in the clear's cycle is therefore dropped with its
whole tally, and a row whose last result comes in the clear's cycle reports
a tally of 0 or 1.

7 Verification
==============

The unit testbench ``uod_ecs_tb`` runs ``uod_ecs`` and ``uod_trn`` against
stand-ins for the slot scheduler, the row mapper, the column lane and the
decoder, and against a reference model of this document. Its results are
listed below, from the simulator on seed 1, as make test runs it.

====================================================  =========================
Check                                                 Result
====================================================  =========================
Codewords checked against the model                   43,306
Passes, of which whole passes checked for exactly     18, 14
once per codeword
Results dropped under bypass                          30
Jobs mapped to a spare row after a repair             99
Lookups answered as not served                        138
Goes that met the repair-table block                  408
Pacing credits, full-size rate, checked every cycle   15 in 966,537 cycles
Pacing credits, scaled copy (step 64, modulus         165
5,625), checked every cycle
====================================================  =========================

The testbench checks row timing on lane B (``UOD_ARR_TRCD`` before a read,
``UOD_ARR_TRAS`` before the PRE, five cycles from the last read to the PRE),
the exact cycle of every mapping request, ACT request, PRE request and
``ecs_done``, the number of codewords of every job without host traffic, the
budget of every job, the worst row with its tie rule and threshold, the
snapshot and pass counter over three passes and a clear, a clear in the cycle
of a pass end, clears in the middle of a row (in the cycle of a result, in
the cycle after it and in the cycle of the row's last result), saturation on
a narrow copy of ``uod_trn`` (4-bit counts, 3-bit pass counter), and a reset
in the middle of a job. For the repair table it raises the block before and
in the cycle of a go of each job kind and in the middle of automatic chunks,
forces a not-served answer after each answer delay from 0 to 4 cycles in each
job kind and checks that the next job checks the same codeword, and runs two
row-limited passes with 30% of the answers not served and the block toggled
at random, one of them whole and checked for exactly once per codeword. The 24-bit counts
and the 1,023 credit limit of the full-size design are not reached in
simulation. Their logic is the same as in the narrow copies, which do
saturate.

The bound checker ``uod_ecs_sva`` asserts in every simulation that no job
leaves the idle state while ``row_rtab_block_ecs`` is high, that
``ecs_want`` is low meanwhile, and that a not-served answer ends the job in
the next cycle with no lane B request and the position unchanged.
