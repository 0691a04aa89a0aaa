==========================================
Ulysses-ODECC Column Datapath and ECC Code
==========================================

The column datapath is made of three units. ``uod_rmw`` schedules the array
read lane and the array write lane, merges masked writes and keeps the write
history. ``uod_dec`` computes the syndrome and corrects the codeword in two
stages. ``uod_enc`` computes the check bits and registers the array write
lane. Every access, host or ECS, takes the same fixed path and there is no
backpressure.

1 Pipeline
----------

The table below gives the cycle of each step. Cycles count from the host
command on its lane (cycle 0). An ECS codeword read is numbered as if it were
a host command whose cycle 2 is the cycle of its grant.

=====  ==========================  ======================  ============================  ==========================
Cycle  RD                          WR                      WRM                           ECS read
=====  ==========================  ======================  ============================  ==========================
2      array read issued                                   array read issued             grant and array read
3      syndrome stage                                      syndrome stage                syndrome stage
4      correction stage            write data and mask     correction stage, write data  correction stage
5      read data at the port       check bits              merge and check bits          write-back decision
6                                  array write             array write                   array write if corrected
=====  ==========================  ======================  ============================  ==========================

Read data leaves two cycles after the array returns it. A masked write holds
its codeword for four cycles, from its read in cycle 2 to its write in
cycle 6.

2 Lane scheduling
-----------------

The read lane carries a host RD or WRM in its cycle 2 and otherwise an ECS
read. ``rmw_ecs_col_gnt`` is asserted in every cycle in which ECS requests
and ``cmd_col_valid_p2`` is low. Because every host command uses the read
lane in its cycle 2 or the write lane in its cycle 6, such a cycle also has a
free write-lane slot four cycles later, which the ECS write-back uses. The
request must be held with its address until the grant.

The read lane carries a source tag (``UOD_SRC_HOST``, ``UOD_SRC_RMW`` or
``UOD_SRC_ECS``), and ``uod_dec`` returns every result with it in cycle 5.
Only host results reach the read port, where data and flags are zero while
``host_rvalid`` is low.

An ECS read is written back when its result was corrected, was not
uncorrectable and bypass was off. The write-back is also dropped when the
write history holds a host write to the same codeword issued after the ECS
read, because that write carries newer data than the corrected codeword.

3 Masked write and poison
-------------------------

A WRM merges the new bytes into the corrected old data. Mask bit i set keeps
old byte i (data bits 8i+7 to 8i). The merged codeword is poisoned when the
old codeword was uncorrectable and at least one old byte is kept. A poisoned
codeword is written with its check bits XORed with the poison syndrome, so
every later read decodes to that syndrome and is flagged uncorrectable with
the merged data unchanged. A WRM with an all-zero mask is a full write and is
never poisoned, and a WR never reads and is never poisoned.

4 Forwarding
------------

A WRM reads the array in cycle 2 and so misses the writes issued in cycles 2
to 5. ``uod_rmw`` keeps these four writes in a history whose entry 0 is the
write on the array port in the current cycle. Each entry holds bank, logical
row, column, merged data and poison. At its merge stage a WRM compares its
tag with all four entries, and the youngest match replaces the decoded old
data and its uncorrectable flag. ECS write-backs enter the history too.

The history holds the merged data before check-bit override and error
injection. A WRM that follows an overridden or injected write to the same
codeword within four cycles therefore merges the data as written by the host
and does not see the test-mode corruption.

A host RD sees a write to the same codeword only when it arrives at least
five cycles after that write, which the tWTR floor guarantees.

5 ECC code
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
``scripts/gen_hmatrix.py`` writes the columns, the row masks and the poison
syndrome into the include file ``uod_hmatrix.vh``.

The decoder sets the corrected flag when the syndrome equals a column and
flips the matching data bit. A check-bit column leaves the data unchanged.
It sets the uncorrectable flag when the syndrome is nonzero and equals no
column, and the data then passes unchanged. The two flags are never set
together. While bypass is set the data always passes unchanged and both
flags are still reported.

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

6 Poison syndrome and its limit
-------------------------------

The poison syndrome is 0xFF, so a poisoned codeword has every check bit
inverted. It has even weight, equals no column and is not the XOR of two
even columns.

A further single-bit error on a poisoned codeword changes its syndrome to
0xFF XOR the column of the failing bit. For the 128 bits on odd columns
(data bits 0 to 119 and the eight check bits) the result is an odd value,
which is always a column, so the read is miscorrected and reported as
corrected. For the 8 data bits on even columns (120 to 127) the result is
even and matches no column, so the read stays flagged. A poisoned codeword is
therefore protected against being read as clean only while it takes no
further error.

7 Test modes
------------

The test modes act on host writes only. ECS write-backs always carry
computed check bits.

======================  ==========================================================================
Mode                    Effect
======================  ==========================================================================
Check-bit override      every host write carries ``reg_chk_ovr_val`` as its check byte
Injection               the next host write gets bit ``reg_inj_pos0`` flipped after encoding, and
                        bit ``reg_inj_pos1`` as well when two-bit injection is set
Bypass                  no correction, flags reported, no ECS write-back
======================  ==========================================================================

Exactly one host write is injected per arming. ``enc_inj_done`` pulses in the
cycle the injected write is on the array port, and the register file clears
the arm bit on it. ``uod_enc`` injects nothing more until it has seen the arm
bit low. A position above 135 flips nothing, but the write still counts as
the injected one.

8 Assertions
------------

The bound checkers listed below run in every simulation of the units.

===============  ======================================================================
Checker          Properties
===============  ======================================================================
uod_rmw_sva      ECS never granted in a host slot, ECS write slot free of host writes,
                 ECS request held until granted, write-back only of corrected
                 codewords, poison only on a WRM that keeps old bytes, history entries
                 in age order, every decoder result matched by a pending read
uod_dec_sva      result three cycles after the read with its tag, flags exclusive,
                 clean and uncorrectable codewords unchanged, no change under bypass,
                 host port zero while idle
uod_enc_sva      write lane follows the merge stage, written codeword has syndrome zero
                 (or the poison syndrome), one injection per arming, ECS write-backs
                 clean
===============  ======================================================================
