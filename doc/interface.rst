=====================================
Ulysses-ODECC Interface Specification
=====================================

1 Overview
==========

Ulysses-ODECC is the on-die ECC and reliability block of a 32 Gb DDR5 die.
It sits between the die's command decoder and I/O deserializer on one
side and the cell array on the other. Every column access passes through a
128+8 single-error-correcting Hamming code. In the background the block
scrubs the array (ECS), counts activations per row, refreshes the victims of
heavily activated rows and maps failed rows to spare rows.

The die has 8 bank groups of 4 banks, 131,072 rows per bank and 64 codewords
of 128 data bits per row. The bank index is ``bg*4+ba``. A codeword carries
128 data bits in bits 127:0 and 8 check bits in bits 135:128.

The die can be bonded x8 or x4, and the strap input ``org_x4`` selects the
organization (section 2). In x8 a column command moves one 128-bit codeword.
In x4 it moves a 64-bit burst, which is one half of a codeword, and every
write is a read-modify-write of its codeword inside the block. The code, ECS,
transparency, refresh, activation counting, mitigation and repair work on
codewords and rows, and they are the same in both organizations.

The datapath has fixed latency and no backpressure. Every accepted host
command is executed at a fixed offset from the cycle in which it arrives.
Command spacing is the host's duty. The block checks it against programmed
minima, flags violations, and drops the commands that it cannot execute.

2 Clock and Reset
=================

The block has one clock, ``clk``, at 400 MHz (2.5 ns). The fuse and register
ports are synchronous to it. There is no other clock domain. The temperature
input ``temp_code`` comes from the sensor's own oscillator and is
synchronized inside the block (section 15.1).

``rst_n`` is active low. It is asserted asynchronously and released through a
two-stage synchronizer inside the block, so the block leaves reset on the
second rising edge after ``rst_n`` rises. Reset returns every register, table,
counter and pointer to its reset value, drops ``alert`` and every array
request, and ends any fuse load or program request. The array contents, the
per-row counter fields in the array and the fuses are not touched.

No port accepts a transfer while the block is in reset. The register port
accepts an access in the first cycle after reset ends. Row commands are
refused with the init violation (section 9) until the fuse load and the
counter initialization sweep (section 10.4) have ended, and STATUS bit 0
shows when they have. A row command is accepted exactly when a STATUS read
in the command's own cycle returns bit 0 set, so a row command in the last
cycle whose STATUS read returns bit 0 clear is refused, and one in the next
cycle is executed.

The organization is captured from ``org_x4`` (0 x8, 1 x4) at the end of the
first cycle after reset ends, so the value that the pin has in that cycle is
the one captured. The captured organization is x8 during reset and holds
until the next reset. A change of the pin in any other cycle has no effect.
STATUS bit 4 shows the captured organization. A read of STATUS in the first
cycle after reset ends returns bit 4 as 0, because a read returns the state
at the start of its cycle (section 8.1), and a read in any later cycle returns
the captured value. A column command needs an open bank and so cannot be
executed before init done, which is many cycles after the capture. The array
contents mean the same in both organizations, so a reset that changes the
organization leaves every codeword and its mark (section 5.3) as they were.

3 Ports
=======

Every port except ``temp_code`` is synchronous to ``clk``. Inputs are sampled
on the rising edge and outputs are driven from flops except where the table
says otherwise.

=====================  ====  =====  ===========================================
Port                   Dir   Width  Description
=====================  ====  =====  ===========================================
clk                    in    1      400 MHz clock
rst_n                  in    1      reset, active low
org_x4                 in    1      organization strap, 0 x8, 1 x4
temp_code              in    3      temperature range, Gray code,
                                    asynchronous (section 15.1)
host_row_valid         in    1      row lane command valid
host_row_op            in    3      row lane opcode (table 4.1)
host_row_bg            in    3      bank group
host_row_ba            in    2      bank
host_row_row           in    17     row (ACT)
host_col_valid         in    1      column lane command valid
host_col_op            in    2      column lane opcode (table 4.2)
host_col_bg            in    3      bank group
host_col_ba            in    2      bank
host_col_col           in    7      column address (section 4.4)
host_wdata             in    128    write data, WL cycles after WR or WRM
                                    (section 4.4)
host_wmask             in    16     byte mask, 1 keeps the old byte
                                    (section 4.4)
host_rvalid            out   1      read data valid, RL cycles after RD
host_rdata             out   128    read data (section 4.4)
host_rcorr             out   1      a single-bit error was corrected
host_rue               out   1      uncorrectable, data passed unchanged
                                    (section 4.4)
arr_a_valid            out   1      array row lane A valid (host)
arr_a_op               out   3      ACT, PRE or PREA (table 6.1)
arr_a_bank             out   5      bank
arr_a_prow             out   18     physical row (ACT)
arr_a_cnt_rdata        in    12     counter field of the row opened on lane A
arr_a_cnt_wvalid       out   1      counter field write, lane A
arr_a_cnt_wbank        out   5      bank of the counter write
arr_a_cnt_wdata        out   12     counter field value
arr_b_valid            out   1      array row lane B valid (maintenance)
arr_b_op               out   3      ACT, PRE, REF or REFCLR
arr_b_bank             out   5      bank
arr_b_prow             out   18     physical row (ACT), group (REF, REFCLR)
arr_b_cnt_rdata        in    12     counter field of the row opened on lane B
arr_b_cnt_wvalid       out   1      counter field write, lane B
arr_b_cnt_wbank        out   5      bank of the counter write
arr_b_cnt_wdata        out   12     counter field value
arr_rd_en              out   1      array codeword read
arr_rd_bank            out   5      bank
arr_rd_col             out   6      codeword index in the page
arr_rd_data            in    136    codeword, one cycle after arr_rd_en
arr_wr_en              out   1      array codeword write
arr_wr_bank            out   5      bank
arr_wr_col             out   6      codeword index in the page
arr_wr_data            out   136    codeword
alert                  out   1      alert to the host, active high
fuse_load_req          out   1      fuse image load request
fuse_load_valid        in    1      fuse image bit valid
fuse_load_bit          in    1      fuse image bit
fuse_prog_req          out   1      fuse program request
fuse_prog_bank         out   5      bank of the hard entry
fuse_prog_entry        out   3      hard entry index
fuse_prog_row          out   17     logical row to repair
fuse_prog_ack          in    1      program done (one-cycle pulse)
reg_req                in    1      register access
reg_wr                 in    1      1 write, 0 read
reg_addr               in    8      register address
reg_wdata              in    8      write data
reg_rvalid             out   1      read data valid, one cycle after the read
reg_rdata              out   8      read data
=====================  ====  =====  ===========================================

``arr_rd_en``, ``arr_rd_bank`` and ``arr_rd_col`` are driven from a small
multiplexer of flops, so they carry an output delay budget of one gate level
more than the other outputs.

4 Host Command Lanes
====================

A host command is valid in the cycle in which its lane's valid is high. This
cycle is cycle 0 of the command. The row lane and the column lane can both
carry a command in the same cycle.

4.1 Row lane opcodes
--------------------

The row lane carries the following operations.

======  =====  ==============================================================
Code    Name   Action
======  =====  ==============================================================
0       ACT    open ``row`` in bank (bg, ba)
1       PRE    close bank (bg, ba)
2       PREA   close every open bank
3       REFAB  all-bank refresh slot (all 32 banks)
4       REFSB  same-bank refresh slot (bank ba in every bank group; bg ignored)
5       RFM    refresh management slot for bank (bg, ba)
6       ECSM   manual ECS slot (all 32 banks)
7       NRR    neighbor refresh slot for bank (bg, ba), naming ``row``
                   (section 16)
======  =====  ==============================================================

4.2 Column lane opcodes
-----------------------

The column lane carries the following operations.

======  =====  ==============================================================
Code    Name   Action
======  =====  ==============================================================
0       RD     read the addressed codeword (x8) or half (x4) of the open row
               of bank (bg, ba)
1       WR     write a whole codeword (x8) or half (x4)
2       WRM    masked write (read-modify-write)
3       none   reserved, ignored
======  =====  ==============================================================

4.3 Latencies
-------------

The latencies below are fixed for every accepted command. Cycle numbers count
from cycle 0 of the command.

=========================================  =======  ===========================
Event                                      Cycle    Name
=========================================  =======  ===========================
Write data and mask on host_wdata/wmask    4        WL
Read data on host_rdata with host_rvalid   5        RL
Array read of a RD, a WRM or an x4 WR      2
Array read data                            3
Array write of a WR or WRM                 6
ACT, PRE or PREA on lane A                 4
Counter field write-back of a lane A ACT   6
=========================================  =======  ===========================

The latencies are the same in both organizations. In x4 every write, WR
included, reads its codeword from the array in cycle 2 and writes it in
cycle 6.

In x8, reads and full writes run at one codeword per cycle across banks and
bank groups, as far as the programmed minima allow. In x4, reads, writes and
masked writes run at one 64-bit burst per cycle in the same way. The two
halves of one codeword can be written in consecutive cycles when the minimum
that applies to the second write (T_CCD_L_WR for a WR, T_CCD_M for a WRM) is
programmed to 1. A write that reads the array (an x8 WRM or any x4 write)
holds its codeword in the block for four cycles, from its array read in
cycle 2 to its write-back in cycle 6.

4.4 Organization and column address
-----------------------------------

The column address and the data buses are used as below, where h is the
addressed half in x4. Byte i of a codeword is data bits 8i+7 to 8i. Half 0
of a codeword is data bits 63:0 (bytes 0 to 7) and half 1 is bits 127:64
(bytes 8 to 15).

==================  ===============================  ===============================
Item                x8                               x4
==================  ===============================  ===============================
Codeword index      ``col[5:0]``, ``col[6]``         ``col[6:1]``
                    ignored
Half                whole codeword                   h = ``col[0]``
Write data at WL    ``host_wdata[127:0]``, byte i    ``host_wdata[63:0]``, byte i
                    to codeword byte i               to codeword byte 8h+i, bits
                                                     127:64 ignored
WRM mask at WL      ``host_wmask[15:0]``, bit i      ``host_wmask[7:0]``, bit i
                    keeps codeword byte i            keeps codeword byte 8h+i,
                                                     bits 15:8 ignored
Read data at RL     decoded codeword on              decoded half h on
                    ``host_rdata[127:0]``            ``host_rdata[63:0]``, bits
                                                     127:64 zero
``host_rcorr``      the codeword's                   the codeword's
``host_rue``        the codeword's                   high when half h is unknown
                                                     (section 5.1)
==================  ===============================  ===============================

The two halves of a codeword have consecutive column addresses, so a
sequential x4 stream addresses both halves of one codeword in consecutive
commands. The array lanes always carry the 6-bit codeword index. Bank state,
drops and violations follow the same rules in both organizations.

5 Column Datapath
=================

5.1 Code
--------

The code is a (136,128) Hamming code. Its H matrix holds all 128 odd-weight
8-bit columns and 8 even-weight columns, no even column being the XOR of two
other even columns. The check bits take the 8 unit columns. The syndrome is
the check byte recomputed from the received data, XORed with the received
check byte.

Three reserved syndromes mark a codeword whose halves are not known to hold
correct data (poison). They are listed below. Each has even weight and is no
column, none is the XOR of two even columns, and no two of them differ by an
even column. P is the poison syndrome of release 1.0. The half marks P_lo
and P_hi are used in x4 only, and each is written together with the fill, a
fixed 64-bit value, in the half that it marks. The matrix, the three
syndromes and the fill are listed in the generated include
``uod_hmatrix.vh``.

========  ===============================  ======================
Mark      Unknown halves                   Syndrome
========  ===============================  ======================
P_lo      low (data bits 63:0)             0x84
P_hi      high (data bits 127:64)          0x90
P         both                             0xFF
fill      data of a half-marked half       0x3A2E9F5F5193062A
========  ===============================  ======================

The decoder outcome is as follows. The unknown halves are used by writes
(section 5.3) and give ``host_rue`` of an x4 read of half h. A syndrome of
P_lo is taken as a half mark only in x4 and only when the received data bits
63:0 equal the fill, and P_hi likewise with bits 127:64. Any other syndrome
that matches no column, P_lo and P_hi in x8 included, is uncorrectable with
both halves unknown.

==================================  ===========  =====  ========  ======  ==============
Syndrome                            Data         rcorr  Unknown   rue x8  rue x4, half h
==================================  ===========  =====  ========  ======  ==============
zero                                unchanged    0      none      0       0
equal to a data column              bit flipped  1      none      0       0
equal to a check column             unchanged    1      none      0       0
P_lo, x4, bits 63:0 equal the fill  unchanged    0      low       n/a     1 if h = 0
P_hi, x4, bits 127:64 equal fill    unchanged    0      high      n/a     1 if h = 1
any other value                     unchanged    0      both      1       1
==================================  ===========  =====  ========  ======  ==============

Every single-bit error is corrected. Of the 9,180 double-bit patterns, 1,536
are miscorrected (1,024 odd and even column pairs, whose sum is an odd column,
and 512 odd pairs whose sum is an even column) and the others are flagged
uncorrectable.

A further single-bit error on a marked codeword changes its syndrome to the
mark XOR the column of the failing bit. On the 128 odd columns the result is
odd and so a column, and the codeword is miscorrected and treated as
corrected by reads, writes and ECS, which is a limit of the code. On the 8
even columns the result is even, no column and no mark, so the codeword
reads uncorrectable with both halves unknown.

Every mark is also the syndrome of 64 to 66 double-bit errors of a clean
codeword, which is why a half mark needs the fill. In x8 no half mark is
accepted, so x8 reads and masked writes flag every one of the 7,644 flagged
patterns on every codeword. In x4 a double error can pass as a half mark only
when it leaves the marked half equal to the fill. On a codeword whose two
halves each differ from the fill in two or more bits this never leaves a
flipped bit in the known half, so an x4 half read returns wrong data with
``host_rue`` low for exactly the 1,536 miscorrected patterns. The limit of
half marks lies in codewords whose data already hold the fill or nearly so.
On a codeword whose low half equals the fill, 3 more double-bit patterns
(both bits outside the low half, syndrome P_lo) read as a half mark and
return a flipped bit of the high half with ``host_rue`` low, and on one whose
high half equals the fill, 7 more. On a codeword with a half one bit from the
fill, at most one more pattern does. A read of a marked half returns the
fill, so data copied by software from a flagged half can reach this case.
These counts come from the H matrix and are printed by the table script of
the repository.

5.2 Reads
---------

An accepted RD returns the decoded data of the open row's codeword in cycle 5
with ``host_rvalid`` high for exactly one cycle. In x8 it returns the whole
codeword. In x4 it returns the addressed half on ``host_rdata[63:0]`` with
bits 127:64 zero. ``host_rcorr`` is the codeword's flag in both
organizations, so an x4 read also reports a correction made in the other
half. ``host_rue`` is the codeword's flag in x8, and in x4 it is high only
when the addressed half is unknown (section 5.1). An x4 read of a half
outside the mark of a marked codeword therefore returns the data of that half
unchanged with both flags low.

``host_rdata``, ``host_rcorr`` and ``host_rue`` are zero whenever
``host_rvalid`` is low. A dropped RD returns nothing. The corrected data is
not written back by a read.

5.3 Writes
----------

An x8 WR writes ``host_wdata`` of cycle 4 with its computed check bits in
cycle 6. It does not read the array, and the mask is ignored.

Every other write takes the masked-write path. These are the x8 WRM and
every x4 write, WR and WRM. Such a write reads the old codeword in cycle 2,
decodes and corrects it, merges the new bytes of cycle 4 into the corrected
old data under a keep mask, and writes the result with new check bits in
cycle 6. The merge takes the corrected old data whatever the bypass bit
(section 5.4). The keep mask has one bit per codeword byte, and a 1 keeps
the old byte. It is formed as below, where h is the addressed half.

=========  ======================================================================
Write      Keep mask
=========  ======================================================================
x8 WRM     ``host_wmask[15:0]``
x4 WR      every byte of the other half, no byte of half h (mask ignored)
x4 WRM     every byte of the other half, and byte 8h+i of half h where
           ``host_wmask[i]`` is 1
=========  ======================================================================

Marks. A write on the masked-write path whose old codeword is uncorrectable
is marked as follows. An x8 WRM that keeps at least one old byte writes the
merged data with its check bits XORed with P, and one with an all-zero mask
writes normal check bits. In x4, half g of the written codeword is marked
when half g of the old codeword is unknown (section 5.1) and at least one
byte of half g is kept. A mark of one half writes the fill over the data of
that half, keeps the merged data of the other half, and XORs the check bits
with P_lo or P_hi. A mark of both halves writes the merged data with the
check bits XORed with P. An empty mark writes normal check bits, and an x8 WR
never marks. Consequences:

* An x4 WR never marks its own half, and it marks the other half when that
  half was unknown. An x4 WR onto a codeword with both halves unknown
  therefore writes the fill over the other half and marks it. An x4 WRM
  marks its own half as well when that half was unknown and it keeps a byte
  of it.
* A WR of each half, in either order and at any gap, leaves a codeword
  clean whatever it held before, random contents after power-up included.
* A read of a marked half returns the fill with ``host_rue`` high. The bytes
  that the unknown half held, old or newly written by a WRM, are not kept.
* An x8 WRM onto any uncorrectable codeword, half marked or not, poisons it
  whole whenever it keeps a byte, and an x8 WR clears the poison.

Forwarding. A write on the masked-write path reads the array in its cycle 2
and so misses any write to its codeword that reaches the array write lane in
its cycles 2 to 5, which is a write that arrived 1 to 4 cycles earlier. It
takes the youngest such write's data as written (fill included) and its mark
as its old data and unknown halves, in place of the decoded array data. The earlier write can be
any host write, on either half in x4, or an ECS write-back, whose mark is
empty. At a gap of 5 cycles or more the write reads the array, which already
holds the earlier write. Back-to-back writes to one codeword therefore lose
no byte at any spacing. A RD sees the array only, so a RD after a write to
the same codeword must keep tWTR_L, whose floor of 5 cycles places its array
read after the write.

5.4 ECC test modes
------------------

Test modes are set in ECC_CTL (section 8).

* Bypass. A host read returns the array data uncorrected, with its flags
  reported as in section 5.2, and loads the capture registers as usual.
  Bypass changes nothing else on the column path. Every write, in both
  organizations, merges corrected old data and takes its unknown halves
  from the syndrome. ECS stands still while bypass is set.
* Check-bit override. While set, every host write (x8 WR or WRM, x4 WR or
  WRM) is written with ECC_CHK as its whole check byte, in place of the
  computed check bits and any mark syndrome. The data is written as without
  the override, the fill of a half mark included.
* Injection. Setting the arm bit makes the next host write flip codeword bit
  ECC_POS0, and also ECC_POS1 when the two-bit bit is set, after the check
  bits and the mark. The positions count over the 136-bit codeword in both
  organizations. A position above 135 flips nothing. When ECC_POS1 equals
  ECC_POS0, that bit is flipped once. The arm bit clears at the end of the
  injected write's cycle 5, so a read of ECC_CTL returns it clear from that
  write's cycle 6, and exactly one write is injected per arming.
* Capture. Every host read loads ECC_SYN and ECC_LCHK with the syndrome and
  the received check byte of its codeword, whichever half it returned, and
  ECC_LFLAGS with the flags as returned on the port (in x4, ``host_rue`` of
  the addressed half).

Check-bit override and injection are applied where a host write reaches the
encoder, in its cycle 5. A write of ECC_CTL, ECC_CHK, ECC_POS0 or ECC_POS1 in
cycle c therefore applies to every host write whose cycle 0 is c-4 or later,
and a host write whose cycle 0 is c-5 or earlier takes the old value. An
injection armed in cycle c is taken by the first host write whose cycle 0 is
c-4 or later, which can be a write issued before the register write. This
holds when c is the cycle 5 of the write that takes the previous arming,
because the register write wins over the clear (section 17).

Override and injection act on the codeword as it goes to the array, after the
merge, the check bits and the mark. A write that takes an earlier write's
data by the forwarding of section 5.3, at a gap of 1 to 4 cycles, therefore
takes that write's data (fill included) and mark as they were before the
override or the injection. It does not see the overridden or flipped bits, and its own
check bits are computed from its merged data (and overridden or flipped again
only if the mode still applies to it). A write at a gap of 5 cycles or more
reads the earlier write from the array, planted error included, and decodes
it by section 5.1. The same window holds in both organizations, so in x4 it
decides whether a write of the other half keeps the planted error.

5.5 Changes from earlier releases
---------------------------------

x8 masked writes follow the rules of release 1.0 again. Release 1.1 accepted
half marks in x8 as well, and a WRM onto an uncorrectable codeword whose kept
bytes all lay in one half marked that half only. A WRM under bypass merges
corrected data, as in release 1.1 (section 5.4), where release 1.0 merged
uncorrected data. In x4 a half mark is written with the fill and accepted
only with it, where release 1.1 wrote and accepted it over any data.

5.6 Self-checking trees
-----------------------

Two concurrent checks watch the check-bit and syndrome logic during normal
traffic. Each recomputes the syndrome of a codeword with a tree of its own
and compares it with the syndrome that the codeword must have. A failed
check is reported in CHK_FAULT (section 8) after the data has gone: the read
data has left the port and the write is in the array. The checks add no
cycle to any path, so every latency and rate of this section holds.

The table below gives the two checks. Cycle numbers count from the cycle in
which the checked codeword is on the array write lane (write check) or in
which the decoder result of an array read is complete (read check), which is
cycle 6 and cycle 5 of a host command.

============  ===============================  =================================  =====
Check         Codeword checked                 Expected syndrome                  Pulse
============  ===============================  =================================  =====
Write check   every codeword on the array      0 for an empty mark, P_lo, P_hi    c+1
              write lane in cycle c (host      or P for a marked write
              writes, masked and x4
              write-backs, ECS write-backs)
Read check    the decoder result of every      0 for a clean or corrected         c+1
              array read in cycle c (host      result, the decoder's own
              reads, the old-codeword read of  syndrome for an uncorrectable one
              every masked-path write, ECS
              reads): the corrected data and
              the corrected check bits
============  ===============================  =================================  =====

The write check skips exactly the host writes that a test mode alters: every
host write while check-bit override is set, and the write that takes an
injection (even with both positions above 135). The read check never skips,
whatever the bypass bit, the organization or the mark.

No error in the array can fail either check. A clean or corrected result is
a valid codeword, an uncorrectable result passes unaltered so its syndrome is
the decoder's own, and a fault-free encoder gives the expected syndrome. The
checks detect a fault that leaves a codeword inconsistent with its check
bits: a stuck or upset bit in the encoder's check-bit trees or mark syndrome,
in the array write register, in the decoder's syndrome trees or column
match, in the correction, in the mark and fill decisions, or in the result
registers. A fault in the syndrome tree that turns a clean or correctable
codeword into an uncorrectable result is caught too, because the checker's
tree then disagrees with the decoder's syndrome. The checks do not see wrong
data that is encoded consistently, such as a fault in the merge, the
forwarding or an address, nor anything after the result registers: the half
select of an x4 read, the bypass multiplexer, the read port registers and
the capture registers.

A failed check is a pulse in cycle c+1. CHK_FAULT takes every pulse at the
end of its cycle: the sticky bit of the check is set and the failed-check
count adds one per pulse (two when both checks fail in one cycle),
saturating at 255. A register read in cycle c+2 or later returns it. Writing
CHK_CMD bit 0 in cycle w clears both sticky bits and the count at the end of
cycle w, after which they hold exactly the pulses of cycle w, so a pulse in
the cycle of the clear survives it.

Checker test. CHK_TEST bit 0 enables a test of the write check and bit 1 a
test of the read check. While a test is enabled, the checker sees codeword
bit CHK_TPOS inverted at its own input, and the datapath is not altered.
Every check of that checker then fails when CHK_TPOS is 135 or less, because
every column is nonzero. A write of CHK_TEST or CHK_TPOS in cycle w applies
to the checks of cycle w+1 onwards, so clearing an enable ends its test from
the next check. Testing the eight check-bit positions (128 to 135) of a
checker exercises every row of its tree. A position above 135 inverts
nothing.

Reset clears CHK_FAULT, CHK_TEST, CHK_TPOS and both checker pipelines. The
first array access after reset is checked.

6 Array Port
============

The array is outside the block. This section is the contract that the
array (and the testbench's array model) must meet.

6.1 Row lanes
-------------

The array has two row lanes. Lane A carries host operations only. Lane B
carries the block's own maintenance operations. The two lanes never address
the same bank in one cycle. Both use the opcodes below.

======  ======  ================================================================
Code    Name    Action
======  ======  ================================================================
0       ACT     open physical row ``prow`` of ``bank``
1       PRE     close ``bank``
2       PREA    close every open bank (lane A only)
3       REF     refresh group ``prow[13:0]`` of ``bank`` (lane B only)
4       REFCLR  as REF, and write the counter field of each refreshed row to
                zero (lane B only)
======  ======  ================================================================

A physical row has 18 bits. Rows 0 to 131,071 with bit 17 clear are normal
rows. With bit 17 set, bits 3:0 select one of 12 spare rows (0 to 11) and
the other bits are zero. Adjacency is linear inside each region and does not
wrap or cross regions. Refresh group g (0 to 8,191) holds normal rows 16g to
16g+15, and group 8,192 holds the 12 spare rows.

The array shares the block's reset. While ``rst_n`` is low the array closes
every open row, committing its counter field, so the block and the array
both leave reset with every bank precharged.

The block keeps the array's own row timing on lane B: ACT to PRE of a bank
at least 13 cycles, PRE to ACT at least 7, REF or REFCLR to the next ACT at
least 20. Lane A follows the host's commands, whose minima have floors at
the same values (section 9).

6.2 Counter fields
------------------

Every row has a 12-bit counter field. Bits 10:0 hold the activation count
and bit 11 makes the parity of all 12 bits even, so an all-zero field is
valid. For an ACT on a lane in cycle a the array returns the field of the
opened row on that lane's ``cnt_rdata`` in cycle a+1. The block writes the
new field with ``cnt_wvalid`` in cycle a+2, and the array keeps it for the
open row of ``cnt_wbank`` and commits it at the row's PRE.

6.3 Read and write lanes
------------------------

``arr_rd_en`` with bank and column in cycle c reads the codeword of the open
row of that bank, and the array returns it on ``arr_rd_data`` in cycle c+1.
``arr_wr_en`` writes ``arr_wr_data`` into the open row of ``arr_wr_bank``. A
read and a write of the same codeword in one cycle return the old data. The
block issues column operations only to open rows. The column of both lanes
is the codeword index in both organizations.

In one cycle the array takes the codeword write and the counter writes of
both lanes before the row operations. A write to a bank that a PRE or PREA
of the same cycle closes therefore lands in the row being closed, and the
PRE commits the counter field written with it.

7 Fuse Port
===========

7.1 Load
--------

After reset the block raises ``fuse_load_req`` and holds it until it has
received 4,608 bits. The fuse block sends one bit per cycle in which
``fuse_load_valid`` is high, and may pause by holding it low. The image is
ordered by bank (0 first) and, within a bank, by hard entry (0 first). Each
entry is 18 bits: the valid bit first, then row bits 16 down to 0.

7.2 Program
-----------

A hard repair (section 13) raises ``fuse_prog_req`` with bank, entry and row,
and holds them until the fuse block pulses ``fuse_prog_ack`` for one cycle.
The request drops in the cycle after the acknowledge. The fuse block keeps
the programmed entry across resets, so the next load returns it. A reset
during a program drops the request, and the entry is not made live.

8 Register Port and Map
=======================

8.1 Access
----------

A register access is one cycle with ``reg_req`` high. One access can be made
every cycle. A read returns ``reg_rdata`` with ``reg_rvalid`` high exactly
one cycle later, and ``reg_rvalid`` is low in every other cycle. A read
returns the state at the start of its cycle. A write takes effect at the end
of its cycle, and commands that it starts reach the units in the next cycle.
An undefined address reads 0 and ignores writes. Unused bits read 0.

Multi-byte registers are little-endian, with the low byte at the base
address. A writable multi-byte register stages the bytes written to it and
commits all of them when its highest byte is written. The staged bytes keep
their values after a commit and reset to the low bytes of the register's
reset value. Reading it returns the committed value. Reading the low byte of
a read-only multi-byte register latches the whole register, and its other
bytes then read from the latch, so a value is read atomically when its bytes
are read in ascending order. The latch resets to 0. ECS_POS is read like a
read-only register, and reading its low byte latches the whole register.

A status bit that hardware sets in the same cycle as a write-1-to-clear of
that bit stays set. The sticky bits of VIOL, MIT_STAT and RPR_STAT are held
in the units that set them, so a write-1-to-clear reaches them through the
command pulse. Such a bit reads clear from the third cycle after the write,
and a read in the first or second cycle after the write can still return it
set.

8.2 Register map
----------------

The register map below gives every register. Access types are RO (read
only), RW, W1C (write 1 to clear) and WO (write only, reads 0).

=======  ============  ======  =====  ===========  ====================================
Addr     Name          Bytes   Type   Reset        Fields
=======  ============  ======  =====  ===========  ====================================
0x00     ID            1       RO     0xEC         identification
0x01     REV           1       RO     0x01         revision
0x02     STATUS        1       RO     0            0 init done, 1 alert, 2 ECS behind,
                                                   3 repair busy, 4 x4 (section 2)
0x03     OPEN          4       RO     0            open-bank bit map
0x08     VIOL          1       W1C    0            0 spacing, 1 state, 2 slot, 3 init,
                                                   4 back-off, 5 refresh, 6 table
0x09     VIOL_FCLASS   1       RO     0            7 valid, 2:0 class of first violation
0x0A     VIOL_FBANK    1       RO     0            4:0 bank of first violation
0x10     T_RCD         1       RW     7            minimum, floor 3
0x11     T_RP          1       RW     7            floor 7
0x12     T_RAS         1       RW     13           floor 13
0x13     T_RC          1       RW     20           floor 20
0x14     T_RRD_S       1       RW     1            floor 1
0x15     T_RRD_L       1       RW     2            floor 1
0x16     T_FAW         1       RW     4            floor 1
0x17     T_CCD_S       1       RW     1            floor 1
0x18     T_CCD_L       1       RW     2            floor 1
0x19     T_CCD_L_WR    1       RW     4            floor 1
0x1A     T_CCD_M       1       RW     4            floor 1
0x1B     T_WTR_S       1       RW     4            floor 1
0x1C     T_WTR_L       1       RW     9            floor 5
0x1D     T_RTW         1       RW     4            floor 1
0x1E     T_WR          1       RW     14           floor 3
0x1F     T_RTP         1       RW     3            floor 1
0x20     T_RFCAB       2       RW     164          11:0 REFAB slot length, floor 136
0x22     T_RFCSB       2       RW     136          11:0 REFSB slot length, floor 136
0x24     T_RFM         2       RW     120          11:0 RFM slot length, floor 120
0x26     T_ECSM        2       RW     120          11:0 ECSM slot length, floor 120
0x28     T_REFI        2       RW     1560         refresh interval, floor 200
0x2B     REF_INIT      1       RW     0            7 short sweep, 3:0 k (section 10.4)
0x2C     REF_SEL       1       RW     0            4:0 bank for REF_CREDIT and REF_PTR
0x2D     REF_CREDIT    1       RO     0            refresh credit, two's complement
0x2E     REF_PTR       2       RO     0            13:0 refresh group pointer
0x30     ECC_CTL       1       RW     0            0 bypass, 1 check override,
                                                   2 inject armed, 3 inject two bits
0x31     ECC_CHK       1       RW     0            override check byte
0x32     ECC_POS0      1       RW     0            first injected bit position
0x33     ECC_POS1      1       RW     0            second injected bit position
0x34     ECC_SYN       1       RO     0            syndrome of the last host read
0x35     ECC_LCHK      1       RO     0            check byte of the last host read
0x36     ECC_LFLAGS    1       RO     0            0 corrected, 1 uncorrectable
0x38     CHK_FAULT     2       RO     0            0 write check failed, 1 read check
                                                   failed, 15:8 failed checks
                                                   (saturating), section 5.6
0x3A     CHK_CMD       1       WO     0            0 clear CHK_FAULT
0x3B     CHK_TEST      1       RW     0            0 write check test, 1 read check test
0x3C     CHK_TPOS      1       RW     0            codeword bit inverted under test
0x40     MIT_CTL       1       RW     0x01         0 blast radius 2 (0: radius 1)
0x41     MIT_THR       2       RW     1024         10:0 alert threshold T
0x43     MIT_PTHR      2       RW     768          10:0 proactive threshold
0x45     MIT_BOLIM     1       RW     8            host ACTs per bank in back-off
0x46     MIT_HOLD      2       RW     64           minimum alert hold, cycles
0x48     MIT_PEND      4       RO     0            banks with pending work
0x4C     MIT_STAT      1       W1C    0            0 table or list overflow,
                                                   1 neighbor refresh dropped (16.4)
0x4D     MIT_OVFCNT    2       RO     0            overflow count, saturating
0x4F     ACT_PERRCNT   2       RO     0            counter parity errors, saturating
0x51     MIT_CMD       1       WO     0            0 clear MIT_OVFCNT and ACT_PERRCNT
0x54     T_NRR         2       RW     120          11:0 NRR slot length, floor 120
0x58     NRR_PEND      4       RO     0            banks holding a request (16.3)
0x5C     NRR_DROP      1       RO     0            4:0 bank of the first drop (16.4)
0x60     ECS_CTL       1       RW     0            1:0 mode (0 off, 1 manual, 2 auto)
0x61     ECS_CMD       1       WO     0            0 clear transparency counts
0x62     ECS_HOURS     1       RW     24           5:0 pass time in hours, 12 to 48
0x63     ECS_RTHR      1       RW     1            6:0 errors-per-row threshold
0x64     ECS_TMODE     1       RW     0            7 row limit, 4:0 k (2^k rows)
0x65     ECS_STAT      1       RO     0            0 behind schedule, 1 active
0x68     ECS_POS       4       RW     0            27:11 row, 10:6 bank, 5:0 column
0x70     ECS_EC        3       RO     0            corrected codewords (snapshot)
0x73     ECS_UE        3       RO     0            uncorrectable codewords (snapshot)
0x76     ECS_ROW       3       RO     0            21:17 bank, 16:0 row of worst row
0x79     ECS_ROWCNT    1       RO     0            6:0 error count of the worst row
0x7A     ECS_PASSCNT   2       RO     0            completed passes, saturating
0x80     RPR_BANK      1       RW     0            4:0 bank for repair
0x81     SPPR_ROW      3       RW     0            16:0 soft repair row (commit starts it)
0x84     HPPR_ROW      3       RW     0            16:0 hard repair row (commit starts it)
0x87     RPR_CMD       1       WO     0            0 release soft entries of RPR_BANK
0x88     RPR_STAT      1       mixed  0            0 busy (RO), 1 error (W1C),
                                                   2 fuse load done (RO)
0x89     RPR_SOFT      1       RO     0            3:0 soft entries in use, RPR_BANK
0x8A     RPR_HARD      1       RO     0            7:0 hard entries in use, RPR_BANK
0x90     LOG_CTL       1       RW     0x01         0 log enable (section 14)
0x91     LOG_CMD       1       WO     0            0 clear the log and its counters
0x92     LOG_IDX       1       RW     0            3:0 slot shown in LOG_ENTRY
0x94     LOG_EVENTS    2       RO     0            events logged, saturating
0x96     LOG_LOST      2       RO     0            addresses evicted, saturating
0x98     LOG_MISSED    2       RO     0            events while disabled, saturating
0xA0     LOG_ENTRY     8       RO     0            entry in slot LOG_IDX (section 14.2)
0xB0     TEMP_CTL      1       RW     0            7 force software range, 2:0 software
                                                   range (section 15)
0xB2     TEMP_STAT     5       RO     see 15.4     2:0 accepted range, 3 rise waiting,
                                                   6:4 range in use, 18:8 T_eff in
                                                   force, 34:24 effective proactive
                                                   threshold in force
0xB8     TEMP_SCALE0   1       RW     0x0F         3:0 scale s of range 0
0xB9     TEMP_SCALE1   1       RW     0x0F         3:0 scale s of range 1
0xBA     TEMP_SCALE2   1       RW     0x0F         3:0 scale s of range 2
0xBB     TEMP_SCALE3   1       RW     0x0F         3:0 scale s of range 3
0xBC     TEMP_SCALE4   1       RW     0x0F         3:0 scale s of range 4
0xBD     TEMP_SCALE5   1       RW     0x0F         3:0 scale s of range 5
0xBE     TEMP_SCALE6   1       RW     0x0F         3:0 scale s of range 6
0xBF     TEMP_SCALE7   1       RW     0x0F         3:0 scale s of range 7
0xC0     RTAB_CTL      1       RW     0x01         0 table scrub enable (section 13.4)
0xC1     RTAB_CMD      1       WO     0            0 reload, 1 clear RTAB_CECNT and
                                                   RTAB_STAT bit 0 (section 13.5)
0xC2     RTAB_STAT     1       RO     0            0 corrected read seen, 1 reload
                                                   running, 2 a bank is lost,
                                                   3 write-back waiting
0xC3     RTAB_CECNT    1       RO     0            corrected table reads, saturating
0xC4     RTAB_FLOST    1       RO     0            7 valid, 4:0 first lost bank
0xC8     RTAB_LOST     4       RO     0            lost banks (section 13.3)
0xD0     BIST_CTL      1       RW     0            0 repair, 1 checkerboard, 2 row limit,
                                                   7:3 k (section 18)
0xD1     BIST_CMD      1       WO     0            0 start, 1 abort, 2 clear
0xD2     BIST_STAT     1       RO     0            0 running, 1 repairing, 2 done,
                                                   3 failed, 4 aborted, 5 refused,
                                                   6 overflow
0xD3     BIST_IDX      1       RW     0            3:0 fail-list entry in BIST_ENTRY
0xD4     BIST_ENTRY    4       RO     0            fail-list entry (section 18.3)
0xD8     BIST_FAIL     2       RO     0            failing rows, saturating
0xDA     BIST_SKIP     3       RO     0            rows skipped in lost banks
0xDD     BIST_RPR      1       RO     0            4:0 listed rows repaired
0xDE     BIST_UNRPR    1       RO     0            4:0 listed rows left unrepaired
0xDF     BIST_SPFAIL   1       RO     0            failing free spares, saturating
=======  ============  ======  =====  ===========  ====================================

The effective value of a minimum or slot length is the larger of the
programmed value and its floor. ECS_HOURS outside 12 to 48 is used as the
nearer limit. ECS_POS reads the current ECS position, and writing its top
byte presets the position (section 12). ECS_EC to ECS_PASSCNT are the
snapshot of the last completed pass.

9 Spacing and Violations
========================

9.1 Minima
----------

The gap between two commands is the difference of their cycle-0 numbers. A
command arriving earlier than a minimum after the earlier command named below
sets the spacing flag and is still executed. The most recent earlier command
of the named kind is used, and for tCCD_L, tCCD_L_WR, tCCD_M and tWTR_L that
is the most recent one in the later command's bank group. A PREA counts for
tRP in every bank, closed ones included.

=============  ==================================  ==================================
Minimum        Earlier command                     Later command
=============  ==================================  ==================================
tRCD           ACT to bank b                       RD, WR or WRM to bank b
tRP            PRE to b, or PREA                   ACT to b, slot command covering b
tRAS           ACT to b                            PRE to b, PREA while b is open
tRC            ACT to b                            ACT to b
tRRD_S         ACT                                 ACT in another bank group
tRRD_L         ACT to another bank, same group     ACT
tFAW           the fourth previous ACT             ACT
tCCD_S         RD (WR or WRM)                      RD (WR or WRM) in another group
tCCD_L         RD                                  RD in the same group
tCCD_L_WR      WR or WRM                           WR in the same group
tCCD_M         WR or WRM                           WRM in the same group
tWTR_S         WR or WRM                           RD in another group
tWTR_L         WR or WRM                           RD in the same group
tRTW           RD                                  WR or WRM
tWR            WR or WRM to b                      PRE to b, PREA while b is open
tRTP           RD to b                             PRE to b, PREA while b is open
=============  ==================================  ==================================

The minima apply by host opcode in both organizations. An x4 WR counts as a
WR and an x4 WRM as a WRM for every minimum, although both read the array.

9.2 Dropped commands
--------------------

The conditions below drop a command and set the named flag. A dropped
command has no effect.

===================================================  ========  =================
Condition                                            Flag      Result
===================================================  ========  =================
Row command before init done                         init      dropped
RD, WR or WRM to a closed bank                       state     dropped, no rvalid
ACT to an open bank                                  state     dropped
REFAB or ECSM with any bank open                     state     dropped
REFSB with a covered bank open                       state     dropped
RFM or NRR to an open bank                           state     dropped
Any command to a bank inside a slot                  slot      dropped
PREA, REFAB or ECSM while any bank is in a slot      slot      dropped
ACT or NRR to a lost bank, or during a reload        table     dropped
RD, WR or WRM to an untrusted open row (13.3)        table     dropped, no rvalid
Any host command during a self-test period (18)      slot      dropped, no rvalid
RD, WRM, or a WR in x4, 1 or 2 cycles after the      state     dropped, no rvalid
ACT to its bank (9.4)
PRE or PREA that would close a row before a write    state     dropped
it owes reaches the array (9.5)
Slot command 1 cycle after a PRE to a covered        state     dropped
bank, or after a PREA (9.5)
PRE to a closed bank                                 none      no operation
===================================================  ========  =================

A spacing, state, slot or init flag is set by the check in cycle 1 of the
command and reads set from cycle 2, so a register read issued in cycle 2
returns it. A command that meets several drop conditions sets one flag, the
first of init, slot, state and table. Spacing is checked only between
executed commands, so a dropped command neither sets the spacing flag nor
counts as the earlier command of a minimum. A PRE to a closed bank puts
nothing on lane A and is the earlier command of no minimum. Back-off
violations (section 11) and refresh violations (section 10) are flagged and
never drop a command. When several violations occur in one cycle, the
first-violation latch takes the lowest class number, and the row lane before
the column lane. It keeps the first violation seen while every flag was clear
and re-arms once every flag is clear again. VIOL_FBANK of a PREA, REFAB,
REFSB or ECSM holds the lowest covered bank that is inside a slot for the
slot flag, the lowest covered bank that breaks a minimum for the spacing
flag, and the lowest covered bank for the init flag. For the state flag it
holds the lowest open covered bank of a REFAB, REFSB or ECSM that finds a
covered bank open, and otherwise the bank given in section 9.5.

9.3 Same-cycle commands
-----------------------

When the row lane and the column lane address the same bank in one cycle,
the column command sees the bank state before the row command. An ACT and a
RD to a closed bank in one cycle therefore drop the RD, and a PRE and a RD to
an open bank in one cycle execute both (the RD reads before the PRE reaches
the array). The RD then counts as earlier than the PRE with a gap of 0, so
that PRE sets the spacing flag through tRTP. A PRE and a WR or WRM to an open
bank in one cycle execute the write and drop the PRE (9.5).

9.4 Column commands under the tRCD floor
----------------------------------------

A column command whose cycle 0 is 1 or 2 cycles after the cycle 0 of the ACT
that opened its bank would reach the array read lane in the cycle of the
ACT on lane A or before it, when the row is not yet open. A RD, a WRM, and in
x4 a WR, which all read the array, are therefore dropped with the state flag,
and a dropped RD returns no ``rvalid``. An x8 WR does not read the array and
writes after the row has opened, so it is executed and sets the spacing flag
through tRCD. A dropped command neither sets the spacing flag nor counts as
the earlier command of a minimum (9.2). A column command in the same cycle
as the ACT is dropped as a command to a closed bank (9.3), and one whose
cycle 0 is 3 or more after the ACT is executed, with the spacing flag while
it breaks the programmed tRCD.

9.5 PRE and slot commands under the array's floors
--------------------------------------------------

A PRE reaches lane A in its cycle 4, while its bank can still owe the array
the counter write-back of its ACT and the codeword write of a WR or WRM,
both in their own cycle 6 (section 4.3). A PRE whose cycle 0 is 1 cycle after
the ACT that opened its bank, or 0 or 1 cycles after an executed WR or WRM
to its bank, would close the row before that write. It is dropped with the
state flag, and the bank stays open. A PREA is dropped in the same way when
any bank is in such a window, and its first-violation bank is the lowest
such bank. A PRE 2 cycles after the ACT or the write reaches the array in
the cycle of the write, which the array takes first (section 6.3), and is
executed with the spacing flag through tRAS or tWR. Both windows lie below
the floors of tRAS and tWR.

A slot command whose cycle 0 is 1 cycle after an executed PRE to a bank
that it covers, or after an executed PREA, would let lane B open a row of
that bank sooner after the PRE on lane A than the array's PRE-to-ACT time
of section 6.1. It is dropped with the state flag, and its first-violation
bank is the bank of the PRE, or for a PREA the lowest covered bank. A slot
command at a gap of 2 or more is executed, with the spacing flag while it
breaks the programmed tRP, and lane B keeps the array's row timing after
the PRE. A PRE to a closed bank is not executed and opens no such window.

10 Maintenance Slots and Refresh
================================

10.1 Slots
----------

REFAB, REFSB, RFM, ECSM and NRR each open a slot whose length L is T_RFCAB,
T_RFCSB, T_RFM, T_ECSM or T_NRR. A slot command in cycle s covers its banks (section
4.1) for host commands arriving in cycles s+1 to s+L-1, which are dropped
with the slot flag. A command arriving in cycle s+L is accepted. Inside the
slot the block refreshes, mitigates and scrubs the covered banks on lane B
and leaves them precharged. A self-test period (section 18) covers every
bank like a slot without an end.

10.2 Refresh
------------

Each bank has a refresh credit from -5 to +5 and a group pointer. An internal
timer adds one to every bank's credit every T_REFI cycles. In a REFAB or
REFSB slot every covered bank with a credit above -5 refreshes the group at
its pointer, its credit drops by one and its pointer advances (wrapping from
the spare group 8,192 to 0). REF_CREDIT and REF_PTR show the refresh of the
bank in REF_SEL from a read in the cycle of its REF on lane B. A bank whose
credit is -5 skips its refresh. A timer tick that would take a credit above
+5 leaves it at +5 and sets the refresh flag. A timer tick and a REF of one
bank that a read shows in the same cycle cancel: the credit keeps its value
and the tick sets no refresh flag for that bank. The credit range is one wider
than the host's allowance of 4 postponed or 4 pulled-in refreshes, because
the host's refreshes and the timer run at an unknown phase. RFM and ECSM
slots do not refresh.

10.3 Maintenance work
---------------------

After its refresh each covered bank may run maintenance work, as below: one
mitigation step after another while the slot has time for a whole step, or
one ECS chunk. An ECSM slot runs exactly one ECS codeword in all, and an NRR
slot exactly one step. The details of mitigation and ECS are in sections 11
and 12, and those of neighbor refresh in section 16.

======  ======================================================================
Slot    Maintenance
======  ======================================================================
REFAB   a mitigation step in each bank with pending work, else the bank's
        held neighbor refresh request, else a proactive step; an ECS chunk
        in the ECS bank (automatic mode), and a further chunk in each bank
        that the position reaches while the slot has time
REFSB   the same for the 8 covered banks
RFM     a mitigation step from the highest entry of the bank, whatever its
        count
ECSM    one ECS codeword (manual mode), or a mitigation step when the ECS
        bank has pending work
NRR     one step: a mitigation step when the bank has pending work, else the
        directed step on the NRR's row
======  ======================================================================

ECS never opens a row in a bank with pending work. Where a proactive step and
ECS contend for the ECS bank, ECS gets at least one of every four such slots.
A step starts only when it can finish inside its slot while lane B is
shared by every open slot. A bank decides on a step in every cycle d in
which it has no job running: from cycle s+3 in an RFM, ECSM or NRR slot and
in a bank that skips its refresh, and otherwise from cycle g+17, where g is
the cycle of the bank's REF on lane B. In a REFAB or REFSB slot lane B
issues the REFs one per free cycle from cycle s+5, first to the banks with
pending work, then to the banks with a held request (section 16.3), then to
the banks with a proactive candidate and then to the others, each group in
ascending bank order. A step of blast radius r starts in cycle d only if

    s + L + 3 - d >= 25 + 44r + 4e + (sum of 4 + 8r_i over the running steps)

where r_i is the radius of running step i in any slot, and e is 1 while an
ECS chunk runs and 0 otherwise. Each running step keeps as its slack the
amount by which the left side exceeded the right side at its own start, and
every later start takes 4 + 8r (a step of radius r) or 4 (an ECS chunk) from
it. A start that would make a slack negative waits. One step starts per
cycle, the lowest bank first, and it runs with the radius r for which it
was admitted. A step that does not start leaves its bank's work in place.
With nothing else on lane B, a lone step of any bank starts in every slot
at every length at or above the floors.

10.4 Counter initialization
---------------------------

The counter fields in the array hold arbitrary values at power-up. After the
fuse load the block sweeps every group of every bank with REFCLR, which
clears the counter fields, and only then reports init done. With REF_INIT
bit 7 set when the sweep starts, only groups 0 to 2^k-1 and the spare group
of each bank are swept, which is a test mode. The sweep follows every reset.

11 Activation Counting, Alert and Mitigation
============================================

11.1 Counting
-------------

Every ACT on either lane, host or maintenance, reads the row's counter field,
adds one (saturating at 2,047) and writes it back. A field with bad parity is
replaced by the larger of T and the count that the block tracks for that row,
plus one, and ACT_PERRCNT counts the event. The counter-reset ACT of a
mitigation step writes 1, because it is itself an activation.

11.2 Alert and back-off
-----------------------

A row becomes hot when its count reaches T - 2r, where T is the effective
threshold T_eff of section 15 and r the blast radius (1 or 2). With every
TEMP_SCALE register at its reset value and MIT_THR at least 10 + 4r, T_eff
equals MIT_THR. The margin of 2r absorbs the victim refreshes that a
waiting hot row can receive from its neighbours' steps, so that the bound of
section 11.4 holds. The alert rises at most 10 cycles after the host ACT that
makes a row hot (cycle 0 of the ACT to the cycle in which ``alert`` is high),
and also when a maintenance activation makes a row hot. It stays high for at
least MIT_HOLD cycles and until no bank has pending work, which is a hot row
or an unfinished step on one. MIT_PEND shows the banks with pending work, so
that the host knows where to send RFM. A step stops counting as pending work
in the seventh cycle after the PRE of its aggressor reaches the array. A read
of MIT_PEND in that cycle shows the bank clear if it has no other pending
work, and the alert can fall in the next cycle.

A host ACT is counted for the back-off when the alert was high in the cycle
before the ACT was on the host lane. The counts restart when the alert rises.
The ACT that takes a bank past MIT_BOLIM, and every later one while the alert
stays high, sets the back-off flag and is executed. MIT_THR must be at least
10 + 4r.

11.3 Mitigation
---------------

A mitigation step refreshes the victims of an aggressor row A (the rows at
physical distance 1, or 1 and 2 with blast radius 2, in A's region, with no
wrap) by activating and precharging each of them, and then activates A once
to reset its counter to 1. A repaired row is an aggressor at its spare
physical row, and its victims are the spare's physical neighbours. Each
victim activation is counted on the victim.

11.4 Bound
----------

With alert threshold T, and a host that issues at most 8 ACTs per bank after
the alert rises and then sends RFM to the banks in MIT_PEND until the alert
falls, no row exceeds T+8 activations before its victims are refreshed. This
holds under many-sided hammering on all 32 banks.

12 ECS and Transparency
=======================

12.1 Scrub
----------

ECS walks every codeword, column first, then bank, then row. For each
codeword it reads, decodes and writes back only a corrected codeword. An
uncorrectable codeword is counted and never written. A codeword whose
syndrome matches no column is never altered by ECS. Every marked codeword
(section 5.1) is uncorrectable to ECS in both organizations, so it is
counted as uncorrectable and never written. The position advances only when a codeword is finished, so
every pass visits every logical codeword exactly once, whatever slots,
preemption or repairs occur.

An ECS write-back is issued on the array write lane four cycles after its
ECS read. It is dropped when a host write to the same codeword is on the
write lane in the cycle of the ECS read or in one of the three cycles after
it, because that write holds newer data. A host write that reads the array
in one of the four cycles after the ECS read takes an issued write-back by
forwarding (section 5.3). The bytes of a host write are never lost to ECS.

In automatic mode ECS earns credit at exactly 2^28 codewords per ECS_HOURS
hours and runs chunks in REFAB slots and in REFSB slots that cover the ECS
bank. STATUS bit 2 and ECS_STAT bit 0 report a pass behind schedule. They
are set when 1,023 earned codewords wait to be checked and stay set until
the credit has drained to zero. In
manual mode each ECSM checks one codeword. ECS_TMODE limits a pass to the
first 2^k rows of each bank and removes pacing, which is a test mode.

12.2 Transparency
-----------------

ECS counts corrected and uncorrectable codewords (24 bits, saturating) and
keeps per row a tally of codewords with any error. The worst row is the row
with the highest tally among rows whose tally reaches ECS_RTHR, the first in
scan order on a tie, and zero when there is none. At the end of a pass the
pass counter increments and every value moves to the snapshot registers in
the same cycle, after which the live values restart from zero. The pass
counter is cleared only by ECS_CMD bit 0, which clears every live and
snapshot value and restarts the tally of the row in progress. The clear
reaches ECS in the cycle after the write (section 8.1). A codeword whose
decoder result ECS receives in that cycle or later is counted after the
clear, in the error counts and in the row tally alike, and one received
earlier is not counted at all.

13 Repair
=========

Each bank has 8 hard repair entries, loaded from the fuses, and 4 soft
entries. Hard entry i maps to spare row i and soft entry j to spare row 8+j.
A soft entry wins over a hard entry for the same row. Among soft entries, and
among hard entries, the highest index wins, so the newest repair of a row is
the one in force. A new repair takes the entry above the highest one in use,
and an entry left invalid below it is not reused. A row already open stays on its physical row until
it is precharged, and the new mapping applies from the next ACT.

Writing the top byte of SPPR_ROW takes the next free soft entry of RPR_BANK.
RPR_CMD bit 0 releases every soft entry of RPR_BANK. Writing the top byte of
HPPR_ROW takes the next free hard entry of RPR_BANK, programs the fuse and
makes the entry live on the acknowledge, with RPR_STAT bit 0 high meanwhile.
A full table, or a request during the fuse load or during a program, sets
RPR_STAT bit 1 and changes nothing. A hard repair of a lost bank, and any
repair during a reload or a self-test period, is refused in the same way
(sections 13.3 and 18.6).

13.1 Protected hard table
-------------------------

The hard entries are held in a RAM of 32 words, one word per bank, and every
entry is stored with six check bits of an extended Hamming code. Entry i of a
bank word occupies word bits 24i+23 to 24i. The table below gives the layout
of one entry.

=======  =========  ==============================================
Bits     Field      Content
=======  =========  ==============================================
16:0     row        logical row of the repair
17       valid      the entry is in use
23:18    check      check bits c5 to c0, c0 in bit 18
=======  =========  ==============================================

Bits 17:0 are the data bits d17 to d0 of the code. They take the Hamming
positions 3, 5, 6, 7, 9 to 15 and 17 to 23 in ascending order, so d0 is at
position 3 and d17 at position 23. Check bit cj (j from 0 to 4) is the XOR of
the data bits whose position has bit j set, and c5 is the XOR of the other
23 bits of the entry. The decoder recomputes c0 to c4 from the stored data
bits and XORs them with the stored c0 to c4 to form the syndrome s, and it
forms the parity q of all 24 stored bits.

==========  ==========================  ==========================================
q           s                           Result
==========  ==========================  ==========================================
0           0                           clean
1           0                           corrected (c5 flipped)
1           1 to 23                     corrected (the bit at position s flipped)
1           24 to 31                    uncorrectable
0           not 0                       uncorrectable
==========  ==========================  ==========================================

Every single flip in the 24 bits of an entry is therefore corrected and every
double flip is uncorrectable. The check bits are computed wherever the block
writes a word (the fuse load, the commit of a hard repair and the table
write-back of section 13.4). The fuse image and the fuse port are unchanged.

13.2 Reads of the table
-----------------------

The table has one read port. The table below gives its users in priority
order and the cycle r in which each reads. Every read decodes all 8 entries
of its word in cycle r+1, and a single flip is corrected before the entry is
compared with a row or used in any other way.

=========================  ====================================================
Read                       Cycle r
=========================  ====================================================
host ACT or NRR lookup     cycle 2 of the command
ECS lookup                 its grant, answered in cycle r+2
hard repair word read      first free cycle after the request is taken
table scrub                first free cycle after the scrub timer expires
=========================  ====================================================

The lookup timing of earlier releases is unchanged: an ACT reaches array
lane A in its cycle 4, and an NRR's physical row reaches mitigation in its
cycle 4. Nothing that a read finds is checked, counted, marked or written
back before the fuse load after reset has ended. No read of the table is
made before then.

A read with at least one corrected entry and no uncorrectable one is a
corrected read. It adds one to RTAB_CECNT (saturating at 255), sets RTAB_STAT
bit 0 and offers its corrected word for a write-back (section 13.4). A read
in which any entry is uncorrectable marks its bank lost and is not counted.
Its correctable entries are corrected and used, and its uncorrectable entries
are treated as invalid, so a lookup maps the row as if those entries were
empty. A read's effects are visible from cycle r+2: the lost bit and
RTAB_LOST, RTAB_FLOST, RTAB_CECNT and RTAB_STAT read in cycle r+2 or later
show them, and a row command whose cycle 1 is r+2 or later sees the bank
lost. RTAB_FLOST records the bank of the read that marks a bank lost while
no bank is lost.

13.3 Lost banks
---------------

A lost bank refuses the commands that need its mapping. An ACT or NRR to a
lost bank is dropped with the table flag (VIOL bit 6, section 9.2), and a
hard repair of it is refused with RPR_STAT bit 1. Every command that works
on physical rows is served as before: PRE, PREA, REFAB, REFSB, RFM and ECSM,
so that refresh and mitigation go on and an open row can always be closed.
Soft repairs of a lost bank are served, and a soft entry maps its row as
usual once the bank is back in service. A hard repair whose own word read
finds an uncorrectable entry is abandoned before the fuse program. RPR_STAT
bit 1 is set and bit 0 falls from cycle r+2 of that read, and the bank is
lost.

The ACT whose own lookup marks its bank lost has been accepted and sets no
violation flag. It opens the row that its lookup mapped and marks the bank's
open row untrusted. From the
ACT's cycle 4, a RD, WR or WRM to the bank whose cycle 1 is 4 or later after
the ACT's cycle 0 (that is, whose cycle 0 is 3 or more after the ACT's) is
dropped with the table flag, and a dropped RD returns no ``rvalid``. The mark
is cleared by the bank's PRE or by PREA, whatever a reload does meanwhile. A
column command in the cycle of that PRE still sees the mark (section 9.3). A
PRE or PREA whose cycle 1 is the ACT's cycle 4 (which breaks tRAS) closes
the bank and leaves no mark, and a mark is never set on a closed bank. A
column command 1 or 2 cycles after the ACT is below the tRCD floor of 3
(section 9.4). Rows opened before the error was
found keep being served, because their lookups decoded a correct word.

An NRR whose own lookup marks its bank lost has its row dropped. The drop is
reported as an NRR drop (MIT_STAT bit 1 and NRR_DROP, section 16.4), the
request holder is left as it was, and the NRR slot runs the bank's pending
step if the bank has pending work and no step otherwise. Such a drop shows
in MIT_STAT and NRR_DROP from the NRR's cycle 5, earlier than any other drop,
and it is ranked with the other drops of its cycle by bank.

ECS starts no chunk while any bank is lost or a reload runs. An ECS lookup
is answered as not served when a bank is lost or a reload runs in any cycle
from its grant to its answer, or when its own read marks a bank lost. A
lookup that is waiting for the read port when this happens is granted at
once without a read and answered as not served two cycles later. A chunk
whose lookup is not served ends without any codeword read, and the ECS
position does not advance, so every pass still visits every codeword exactly
once. A chunk whose lookup was served before a bank became lost or a
reload started goes on reading its codewords, because codeword reads do not
use the table. In an ECSM slot no ECS codeword is then checked, and the slot runs a
mitigation step if the ECS bank has pending work. While ECS is blocked in
this way it asks for no slot time, so its share of section 10.3 is
suspended and resumes with the next slot after the block ends.

13.4 Table scrub and write-back
-------------------------------

The table scrub reads one word every 256 cycles, in bank order from word 0
and wrapping after word 31. Its timer counts every cycle in which RTAB_CTL
bit 0 is set, no load runs and no scrub read waits. When the timer has
counted 256 cycles, a scrub read of the next word waits for a cycle in which
the read port has no other user, and that cycle counts as the first of the
next period. The timer starts when the fuse load after reset ends, in cycle
E, so with the port otherwise free word k of the first sweep is read in
cycle E + 256(k+1), and all 32 words are read within 8,192 cycles plus the
cycles in which the port was taken by other reads. Clearing RTAB_CTL bit 0
holds the timer and withdraws a waiting scrub read, which is then requested
again after 256 more counted cycles. Correction on every read stays as it
is.

The write-back slot holds one word. A corrected read enters it at the end of
its cycle r+1 when the slot is empty or holds the same word, and the newer
word replaces it. A corrected read of another word while the slot is full is
counted but not queued, and the scrub finds that word again. A slot counts
as full for the whole cycle of its own write-back. The slot is written to
the RAM in the first cycle after entry in which no other write takes the
port (the fuse load and the hard repair commit come first). A hard repair
commits its word in the cycle after the cycle in which ``fuse_prog_ack`` is
high. A slot that
holds a word is still written back when a later read of the same word finds
an uncorrectable entry, which restores the word as the earlier read
corrected it. The bank stays lost until the next load.

A write-back is cancelled by any write to its word from the cycle r of the
read that found the error up to the cycle of the write-back itself, because
that write holds newer contents. A read that finds an uncorrectable entry is
never written back. A reload (section 13.5) written in cycle w empties the
slot at the end of cycle w+1, so RTAB_STAT bit 3 reads 0 from cycle w+2 and
a corrected read whose cycle r+1 is w+1 is not queued. The lookup of a
command accepted before the reload can still queue its word later, and that
write-back lands long before the load rewrites the word. RTAB_STAT bit 3
shows a write-back waiting in the slot.

13.5 Reload
-----------

Writing RTAB_CMD bit 0 in cycle w starts a reload, which runs the fuse load
of section 7.1 again from bit 0 and writes all 32 words with fresh check
bits. A reload is refused, with RPR_STAT bit 1 set from cycle w+2 and
nothing else changed, while a hard repair is busy or a load is running, and
also when a hard repair is taken in cycle w+1 (HPPR_ROW's top byte written in
cycle w-1), so that a fuse program never meets a load.

The reload runs from cycle w+2 (RTAB_STAT bit 1 reads set from cycle w+2),
and ``fuse_load_req`` rises in cycle w+3. While it runs every bank counts as
lost. An ACT or NRR whose cycle 0 is w+1 or later is dropped with the table
flag, and one whose cycle 0 is w or earlier is served with the table as it
was. Repair requests, soft and hard, are refused with RPR_STAT bit 1, and
soft entries are kept. RTAB_LOST and RTAB_STAT bit 2 go on showing the
banks found lost before the reload until it ends. REFAB, REFSB, RFM, ECSM,
PRE and PREA are served, and STATUS bit 0 stays set. The scrub timer and
word pointer are held and a waiting scrub read is withdrawn, and the scrub
goes on from the same word when the load ends.

The load ends in the second cycle after the cycle in which the last fuse bit
is taken. In that cycle RTAB_STAT bit 1, the lost vector and RTAB_FLOST
clear, and an ACT or NRR whose cycle 1 is that cycle or later is mapped with
the new table. The lost vector clears at the end of every load, the load
after reset included. A reset during a reload ends it, and the load that
follows every reset starts again from bit 0.

13.6 Registers and reset
------------------------

The table registers are listed below. RTAB_LOST is latched when its low
byte is read (section 8.1).

===========  ===============================================================
Register     Fields
===========  ===============================================================
RTAB_CTL     0 scrub enable (reset 1)
RTAB_CMD     0 reload, 1 clear RTAB_CECNT and RTAB_STAT bit 0 (write only)
RTAB_STAT    0 corrected read seen (sticky), 1 reload running, 2 a bank is
             lost, 3 write-back waiting
RTAB_CECNT   corrected reads, saturating at 255
RTAB_FLOST   7 valid, 4:0 first lost bank
RTAB_LOST    31:0 lost banks, bit b for bank b
===========  ===============================================================

A clear written in cycle w applies to the corrected reads whose cycle r+1 is
w or earlier. A corrected read whose cycle r+1 is w+1 or later is counted
after the clear. Reset clears the lost vector, RTAB_FLOST, RTAB_CECNT,
RTAB_STAT, the untrusted marks, the write-back slot, the scrub timer and
word pointer, and sets RTAB_CTL to 0x01. The RAM's contents are not reset,
and the load after reset rewrites every word before any read.

14 Errant-Address Log
=====================

The block keeps a log of the last 16 distinct codeword addresses at which a
decoded array read found an error. Software reads it to decide on repair or
page retirement. Entries stay in fixed slots and carry a recency rank, so
the log can be read slot by slot while it runs.

14.1 Events
-----------

An event is one decoded array read whose result is corrected, or
uncorrectable with a syndrome other than a qualified x4 half mark (section
5.1). Every read source counts:

* a host RD (source 0),
* the old-codeword read of an x8 WRM or of any x4 write (source 1),
* an ECS read (source 2).

The following reads are not events:

* a clean read,
* an x4 read, of either half, of a codeword whose syndrome is a qualified
  half mark (P_lo over the fill in the low half, or P_hi over the fill in
  the high half),
* the old-codeword read of a write that takes its old data from an earlier
  write by forwarding (section 5.3, gaps 1 to 4), because that array read
  returned data that the earlier write replaced.

An ECS read is an event by its own result, also when a host write to the
same codeword is in flight. In x8 every syndrome that matches no column is an event, P included. In x4 a
P_lo or P_hi syndrome without the fill, and P, are events. A read under
decoder bypass is logged by the flags that the decoder reports, which are
those of section 5.1 whatever the bypass bit. An x8 WR does not read the
array and is never an event.

The event address is the bank, the logical row that the command addressed
(for ECS, the logical row that ECS scrubs) and the codeword column, and the
physical row of the read, held as a 5-bit tag: 0 for the row's own normal
row, and 0x10 + i for spare row i. An event is applied at the end of the
fourth cycle after its array read, which is cycle 6 of a host command, so a
register read in cycle 7 or later sees it. An ECS event is applied four
cycles after the ECS read on the array read lane. There is at most one event
per cycle, and the log takes one every cycle with no queue.

14.2 Entries
------------

Each of the 16 slots holds one entry with the fields below, read as the
64-bit register LOG_ENTRY for the slot in LOG_IDX.

=======  ==========  ======================================================
Bits     Field       Meaning
=======  ==========  ======================================================
0        valid       the slot holds an entry
1        current     the entry can still be hit by an event (section 14.5)
2        ue          one of the entry's events was uncorrectable
3        written     the codeword was written since the entry's last
                     counted occurrence (section 14.4)
7:4      rank        0 for the most recently hit or filled entry, up to 15
15:8     count       occurrences, saturating at 255
23:16    syndrome    syndrome of the latest event
25:24    source      source of the latest event (section 14.1)
31:26    column      codeword column
48:32    row         logical row
53:49    bank        bank, ``bg*4+ba``
58:54    tag         physical row tag (section 14.1)
63:59    reserved    0
=======  ==========  ======================================================

An empty slot reads 0. The ranks of the valid entries are distinct and run
from 0 to one less than the number of valid entries.

14.3 Update
-----------

An event is compared with every valid, current entry at once, on bank,
logical row, column and tag.

* A hit sets the entry's rank to 0 and adds one to the rank of every valid
  entry whose rank was below it. It sets ue if the event is uncorrectable
  (ue is never cleared by an event), and takes the event's syndrome and
  source. The count changes by the rule of section 14.4.
* A miss writes a new entry with rank 0, count 1, written 0, current 1, and
  the event's address, ue, syndrome and source. It takes the lowest empty
  slot and adds one to the rank of every other valid entry. When no slot is
  empty it takes the slot of rank 15, whose address is lost, adds one to
  LOG_LOST, and adds one to the rank of every other entry.

Every event applied while the log is enabled adds one to LOG_EVENTS. While
the log is disabled (LOG_CTL bit 0 low) an event changes no entry and adds
one to LOG_MISSED instead. The three counters are 16 bits and saturate.

14.4 Occurrences
----------------

The count counts occurrences of an error, not reads, because a read never
writes the array and a corrected soft error read many times is still one
occurrence. Every array write sets the written bit of each valid entry
whose bank, logical row, column and tag it matches: host WR and WRM in
x8, every x4 write, and ECS write-backs, each in the cycle in which it is
on the array write lane (cycle 6 of a host write). The tag of a write is that
of the physical row open in its bank. A hit adds one to the count, up to 255,
only when the written bit is set, and then clears the bit, also when the
count already stands at 255. A hit with the bit clear leaves the count as it
was. A write sets the written bit of a matching entry whether or not the
entry is current.

An event and an array write in the same cycle are applied in that order. A
masked write onto an errant codeword makes its event and its own write-back
in cycle 6, so the new or hit entry ends the cycle with the written bit set,
and the next event at that address counts as a new occurrence. Written bits
are set while the log is disabled as well.

14.5 Repair
-----------

An event after a repair of its logical row never merges with an entry made
before the repair. A repair takes effect for the log when the row's mapping
changes (section 13): at a soft repair, at a release of soft entries, and at
the fuse acknowledge of a hard repair. From then on some entries of that bank
and logical row read current 0 and are never hit again:

* at a soft repair or a hard repair, those whose tag is the row's new
  physical row,
* at a release, for each row that a released soft entry mapped, those whose
  tag is not a soft spare's (tag 0 or 0x10 to 0x17).

A hard repair of a row that a soft entry maps leaves the row on its soft
spare, and the entries of that spare are marked all the same. Marked entries
age and are evicted like any other entry. The log applies a soft
repair or a release by the end of the fourth cycle after the register write
that commits it, and a hard repair by the end of the second cycle after the
fuse acknowledge, so a register read in the next cycle sees it. Every read of
the new mapping needs an ACT of the row after the change, so its event comes
later.

The tag keeps entries of different physical rows apart. A row that is still
open on its old physical row when its mapping changes keeps that row until
it is precharged (section 13), so its events keep hitting the entry of the
old physical row. The first event after the next ACT of the row carries the
new tag and makes a new entry. An entry of an old physical row stays current
until a later repair marks it as above, which a repair that maps the row
back to that physical row always does.

14.6 Registers
--------------

LOG_CTL bit 0 enables the log and resets to 1. LOG_CMD bit 0 empties every
slot and zeroes LOG_EVENTS, LOG_LOST and LOG_MISSED. LOG_IDX selects the
slot that LOG_ENTRY shows. Reading the low byte of LOG_ENTRY latches the
whole entry, and bytes 1 to 7 then read from that latch, as for every
read-only multi-byte register (section 8.1).

A LOG_CTL write in cycle c applies to events applied in cycle c+1 or later.
A LOG_CMD clear written in cycle c empties the log at the end of cycle c+1,
and an event applied in cycle c+1 is applied after the clear, so the log
then holds that event alone and LOG_EVENTS (or LOG_MISSED) reads 1. An
array write in cycle c+1 sets no written bit unless it matches the entry
that the event of that cycle made. A LOG_IDX write in cycle c applies to a
read of LOG_ENTRY's low byte in cycle c+1 or later, and a read of bytes 1 to
7 returns the latched entry whatever LOG_IDX, the slot or a clear have done
since.
Reset empties the log, zeroes its counters, sets LOG_CTL to 1 and LOG_IDX to
0.

14.7 Reading the log
--------------------

Software scans the log with it running. It reads LOG_EVENTS and LOG_LOST,
then for each slot writes LOG_IDX and reads the eight bytes of LOG_ENTRY in
ascending order, then reads LOG_EVENTS and LOG_LOST again. Each entry is
read atomically through the latch. When both counters are unchanged the
scan is a consistent picture of the log. When LOG_EVENTS changed, ranks may
have moved under the scan, and when LOG_LOST changed, an entry read early in
the scan may have been replaced. Entries never move between slots, so no
entry is read twice. Software that needs a frozen picture clears LOG_CTL
bit 0 before the scan, and events in the meantime are counted in
LOG_MISSED.

15 Temperature Scaling
======================

Cells disturb more easily when hot, so the alert threshold falls with
temperature. The die's sensor supplies a range code, and software programs a
scale for each range. The block derives from MIT_THR, MIT_PTHR, the blast
radius and the scale of the range in use an effective alert threshold T_eff
and an effective proactive threshold, which mitigation uses in place of the
programmed values (section 11).

15.1 Temperature input
----------------------

``temp_code`` carries the sensor's range, 0 the coolest and 7 the hottest, in
Gray code. The sensor runs from its own oscillator, so the code can change at
any time relative to ``clk``. Each bit passes through a two-flop synchronizer.
The synchronized code S follows the pin after two rising edges of ``clk``,
or three when the pin changes close to an edge, and a pin that changes more
than one bit at once can show an intermediate code in S for one cycle.

A filter accepts a code only after S has held it for 16 consecutive cycles.
When S first shows a value v in cycle k and holds it through cycle k+15, the
accepted range is v from cycle k+16. A value that S holds for fewer than 16
cycles is never accepted, and the filter restarts its count whenever S
changes. Gray code alone does not make a step of more than one range safe,
and the filter covers that case. The accepted range, the synchronizer flops
and the filter reset to 0. Cycles after reset are counted with cycle 1 as
the first cycle after reset ends, in which the register port accepts its
first access (section 2). S shows a steady pin from cycle 3, so a steady pin
other than range 0 is accepted from cycle 19, and the set in force follows it
from cycle 22.

TEMP_CTL bit 7 selects the software range, TEMP_CTL bits 2:0, in place of the
accepted range, for hosts that read temperature elsewhere and for tests. The
filter keeps running on the pin while the software range is selected, so
clearing bit 7 returns at once to the range that the filter has accepted by
then. The range in use is the software range in a cycle whose TEMP_CTL bit 7
is set and the accepted range otherwise.

15.2 Effective thresholds
-------------------------

TEMP_SCALE0 to TEMP_SCALE7 hold a 4-bit scale s for each range, with the
factor (s+1)/16. With r the blast radius, MIT_THR the programmed threshold,
MIT_PTHR the programmed proactive threshold and s the scale of the range in
use, the block computes:

=====================  ===================================================
Value                  Definition
=====================  ===================================================
T_eff                  max(10 + 4r, floor(MIT_THR x (s+1) / 16))
hot threshold H        T_eff - 2r
window W               max(0, MIT_THR - 2r - MIT_PTHR)
scaled window Ws       floor(W x (s+1) / 16), but 1 when W is at least 1
                       and the product gives 0
proactive threshold P  max(0, H - Ws)
=====================  ===================================================

A row is hot at a count of H or more (section 11.2). A REF slot starts a
proactive step for a bank whose highest entry is below H and at or above P.
A counter field with bad parity is replaced by the larger of T_eff and the
tracked count, plus one (section 11.1). The window is scaled rather than the
proactive threshold itself, because the hot threshold's margin of 2r does not
scale and a scaled MIT_PTHR could reach H and leave no window at all.

The table below gives worked examples.

========  ========  ===  ===  =====  ====  ===  ===  ===
MIT_THR   MIT_PTHR  r    s    T_eff  H     W    Ws   P
========  ========  ===  ===  =====  ====  ===  ===  ===
1024      768       2    15   1024   1020  252  252  768
1024      768       2    7    512    508   252  126  382
1024      768       2    0    64     60    252  15   45
64        56        2    7    32     28    4    2    26
64        56        2    3    18     14    4    1    13
200       150       1    3    50     48    48   12   36
200       198       2    0    18     14    0    0    14
========  ========  ===  ===  =====  ====  ===  ===  ===

In the fifth row the product gives 16, which the floor 10 + 4r raises to 18,
and the scaled window 4 x 4 / 16 = 1 needs no raising. In the last row W is 0,
so the proactive threshold equals H and no proactive step runs, as with
MIT_PTHR at or above the hot threshold in earlier releases.

With every TEMP_SCALE register at its reset value 15 and MIT_THR at least
10 + 4r (the minimum that section 11.2 requires), T_eff is MIT_THR, H is
MIT_THR - 2r and P is MIT_PTHR when MIT_PTHR is below H, so the block behaves
as in earlier releases.

15.3 Change rule and timing
---------------------------

The block computes a candidate set (T_eff, H, P) every cycle in a pipeline of
two registered stages, the products and then the candidate. The set in force
is what mitigation uses and TEMP_STAT shows. In every cycle the candidate is
compared with the set in force:

* A candidate whose H is at or below the H in force replaces the set in force
  at the end of the cycle. A lowering, whatever its cause, therefore takes
  effect at once, and tracked rows at or above the new H are hot from the
  next cycle.
* A candidate whose H is above the H in force replaces it only at the end of
  a quiet cycle. Until then TEMP_STAT bit 3 (rise waiting) is set.

A cycle is quiet when all of the following hold:

* ``alert`` is low;
* no bank has pending work (MIT_PEND reads 0);
* the H in force was not lowered at the end of the previous cycle;
* no count update falls in the cycle, that is no counter field is written
  on either row lane (``cnt_wvalid``, section 6.2). The count update of a
  host ACT in cycle 0 falls in cycle 6, and that of an ACT on a lane in
  cycle a in cycle a+2, whatever its count.

The third and fourth conditions are needed because mitigation registers the
alert and MIT_PEND from its hot rows. Both show the rows that a lowering
makes hot one cycle after the lowering takes effect. A count update in
cycle u is compared with the H in force in cycle u for the alert and for
the choice of its table entry, and its row is hot from cycle u+1 under the
H in force then, so the alert shows the row from cycle u+1 and MIT_PEND
from cycle u+2. A rise applied at the end of cycle u would leave the row
cold under the raised H while the alert that the update raised stood with
no bank pending. From cycle u+1 on the alert itself holds the rise. A rise,
or a change that keeps H, needs no wait of its own, because the alert and
MIT_PEND then show rows that were hot under an H at or below the one in
force. A rise is therefore never applied at the end of a cycle in which a
row is hot, as a tracked row or by a count update, and an episode never
sees its threshold rise.

The rule compares hot thresholds, so for a fixed radius it compares T_eff. A
radius change from 1 to 2 with T_eff unchanged lowers H by 2 and takes effect
at once. T_eff, H and P always change together in one cycle. The candidate
is recomputed every cycle, so a rise that is still waiting when a lower
candidate arrives is replaced by it, and nothing is queued.

The latencies are counted from the cycle in which the cause is first visible
to the pipeline. The set in force changes in the cycle after the decision,
and TEMP_STAT shows it from that cycle. The table below holds for a lowering
and for a rise whose decision cycle is quiet.

==============================================  ==============================
Cause                                           Set in force from
==============================================  ==============================
S first shows v in cycle k and holds it for 16  cycle k+19 (decision in cycle
cycles                                          k+18)
Write in cycle w to TEMP_CTL, a TEMP_SCALE      cycle w+4 (decision in cycle
register, MIT_CTL, or the highest byte of       w+3)
MIT_THR or MIT_PTHR
==============================================  ==============================

In releases before 1.5 a MIT_THR or MIT_CTL write reached the hot threshold
from cycle w+2 and a MIT_PTHR write the proactive compare from cycle w+1,
and a rise took effect at once.

A lowering raises ``alert`` in the cycle after the lower set is in force when
a tracked row's count is at or above the new H. A rise that waits is in force
from the cycle after the first quiet cycle at or after its decision cycle. A
rise decided in the first cycle of a lower H is therefore in force one cycle
later than the table gives at the earliest, and only after the episode ends
when the lowering has made a tracked row hot. The same holds for a rise
decided in the cycle of a count update, which waits for the episode when
the update's count is at or above the H in force, and for the next quiet
cycle otherwise.

15.4 Registers and reset
------------------------

TEMP_CTL and the TEMP_SCALE registers are ordinary RW registers (section
8.1). TEMP_STAT is read only and latched on its low byte like every
read-only multi-byte register. Its fields are listed below.

=====  ======================================================================
Bits   Field
=====  ======================================================================
2:0    accepted range, from the filter, whatever TEMP_CTL selects
3      rise waiting: the candidate's H is above the H in force
6:4    range in use
18:8   T_eff in force
34:24  proactive threshold P in force
=====  ======================================================================

Reset sets TEMP_CTL to 0, every TEMP_SCALE register to 15, the accepted range
to 0 and the set in force to T_eff = H = P = 2047. The first candidate
computed from the registers is a lowering, so from cycle 4 after reset
(counted as in section 15.1) the set in force is the one that the registers
give, and a read of TEMP_STAT in cycles 1 to 3 returns 2047 for T_eff and P. Row commands
are refused until the fuse load and the counter sweep end (section 2), which
is far later, so no activation sees the reset values.

15.5 Bound
----------

With T_eff constant, the bound of section 11.4 holds with T = T_eff under the
same host rule: no row exceeds T_eff + 8 activations before its victims are
refreshed.

A lowering does not undo the counts that rows gathered under the higher
threshold, so the bound across a lowering is weaker. The derivation below uses
the host rule of section 11.4 with B = 8 host ACTs per bank after the alert
rises, a lowering of T_eff from T1 to T2 with hot thresholds H1 = T1 - 2r and
H2 = T2 - 2r, and both T1 and T2 at least 10 + 4r. Each bank tracks rows in an
aggressor table of E = 12 entries, and its mitigation job keeps the victims
that it finds hot in a pending list of L = 6 entries, which the job mitigates
before it ends. A tracked hot row stays tracked until its own step, and the
table takes no victim. A new row never replaces a hot entry, and a row that
a lowering makes hot counts as hot from the first cycle in which the lower
set is in force. A hot row that the host activates while every table entry
is hot takes a list entry. An activation of a hot row that finds room in
neither is an overflow: the row stays untracked, MIT_STAT bit 0 is set and
MIT_OVFCNT counts one. V is the number of overflows of one row since the
lowering.

The bound is given below, with the value for r = 2, T1 = 200 and T2 = 100.

======================================================  ===============  =======
Row                                                     Bound            Example
======================================================  ===============  =======
any row, T_eff constant                                 T_eff + B        108
tracked at the lowering                                 T1 + B           208
untracked at the lowering, tracked at its first         T1 + 2B + 2r     220
activation after the episode of the lowering
any row across a lowering                               T1 + B + V       208 + V
======================================================  ===============  =======

Rows hot at the change. With no overflow under T1, an untracked row holds
fewer than H1 activations and a tracked row at most T1 + B. At the lowering
every table entry at or above H2 becomes hot at once, up to all E entries of a
bank, and so does any number of untracked rows whose counts lie from H2 to
H1 - 1. The block does not know the untracked ones until they are activated.

Tracked rows. Before its own step the episode gives a tracked row at most B
host ACTs and at most one victim activation from each of its 2r neighbours,
because a neighbour that was reset to 1 reaches at most 1 + B + 2r within the
episode, which is below H2. A row tracked at the lowering with at most H1 - 1
activations therefore ends at T1 + B - 1 or less, and a row already hot under
T1 at T1 + B or less, as in section 11.4.

Rows left untracked. While all E table entries are hot, the first L host ACTs
onto untracked hot rows take the list entries, and each of the remaining B - L
ACTs of the episode can be an overflow. A job can also fill the list with hot
victims of its own steps, so the derivation allows all B host ACTs of the
episode to be overflows. Steps of the row's neighbours that activate it while the list is
full add at most 2r overflows. Within the episode of the lowering, V is
therefore at most B + 2r, and the row ends the episode with at most
H1 - 1 + B + 2r activations.

The later episode. When the alert falls no tracked row is hot, and the host
ACTs of one episode make at most B + 1 table entries hot, which is fewer than
E. The row's next host ACT therefore finds a table entry, and a victim
activation finds a list entry unless the list is full. From the activation
that tracks it, the row gathers at most 1 + B + 2r activations before its
step, which gives T1 + 2B + 2r when that activation is its first after the
episode of the lowering. In general every activation of an untracked row at or
above H2 is an overflow, which gives T1 + B + V.

No bound in T1, T2, r, B, E and L alone follows from these rules. The list is
sized for a constant threshold, where the victims that a job finds hot sit
within 2r activations of H and are mitigated highest count first. Untracked
rows left by a lowering can hold any counts from H2 to H1 - 1, so a job that
runs through them can fill its list in a later episode and leave a hot victim
untracked again, and V has no fixed limit. The rise of MIT_OVFCNT since the
lowering bounds V, and while MIT_OVFCNT does not rise after the episode of the
lowering, no row exceeds T1 + 2B + 2r.

The overflow flag and MIT_OVFCNT report each activation of a hot row that
found no room, one count each, also when one row overflows repeatedly. They do
not report a row at or above H2 that is never activated after the lowering,
because it gains no activations and stays below H1. With several changes of
T_eff, T1 is the highest value in force since the row's victims were last
refreshed.

16 Neighbor Refresh
===================

A host that tracks aggressor rows itself names a row with NRR, and the block
refreshes that row's physical neighbours in the NRR slot and resets the row's
counter. This is the block's form of directed refresh management.

16.1 Command
------------

NRR (row lane opcode 7) carries a bank (bg, ba) and a logical ``row``. Its
checks are those of RFM: it is dropped with the init flag before init done,
with the slot flag when its bank is inside a slot, and with the state flag
when its bank is open (section 9.2). For the spacing minima it is a slot
command covering its bank (tRP, section 9.1). An accepted NRR in cycle s
opens a slot of length T_NRR on its bank (section 10.1).

The row is mapped through the bank's repair entries when the NRR is
accepted, with the mapping that an ACT in the same cycle would use (section
13 and section 17). From then on the request holds the physical row. A
repair made after the NRR does not move it, so the neighbours of the row that
took the activations are refreshed, while an NRR issued after a repair
reaches the spare.

16.2 Directed step
------------------

A directed step is a mitigation step (section 11.3) whose aggressor A is the
request's physical row instead of a table entry. It activates and precharges
the victims of A in the order A-2, A-1, A+1, A+2 (A-1, A+1 with blast radius
1), leaving out rows outside A's region (normal rows 0 to 131,071, spare rows
0 to 11), so nothing wraps at either end of either region. It then activates
A once, writing 1 to A's counter field, and precharges it. The radius is
MIT_CTL bit 0 as a read in cycle d-1 returns it, where d is the cycle in
which the step starts (section 10.3). A table entry of A, if A has one, is
removed, as for the aggressor of any mitigation step.

Every activation is counted on its row (section 11.1). A victim whose count
reaches the hot threshold becomes pending work of its bank, exactly as a
victim of a proactive step: the alert rises (section 11.2) and the row waits
for the bank's next slot, because an NRR slot runs exactly one step. The
counter of A stays 1 until A is activated again.

A directed step in an NRR slot starts by the rule of section 10.3. When no
other slot is open as the NRR slot starts, it starts at once with T_NRR at
its floor or above, and with blast radius r it refreshes exactly the victims
of A within the slot and leaves A's counter at 1, whatever the victims'
counts.

16.3 Step order and request holder
----------------------------------

Each bank has one request holder, which can hold one physical row. The step
of an NRR slot is chosen when it starts:

* If the bank has pending work, the step is a step of that pending work, as
  a REFAB slot would run it. The NRR's row goes into the holder if the holder
  is empty, and is dropped (section 16.4) if it is full.
* Otherwise the step is the directed step on the NRR's own row. A request
  already in the holder stays there.

Pending work includes a row made hot by any activation counted before the
choice, so an NRR slot that starts its step always runs exactly one step.

If the slot ends before a step could start, because lane B is shared with
other slots (section 10.3), the NRR's row goes into the holder if it is empty
and is dropped if it is full, as if it had met pending work.

A held request runs as the directed step of the first REFAB or REFSB slot that
covers its bank and admits the step (section 10.3), as the bank's maintenance
work after its refresh, in a part of the slot where the bank has no pending
work. Pending steps come first, the held request next, and a proactive step or
an ECS chunk after it. The holder is released when the held step starts, and
the slot can run further work after it. If the bank has pending work again
when the held step would start, a pending step runs and the request stays
held. RFM and ECSM slots never run a held request, and an NRR slot never does
either, because it always has a request of its own. An RFM therefore always
mitigates the bank's highest table entry, whether or not a request is held.

NRR_PEND bit b is 1 while bank b's holder is full. A held request is not
pending work: it is not shown in MIT_PEND and does not hold the alert.
NRR_PEND, MIT_STAT bit 1 and NRR_DROP show the outcome of an NRR from the
choice of its step, or from the end of its slot when no step starts, and at
the latest from cycle s + L + 4 of an NRR slot that starts in cycle s with
length L. A holder released in
a REFAB or REFSB slot reads empty from cycle s + L + 4 of that slot.

16.4 Drop
---------

A row is lost only by a drop, and every drop is reported. A drop sets
MIT_STAT bit 1. NRR_DROP holds the bank of the first drop since bit 1 was
last clear, and reads 0 while bit 1 is clear. Writing 1 to MIT_STAT bit 1
clears the bit and NRR_DROP together. The clear reaches the mitigation unit
as for the other sticky bits (section 8.1), and a drop in the cycle in which
it arrives survives the clear and is recorded as the first. When two banks
drop in one cycle, NRR_DROP records the lower bank.

16.5 Registers and reset
------------------------

The registers of neighbor refresh are given in the table below.

=========  ====================================================================
Register   Use
=========  ====================================================================
T_NRR      NRR slot length in cycles, reset 120, floor 120 (the floor of T_RFM)
NRR_PEND   bit b set while bank b holds a request, latched on its low byte
NRR_DROP   4:0 bank of the first drop, 0 while MIT_STAT bit 1 is clear
MIT_STAT   bit 1 sticky drop flag, write 1 to clear it and NRR_DROP
=========  ====================================================================

Reset empties every holder, ends any step in progress, clears MIT_STAT bit 1
and NRR_DROP and returns T_NRR to 120. An NRR in the first cycle after reset
ends is dropped with the init flag. An NRR in the first cycle in which row
commands are accepted again (init done, section 10.4) is executed.

16.6 Bound
----------

A directed step runs only in a bank with no pending work, so it never adds an
activation to a waiting hot row. Like a proactive step it adds one
activation to each victim, none of which is hot at its start, and a victim
that reaches the hot threshold starts an episode of section 11.4 at that
threshold. The bound of section 11.4 therefore stands with NRRs in any mix,
with T equal to T_eff while T_eff is constant, and section 15.5 applies across
a lowering. A request that waits in the holder adds no activation until its
step runs, and its step is again a directed step in a bank with no pending
work.

17 Concurrent Requests
======================

The cases below are where two requests meet on one bank, codeword, register
or table entry in the same cycle, with their outcome.

===============================================  ================================
Case                                             Outcome
===============================================  ================================
Row and column command to one bank, one cycle    column command sees the state
                                                 before the row command (9.3)
PRE or PREA and a write that its bank still      the PRE or PREA is dropped with
owes the array                                   the state flag (9.5)
Array write and a PRE of its bank on lane A in   the write lands in the row
one cycle                                        being closed (6.3)
Two writes to one codeword 1 to 4 cycles apart   a later write on the
                                                 masked-write path merges into
                                                 the earlier write's data and
                                                 mark, a later x8 WR replaces
                                                 the codeword (5.3)
Both halves of one codeword written in x4        no byte lost at any gap, by
                                                 forwarding at gaps 1 to 4 and
                                                 through the array at 5 or
                                                 more, mark by the rule of 5.3
Write A with override or injection, then a       B takes A's data before the
write B to the same codeword                     planted error at gaps 1 to 4
                                                 and reads it from the array at
                                                 5 or more (5.4)
RD and write to one codeword (in x4, the same    RD sees the write only from a
or the other half)                               gap of 5 (tWTR_L floor). At
                                                 gaps 1 to 4 it decodes the
                                                 codeword as the array held it
                                                 before the write
ECS write-back and a host write to one           host write kept, write-back
codeword                                         dropped or forwarded (12.1)
Strap pin change and its capture                 only the value in the first
                                                 cycle after reset ends is
                                                 captured (2)
STATUS read in the first cycle after reset ends  bit 4 reads 0, the captured
                                                 value from the next cycle (2)
Host command to a bank whose slot starts         slot command first, host
                                                 command in the slot dropped
Timer tick and a REF of one bank that a read     they cancel: the credit keeps
shows in the same cycle                          its value and the tick sets no
                                                 refresh flag for that bank
                                                 (10.2)
Register write and a hardware update of a        W1C: the set wins. RW: the
register in one cycle                            write wins
Read of a latched register's low byte and a      the latch takes the value from
hardware update in one cycle                     before the update
ECS pass end and ECS_CMD clear in one cycle      the clear wins, the snapshot
                                                 and pass counter read 0
ECS codeword result and ECS_CMD clear in one     the codeword is counted after
cycle                                            the clear, also in its row
                                                 tally (12.2)
Fault pulse and CHK_CMD clear in one cycle       the pulse survives the clear
                                                 (5.6)
Write check and read check fail in one cycle     both sticky bits set, the count
                                                 adds two (5.6)
CHK_TEST or CHK_TPOS write and a check in one    the check uses the value before
cycle                                            the write (5.6)
ECC_CTL, ECC_CHK, ECC_POS0 or ECC_POS1 write     host writes whose cycle 0 is
in cycle c and host writes in flight             c-4 or later take the new value
                                                 (5.4)
Log event and the write-back of the same read    the event first, then the write
(a masked-write-path write or an ECS write-back  sets the written bit (14.4).
of a corrected codeword) in one cycle            No other write to the codeword
                                                 can land in that cycle
LOG_CMD clear written in cycle c and a log       the clear first, then the event
event applied in cycle c+1                       (14.6)
LOG_CTL write in cycle c and log events          events applied in cycle c+1 or
                                                 later follow the new value (14.6)
LOG_IDX write and a LOG_ENTRY read               a low-byte read in the next
                                                 cycle shows the new slot (14.6)
Read of LOG_ENTRY bytes 1 to 7 while the slot    the latched value, taken at the
changes                                          low-byte read (14.6)
Log event and a repair of its row                an event of the old physical
                                                 row hits the old entry, one of
                                                 the new physical row makes a
                                                 new entry (14.5)
Range acceptance and a write to TEMP_SCALE,      the candidate two cycles
MIT_THR, MIT_PTHR, MIT_CTL or TEMP_CTL in one    later uses both, and the set
cycle                                            changes once, by the rule of
                                                 15.3 applied to the whole set
A waiting rise becoming allowed and a lowering   the candidate of that cycle
in one cycle                                     decides, so the lower set is
                                                 in force and the rise is gone
                                                 (15.3)
TEMP_CTL bit 7 set or cleared while the filter   the filter keeps counting on
counts                                           the pin, and the range in use
                                                 follows bit 7 from the cycle
                                                 after the write (15.1)
Repair commit and a host ACT to the same bank    the ACT in the cycle of the
                                                 register write or earlier uses
                                                 the old mapping
Repair commit and an NRR naming the repaired     as for an ACT: the NRR in the
row                                              cycle of the register write or
                                                 earlier holds the old physical
                                                 row (16.1)
NRR and REFSB covering its bank                  one row command per cycle, so
                                                 the later one is dropped with
                                                 the slot flag while the
                                                 earlier one's slot lasts
Held request and a REFAB or REFSB slot while     pending steps first, the held
the bank's pending work ends                     request in the same slot once
                                                 the bank has none and the slot
                                                 has time for a step, else in
                                                 the first later slot that
                                                 admits it (16.3)
NRR and a lowering of T_eff that makes rows of   order free: either the
its bank hot before its step starts              mitigation step with the row
                                                 held or dropped, or the
                                                 directed step (16.3)
Two NRR slots that end in one cycle, each        each held or dropped by its
without a step                                   own holder, the lower bank
                                                 recorded first (16.4)
Host ACT and maintenance ACT on one bank         cannot happen: a bank in a slot
                                                 takes no host command
Table read that finds an error and a write of    the write-back is cancelled, and
the same word (load, repair commit) in the       the word holds what the write
read's cycle or before its write-back            wrote (13.4)
Hard repair commit and a corrected read of the   the read in the commit cycle
same bank word in the commit cycle               returns the old word and its
                                                 write-back is cancelled, so the
                                                 repair is kept (13.4)
Reload start and a waiting write-back            the write-back is cancelled
                                                 (13.5)
Reload start and an ACT or NRR                   cycle 0 of w or earlier is
                                                 served with the old table,
                                                 w+1 or later is dropped (13.5)
End of a load and a read that finds an error     cannot happen: no read is made
                                                 while a load runs, except the
                                                 lookups of commands accepted
                                                 before the reload, which end
                                                 thousands of cycles earlier
Bank marked lost and an ECS lookup waiting or    not served, the chunk ends
in flight                                        without advancing (13.3)
Detecting ACT and a column command to its row    cycle 0 of 3 or more after the
                                                 ACT: dropped with the table
                                                 flag; 1 or 2: as under the
                                                 tRCD floor (9.4)
PRE of an untrusted row and a column command     the column command sees the
to it in one cycle                               mark and is dropped (9.3)
Reload written in cycle w and a hard repair      the reload is refused with
taken in cycle w+1                               RPR_STAT bit 1 (13.5)
Corrected read of one word while the slot        counted, not queued (13.4)
writes back another
Untrusted mark and a PRE or PREA in the same     the bank closes with no mark
cycle                                            (13.3)
Own-lookup NRR drop and another bank's drop in   the lower bank is recorded
one cycle                                        first (13.3)
RTAB_CMD clear and a corrected read in one       the read is counted after the
cycle                                            clear (13.6)
Self-test start written in cycle t and an ACT,   the command is executed and the
NRR or slot command arriving in cycle t          start refused (18.1)
Self-test start written in cycle t and a host    the command is dropped with the
command arriving in cycle t+1 or later           slot flag (18.1)
Self-test start and a register repair or         a repair or reload taken by
reload                                           cycle t+1 refuses the start;
                                                 one written in t+1 or later is
                                                 refused (18.1, 18.6)
Self-test start and abort in one BIST_CMD write  the test starts, the abort is
                                                 ignored (18.1)
Self-test start written in cycle t and an abort  the test starts and is aborted
written in cycle t+1                             before its first row (18.1)
Self-test start written in cycle t and a         the test runs with the value
BIST_CTL write in cycle t+1                      before the write, which applies
                                                 to the next test (18.1)
Abort and the end of the march's last row        taken up to 7 cycles after the
                                                 row's PRE reaches the array,
                                                 ignored later if no repair
                                                 follows (18.5)
Abort and the end of the last repair in one      taken, BIST_STAT bit 4 is set
cycle                                            with no repair left (18.5)
Abort and a lost bank of the next row            the untested rows are not
                                                 counted in BIST_SKIP, except a
                                                 skip in the cycle in which the
                                                 abort reaches the test (18.5)
End of a self-test period in cycle e and a host  executed from cycle e+1, exactly
command                                          when BIST_STAT read in its cycle
                                                 shows bit 0 clear (18.5)
BIST_IDX write and a BIST_ENTRY read in one      the read returns the entry of
cycle                                            the old index (18.7)
===============================================  ================================

18 Self-Test and Self-Repair
============================

Software can run a self-test of the array through the block, which writes and
reads every cell of the tested rows with both values, lists the rows that
fail and repairs them with the hard repair entries that remain. The test
runs inside a test period in which the block serves no host command, and it
destroys the data of every row that it tests. It is the block's form of a
memory built-in self-test with post-package repair.

18.1 Start
----------

Writing BIST_CMD bit 0 in register port cycle t requests a start. The start
is decided in cycle t+1 together with the row command that arrived in cycle
t. It is accepted when all of the following hold, and refused otherwise:

* init done (section 10.4);
* every bank is precharged once the row command of cycle t has been applied;
* no slot is open, counting a slot command accepted in an earlier cycle;
* no reload runs (section 13.5) and no repair is busy, and no repair or
  soft-entry release requested through the registers is taken in cycle t+1;
* the row command of cycle t is not an ACT, NRR or slot command that is
  executed;
* no test period runs.

A refused start changes nothing but BIST_STAT bit 5, which reads set from a
read in cycle t+3. An accepted start begins the test period. Every host row
and column command arriving in cycle t+1 or later is dropped with the slot
flag, REF commands included, until the period ends. The row command of cycle
t and every column command of cycle t or earlier are executed as usual. From
a read in cycle t+3 BIST_STAT shows bit 0 set, and bits 1 to 6 and every
count and fail-list entry are cleared. BIST_CTL is taken as it stands in
cycle t+1, so a BIST_CTL write in cycle t or earlier applies to this test and
one in cycle t+1 or later applies to the next test. The march issues its
first array operation only after every command executed before the period
has left the pipeline, at most 16 cycles after cycle t+1.

A write of BIST_CMD with both bit 0 and bit 1 set starts a test and ignores
the abort. The period runs from cycle t+1, so an abort written in cycle t+1
is taken (18.5) and stops the test before it tests any row.

18.2 March
----------

The march walks the banks from 0 to 31. In each bank it tests the logical
rows from 0 upwards, all 131,072 of them, or the first 2^k when BIST_CTL bit
2 is set and k (BIST_CTL bits 7:3) is below 17. It then tests the bank's free
hard spares, the spares i (physical row 0x20000 + i) whose hard entry i is
not valid, from i = 0 upwards. An entry is valid when the fuse load or a
hard repair made it so, whatever a flip in its stored copy in the table
does (section 13.1). A logical row is mapped exactly as an ACT maps
it (section 13), so a repaired row is tested in its spare.

Each row is opened on lane B and closed there with the array's own row
timing. Its ACT is counted on its row like any lane B ACT (section 11.1). The
march then runs three elements over the row's 64 codewords, each element at
one codeword per cycle on the array read and write lanes:

1. write P(c) to every codeword c;
2. read every codeword c, compare it with P(c), and write the inverse of
   P(c) to it after the read;
3. read every codeword c and compare it with the inverse of P(c).

An element starts in the cycle after the last operation of the one before,
while the last writes of that element have yet to land, and every codeword is
still read after its own write. Writes and compares are raw. All 136 bits of
a codeword, check bits included, are written with the pattern, without
check-bit generation, override or injection, and compared bit by bit with
what the array returns. With BIST_CTL bit 1 clear the background P(c) is all
zeros. With it set, bit i of P(c) is r[0] XOR c[0] XOR i[0], where r is the
physical row. A row fails when any compared bit differs. Every cell of a
tested row is thus written with 0 and with 1 and read back after each write,
so a cell stuck at either value always fails its row. When the period ends,
every codeword of every tested row holds the inverse of its background,
except cells that do not hold a value.

The march never opens a row in a bank with pending mitigation work (section
11) and waits for such a bank. Before it opens its next row in a bank whose
refresh credit is above zero, the bank is refreshed (18.6).

A bank that is lost (section 13.3) when one of its rows is due is not
tested. That row and every later row of the bank, logical and spare, are
skipped and counted in BIST_SKIP. A logical row whose own mapping read finds
the bank lost is skipped in the same way. A bank that becomes lost while the
march has a row open in it finishes that row, and its later rows are
skipped.

The march's reads are decoded as usual, and the read check (section 5.6)
runs on them. Their results reach no host port, no capture register, no ECS
count and no log entry. Their writes are skipped by the write check like
other altered writes, enter no forwarding history and leave the log's
written bits unchanged. x8 and x4 test the same way.

18.3 Fail list and counts
-------------------------

A failing logical row is entered once, in the order found, into the next
empty entry of a fail list of 16 entries, with its bank, its logical row and
the state failing. A failing logical row that finds the list full sets the
overflow bit. BIST_FAIL counts every failing logical row, listed or not,
saturating at 65,535. A failing free spare is not listed. It is counted in
BIST_SPFAIL, saturating at 255, and no repair of this test takes its entry.
BIST_STAT bit 3 is set when any row, logical or spare, fails.

The entry states are given below.

=====  ==========  ============================================================
Code   State       Meaning
=====  ==========  ============================================================
0      empty       no row
1      failing     listed, no repair done (repair bit clear, abort, or a
                   repair not reached)
2      repaired    a hard entry now maps the row, bits 27:25 give its index
3      no spare    no free hard entry above the row's own whose spare passed
4      lost        the bank was lost when the repair was due
5      soft        a soft entry maps the row, so its soft spare failed; no
                   fuse is programmed
=====  ==========  ============================================================

18.4 Repair
-----------

When the march has tested its last row (18.5) without an abort and BIST_CTL
bit 0 was set at the start, the listed rows are repaired one after another in
list order, inside the period, with BIST_STAT bit 1 set. For an entry with
bank b and logical row L:

* If bank b is lost, the state becomes lost.
* Otherwise, if a soft entry of bank b maps L, the state becomes soft.
* Otherwise let h be the highest index of a valid hard entry of bank b that
  maps L (none if no entry maps it). The repair takes the lowest index i
  above h whose hard entry is not valid and whose spare was tested in this
  test and passed. If there is none, the state becomes no spare.
* Otherwise entry i is programmed through the fuse port (section 7.2) with
  row L, exactly as a register hard repair, and made valid on the
  acknowledge. The state becomes repaired with index i.

A repair whose word read finds an uncorrectable entry marks the bank lost
(section 13.3) and ends with the state lost, with no fuse programmed. A
repair that ends as lost does not set RPR_STAT bit 1, unlike a refused
register repair, and shows only in its entry and in BIST_UNRPR. BIST_RPR
counts the repaired entries and BIST_UNRPR those that end as no spare, lost
or soft. A repair's entry is in force from its commit as for a register hard
repair, and the errant-address log sees it as one (section 14.5). While a
repair runs, RPR_STAT bit 0 and STATUS bit 3 are set.

18.5 End and abort
------------------

The march has tested its last row in the cycle after it releases the bank of
the last row that it tests, which is 7 cycles after that row's PRE reaches
the array, or in the cycle after the skip of the rows that follow it in lost
banks. The period ends when the march has tested its last row, or an abort
has stopped it, and every repair of 18.4 has ended. From then on no refresh
job and no mitigation step starts, and the jobs already running on lane B,
with the refresh hold after a REF, finish. Then, in cycle e, the period ends:
a read of BIST_STAT in cycle e+1 or later shows bit 0 and bit 1 clear and bit
2 set, and a host command is executed from cycle e+1 on, exactly when a read
of BIST_STAT in the command's own cycle shows bit 0 clear. Every bank is
precharged and free then. Pending mitigation work left over stays in MIT_PEND
with the alert, for the host's RFM and REF as usual.

Writing BIST_CMD bit 1 while the period runs requests an abort, which
reaches the test one cycle after the write. During the march the row in
progress, whose bank has been taken for it, completes all three elements and
closes, no further row is tested and no repair is made. A bank that the
march has asked for and not yet been given, because of its refresh or its
pending mitigation work, is given up within one cycle of the abort, so the
period does not wait for that work. A bank given in the cycle after the abort
reaches the test is released at once with no row tested. The march asks for
the bank of its next row 7 cycles after the PRE of the row before reaches
the array, or later when rows between them are skipped in lost banks. The
bank is given in that cycle unless it needs a refresh or its REF reached the
array in one of the 17 cycles before, it has pending mitigation work, or a
mitigation step starts in that cycle. The row's ACT reaches the array 2
cycles after the bank is given, or later while refreshes or mitigation steps
take lane B first. An abort that
reaches the test after the last row's three elements, up to and including
the cycle in which the march has tested its last row, is taken in the same
way and cancels every repair. The first repair is in progress from the next
cycle. During the repairs the repair in progress ends
as usual and no other starts, so the remaining entries stay failing. BIST_STAT
bit 4 is set in each case. An abort that reaches the test in the cycle in
which the last repair ends (its count in BIST_RPR or BIST_UNRPR reads from
the next cycle) is also taken and sets bit 4, although no repair remains. An
abort that reaches the test later, after the march has tested its last row
when no repair follows, or while no period runs, is ignored.

Rows that the march does not test because of an abort are not counted in
BIST_SKIP. The one exception is a lost bank whose rows are skipped in the
cycle in which the abort reaches the test, and those rows are counted.

Writing BIST_CMD bit 2 outside the period clears BIST_STAT bits 2 to 6, every
count and every fail-list entry. A clear during the period is ignored.

18.6 The block during the period
--------------------------------

The period covers all 32 banks like one slot without an end. The refresh
timer keeps running. A bank whose credit is above zero has its group
refreshed on lane B before the march opens its next row in it and before its
next mitigation step, and a refresh has priority over every other operation
on lane B, so no credit leaves its range. The period sets the refresh flag
only for a bank at +5 whose timer tick falls before the period's first REF of
that bank. Banks with pending work get one mitigation step after another, as
in a REFAB slot. Proactive steps, held NRR requests and ECS chunks wait for
the period's end, so the ECS position and counts do not change, although
automatic ECS keeps earning credit (section 12.1). The table scrub (section
13.4) goes on. Reloads and every register repair command (SPPR_ROW, HPPR_ROW
and RPR_CMD) written in cycle t+1 or later are refused with RPR_STAT bit 1,
as are those written during the period. The register port works as usual, and
registers that change the block's behaviour, such as MIT_THR or the slot
lengths, take effect at once.

The march's ACTs and the mitigation steps count on their rows as in section
11, so a tested row's counter field gains one for the march, and a row that
its ACT makes hot raises the alert and becomes pending work, with the T+8
bound of section 11.4. Untested rows keep their codewords, and every counter
field keeps its value except for the counted activations.

18.7 Registers and reset
------------------------

The self-test registers are listed below. BIST_ENTRY, BIST_FAIL and BIST_SKIP
are latched when their low byte is read (section 8.1). Counts and the list
are live during the period.

===========  ===============================================================
Register     Fields
===========  ===============================================================
BIST_CTL     0 repair, 1 checkerboard background, 2 row limit, 7:3 k
BIST_CMD     0 start, 1 abort, 2 clear (write only)
BIST_STAT    0 running, 1 repairing, 2 done, 3 failed, 4 aborted, 5 refused,
             6 overflow
BIST_IDX     3:0 fail-list entry shown in BIST_ENTRY
BIST_ENTRY   16:0 logical row, 21:17 bank, 24:22 state, 27:25 hard entry
             (repaired only, 0 otherwise)
BIST_FAIL    failing logical rows, saturating at 65,535
BIST_SKIP    rows skipped in lost banks
BIST_RPR     4:0 listed rows repaired
BIST_UNRPR   4:0 listed rows left unrepaired
BIST_SPFAIL  failing free spares, saturating at 255
===========  ===============================================================

A read of BIST_ENTRY in the cycle of a BIST_IDX write returns the entry of
the old index. Reset ends the test period at once and returns every self-test
register, count and entry to 0. The array keeps what the march has written
so far, and a row that the march had open is left as the array leaves an
open row at reset. A repair whose fuse program was acknowledged before the
reset is in the fuses and is loaded with them, and one that was not has no
effect. After reset the block starts as after any reset: the register port
accepts an access in the first cycle, and row commands are refused with the
init flag until init done (section 2).

18.8 Throughput
---------------

A full-die self-test without repairs, 131,080 rows in each of 32 banks with
no spare in use, takes at most 2^30 cycles (2.7 s at 400 MHz), 256 cycles a
row on average, with the alert quiet and the refresh of the period included.
