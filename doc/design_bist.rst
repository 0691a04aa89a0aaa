=======================================
Ulysses-ODECC Self-Test and Self-Repair
=======================================

1 Structure
===========

``uod_bist`` runs the test period of the self-test. It holds the period and
its phases, the lookup of the next logical row and the bank handshake with
the slot scheduler, and it instantiates three submodules, listed below.

==================  ==========================================================
Module              Content
==================  ==========================================================
``uod_bist``        period flag, phases, drain, lookup of the next row, bank
                    request and release, abort and clear qualification, end
                    handshake
``uod_bist_walk``   walk position (bank, logical row or free spare), skips of
                    lost banks and the skip count
``uod_bist_march``  one row at a time: lane B ACT and PRE, row timing, the
                    192-operation codeword stream and the raw compare
``uod_bist_list``   fail list of 16 entries, counts, good spares, repair queue
                    and ``bist_stat``
==================  ==========================================================

Every flop is reset by ``rst_n``. The fail list is 16 flopped entries
written at a pointer, and the good spares are 32 flopped 8-bit masks.

2 Period
========

2.1 Phases
----------

The unit steps through the phases below. ``bist_active`` rises the cycle
after ``cmd_bist_go`` and falls two cycles after ``bist_end``, so it is high
in the cycle after the end pulse. ``bist_end_req`` falls together with it,
so the slot scheduler admits no job in the cycle in which the command side
takes back the banks.

======  ==========  ===========================================================
Code    Phase       Action
======  ==========  ===========================================================
0       idle        waits for ``cmd_bist_go``, which captures ``BIST_CTL``
                    as delayed by one cycle
1       drain       ``UOD_BIST_DRAIN`` cycles with no request of any kind
2       march       walks the rows, one row in the array at a time
3       repair      repairs the listed rows in list order
4       finish      ``bist_end_req`` high, waits for ``ref_bist_idle``
======  ==========  ===========================================================

The ``BIST_CTL`` fields are registered every cycle, and the go captures the
registered copy. That copy holds the value of cycle t+1, in which the
command unit decides the start, so a write in t+1 reaches the fields in t+2
and applies to the next test.

The march is over in the cycle after the last row's bank is released, with
the row step back at due, the walk ended or an abort taken, and no lookup
outstanding. The release cycle writes the row's result into the list and the
good spares, so the repair decision one cycle later reads both complete. The
march then moves to the repair phase when the repair bit was set at the go,
no abort was taken and the list holds at least one row. Otherwise it moves
to the finish phase. In the finish phase ``bist_end`` is a flop set from
``ref_bist_idle`` sampled while ``bist_end_req`` is high, so the end pulse
comes at least one cycle after the end request rises.

2.2 Status timing
-----------------

The status bits are flops in ``uod_bist_list`` and are read as they stand.
The table below gives the events that change them, where t+2 is the cycle of
``cmd_bist_go`` or ``cmd_bist_refused`` and x the cycle of ``bist_end``.

===================  ==========  =================================================
Event                Cycle       First read that sees it
===================  ==========  =================================================
go                   t+2         t+3: bit 0 set, bits 1 to 6, counts, list clear
                                 (bit 4 set by an abort in the go cycle)
refusal              t+2         t+3: bit 5 set, nothing else changed
repair phase entry   r           r+1: bit 1 set
abort taken          a           a+1: bit 4 set
end                  x           x+1: bits 0 and 1 clear, bit 2 set
===================  ==========  =================================================

Bit 3 is set by the first failing row, logical or spare, and bit 6 by the
first failing logical row that finds the list full. Counts and entries are
live during the period.

2.3 Abort and clear
-------------------

An abort is taken in the cycle of ``cmd_bist_go``, in the drain and march
phases, and in the repair phase while a repair runs or is still due. An
abort in the go cycle was written in t+1, the first cycle of the period. It
sets ``bist_abort_q`` and bit 4 with the go and stops the walker at its
start, so the drain runs out and the march ends with no row requested and no
skip counted.

The march phase lasts to the cycle after the last row's bank is released,
7 cycles after its PRE reaches the array, so an abort up to that cycle is
taken, sets bit 4 and cancels the repairs. ``list_rpr_busy`` falls in the
cycle after ``row_bist_rpr_done`` of the last repair, so an abort in the
cycle of that done is taken and sets bit 4 although no repair remains. An
abort in the finish or idle phase is ignored. Once an abort is taken, the
walker stops and no later row is skipped or counted in ``BIST_SKIP``. A skip
decided in the cycle of the abort, before ``bist_abort_q`` is set, is still
counted. A bank request that waits for its grant when the abort is taken is
withdrawn one cycle later (section 4.1), so the march does not wait for the
bank's refresh or mitigation steps.

A clear is taken only while ``bist_active`` and ``cmd_bist_go`` are low.
A clear written in cycle x, the last cycle in which the status reads
running, reaches the unit in x+1 while ``bist_active`` is still high and is
ignored. A refusal in the same cycle as a clear keeps bit 5 set.

3 Walker
========

``uod_bist_walk`` holds one position: a bank, a flag for the spare part and
either a logical row or a spare index. It starts at bank 0, row 0 on the go,
and the last logical row is 2^k - 1 when the limit bit is set and k is below
17, and 131,071 otherwise. The position moves only on one of two commands.

* ``walk_next`` passes to the next row: the next logical row, then the lowest
  free spare above the current one (``row_bist_free`` of ``bist_free_bank``,
  which is the walker's bank), then row 0 of the next bank. After bank 31 the
  walk ends.
* ``walk_skip`` passes to row 0 of the next bank and counts the current row
  and every later row of the bank, logical and free spare, in the skip count.

The skip amount is registered and added in the next cycle, so the 24-bit adder
is off the path of the spare count. An abort ends the walk in the next cycle,
and an abort in the cycle of the start leaves the walker without a position.
The position only grows, so every logical row below the limit and every free
spare of every bank is either handed to the march or counted as skipped,
once. The free masks cannot change during the march, because register
repairs and reloads are refused in the period and the test's own repairs run
after it.

4 Row Sequence
==============

4.1 Row steps
-------------

A row is due when the walker holds it and, for a logical row, its lookup has
been answered. The lookup of the next logical row is issued as soon as the
walker has moved, so it runs while the current row is in the array and is
normally answered before that row ends. A due row whose bank is in
``row_rtab_lost``, or whose lookup was not served, is skipped with the rest
of its bank without a bank request.

Otherwise ``bist_bank_req`` rises for the walker's bank and is held, with
its bank, until ``ref_bist_gnt``. At the grant the bank is checked again. A
lost bank, or an abort taken before the grant cycle, releases the bank in the
next cycle without an ACT. Otherwise the row is handed to ``uod_bist_march``
and the walker moves on. Only one row holds a bank at a time, so a row whose
grant came in or before the cycle of the abort is the one that completes.

The slot scheduler withholds the grant while the bank has refresh credit or
pending mitigation work, and it serves those steps first. An abort therefore
withdraws a request that is still waiting. In the cycle after the abort is
taken ``bist_abort_q`` is set, and a request that is not granted in that
cycle is cleared with it, so ``bist_bank_req`` is low from the second cycle
after the abort and the march is over in that cycle. The grant answers the
request of its own cycle, so no bank is left behind. A grant in the cycle
after the abort still takes the bank, which is released untested in the
next cycle as above. A request raised in the cycle of the abort is handled
in the same way one cycle later.

4.2 Cycles of a row
-------------------

The table below gives the cycles of one row counted from its bank grant in
cycle G, with lane B granting at once. E1, E2 and E3 are the three elements.

=============  ================================================================
Cycle          Event
=============  ================================================================
G              ``ref_bist_gnt``, row handed to the march
G+1            ACT request on lane B, granted
G+2            ACT on the array
G+9            first operation (``UOD_ARR_TRCD`` after the ACT), E1 codeword 0
G+9 to G+72    E1: raw writes of P(c), landing 4 cycles later
G+73 to G+136  E2: reads of P(c) and raw writes of its inverse
G+137 to G+200 E3: reads of the inverse
G+200          PRE request, raised in the cycle of the last read, granted
G+201          PRE on the array, last read data on ``arr_rd_data``
G+203          row result flag final
G+207          ``bist_bank_rel``, row result written into the list
G+208          bank request for the next row, or the march over after the last
=============  ================================================================

The PRE comes 199 cycles after the ACT, far above ``UOD_ARR_TRAS``, and 61
cycles after the last write lands. The module fails elaboration if the row
timing constants ever made the stream shorter than either. The release
comes six cycles after the PRE reaches the array, so an ACT granted to the
next job in the release cycle reaches the array ``UOD_ARR_TRP`` cycles after
the PRE.

4.3 Codeword stream
-------------------

``bist_col_req`` and its address, read and write flags and pattern are
flops, loaded one cycle ahead from the element and codeword counters. The
pattern code carries the checkerboard bit in ``UOD_BPAT_ALT`` and bit 0 of
the written word in ``UOD_BPAT_PHASE``, which is r[0] XOR c[0] with the
checkerboard and 0 without it, inverted for the E2 writes.

4.4 Raw compare
---------------

The compare is a three-stage pipeline on a read issued in cycle c.

======  =======================================================================
Cycle   Stage
======  =======================================================================
c       expected bit 0 and the checkerboard bit registered with the read
c+1     ``arr_rd_data`` XOR the expected word, OR-reduced per byte into 17 flops
c+2     OR of the 17 flops into the row's fail flag
======  =======================================================================

Only one XOR and an 8-input OR sit between the chip input and a flop, which
is the depth that the decoder already takes from the same input. The fail
flag clears when the next row starts.

5 Fail List and Repairs
=======================

5.1 Results
-----------

The march reports each tested row with its release. A failing logical row
takes the entry at the write pointer, with state failing, while the pointer
is below 16, and sets the overflow bit otherwise. ``BIST_FAIL`` counts every
failing logical row and saturates at 65,535. A failing free spare adds to
``BIST_SPFAIL``, saturating at 255, and a passing one sets its bit in the
bank's good mask. A logical row that sits on a spare through an earlier
repair is told apart by the walker's spare flag, not by its physical row.

5.2 Repair queue
----------------

The repair phase is entered two cycles after the last row's release, with its
first request, and reads the list from entry 0 up to the write pointer. For
each entry it pulses ``bist_rpr_req`` with the bank, the logical row and the
bank's good mask, and waits for ``row_bist_rpr_done``. The result sets the
entry's state as listed below, and adds to ``BIST_RPR`` or ``BIST_UNRPR``.

=================  ============  ============================
Result             State         Count
=================  ============  ============================
``UOD_BRPR_DONE``  repaired      ``BIST_RPR``, entry index set
``UOD_BRPR_NONE``  no spare      ``BIST_UNRPR``
``UOD_BRPR_LOST``  lost          ``BIST_UNRPR``
``UOD_BRPR_SOFT``  soft          ``BIST_UNRPR``
=================  ============  ============================

The next request follows the cycle after the done. An abort lets the running
repair end and stops the queue, so the later entries stay failing.

6 Throughput
============

A row takes 208 cycles from grant to grant when the bank and lane B are
granted at once, as listed in 4.2. The specification's limit is 256 cycles a
row on average with refresh included (section 18.8 of the interface
specification). The margin of 48 cycles covers the refresh of the bank under
test (a REF and its hold of ``UOD_ARR_TREF`` about every 7 rows at the reset
``T_REFI``), lane B cycles taken by refreshes in other banks and mitigation
steps. The unit testbench (``make test``, line ``uod_bist_tb bist_unit``)
measures 208.1 cycles a row with immediate grants, over 378 rows. At the top
level, with refresh, ``bist_throughput`` measures 211.29 cycles a row
(Ulysses-ODECC Top-Level Test Plan, section 15.3).

The rows of one bank follow each other, so the next row's bank grant cannot
be taken before the release. Only the lookup is fetched ahead.

7 Verification
==============

The bound checker ``uod_bist_sva`` holds the handshakes (bank request, lane
B request, lookup and repair request held until answered, and the bank request
withdrawn in the cycle after ``bist_abort_q`` rises when it is not granted,
``a_bank_withdrawn``), ownership (no
lane B or column operation without the granted bank and an open row), the
row timing, the gapless 192-operation stream in element order with the
pattern rule, the forward-only walker, counts that never go down inside a
test, the list bound and the status invariants. For the start and the end of
the march it checks that the go takes ``BIST_CTL`` from the cycle before it
(``a_go_ctl``), that an abort from the go to the end of the march is taken
(``a_abort_taken``) and that the repairs never start while a row holds its
bank or writes its result (``a_repair_after_rows``).

The unit testbench ``uod_bist_tb`` models the row unit (mapping with hard
and soft entries, free masks, lost banks, lookups not served and the repair
rule), the slot scheduler and lane B with random grant delays, and an array
with stuck cells. It computes the expected walk, fail list, counts, good
masks and status from the rules of section 18 of the interface
specification, and checks them with the array left inverted on every tested
row. It runs a plain test, a checkerboard test with repairs, lost banks and
list overflow, aborts during the march and during the repairs, a clear
during and after the period and a reset in a row. Further tasks end the walk
with the failing last logical row of a bank without free spares, with a
passing and with a failing free spare 7 of bank 31 (``test_last_row``), write
the abort 1 to 3 cycles after the start, one cycle before it and together
with it (``test_abort_start``), and write ``BIST_CTL`` from one cycle before
the start to two cycles after it (``test_ctl_start``).

``test_abort_grant`` holds off the grant of one row and writes the abort 0 to
3 cycles after the request. A grant in the cycle in which the abort reaches
the unit tests the row, and a grant in the next cycle releases the bank
untested. Otherwise the grant stays held, and the test checks that the
request is gone from the second cycle after the abort, that no release, lane
B or column operation follows, that the walker stays at the row and that the
period ends within the bench's abort bound. The same task makes the bank lost
0 to 3 cycles after the request and grants it 0 to 3 cycles later, which
skips the rest of the bank. The cover points of the bound checker that these
cases reach are listed below.

=======================  =====================================================
Cover point              Event
=======================  =====================================================
``c_release_untested``   bank released without a row, after a lost bank or an
                         abort at its grant
``c_request_withdrawn``  bank request withdrawn without a grant after an abort
=======================  =====================================================

The following are not covered by the unit testbench: saturation of
``BIST_FAIL`` and ``BIST_SPFAIL`` (which needs 65,535 or 255 failing rows),
the full 131,072-row walk of a bank, and the behaviour with the real slot
scheduler, row unit and datapath.
