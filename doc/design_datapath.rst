==========================================
Ulysses-ODECC Column Datapath and ECC Code
==========================================

The column datapath is made of three units. ``uod_rmw`` schedules the array
read lane and the array write lane, merges writes with the old codeword and
keeps the write history. ``uod_dec`` computes the syndrome and corrects the
codeword in two stages. ``uod_enc`` computes the check bits and registers the
array write lane. Every access, host or ECS, takes the same fixed path and
there is no backpressure. The same logic serves both organizations of the
die. In x8 a column command moves a whole codeword, and in x4 it moves one
64-bit half of it, so that every x4 write is a read-modify-write of its
136-bit codeword.

1 Pipeline
----------

The table below gives the cycle of each step. Cycles count from the host
command on its lane (cycle 0). An ECS codeword read is numbered as if it were
a host command whose cycle 2 is the cycle of its grant. A masked write is an
x8 WRM or any x4 write (WR or WRM).

=====  ==========================  ======================  ============================  ==========================
Cycle  RD                          x8 WR                   Masked write                  ECS read
=====  ==========================  ======================  ============================  ==========================
2      array read issued                                   array read issued             grant and array read
3      syndrome stage                                      syndrome stage                syndrome stage
4      correction stage            write data and mask     correction stage, write data  correction stage
5      read data at the port       check bits              merge, mark and check bits    write-back decision
6                                  array write             array write                   array write if corrected
=====  ==========================  ======================  ============================  ==========================

Read data leaves two cycles after the array returns it. A masked write holds
its codeword for four cycles, from its read in cycle 2 to its write in
cycle 6. The offsets are the same in both organizations.

2 Ports
-------

The organization and the half reach the datapath from ``uod_cmd``, which
holds the captured strap. The ports below carry the x4 organization. Every
other port of the three units is the same as in x8.

===================  ====  =====  ============  ==============================================
Port                 Dir   Width  Unit          Meaning
===================  ====  =====  ============  ==============================================
cmd_org_x4           in    1      rmw, dec      captured organization, 1 for x4
cmd_col_half_p2      in    1      rmw           addressed half in x4 (0 low, 1 high), 0 in x8
rmw_rd_half          out   1      rmw to dec    half of the host read, with ``rmw_rd_valid``
dec_res_unk          out   2      dec to rmw    unknown halves of the result, with
                                                ``dec_res_valid``
rmw_wr_mark          out   2      rmw to enc    halves marked in the written codeword
===================  ====  =====  ============  ==============================================

Bit 0 of a 2-bit half set stands for the low half (data bits 63:0) and bit 1
for the high half. ``cmd_col_col_p2`` is the codeword index in both
organizations. ``rmw_rd_half`` is 0 for ECS reads and masked-write reads.

3 Lane scheduling
-----------------

The read lane carries a host RD or masked write in its cycle 2 and otherwise
an ECS read. ``rmw_ecs_col_gnt`` is asserted in every cycle in which ECS
requests and neither ``cmd_col_valid_p2`` nor ``bist_col_req`` is high
(section 13). Because every host command uses the
read lane in its cycle 2 or the write lane in its cycle 6, such a cycle also
has a free write-lane slot four cycles later, which the ECS write-back uses.
The request must be held with its address until the grant. In x4 every host
command reads, so ECS finds a free read-lane cycle only where the host lane
is idle.

The read lane carries a source tag (``UOD_SRC_HOST``, ``UOD_SRC_RMW``,
``UOD_SRC_ECS`` or ``UOD_SRC_BIST``), and ``uod_dec`` returns every result
with it in cycle 5.
Only host results reach the read port, where data and flags are zero while
``host_rvalid`` is low.

An ECS read is written back when its result was corrected, was not
uncorrectable and bypass was off. The write-back is also dropped when the
write history holds a host write to the same codeword issued after the ECS
read, because that write carries newer data than the corrected codeword.

4 Read port
-----------

The decoder drives one result bus for the merge stage and ECS, which always
carries the corrected data, and the host read port. In x8 the port carries
the decoded codeword. In x4 it carries the addressed half on data bits 63:0
with bits 127:64 zero. The flags on the port are given in the table below.

================  ==========================================  ==========================================
Flag              x8                                          x4
================  ==========================================  ==========================================
host_rcorr        syndrome equals a column                    syndrome equals a column
host_rue          syndrome nonzero and equal to no column     addressed half in the unknown set
================  ==========================================  ==========================================

While bypass is set the port carries the received data uncorrected, with the
flags still reported, and the result bus stays corrected. The capture
registers hold the syndrome and the received check byte of the codeword of
the last host read, whichever half it returned, and its flags as they left
on the port.

5 Masked write and marks
------------------------

5.1 Keep mask and new bytes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The merge takes a 16-bit keep mask over the codeword, in which bit i set
keeps old byte i (data bits 8i+7 to 8i). The mask is formed in cycle 4 from
the write data port as shown below.

=============  ===========================================================
Command        Keep mask
=============  ===========================================================
x8 WR          none (no array read)
x8 WRM         ``host_wmask[15:0]``
x4 WR          every byte of the other half
x4 WRM         every byte of the other half, and byte i of the addressed
               half where ``host_wmask[i]`` is set (i = 0 to 7)
=============  ===========================================================

In x4 the 64 bits of ``host_wdata[63:0]`` are copied into both halves, so
the byte merge is the same in both organizations. Bits 127:64 of the write
data and bits 15:8 of the mask are not used in x4. The old data is always
the corrected old codeword, whatever the bypass setting, so that a
correctable error in the kept bytes is corrected by the write-back.

5.2 Unknown halves and the new mark
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Poison is kept per half in x4 and whole in x8. The decoder turns the
syndrome of every codeword it reads into a set of unknown halves as given
below. The two 64-bit compares with the fill run in cycle 4 beside the
column match, on the registered codeword.

=============================================  ===============
Syndrome                                       Unknown halves
=============================================  ===============
zero or equal to a column                      none (00)
``UOD_MARK_LO_SYN``, x4, bits 63:0 the fill    low (01)
``UOD_MARK_HI_SYN``, x4, bits 127:64 the fill  high (10)
any other                                      both (11)
=============================================  ===============

The merge forms the halves that are unknown and keep at least one old byte.
In x8 any such half poisons the whole codeword (mark 11). In x4 that set is
the mark, and a mark of one half replaces the merged data of that half by
``UOD_HALF_FILL`` before the encoder, so the codeword carries the fill that
the decoder looks for. An empty mark writes normal check bits, and
``uod_enc`` XORs the check bits of any other mark with the syndrome of that
mark. An x4 write onto an uncorrectable codeword therefore writes the fill
over the other half and marks it, and a write of that half afterwards leaves
the codeword clean. An x8 WR never reads and is never marked.

6 Forwarding
------------

A masked write reads the array in cycle 2 and so misses the writes issued in
cycles 2 to 5. ``uod_rmw`` keeps these four writes in a history whose entry
0 is the write on the array port in the current cycle. Each entry holds bank,
logical row, codeword index, data as written (fill included) and the 2-bit
mark. At its merge
stage a masked write compares its tag with all four entries, and the
youngest match replaces the decoded old data and its unknown halves. ECS
write-backs enter the history too. Both halves of one codeword share the
tag, so an x4 write of one half takes the other half as written one to four
cycles earlier, and a sequential x4 stream that writes both halves in
consecutive cycles loses no byte.

The history holds the written data and mark before check-bit override and
error injection. A masked write that follows an overridden or injected write
to the same codeword within four cycles therefore merges the data as written
by the host and does not see the test-mode corruption. From a gap of five
cycles it reads the corrupted codeword from the array.

A host RD sees a write to the same codeword only when it arrives at least
five cycles after that write, which the tWTR floor guarantees.

7 ECC code
----------

The code is a 128+8 single-error-correcting Hamming code. Every one of the
128 odd-weight 8-bit values is a column of H, and 8 even-weight columns are
added, of which none is the XOR of two others. The syndrome is the check
byte recomputed from the received data XORed with the received check byte.
The columns are assigned to codeword bits as shown below.

=========================  =============================================================
Codeword bits              Columns
=========================  =============================================================
0 to 119 (data)            odd-weight values of weight 3 or more, in ascending order
120 to 127 (data)          weight-2 values with bits k and k+1 (mod 8) set, k = 0 to 7
128 to 135 (check bit i)   unit value with bit i set
=========================  =============================================================

The weight-2 columns form a ring over the eight check bits, so no even column
is the XOR of two others and every check bit covers exactly 65 data bits.
``scripts/gen_hmatrix.py`` writes the columns, the row masks and the three
mark syndromes into the include file ``uod_hmatrix.vh``, and refuses to write
it when a mark syndrome breaks a rule of section 8.

The decoder sets the corrected flag when the syndrome equals a column and
flips the matching data bit. A check-bit column leaves the data unchanged.
It sets the uncorrectable flag when the syndrome is nonzero and equals no
column, and the data then passes unchanged. The two flags are never set
together. While bypass is set the read port passes the data unchanged and
both flags are still reported.

The single- and double-error outcomes of the code are listed below. They are
recomputed from the include file by ``scripts/ecc_tables.py``, which fails on
any broken rule of the construction, and are measured on the decoder by the
datapath unit testbench, both run by ``make test``. The specification's limit
is 1,536 miscorrected double-bit patterns.

==============================  ======  ==========================================
Error pattern                   Count   Outcome
==============================  ======  ==========================================
single bit                      136     corrected
double, odd and even column     1,024   miscorrected (syndrome is an odd column)
double, two odd columns         512     miscorrected (syndrome is an even column)
double, all other pairs         7,644   flagged uncorrectable
==============================  ======  ==========================================

8 Mark syndromes and their limits
---------------------------------

The three mark syndromes are 0x84 (low half), 0x90 (high half) and 0xFF
(both halves, the poison syndrome of x8). Each has even weight, equals no
column and is not the XOR of two even columns. No two of them are equal or
differ by an even column, so a further error on an even-column bit never
turns one mark into another. The fill is 0x3A2E9F5F5193062A.

A further single-bit error on a marked codeword changes its syndrome to the
mark XOR the column of the failing bit. For the 128 bits on odd columns
(data bits 0 to 119 and the eight check bits) the result is an odd value,
which is always a column, so the read is miscorrected and reported as
corrected. For the 8 data bits on even columns (120 to 127) the result is
even and matches no column or mark, so the read stays flagged with both
halves unknown. A marked codeword is therefore protected against being read
as clean only while it takes no further error.

Any even syndrome that is not a column is also the XOR of 64 to 66 pairs of
columns, so double-bit patterns of a clean codeword decode to each mark.
x8 takes every such syndrome as both halves unknown. In x4 a half mark
counts only when its half holds the fill, which a double error can bring
about only on data that already lies within two bits of the fill. With two
flipped bits in the marked half no flipped bit is left in the known half, so
on codewords whose halves each differ from the fill in two or more bits an
x4 half read is silent for exactly the 1,536 miscorrected patterns. With a
marked half that already equals the fill, the patterns with both bits
outside it pass as a mark, and those with a data bit in the known half are
silent: 3 for the low half and 7 for the high half. With a half one bit
from the fill, at most one pattern more. The generator picks the pair of
half marks with the fewest patterns of the first kind among all pairs that
keep the rules above (the release 1.1 pair 0x09 and 0x12 would give 28 and
31).

The generator draws the fill from a fixed-seed generator among values with
32 ones and keeps the draw farthest from every 64-bit pattern that repeats
with a period of 1 to 16 bits (all zeros, all ones, stripes and
checkerboards). The fill lies at least 22 bits from every such pattern.
``scripts/ecc_tables.py`` checks the mark rules, counts the x8 and x4
figures above and prints the residual counts, and ``make test`` runs it.

9 Test modes
------------

The test modes act on host writes only, in both organizations, after the
merge and the mark. ECS write-backs always carry computed check bits, and
raw self-test writes carry their pattern unaltered.

======================  ==========================================================================
Mode                    Effect
======================  ==========================================================================
Check-bit override      every host write carries ``reg_chk_ovr_val`` as its whole check byte
Injection               the next host write gets bit ``reg_inj_pos0`` flipped after encoding, and
                        bit ``reg_inj_pos1`` as well when two-bit injection is set
Bypass                  no correction on the read port, flags reported, no ECS write-back
======================  ==========================================================================

Exactly one host write is injected per arming. ``enc_inj_done`` is the take
itself, high in the encoder cycle of the injected write (its cycle 5), and
the register file clears the arm bit at the end of that cycle unless ECC_CTL
is written in it. The next host write in the encoder therefore sees the bit
low, or set again by a write of ECC_CTL from that cycle on, and ``uod_enc``
needs no hold-off of its own. Equal positions with two-bit injection set
flip one bit. A position above 135 flips nothing, but the write still counts
as the injected one.

10 Self-checking trees
----------------------

Two instances of ``uod_eccchk`` in ``uod_top`` check the encoder and the
decoder during normal traffic. Each recomputes the syndrome of one 136-bit
codeword a cycle with a tree of its own, compares it with the syndrome that
the codeword must have, and registers the result as a one-cycle fault pulse.
The tree is generated from the columns of the H matrix, where the encoder
and the decoder use its rows, and it shares no logic with them. Each row
XORs about 66 codeword bits in one stage, as in the decoder's syndrome
stage. The checkers read registered copies beside the datapath, so no
latency, rate or write offset changes.

The table below gives the inputs of each instance. Cycles count from the
host command, as in section 1.

=========  ==========================================  ====================================  =====  =====
Instance   Codeword checked                            Expected syndrome                     Check  Pulse
=========  ==========================================  ====================================  =====  =====
u_chk_wr   ``arr_wr_data`` with ``arr_wr_en``          ``enc_wr_exp_syn``, the syndrome of   6      7
                                                       the write's mark (0, P_lo, P_hi, P)
u_chk_rd   ``{dec_res_chk, dec_res_data}`` with        0, or ``dec_res_syn`` when            5      6
           ``dec_res_valid``                           ``dec_res_ue`` is set
=========  ==========================================  ====================================  =====  =====

``uod_enc`` registers ``enc_wr_exp_syn`` and ``enc_wr_skip`` beside
``arr_wr_data``. The write check is skipped for a host write made while
check-bit override is set, for the write that takes an injection, whose
check bits are altered on purpose, and for every raw self-test write. ECS
write-backs are never skipped.
``uod_dec`` registers ``dec_res_chk`` (the received check bits with a
corrected check-bit position flipped back) and ``dec_res_syn`` (the syndrome
of the correction stage) beside ``dec_res_data``. The read check never skips.
An uncorrectable result leaves the decoder unaltered, so its syndrome must
still be the one that the decoder computed.

For the checker test, each instance inverts codeword bit ``reg_chk_tpos``
at its own input while its enable (``reg_chk_test_wr`` or
``reg_chk_test_rd``) is set. A position above 135 inverts nothing. The
register outputs are used in the cycle of the check, so a register write in
cycle w applies to the checks of cycle w+1 onwards. ``uod_reg`` takes the
pulses ``chk_wr_fail`` and ``chk_rd_fail`` into CHK_FAULT at the end of their
cycle. A clear written to CHK_CMD leaves the sticky bits and the count equal
to the pulses of its own cycle. Reset clears the pulse flops, CHK_FAULT,
CHK_TEST and CHK_TPOS.

Fault-injection tests force the nets below, one bit at a time. Every one is
a net, so a testbench can force a single bit.

=========================  ========  =====  ================================================
Net                        Unit      Width  Content
=========================  ========  =====  ================================================
``enc_calc_chk_p5``        uod_enc   8      computed check bits, before the mark and the
                                            override (cycle 5)
``dec_syn_p3``             uod_dec   8      syndrome of the received codeword (cycle 3)
``arr_wr_data``            uod_top   136    array write register (cycle 6)
``dec_res_data``           uod_top   128    decoder result data (cycle 5)
``dec_res_chk``            uod_top   8      corrected check bits of the result (cycle 5)
``chk_wr_fail``            uod_top   1      write check pulse
``chk_rd_fail``            uod_top   1      read check pulse
=========================  ========  =====  ================================================

A forced fault also fails the bound assertions that take the trees as
fault-free (``a_data_passes``, ``a_check_bits`` and ``a_ecs_wb_clean`` of
``uod_enc_sva``, ``a_host_placed``, ``a_capture``, ``a_unknown``,
``a_marked_half_fill``, ``a_corrected``, ``a_res_syn``, ``a_res_chk``,
``a_clean`` and ``a_ue_unchanged`` of ``uod_dec_sva``), the assertion
``a_quiet`` of ``uod_eccchk_sva``, which allows a pulse only under the
checker test, and the tree-check twins of the formal proofs. A test that
forces a fault gives the plusarg ``+UOD_CHK_FORCED``, which leaves these out
for the whole run. The simulator's assertion control is not used for this,
because Verilator's ``$assertoff`` acts on every assertion and cover point of
the model whatever scope it is given.

11 Assertions
-------------

The bound checkers listed below run in every simulation of the units.

===============  ======================================================================
Checker          Properties
===============  ======================================================================
uod_rmw_sva      ECS never granted in a host slot, ECS write slot free of host writes,
                 ECS request held until granted, array read by every host command
                 but an x8 WR, read half equal to the addressed half, write-back
                 only of corrected codewords, keep mask and new bytes as in
                 section 5.1, mark equal to the unknown halves that keep a byte
                 (with the unknown halves taken from the checker's own copy of the
                 history), marks on host writes only, history entries in age
                 order, every decoder result matched by a pending read, log
                 address equal to the slot's address in cycle 5, write row equal
                 to the row of its slot, forwarding flag equal to the checker's
                 own history match and raised on masked-write slots only, no
                 host command or ECS grant in the cycle of a march op and no
                 merged write beside a raw write, march read on the lane in
                 its own cycle with the self-test tag, raw write three cycles
                 after its op with its pattern, bank and column
uod_dec_sva      result three cycles after the read with its tag, flags exclusive,
                 result data always corrected, clean and uncorrectable codewords
                 unchanged, unknown halves as in section 5.2, read port placed and
                 flagged as in section 4, no correction on the x8 port under
                 bypass, capture registers equal to the returned read, host port
                 zero while idle, qualified half mark exactly for an x4 P_lo or
                 P_hi syndrome with the fill in the marked half, and then with
                 one unknown half
uod_enc_sva      write lane follows the merge stage, written codeword has syndrome
                 zero or the syndrome of its mark, override replaces the whole
                 check byte, every armed host write injected at its positions
                 (one bit for equal positions), ECS write-backs clean,
                 expected syndrome and skip of the write check, raw writes
                 alone on the lane with their pattern, skipped and never
                 injected
uod_dec_sva      (continued) result syndrome and corrected check bits of the read
                 check, capture registers unchanged by any result but a host
                 read, no self-test result on the host port
uod_eccchk_sva   pulse only for a valid and unskipped codeword, pulse exactly when
                 the syndrome of the codeword (with the test bit inverted) differs
                 from the expected one, computed column by column, no pulse with
                 the checker test off unless a test declares a forced fault
===============  ======================================================================

The checkers also hold the cover points below. The datapath unit testbench
reaches every one of them up to ``c_x4_half_outside_mark``.

=======================  ===============  ====================================================
Cover point              Checker          Event
=======================  ===============  ====================================================
c_mark_both_to_lo        uod_rmw_sva      masked write over both halves unknown, low marked
c_mark_both_to_hi        uod_rmw_sva      masked write over both halves unknown, high marked
c_mark_both_to_both      uod_rmw_sva      masked write over both halves unknown, both marked
c_mark_both_to_none      uod_rmw_sva      masked write over both halves unknown, no mark
c_mark_lo_to_lo          uod_rmw_sva      masked write over a low mark that keeps it
c_mark_lo_to_none        uod_rmw_sva      masked write over a low mark that clears it
c_mark_hi_to_hi          uod_rmw_sva      masked write over a high mark that keeps it
c_mark_hi_to_none        uod_rmw_sva      masked write over a high mark that clears it
c_mark_forwarded         uod_rmw_sva      masked write that takes a mark from the history
c_x4_halves_gap1         uod_rmw_sva      x4 writes to the two halves of one codeword in
                                          consecutive cycles
c_march_read             uod_rmw_sva      march op that reads only
c_march_write            uod_rmw_sva      march op that writes only
c_march_read_write       uod_rmw_sva      march op that reads and writes
c_march_checkerboard     uod_rmw_sva      raw write of a checkerboard
c_bist_result            uod_dec_sva      self-test result on the result bus
c_x4_half_outside_mark   uod_dec_sva      x4 read of a known half of an uncorrectable
                                          codeword
c_log_fwd_gap1           uod_rmw_sva      masked write forwarded from the write one cycle
                                          earlier
c_log_fwd_gap4           uod_rmw_sva      masked write forwarded from the write four cycles
                                          earlier, with no younger match
c_log_fwd_flagged        uod_rmw_sva      forwarded masked write whose array read was
                                          corrected or uncorrectable
c_ecs_forwarded          uod_rmw_sva      ECS read that matches the write history
c_qmark_lo               uod_dec_sva      qualified low half mark
c_qmark_hi               uod_dec_sva      qualified high half mark
c_fault_forced           uod_eccchk_sva   pulse with the checker test off (a forced fault),
                                          one point per instance
c_fault_by_test          uod_eccchk_sva   pulse under the checker test at a position up to
                                          135, one point per instance
=======================  ===============  ====================================================

The fault register has a checker of its own, ``uod_chk_fault_sva``, bound
into ``uod_reg``. It checks that a pulse sets its sticky bit, that a sticky
bit changes only by a pulse or a clear, the saturating count (two per cycle
when both pulses meet), the clear rule, the CHK_TEST and CHK_TPOS writes and
the readback of CHK_FAULT through its latch. Its cover points are
``c_both_checks_fail``, ``c_count_saturated`` and ``c_clear_meets_pulse``.
They and ``c_fault_forced`` need top-level tests, and the datapath unit
testbench reaches ``c_fault_by_test`` only.

12 Log Outputs
--------------

The datapath gives the errant-address log the address and outcome of every
decoded array read, and the row of every array write. The ports below are
valid in cycle 5, together with ``dec_res_*`` of the same slot, and are
driven from flops or from the cycle-5 slot registers.

===============  ====  =====  ====  ============================================================
Port             Dir   Width  Unit  Meaning
===============  ====  =====  ====  ============================================================
dec_res_qmark    out   1      dec   qualified x4 half mark, with ``dec_res_valid``
rmw_log_bank     out   5      rmw   bank of the slot whose result is on ``dec_res_*``
rmw_log_row      out   17     rmw   logical row of that slot (for ECS, the row being scrubbed)
rmw_log_col      out   6      rmw   codeword index of that slot
rmw_log_fwd      out   1      rmw   masked write whose old data came from the write history
rmw_wr_row       out   17     rmw   logical row of the write on ``rmw_wr_valid``
===============  ====  =====  ====  ============================================================

``dec_res_qmark`` is high when the syndrome is P_lo and data bits 63:0 equal
the fill, or P_hi and bits 127:64 equal the fill, in x4 only. It is
registered with the other result flags and is high exactly when
``dec_res_unk`` has one bit set, so it always comes with ``dec_res_ue``.

The three address ports show the cycle-5 slot registers in every cycle and
are meaningful only while ``dec_res_valid`` is high. ``rmw_log_fwd`` is the
forwarding decision of section 6 for a masked write. It is registered in
cycle 4 from a compare of the slot with history entries 0 to 2 and with the
write on the merge stage, which become entries 1 to 3 and entry 0 at the
clock edge, so the log sees a flop instead of the history compare. It is
low for RD and ECS slots, which are logged whatever the history holds.

``rmw_wr_row`` carries the row of a host write and of an ECS write-back. Its
bank and codeword index are ``rmw_wr_bank`` and ``rmw_wr_col``.

13 Self-test column ops
-----------------------

During a test period the march of ``uod_bist`` drives the column lanes
directly, one op a cycle, with no grant. An op with ``bist_col_rd`` reads
the array in its own cycle, which is numbered cycle 2 like the grant of an
ECS read, and its result returns on ``dec_res_*`` in cycle 5 with source
``UOD_SRC_BIST``. An op with ``bist_col_wr`` follows the slot pipeline like
an ECS write-back and reaches the encoder in cycle 5 on ``rmw_raw_valid``,
with its bank and column on ``rmw_wr_bank`` and ``rmw_wr_col``. The encoder
places the raw pattern on the array write lane in cycle 6. An op can read
and write, and its write then lands four cycles after its read.

The ports below are added for the march.

===============  ====  =====  ===========  ==============================================
Port             Dir   Width  Unit         Meaning
===============  ====  =====  ===========  ==============================================
bist_col_req     in    1      rmw          march op in this cycle
bist_col_bank    in    5      rmw          bank of the op
bist_col_col     in    6      rmw          codeword index of the op
bist_col_rd      in    1      rmw          array read in this cycle
bist_col_wr      in    1      rmw          raw write of this op in cycle 6
bist_col_pat     in    2      rmw          pattern of the write (``UOD_BPAT_*``)
rmw_raw_valid    out   1      rmw to enc   raw write at the merge stage (cycle 5)
rmw_raw_pat      out   2      rmw to enc   its pattern
===============  ====  =====  ===========  ==============================================

Bit i of the raw 136-bit codeword is the phase bit of the pattern XORed with
the alternate bit when i is odd, so the alternate bit set gives a
checkerboard. Check bits are written with the pattern like data bits. A raw
write applies no override and no injection, and an armed injection stays
armed for the next host write. Its write check is skipped. It keeps
``rmw_wr_valid`` low, so it enters no forwarding history and sets no written
bit in the log. The decoder sends self-test results to no host port and no
capture register, and the log takes none of them as an event. The read
check runs on them as on every other read.

The march owns the lanes only while the period blocks every host column
command, so ``uod_rmw`` has no arbitration against the host. ECS is held off
in the cycle of a march op, because a scrub job that began before the period
may still ask for codewords. ``uod_rmw_sva`` asserts that no host command or
ECS grant meets a march op. Host and ECS traffic keep every latency and rate
of section 1.

The datapath unit testbench runs three march rows in x8 and three in x4
under check-bit override, an armed injection, the checker test of both trees
and ECS requests, with faults planted between the elements.
