=====================================
Ulysses-ODECC Errant-Address Log
=====================================

``uod_log`` keeps the last 16 distinct codeword addresses at which a decoded
array read found an error, as the Ulysses-ODECC Interface Specification,
section 14, defines them. The entries sit in flops in fixed slots and carry a
recency rank. An event is compared with all 16 entries in one cycle and the
log takes one event every cycle, with no queue and no forwarding between
cycles. Cycle numbers follow the conventions of the microarchitecture, in
which cycle 5 is the cycle of the decoder result of a host read whose array
read was in cycle 2. An ECS read is numbered as if its grant were cycle 2.

1 Pipeline
==========

The unit has two stages, listed below.

=====  ==================================================================
Cycle  Step
=====  ==================================================================
5      event qualified from the decoder result, address taken from the
       merge stage, array write of cycle 6 taken from the merge stage,
       physical row tag of both looked up by bank, all registered
6      clear, retire, event and write applied to the entries and
       counters, in this order, at the end of the cycle
=====  ==================================================================

An event is applied at the end of cycle 6, so a register read in cycle 7
sees it. Every update of a cycle is complete before the next cycle's
compare, so the compare reads the entry flops directly.

A result is an event when it is corrected, or uncorrectable without
``dec_res_qmark``, unless it is a masked-write read (source
``UOD_SRC_RMW``) with ``rmw_log_fwd`` high or a self-test read (source
``UOD_SRC_BIST``). The syndrome, source and uncorrectable flag are
registered with it. The write is the one that ``uod_rmw`` presents to
``uod_enc`` on ``rmw_wr_valid`` in cycle 5 and that reaches the array write
lane in cycle 6. The raw writes of the self-test march leave
``rmw_wr_valid`` low, so they set no written bit.

2 Ports
=======

The nets between ``uod_log`` and the other units are given in the
Ulysses-ODECC Microarchitecture, section 3.9. The unit also reads both array
row lanes at the top-level ports, for the ACTs only.

3 Entries
=========

Each slot holds the fields below in flops. The address key is bank, logical
row, column and tag, 33 bits in all.

=========  =====  ===========================================================
Field      Bits   Use
=========  =====  ===========================================================
valid      1      slot in use
current    1      entry can be hit
key        33     bank, logical row, column and physical row tag
rank       4      recency, 0 for the newest
count      8      occurrences, saturating at 255
written    1      codeword written since the last counted occurrence
ue         1      sticky uncorrectable flag
syndrome   8      syndrome of the latest event
source     2      source of the latest event
=========  =====  ===========================================================

The unit holds 1,231 flops, counted from the field widths as follows.

===============================  ======
Group                            Flops
===============================  ======
16 entries of 59 bits            944
tag of the last ACT, 32 banks    160
event and write of cycle 6       79
LOG_EVENTS, LOG_LOST and         48
LOG_MISSED
===============================  ======

Every flop is reset. An empty slot keeps its old key, rank and count, and
the read-out and every compare are gated by ``valid``.

4 Physical Row Tag
==================

For each bank the unit keeps the tag of the physical row of the last ACT on
lane A or lane B. An ACT of a spare row (``prow[17]`` set) gives
``{1, prow[3:0]}`` and an ACT of a normal row gives 0. The tag is looked up
in cycle 5 by the bank of the event and by the bank of the write. A row is
open for the whole of any read or write to it, and its next ACT comes at
least one PRE and ``UOD_ARR_TRP`` later, so the tag is stable between the ACT
and every lookup that uses it.

5 Update
========

5.1 Order
---------

The four updates of one cycle are applied in the order below, each on the
result of the ones before it.

=====  ==========  ==========================================================
Order  Update      Effect
=====  ==========  ==========================================================
1      clear       every slot empty, counters 0
2      retire      matching entries read current 0
3      event       hit or miss, and LOG_EVENTS or LOG_MISSED
4      write       written set on every valid entry with the write's key
=====  ==========  ==========================================================

The order is built without a chain of stages. The clear masks ``valid``
before the compare, the retire masks ``current`` before the compare, and the
write is compared both with every stored key and with the event's key, and
the second compare gives the written bit of a slot that the event fills.

5.2 Event
---------

An event hits the one valid, current entry whose key equals its own. The
hit slot takes rank 0, the event's syndrome and source, and ORs in its
uncorrectable flag. Its count is incremented when the written bit is set and
the count is below 255, and the written bit is cleared. Every valid entry
whose rank is below the rank of the hit entry is incremented.

A miss fills the lowest empty slot, or the slot of rank 15 when every slot
is valid, which adds one to LOG_LOST. The new entry has rank 0, count 1,
written 0, current 1 and the event's key, flag, syndrome and source. Every
other valid entry is incremented in rank. With an empty slot the ranks in use
are below 15 and with a full log the slot of rank 15 is the one replaced,
so no rank passes 15.

The event is applied only with ``reg_log_en`` high, and adds one to
LOG_EVENTS. With it low the entries are unchanged and LOG_MISSED adds one.
``reg_log_en`` is taken in cycle 6, which is the value written to LOG_CTL in
cycle 5 or earlier.

5.3 Retire
----------

``uod_row`` sends two kinds of record. A retire record of a soft or hard
repair carries the bank, the logical row and the tag of its new physical
row, and every valid entry with that bank, row and tag has ``current``
cleared. A release record carries the bank and, for each mask bit j, the
row that soft entry j mapped, and every valid entry of that bank and one of
those rows has ``current`` cleared unless its tag is a soft spare's (bits 4
and 3 both set). Both are applied in the cycle they arrive, before the event
of that cycle, so that event makes a new entry. A marked entry keeps its
place in the ranks and is evicted like any other.

5.4 Counters
------------

LOG_EVENTS, LOG_LOST and LOG_MISSED are 16-bit flops that saturate at
65,535. A clear sets each to 0 before the event of its cycle is counted,
so a clear and an event together leave a count of 1.

6 Read-out
==========

``log_entry`` is a multiplexer of the entry flops by ``reg_log_idx`` into the
64-bit layout of LOG_ENTRY, with no register, so a register read returns the
entry as it stands at the start of its cycle. ``uod_reg`` latches the whole
entry on a read of the low byte. An empty slot reads 0.

7 Timing
========

The longest path of cycle 6 starts at the event key flops. It runs through
the 16 compares of 33 bits, the OR of the hit, the multiplexer of the hit
entry's rank and the 16 rank compares into the rank increment of every
entry. The choice of the slot to fill (lowest empty slot or rank 15) and the
retire compares depend only on flops and run beside the key compares. The
retire inputs are driven from flops in ``uod_row``.

8 Assertions
============

The checker ``uod_log_sva`` is bound into ``uod_log``. It rebuilds the event
of cycle 6 from the decoder and merge-stage inputs of cycle 5 and checks the
properties below.

=====================  ======================================================
Property               Check
=====================  ======================================================
a_ranks_dense          ranks of the valid entries distinct and below the
                       number of valid entries
a_one_current          no two valid, current entries with one key
a_count_nonzero        every valid entry has a count of 1 or more
a_current_valid        no current bit on an empty slot
a_empty_reads_zero     an empty slot reads 0 on ``log_entry``
a_event_stage          event of cycle 6 equal to the rebuilt event, with its
                       bank, row and column
a_bist_not_event       no event in the cycle after a self-test result
a_hit_is_match         hit exactly when a valid, current and unretired entry
                       holds the event's key
a_logged_newest        after a logged event its key is held by a current
                       entry of rank 0
a_frozen               valid, key, rank and count unchanged without a logged
                       event or a clear
a_current_drop         current unchanged without a logged event, a retire or
                       a clear
a_clear_empties        after a clear the log holds only the event of the
                       clear's cycle
a_events_step          LOG_EVENTS moves by one for each logged event, and
                       never wraps
a_missed_step          LOG_MISSED moves by one for each event while disabled,
                       and never wraps
a_lost_step            LOG_LOST moves by one for each miss into a full log,
                       and never wraps
a_clear_counters       after a clear the counters hold only the event of the
                       clear's cycle
=====================  ======================================================

The checker also holds the cover points below.

=====================  ======================================================
Cover point            Event
=====================  ======================================================
log_hit                logged event that hits an entry
log_miss_empty         logged event that fills an empty slot
log_evict              logged event that replaces the entry of rank 15
log_count_saturated    hit with the written bit set on a count of 255
log_written_set        a write sets a written bit
log_written_cleared    hit that counts an occurrence and clears written
log_event_with_clear   event in the cycle of a clear
log_event_disabled     event while the log is disabled
log_retire             retire that clears the current bit of an entry
=====================  ======================================================
