=========================================================
Ulysses-ODECC Row Mapping, Repair and Activation Counting
=========================================================

``uod_row`` maps the logical row of every host ACT, every ECS lookup and every
self-test lookup to a physical row and computes the physical neighbours of an
aggressor. Its sub-module ``uod_row_rpr`` loads the hard repair table from the
fuses, holds the soft and hard valid bits and the soft rows, and carries out
soft repairs, hard repairs and the repairs of the self-test. ``uod_act``
checks and updates the per-row counter field of every ACT on both array row
lanes. Cycle numbers follow the conventions of the microarchitecture (cycle 0
is the cycle in which a host command is on its lane at the port), and ``w``
denotes the cycle of a register write on the register port, whose command
pulse reaches ``uod_row`` in cycle w+1.

1 Row Mapping
=============

1.1 Repair entries
------------------

Each bank has 8 hard entries and 4 soft entries. A hard entry is held in the
hard table RAM (one 192-bit word per bank, with check bits, section 6) and a
soft entry in flops. Every entry is a valid bit and a 17-bit logical row. Hard entry i uses spare row i
and soft entry j uses spare row 8+j.

A lookup compares the logical row with every valid entry of its bank. A soft
match wins over a hard match, among soft entries the highest index wins and
among hard entries the highest index wins. Because a new repair always takes
the entry above the highest one in use (section 3.1), a row repaired twice
maps to its newest spare.

The physical row is formed as follows.

==========================  ======================================
Lookup result               Physical row ``prow[17:0]``
==========================  ======================================
Soft entry j matches        ``{1'b1, 13'b0, 8+j}``
Hard entry i matches        ``{1'b1, 13'b0, i}``
No match                    ``{1'b0, row[16:0]}``
==========================  ======================================

1.2 Lane A
----------

A host ACT dispatched in cycle 2 (``cmd_row_*_p2``) reads its bank's hard word
and compares the soft entries in cycle 2, decodes the word and compares the
corrected hard entries in cycle 3 and is on array lane A in cycle 4, driven
from flops. PRE and PREA take the
same path with the same offset, so lane A carries the host's row commands in
their original order, one cycle apart where they arrived one cycle apart. The
``arr_a_prow`` field of a PRE or PREA is zero.

The mapping used by an ACT is the one in force in its cycle 2. A row that is
already open keeps its physical row until its PRE, and a new mapping applies
from the next ACT.

An accepted NRR (``cmd_nrr_valid_p2``) takes the same lookup in the same
cycles, with its bank and row on the ``cmd_row_*_p2`` bus, so a repair meets
it exactly as it meets an ACT. Its physical row leaves on ``row_nrr_valid_p4``,
``row_nrr_bank_p4`` and ``row_nrr_prow_p4`` in cycle 4, for the request
registers of ``uod_mit``, and lane A stays idle. The bank and row outputs hold
their last value while the valid is low.

1.3 ECS lookups
---------------

The ECS sequencer holds ``ecs_map_req`` with bank and row until
``row_ecs_map_valid`` pulses. The lookup shares the RAM read port with host
ACTs, which keep their fixed latency. The read port is given out in each cycle
in this order:

1. a host ACT or NRR in its cycle 2;
2. an ECS lookup, once the fuse load has ended, and not while a previous answer
   is in flight;
3. a self-test lookup under the same conditions (section 7.1);
4. the word read of a hard repair (section 3.3);
5. a table scrub read (section 6.2).

An ECS lookup granted in cycle g is answered in cycle g+2 with the mapping in
force in cycle g, and ``row_ecs_map_served`` tells whether the mapping may be
used (section 6.6). The requester may drop the request in the answer cycle.
A host ACT or NRR needs a closed bank, so at most 32 ACTs and 32 NRRs can
follow each other on the row lane before a PRE or PREA leaves the port free.
The checker bound into ``uod_row`` requires an answer within 64 cycles of a
request. At the top level ECS asks only inside a slot that covers at least 8
banks, which leaves at most 24 banks for ACTs and NRRs and runs of at most
48, so the limit holds there. That is reasoning, not a proof, and the unit
testbench breaks its runs with a PREA.

2 Fuse Image and Load
=====================

2.1 Image format
----------------

The fuse image is 4,608 bits, sent one bit per cycle in which
``fuse_load_valid`` is high. It holds the 8 hard entries of bank 0, then those
of bank 1 and so on to bank 31. The bits of one entry are sent in the order
below.

============  ==================================================
Bit in entry  Content
============  ==================================================
0 (first)     valid
1 to 17       logical row, bit 16 first, bit 0 last
============  ==================================================

Bit n of the image therefore belongs to bank n / 144, entry (n / 18) mod 8.
In the RAM word of a bank, entry i occupies bits 24i+23 to 24i, with its valid
bit in bit 24i+17 and its check bits in bits 24i+23 to 24i+18.

2.2 Load sequence
-----------------

The load starts by itself after every reset. Let R be the first cycle in
which ``uod_row`` is out of reset and L the cycle in which the last image bit
is taken. The table below gives the timing.

=============================  ===============================================
Signal                         Behaviour
=============================  ===============================================
``fuse_load_req``              high from R+1 to L, low from L+1 until reset
``fuse_load_valid``            a bit is taken in every cycle with the request
                               and valid both high, and the fuse block may
                               hold valid low for any number of cycles
``row_init_done``              high from L+2 until reset, and kept high
                               through a reload
hard table RAM                 each bank's word is written, with its check
                               bits, in the cycle after its last bit
=============================  ===============================================

A reset during the load restarts it from bit 0. Repair requests are refused
until ``row_init_done`` is high (section 3.2), and ECS lookups wait for it.

3 Repair
========

3.1 Entry allocation
--------------------

A soft repair takes the soft entry above the highest valid soft entry of
``reg_rpr_bank``, or entry 0 where none is valid. A hard repair takes the hard
entry above the highest valid hard entry, or entry 0. An entry below the
highest valid one that the fuse image left invalid is never reused, because a
later repair of the same row must win over the earlier one. The soft table is
full when soft entry 3 is valid, and the hard table is full when hard entry 7
is valid.

``reg_sppr_clr`` releases every soft entry of ``reg_rpr_bank``. It is carried
out except during the self-test (section 7.3). A clear and a soft repair in the same cycle leave only the new
entry, in soft entry 0. Hard entries are released only by a new fuse image.

3.2 Refused requests
--------------------

A soft or hard repair request is refused when, in cycle w+2, any of the
following holds:

- ``row_init_done`` is low (the fuse load has not ended);
- ``row_rpr_busy`` is high (a hard repair is in progress);
- a reload is running (``row_rtab_reloading``);
- the table that it needs is full;
- for a hard repair, the bank is lost (``row_rtab_lost``);
- ``cmd_bist_go`` or ``bist_active`` was high in cycle w+1 (section 7.3).

A hard repair that has been taken is abandoned in the cycle after its own
word read when that read finds an uncorrectable entry. The fuse is not
programmed, ``row_rpr_busy`` falls two cycles after the read and
``row_rpr_err`` is set in the same cycle.

A refused request changes no entry and sets the sticky ``row_rpr_err`` in
cycle w+3. A clear pulse (``reg_rpr_err_clr``) from a register write in the
same cycle as the refused request leaves the error set. A soft and a hard
request in the same cycle are decided independently against the state before
either.

3.3 Timing
----------

A hard repair reads its bank's RAM word through the read port, drives the
program handshake and, once acknowledged, writes the word back with the new
entry. ``fuse_prog_req`` stays high with bank, entry and row unchanged until
``fuse_prog_ack`` pulses in cycle k, and is low from cycle k+1. A reset drops
the request, and the entry does not become live.

The cycles at which the results of a repair written in cycle w are seen are
given below.

======================================  ==========================================
Result                                  Cycle
======================================  ==========================================
Soft repair or clear in force           host ACTs that arrive on the row lane in
                                        cycle w+1 or later, ECS lookups granted
                                        in cycle w+3 or later
``row_soft_used`` shows the change      w+4
``row_rpr_err`` set by a refusal        w+3
``row_rpr_err`` cleared                 w+3, unless set in the same cycle
``row_rpr_busy`` rises (hard repair)    w+3
``fuse_prog_req`` rises                 w+5 at the earliest, later while host
                                        ACTs or ECS lookups hold the read port
Hard entry in force                     host ACTs that arrive on the row lane in
                                        cycle k or later, ECS lookups granted in
                                        cycle k+2 or later
``row_rpr_busy`` falls                  k+2
``row_hard_used`` shows the entry       k+3
======================================  ==========================================

An ACT that arrives on the row lane in cycle w or earlier uses the old
mapping of a soft repair, and one that arrives in cycle k-1 or earlier uses
the old mapping of a hard repair. ``row_soft_used`` and ``row_hard_used`` show
the entries of the bank that ``reg_rpr_bank`` selected one cycle earlier.

3.4 Retire and release records
------------------------------

Every change of a row's mapping is reported to the errant-address log, so
that the log can stop merging events of the row's new physical row into
entries made before the change. A soft or hard repair is sent as a retire
record, and a release of soft entries as a release record of its own. Each
record is one cycle with its valid bit high. All ports are driven from flops
and are zero while their valid bit is low.

A retire record names one bank, logical row and tag. The tag is the physical
row that the logical row maps to after the change, 0x10 + s for spare row s.
The retire ports are listed below.

==================  ====  =====  =============================================
Port                Dir   Width  Meaning
==================  ====  =====  =============================================
row_log_ret_valid   out   1      retire record in this cycle
row_log_ret_bank    out   5      bank of the repaired row
row_log_ret_row     out   17     logical row that was repaired
row_log_ret_tag     out   5      tag of the row's new mapping
==================  ====  =====  =============================================

A release record names a bank and the rows of the soft entries that were
valid before the release. It carries no tags. The log marks the entries of
those rows whose tag is not a soft spare's, because a soft repair carried out
in the same cycle may already map a released row again. The release ports are
listed below.

==================  ====  =====  =============================================
Port                Dir   Width  Meaning
==================  ====  =====  =============================================
row_log_rel_valid   out   1      release record in this cycle
row_log_rel_bank    out   5      bank whose soft entries were released
row_log_rel_mask    out   4      bit j set when soft entry j was valid
row_log_rel_rows    out   68     row of soft entry j in bits 17j+16 to 17j,
                                 zero where bit j of the mask is clear
==================  ====  =====  =============================================

The records of the three kinds of change are given below, where w is the
cycle of the register write and k the cycle of the fuse acknowledge. A
refused request and a release of a bank with no valid soft entry make no
record.

======================================  =================  =========================================  ======
Change                                  Record             Tag                                        Cycle
======================================  =================  =========================================  ======
Soft repair of row r into soft entry j  retire, row r      0x18 + j                                   w+3
Hard repair of row r into hard entry i  retire, row r      0x18 + j for the highest valid soft entry  k+2
                                                           j that maps r, else 0x10 + i
Release of the soft entries of a bank   release, the rows  none                                       w+3
                                        of every valid
                                        soft entry
======================================  =================  =========================================  ======

Each record leaves in the cycle after its change, with no table read and no
hold register. The release rows are taken from the soft table in the cycle of
the release, because a soft repair in the same cycle overwrites soft entry 0.
A release that meets a hard commit of the same bank has already removed the
soft entries by the time the hard tag is chosen, so the hard record then
carries the hard spare's tag. Soft and hard records never meet, because soft
repairs are refused while a hard repair is busy. Retire and release records
use separate ports, so a release can go out in the same cycle as a soft
record and releases in consecutive cycles each get their own record.

The interface specification requires the log to apply a soft repair or a
release by the end of cycle w+4 and a hard repair by the end of cycle k+2.

4 Neighbours
============

``row_nbr_prow_m2``, ``_m1``, ``_p1`` and ``_p2`` are combinational functions
of ``mit_nbr_prow``. A normal row r has neighbours r-2 to r+2 within rows 0 to
131,071. A spare row s (bits 3:0) has neighbours s-2 to s+2 within spare rows
0 to 11, with bit 17 set and bits 16:4 clear. A neighbour outside its region
has its bit of ``row_nbr_valid`` low, and its row field is then undefined.
Neither region wraps, and no neighbour crosses from one region to the other.

5 Activation Counting
=====================

5.1 Timing
----------

``uod_act`` counts every ACT on lane A and lane B. Other lane operations are
ignored. For an ACT in cycle a, the array returns the counter field in cycle
a+1, together with ``mit_*_track_hit`` and ``mit_*_track_cnt`` from the
aggressor table. In cycle a+2 the block drives ``arr_*_cnt_wvalid`` with the
bank and the new field, and ``act_*_upd_*`` with bank, physical row and new
count, all from flops. The threshold T is ``temp_t_eff``, the T_eff in force
from ``uod_temp``, as it is in cycle a+1.

5.2 New count
-------------

The new count is chosen by the first rule that applies, and is written with
bit 11 set so that the parity of all 12 bits is even.

======================================================  ==============================
Condition                                               New count
======================================================  ==============================
Lane B ACT with ``ref_lb_reset`` (counter reset)        1
Field with odd parity, tracked with a count above T     tracked count + 1, at most 2,047
Field with odd parity, otherwise                        T + 1, at most 2,047
Field with even parity                                  count + 1, at most 2,047
======================================================  ==============================

The field of a counter-reset ACT is discarded, so its parity is not checked
and not counted.

5.3 Parity error counter
------------------------

``act_perr_cnt`` counts the fields with odd parity on both lanes (so it can
advance by 2 in one cycle) and saturates at 65,535. A ``reg_mit_cnt_clr``
pulse in cycle c clears it, and the errors of fields arriving in cycle c are
counted after the clear, so none is lost.

6 Protected Hard Table
======================

6.1 Structure
-------------

Every hard entry is stored with six check bits of the extended Hamming code
of the interface specification (section 13.1). ``uod_row_tab``, instantiated
inside ``uod_row``, holds the table protection. It contains 8 entry decoders
(``uod_rtab_dec``) on the RAM read data, 8 entry encoders (``uod_rtab_enc``)
on the RAM write data, the lost vector, the first lost bank, the corrected
read count, the scrub timer and word pointer, the write-back slot and the
reload decision. The fuse load and the repair state machine are in
``uod_row_rpr``, and the lookup pipeline stays in ``uod_row``.

Each decoder forms its syndrome with an instance of the entry encoder on the
stored data bits, so the check-bit equations exist once. The decoders stay
kept modules in synthesis, and their cells are counted there.

The decoders see the word of the read made one cycle earlier. Their corrected
word goes to the hard compare and to the read-modify-write of a hard repair,
with the valid bit of every uncorrectable entry cleared, so such an entry
never matches. The encoders sit behind the write port multiplexer, so every
writer stores fresh check bits.

6.2 Read port
-------------

The table has one read port, given out in each cycle in the order of the
table below. A lower user reads only in a cycle in which no higher user
reads.

=====================  ==========================================================
Read                   Granted in cycle r
=====================  ==========================================================
host ACT or NRR        cycle 2 of the command
ECS lookup             while ``ecs_map_req`` is high, the load after reset has
                       ended, no answer is in flight and ECS is not blocked
hard repair word       from the cycle after the request is taken
table scrub            while a scrub read waits, scrub is enabled and no load
                       runs
=====================  ==========================================================

The scrub timer counts the cycles in which ``reg_rtab_scrub_en`` is high, no
load runs and no scrub read waits, starting at the end of the load after
reset. After 256 such cycles a read of the word at the pointer waits for the
port. The cycle in which it reads counts as the first cycle of the next
period, so reads are exactly 256 cycles apart while the port is free, and
word k is first read in cycle E+256(k+1), where E is the first cycle with
``row_init_done`` high. The pointer advances by one at every scrub read and
wraps after word 31. A low ``reg_rtab_scrub_en`` or a running load holds the
timer and withdraws a waiting read, whose word is then read after the timer
has counted another 256 cycles.

6.3 Pipeline of a read
----------------------

A read in cycle r is decoded in cycle r+1 and its results are registered at
the end of r+1, as given below. None of them is taken before the load after
reset has ended, and no read is made before then.

========================  =======================================================
Result                    Registered at the end of cycle r+1
========================  =======================================================
corrected read            ``row_rtab_ce_cnt`` plus one (held at 255),
                          ``row_rtab_ce_seen`` set, word offered to the slot
uncorrectable entry       bank bit set in ``row_rtab_lost`` and
                          ``row_rtab_refuse``, ``row_rtab_block_ecs`` set,
                          ``row_rtab_first_bank`` taken when no bank was lost
host ACT, uncorrectable   ``row_rtab_untrust_valid`` with its bank (cycle 4)
NRR, uncorrectable        ``row_nrr_lost_p4`` beside ``row_nrr_valid_p4``
hard repair,              repair abandoned, ``row_rpr_err`` set
uncorrectable
========================  =======================================================

``row_rtab_refuse`` and ``row_rtab_block_ecs`` are registered from the next
state of the lost vector and of the reload flag, so a row command whose cycle
1 is r+2 or later sees the bank lost. A ``reg_rtab_clear`` pulse in cycle c
clears the count and ``row_rtab_ce_seen`` before a corrected read decoded in
the same cycle is counted.

6.4 Write port and write-back slot
----------------------------------

The write port takes, in order, the fuse load (a bank word in the cycle after
its last bit), the commit of a hard repair and the write-back slot. The slot
holds one corrected word and its bank. A corrected read enters it at the end
of cycle r+1 when the slot is empty or holds the same word, and no write to
that word is made in cycle r or r+1. A slot that is written back in cycle r+1
still counts as full in that cycle, so a corrected read of another word then
is counted and not queued. The slot is written in the first cycle in which
the load and the commit leave the port free, and is emptied by that
write-back, by any other write to its word and by an accepted reload.

A write in cycle r or r+1 is tracked with the read, and a write while the
slot is full is compared with the slot's bank. Together they cancel the
write-back of a word written at any time from the read's cycle r to the
write-back itself. A hard repair committing entry i of bank b in cycle c
therefore survives a corrected read of bank b in cycle c-2, c-1 or c, because
that read returns the word from before the commit. A read that finds an
uncorrectable entry never enters the slot.

6.5 Reload
----------

A ``reg_rtab_reload`` pulse in cycle w+1 is accepted when no load runs, no
hard repair is busy, none is taken in cycle w+1 and neither ``cmd_bist_go``
nor ``bist_active`` is high in cycle w+1. A refused reload sets
``row_rpr_err`` from cycle w+2 and changes nothing else. The hard repair taken
in cycle w+1 counts as busy, because its fuse program could otherwise meet
the load. An accepted reload restarts the fuse load state machine at bit 0,
empties the write-back slot and gives the timing below, where L is the cycle
in which the last image bit is taken.

========================================  ================================
Signal                                    Cycles
========================================  ================================
``row_rtab_reloading``                    w+2 to L+1
``row_rtab_refuse`` all ones              w+2 to L+1
``row_rtab_block_ecs``                    w+2 to L+1, and while a bank
                                          is lost
``fuse_load_req``                         w+3 to L
``row_rtab_lost``, first lost bank clear  from L+2
``row_init_done``                         high throughout
========================================  ================================

The lost vector and the first lost bank clear at the end of every load,
the load after reset included. Soft entries are kept. The scrub timer is held
while the load runs.

6.6 ECS answers
---------------

An ECS lookup that waits while ``row_rtab_block_ecs`` is high is granted at
once without a read, even in a cycle in which a host lookup holds the port,
and is answered two cycles later with ``row_ecs_map_served`` low and a zero
physical row. A lookup granted with a read in cycle g is served only when
``row_rtab_block_ecs`` is low in cycles g, g+1 and g+2. The value for cycle
g+2 is the next block state, which includes the bank marked lost by the
lookup's own read.

6.7 Lookup stage timing
-----------------------

The lookup stage runs from the RAM read data to the ``arr_a_prow``,
``row_nrr_prow_p4`` and ``row_ecs_map_prow`` flops in cycle 3. The 8 decoders
work in parallel. In each, the 24-bit parity (5 levels of 2-input XOR) runs
beside the syndrome, the position compare and the correction XOR add 2 to 3
levels, so the corrected row is ready after about 8 levels. The 17-bit
compare with the valid and uncorrectable gating adds about 5, the hard
priority encoder 3, and the spare or normal row multiplexers 3, which gives
about 19 levels after the RAM's clock-to-output time. This is an estimate
from the RTL structure, not a synthesis result. Should the stage miss the
2.5 ns clock, the read moves to cycle 1, where the bank is already known. The
read address multiplexer and the read tracking in ``uod_row_tab`` take the
read-enable and address of any cycle, so only the lookup pipeline registers
of ``uod_row`` need to move.

7 Self-Test Support
===================

7.1 Lookups
-----------

The self-test holds ``bist_map_req`` with bank and row until
``row_bist_map_valid`` pulses, as ECS does, and its lookup takes the read
port slot of ECS when ECS does not use it. ECS asks for no lookup during the
test period. A lookup granted in cycle g is answered in cycle g+2 with the
mapping in force in cycle g. Unlike ECS, the self-test lookup is blocked only
by its own bank. A lookup whose bank is refused (``row_rtab_refuse``, lost or
reloading) when it waits is granted at once without a read and answered two
cycles later with ``row_bist_map_served`` low and a zero physical row. A
lookup with a read is not served when its bank is refused in cycle g+1, when
its own read finds an uncorrectable entry (which marks the bank lost as any
read does) or when a reload starts in cycle g+1.

``row_bist_free`` is taken straight from the hard valid flops of
``bist_free_bank``, and bit i is set when hard entry i is not valid.

7.2 Repairs
-----------

A ``bist_rpr_req`` pulse in cycle q is taken by the repair sequencer, which
must be idle, and ``row_rpr_busy`` is high from cycle q+1 until the answer.
The answer is a ``row_bist_rpr_done`` pulse with ``row_bist_rpr_result`` and
``row_bist_rpr_entry``. The steps and their results are listed below.

=====================================================  ================  ===========
Step                                                   Result            Done
=====================================================  ================  ===========
bank refused in cycle q+1                              LOST              q+2
a soft entry of the bank maps the row in cycle q+1     SOFT              q+2
word read in cycle g finds an uncorrectable entry      LOST              g+2
no entry i qualifies (rule below)                      NONE              g+2
fuse program acknowledged in cycle a                   DONE, entry i     a+2
=====================================================  ================  ===========

Entry i is chosen on the corrected word of the read. Let h be the highest
valid entry whose row equals the requested row. Entry i is the lowest entry
above h (any entry when none matches) that is not valid and whose bit of
``bist_rpr_good`` is set, so a failing spare is never taken and a row that is
already repaired gets an entry above its own. The program, the commit of the
word and the retire record then follow exactly as for a register hard repair
(sections 3.3 and 3.4), and ``row_bist_rpr_entry`` is zero for every result
but DONE. A self-test repair never sets ``row_rpr_err``, since its result goes
to the fail list.

7.3 Register requests during the test
-------------------------------------

Soft repairs, hard repairs, releases and reloads whose pulse arrives in a
cycle in which ``cmd_bist_go`` or ``bist_active`` is high are refused and set
``row_rpr_err``. For a register write in cycle w the pulse arrives in cycle
w+1, so a write from the cycle after the start write up to the last cycle of
the period is refused. ``row_rpr_take`` is high in the cycle in which a soft
repair, a hard repair or a release from the registers is taken (cycle w+2),
and ``uod_cmd`` refuses a self-test start in that cycle.

8 Verification
==============

The unit testbench ``uod_row_tb`` drives the dispatch bus, a fuse model with
random pauses and a random program delay, an ECS requester and both lanes'
counter fields. Its expected values come from a model of the rules above.
It checks the mapping of every hard and soft entry of every bank, the lane A
order, the fuse load timing, ECS answers under bursts of host ACTs, the
neighbours at both ends of both regions, every refused-request case, the
repair timing boundaries of section 3.3, every retire and release record of
section 3.4 (fields and cycle from its own model, including releases in
consecutive cycles and a release in the cycle of a soft repair), the count
rules of section 5.2 on
both lanes at once, and resets in mid-load, in mid-traffic and during a
program. The bound checkers ``uod_row_sva`` and ``uod_act_sva`` check the
lane A order, the fuse and ECS handshakes, the packing of the soft entries,
the counter write-back and the records of section 3.4. A retire record is
checked for a legal tag, a soft record in the cycle after its repair with the
tag of the entry it takes, a hard record two cycles after the acknowledge, and
no record without a repair. A release record is checked to come exactly one
cycle after a clear of a bank with valid soft entries, with bank, mask and
rows equal to the soft table before the release. Idle fields and rows outside
the mask must be zero. Cover points reach a soft record, a hard record, a hard
record behind a soft entry, a release, a release of several rows, releases in
consecutive cycles and a release in the cycle of a soft record.

The row_tab test of the same testbench covers section 6. The RAM model's
``flip_bit`` hook plants single and double flips, and a model of the status
outputs checks lost vector, refuse vector, ECS block, corrected count, first
lost bank, reload flag, untrusted pulse, NRR drop flag and ECS served flag in
every cycle, from the reads seen on the RAM port and the flips planted. Every
word written is compared with the image encoded by the testbench's own
encoder, written from the code's definition. The test loads the table over
random RAM contents with a slow fuse, checks the scrub read cycles of a full
sweep, every single flip of one entry through an ACT and its write-back, the
slot rules of section 6.4, the commit race in each of its three cycles,
count saturation and clear, double flips in the check bits (which leave the
row and valid bit intact), ECS answers not served, reloads and their
refusals, and a hard repair abandoned on its own read. A second checker,
``uod_row_tab_sva``, requires a clean corrected read of a word since its last
write before any write-back, no read, count, mark or write-back before the
load after reset, the lost vector clear after every load, and the refuse
vector over every lost bank and every bank during a reload. ``uod_row_sva``
adds that a scrub read never takes the port from a higher user. The checks
of the fuse load, the fuse program, the soft packing and the records of
section 3.4 sit in ``uod_row_rpr_sva``, bound into ``uod_row_rpr``.

The row_bist test of the same testbench covers section 7. It refuses soft
repairs, hard repairs, releases and reloads in the cycle of ``cmd_bist_go``
and during ``bist_active``, runs random self-test lookups with host ACTs in
between, then with a bank lost by its own lookup, and checks every answer and
its served flag against the model. It checks ``row_bist_free`` and
``row_rpr_take`` in every cycle. Its repairs reach every result: a lost bank,
a soft entry, a full bank, a row already repaired in entries 1 and 5 (entry
6), the same row with spare 7 failing (none), failing low spares skipped,
a repair read delayed by host ACTs and a word read with an uncorrectable
entry. ``uod_row_rpr_sva`` checks the repair choice against the rule, that
only a DONE result follows a fuse program, that a DONE entry is valid, and
that no register request is taken while the self-test holds the tables.
``uod_row_sva`` checks the self-test lookup handshake, that an ECS and a
self-test request never meet, and that no refused bank is served.
