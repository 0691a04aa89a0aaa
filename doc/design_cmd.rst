===============================================
Ulysses-ODECC Command Front End and Registers
===============================================

1 Command Front End
===================

``uod_cmd`` registers both host lanes in cycle 0, checks them in cycle 1 and
drives the accepted commands on the dispatch buses in cycle 2. Each lane can
carry one command per cycle, so the block takes one row command and one
column command in the same cycle. The bank index is bg*4+ba. The unit also
captures the organization strap and decodes the host column into a codeword
index and a half (section 1.7), and refuses the commands that would use a
hard-repair table that can no longer be trusted (section 1.8).

1.1 Dispatch
------------

The dispatch buses below are registered. A dropped command never appears on
any of them, and the row lane drives at most one of the row and slot buses in
a cycle.

==================  =============================  ===================================
Bus                 Commands                       Fields
==================  =============================  ===================================
``cmd_row_*_p2``    ACT, PRE, PREA                 ``UOD_AOP_*`` opcode, bank, row
``cmd_slot_*_p2``   REFAB, REFSB, RFM, ECSM        ``UOD_SLOT_*`` opcode, bank
``cmd_col_*_p2``    RD, WR, WRM                    opcode, bank, open row, codeword,
                                                   half
==================  =============================  ===================================

The column bus carries the host opcode in both organizations. The slot bank is
the command's bank for RFM, ba for REFSB and 0 for REFAB and ECSM. The bank of
a PREA and the row of a PRE or PREA carry the host's fields and have no
meaning. The row on the column bus is the logical row that the bank had open
when the column command was checked. The reserved opcodes (row lane 7, column
lane 3) are ignored and set no flag.

1.2 Bank state
--------------

Each of the 32 banks has an open flag and the logical row of its last ACT.
An accepted ACT opens its bank, an accepted PRE closes it and an accepted
PREA closes every bank, all at the end of the check cycle. ``cmd_open_banks``
is the open-flag vector and therefore shows a command from its cycle 2 on.
Each bank also has an untrusted mark, which section 1.8 describes. The mark
exists only while its bank is open.

When both lanes carry a command in one cycle, the column command is ordered
first. It is checked against the bank state from before the row command,
and the row command sees a RD as an earlier command with a gap of 0 in its
spacing checks. An executed WR or WRM beside a PRE of its bank, or beside a
PREA, drops the row command (section 1.11).

1.3 Spacing
-----------

The gap between two commands is the difference of their arrival cycles. Only
executed commands are earlier commands of a rule, because a dropped command
has no effect. A command is checked for spacing only if it is executed, and a
gap smaller than the effective minimum sets the spacing flag. The effective
minimum is the larger of the programmed value and its floor (section 2.3).
The rules below are checked.

===========  ======================================  ======================================
Minimum      Earlier executed command                Later command
===========  ======================================  ======================================
tRCD         ACT to bank b                           RD, WR or WRM to b
tRP          PRE to b, or any PREA                   ACT to b, slot command covering b
tRAS         ACT to b                                PRE to b, PREA while b is open
tRC          ACT to b                                ACT to b
tRRD_S       ACT in another bank group               ACT
tRRD_L       ACT to another bank of the same group   ACT
tFAW         fourth previous ACT                     ACT
tCCD_S       RD (write) in another bank group        RD (write)
tCCD_L       RD in the same bank group               RD
tCCD_L_WR    WR or WRM in the same bank group        WR
tCCD_M       WR or WRM in the same bank group        WRM
tWTR_S       WR or WRM in another bank group         RD
tWTR_L       WR or WRM in the same bank group        RD
tRTW         RD in any bank group                    WR or WRM
tWR          WR or WRM to b                          PRE to b, PREA while b is open
tRTP         RD to b                                 PRE to b, PREA while b is open
===========  ======================================  ======================================

A PREA counts for tRP in every bank, including banks that were already
closed. A REFSB is checked for tRP on each of its 8 banks, and REFAB and ECSM
on all 32. Slot commands take part in no other rule. The elapsed-cycle
counters saturate at 255, so a gap of 255 or more meets every minimum. The
commands of lane B are not host commands and take part in no rule.

1.4 Dropped commands
--------------------

A command is dropped for the first condition in the table that it meets, and
sets the flag of that condition only. A row command that meets none of them
is executed, and so is a column command.

=====  ====================================================  ========  ==============
Order  Condition                                             Flag      Lane
=====  ====================================================  ========  ==============
1      ``row_init_done`` or ``ref_init_done`` low in the     init      row
       command's cycle 0
2      a covered bank busy (section 1.5), or a self-test     slot      row, column
       period running (section 1.9)
3      ACT, RFM or NRR to an open bank, REFAB or ECSM with   state     row
       any bank open, REFSB with a covered bank open
4      PRE or PREA under the write floor, or slot command    state     row
       under the PRE floor (section 1.11)
5      PRE to a closed bank                                  none      row
6      RD, WR or WRM to a closed bank, or a column command   state     column
       under the tRCD floor (section 1.10)
7      ACT or NRR to a bank whose ``row_rtab_refuse`` bit    table     row
       is set in the command's cycle 1
8      RD, WR or WRM to a bank with an untrusted open row    table     column
       (section 1.8)
=====  ====================================================  ========  ==============

The init levels are registered with the command, so a row command on the
lane in the cycle before STATUS shows init done is dropped and one in that
cycle is executed. Releases up to 1.5 took the levels in cycle 1 and
executed a row command that arrived one cycle before init done.

The covered banks are the command's own bank for ACT, PRE, RFM, NRR and the
column commands, bank ba of every bank group for REFSB, and all 32 banks for PREA,
REFAB and ECSM. A column command to a bank that is busy is therefore flagged
as slot even though the bank is also closed. Column commands are not refused
for initialization, but every bank is closed until the first ACT is accepted,
so they are dropped with the state flag.

1.5 Slot busy
-------------

A slot command that arrives in cycle s with effective length L is dispatched
in cycle s+2. ``ref_busy`` is high for its banks from cycle s+3 to cycle s+L.
``uod_cmd`` covers the check cycle s+2 itself from its own slot dispatch, so
a host command to a covered bank is dropped when it arrives in cycles s+1 to
s+L-1 and accepted from cycle s+L. A bank that ``ref_busy`` shows busy for
any other reason is treated the same way.

1.6 Violation flags
-------------------

There is one sticky flag per class, with the class numbers of the register
map. The lane classes (spacing, state, slot, init, table) are set by the
check of cycle 1 and show in cycle 2. The back-off and refresh classes are set by the
event pulses ``mit_bo_viol_valid`` and ``ref_ref_viol_valid`` and show one
cycle after the pulse.

A write of VIOL produces the clear pulse ``reg_viol_clr`` in the next cycle,
and the flags clear at the end of that cycle, so a read two cycles after the
write sees the result. A flag that is set in the cycle of its clear pulse
stays set.

The first-violation latch holds a class and a bank. It takes a new value in
a cycle with a violation in which every flag is clear or being cleared. Of
several violations in that cycle it takes the lowest class, and the row lane
before the column lane on equal classes. The table class (6) is the only lane
class above the event classes, so a back-off or refresh event in the cycle of
a table drop is latched ahead of it. The latch is valid exactly while any
flag is set, and it reads 0 once every flag is clear. The reported bank is
given below.

==========================  ====================================================
Violation                   Bank
==========================  ====================================================
column command              its bank
ACT, PRE, RFM, NRR          its bank
PREA, REFAB, REFSB, ECSM    lowest busy bank (slot), lowest open covered bank
                            or else lowest covered bank under a floor (state),
                            lowest covered bank with a spacing fault, or
                            lowest covered bank (init)
back-off, refresh event     bank of the event
==========================  ====================================================

1.7 Organization and column decode
----------------------------------

The strap ``org_x4`` selects the x8 (low) or x4 (high) organization. The
unit samples it at the first rising clock edge at which its reset input is
high, which ends the first cycle after reset, and holds the sampled value on
``cmd_org_x4`` until the next reset. A change of the pin at any other time has
no effect. ``cmd_org_x4`` is 0 (x8) during reset and in the first cycle after
it. At the top level the reset input is the synchronized reset, and column
commands reach an open bank only after initialization, many cycles later, so
every column command is decoded with the captured value.

The host column field ``host_col_col`` has 7 bits. In cycle 1 it is split
into the codeword index ``cmd_col_col_p2`` and the half ``cmd_col_half_p2``
as the table below shows.

============  ========================  =================================
Organization  ``cmd_col_col_p2``        ``cmd_col_half_p2``
============  ========================  =================================
x8            ``host_col_col[5:0]``     0
x4            ``host_col_col[6:1]``     ``host_col_col[0]`` (0 for data
                                        bits 63:0, 1 for bits 127:64)
============  ========================  =================================

Bit 6 is ignored in x8. The opcode is not changed by the organization, so
the spacing rules of section 1.3 and the drop rules of section 1.4 apply to
the host opcode in both organizations. An x4 WR is spaced as a WR, although
the datapath runs it as a masked write.

1.8 Hard-table refusal and untrusted rows
-----------------------------------------

``uod_row`` tells the unit which banks cannot take a new mapping and which
open row was mapped from a table word with an uncorrectable entry. The
inputs are listed below.

============================  ===================================================
Input                         Meaning
============================  ===================================================
``row_rtab_refuse[31:0]``     bank b refuses ACT and NRR (bank lost, or a reload
                              running), registered, used in the command's cycle 1
``row_rtab_untrust_valid``    the host ACT whose own lookup found an
                              uncorrectable entry is in its cycle 4 (pulse)
``row_rtab_untrust_bank``     bank of that ACT
============================  ===================================================

A refused ACT or NRR is a dropped command. It opens no bank and no slot, is
not dispatched, and is no earlier command of any spacing rule. PRE, PREA and
the slot commands are never refused, so an open row can always be closed and
refresh goes on in a lost bank.

The untrusted mark of a bank is set by the untrust pulse and cleared when the
bank closes. The pulse is used in the cycle in which it arrives, so a column
command whose cycle 1 is the ACT's cycle 4 (a gap of 3 after the ACT) is
already dropped. Column commands at gaps 1 and 2 are executed and break the
tRCD floor of 3, which sets the spacing flag. From the cycle after the pulse
the mark is held in a flop and drops every RD, WR and WRM to the bank with
the table flag, and a dropped RD gives no read data.

The mark register takes the pulse and the old mark, masked with the open
flags that the row lane leaves at the end of the cycle. The rules that
follow from this are listed below.

=============================================  ===================================
Case                                           Outcome
=============================================  ===================================
PRE of the bank or PREA                        mark cleared with the open flag
Column command in the cycle of that PRE        sees the mark and is dropped, as
                                               it sees the bank state before the
                                               row command
PRE or PREA whose cycle 1 is the pulse cycle   the bank closes and keeps no mark,
                                               and a column command of that
                                               cycle is dropped
Pulse for a bank that is closed                no mark
Pulse for a bank that was closed and opened    the new row is marked
again by a later ACT before the pulse
Reset                                          every mark cleared
=============================================  ===================================

The PRE in the pulse cycle arrives 3 cycles after the ACT and breaks tRAS,
so the spacing flag is also set. The last case needs a PRE at a gap of 1 and
an ACT at a gap of 2 after the detecting ACT, which break tRAS, tRP and tRC.
The second ACT reads the same table word, which still holds the
uncorrectable entry, so its own lookup would mark the row two cycles later
in any case.

1.9 Self-test start and period
------------------------------

A BIST_CMD start written in register cycle t reaches ``uod_cmd`` as the
``reg_bist_start`` pulse in cycle t+1, which is the check cycle of the row
command that arrived in cycle t. The start is decided in that cycle and the
result is driven as a registered pulse in cycle t+2. It is accepted when every
condition below holds, and refused otherwise.

=====================================  ================================================
Condition                              Signals in cycle t+1
=====================================  ================================================
init done                              ``row_init_done`` and ``ref_init_done``
every bank precharged                  open map after the row command of cycle t
no slot open                           ``ref_busy`` and the slot dispatched in t+1
no reload and no repair                ``row_rtab_reloading``, ``row_rpr_busy`` and
                                       ``row_rpr_take`` low
row command of cycle t                 not an executed ACT, NRR or slot command
no period running                      period flag clear
=====================================  ================================================

The outputs are listed below.

======================  ===========  =================================================
Output                  Cycle        Meaning
======================  ===========  =================================================
``cmd_bist_go``         t+2          start accepted
``cmd_bist_refused``    t+2          start refused
======================  ===========  =================================================

An accepted start sets the period flag at the end of cycle t+1. While the flag
is set, every host row and column command is dropped with the slot flag, as if
all 32 banks were busy, so a dropped RD gives no ``rvalid`` and a PRE to a
closed bank also sets the slot flag. The first command dropped this way arrives
in cycle t+1. ``bist_end`` in cycle x is registered once and clears the flag
at the end of cycle x+1, so a command arriving in cycle x is dropped and one
arriving in x+1 is executed, which matches the BIST_STAT bit 0 seen by a read
in the command's own cycle.

A reload written in cycle t reaches ``uod_row`` in t+1 and shows on
``row_rtab_reloading`` only from t+2. The decision sees it only if
``uod_row`` includes the reload it takes in ``row_rpr_take``.

1.10 tRCD floor
---------------

``uod_cmd_spacing`` exports ``cmd_col_rcd_floor_p1``, which is high when the
last accepted ACT to the column command's bank was checked one or two cycles
before, so its cycle 0 was 1 or 2 cycles before the column command's. A RD, a
WRM, or in x4 a WR under the floor is dropped with the state flag, after the
slot check and before the untrusted-row check, because its array read in
cycle 2 would reach lane A no later than the ACT. An x8 WR is executed and
sets the spacing flag through tRCD, whose floor is 3. A dropped command does
not update the spacing counters.

1.11 PRE and slot floors
------------------------

A PRE or PREA reaches lane A in its cycle 4. The counter write-back of a
host ACT and the codeword write of a WR or WRM reach the array in their own
cycle 6, and the array takes writes before the row operation of the same
cycle. A PRE whose cycle 0 is 1 cycle after the ACT of its bank, or 0 or 1
cycles after an executed WR or WRM to it (x8 and x4 alike), would close the
row before that write, so it is dropped with the state flag and the bank
stays open. A PREA is dropped when any bank is in such a window. At a gap of
2 the PRE meets the write in the array's cycle and is executed.

A slot command is dropped with the state flag when its cycle 0 is 1 cycle
after an executed PRE to a bank that it covers, or after an executed PREA.
The first lane B ACT of a slot that arrives in cycle s is in cycle s+9 at the
earliest (the go in s+4, then 3 cycles of step setup or the ECS map lookup,
and the registered grant), and a REF is in s+5 at the earliest. A PRE at a
gap of 2 is on lane A in s+2, 7 cycles ahead of that ACT, which is the
array's PRE-to-ACT time, and never in the cycle of a REF. A PRE to a closed
bank is not executed and opens no window.

``uod_cmd_spacing`` keeps the two registers below, written at the end of
every check cycle from the executed commands of that cycle. The decision in
cycle 1 uses them, the row command's covered banks and the column command
of the same cycle, whose acceptance it waits for.

=================  ==========================================================
Register           Bank b set when
=================  ==========================================================
``cmd_due_banks``  an ACT to b or a WR or WRM to b was executed in the last
                   check cycle
``cmd_pre_banks``  a PRE to b or any PREA was executed in the last check
                   cycle
=================  ==========================================================

A PRE is dropped when its bank is set in ``cmd_due_banks`` or the column
command of its cycle is an executed write to it, and a PREA when any bank
is. A slot command is dropped when a covered bank is set in
``cmd_pre_banks``. The first-violation bank is the lowest such bank, except
that a slot command that also covers an open bank names the lowest open
covered bank. A dropped command updates neither register, sets no spacing
flag and opens no slot, so the self-test start decision, the NRR lookup,
the untrusted-row mark and the dispatch buses see it as never sent.

2 Register File
===============

``uod_reg`` holds every configuration register and serves the register port.

2.1 Access
----------

An access takes one cycle with ``reg_req`` high, and one access can be made
in every cycle from the first cycle after reset. A read returns the state at
the start of its cycle on ``reg_rdata`` in the next cycle, with
``reg_rvalid`` high in that cycle only. ``reg_rdata`` is 0 in every cycle
without ``reg_rvalid``. A write takes effect at the end of its cycle, and a
command pulse that it causes is high in the next cycle only. An undefined
address reads 0 and ignores writes, and unused bits read 0.

2.2 Multi-byte registers
------------------------

A writable multi-byte register has its own staging bytes. A write to a byte
below the top byte stores it in the staging byte, and a write to the top byte
commits the staging bytes and the top byte together. The staging bytes keep
their value after a commit and are reset to the low bytes of the register's
reset value, so a write of the top byte alone changes only the top byte of an
otherwise unwritten register. A read returns the committed value, never a
staged byte.

A read-only multi-byte register has its own latch, reset to 0. A read of its
low byte returns the live low byte and loads the latch with the whole live
value, and a read of any other byte returns the latch. A hardware update in
the cycle of the low-byte read reaches neither the read nor the latch. ECS_POS
reads in the same way, and a write to it is staged and committed as above, the
commit giving the ``reg_ecs_preset`` pulse with the committed value on
``reg_ecs_preset_pos``.

2.3 Effective values
--------------------

The timing minima and slot lengths are clamped to their floors, and ECS_HOURS
to the range 12 to 48, when they are written. The clamped value goes to the
units from the cycle after the write, and a read returns the programmed value.

2.4 Hardware updates and writes
-------------------------------

ECC_CTL bit 2 is cleared by hardware at the end of a cycle with
``enc_inj_done`` high, unless ECC_CTL is written in that cycle, in which case
the written value is kept. The write-1-to-clear bits of VIOL, MIT_STAT and
RPR_STAT are held in their units, which apply the clear pulse at the end of
the cycle after the write. A bit that is set in the cycle of its clear pulse
must stay set.

2.5 Status
----------

STATUS bit 4 shows ``cmd_org_x4`` and ignores writes. Because a read returns
the state at the start of its cycle, a read in the first cycle after reset
returns 0 in this bit, and a read from the second cycle on returns the
captured organization.

2.6 Command pulses
------------------

The writes below produce a one-cycle pulse in the cycle after the write.

===================================  ========================  ==================
Write                                Pulse                     Unit
===================================  ========================  ==================
VIOL, bits 6:0                       ``reg_viol_clr``          ``uod_cmd``
MIT_STAT bit 0                       ``reg_mit_ovf_clr``       ``uod_mit``
MIT_CMD bit 0                        ``reg_mit_cnt_clr``       ``uod_mit``,
                                                               ``uod_act``
ECS_CMD bit 0                        ``reg_trn_clear``         ``uod_trn``
ECS_POS top byte                     ``reg_ecs_preset``        ``uod_ecs``
SPPR_ROW top byte                    ``reg_sppr_req``          ``uod_row``
HPPR_ROW top byte                    ``reg_hppr_req``          ``uod_row``
RPR_CMD bit 0                        ``reg_sppr_clr``          ``uod_row``
RPR_STAT bit 1                       ``reg_rpr_err_clr``       ``uod_row``
RTAB_CMD bit 0                       ``reg_rtab_reload``       ``uod_row``
RTAB_CMD bit 1                       ``reg_rtab_clear``        ``uod_row``
===================================  ========================  ==================

2.7 Temperature registers
-------------------------

TEMP_CTL and TEMP_SCALE0 to TEMP_SCALE7 are held in the register group
``uod_reg_temp`` and go to ``uod_temp`` as the levels below, from the cycle
after the write. MIT_THR, MIT_PTHR and MIT_CTL also go to ``uod_temp``, which
derives the thresholds in force that ``uod_mit`` and ``uod_act`` use.

======================  ===========================================================
Output                  Register
======================  ===========================================================
``reg_temp_force``      TEMP_CTL bit 7
``reg_temp_range``      TEMP_CTL bits 2:0
``reg_temp_scale``      TEMP_SCALEi bits 3:0 in bits 4i+3:4i, reset 15 each
======================  ===========================================================

TEMP_STAT is assembled from ``temp_range_acc``, ``temp_rise_wait``,
``temp_range_use``, ``temp_t_eff`` and ``temp_pro_thr`` and read through a
latch like every read-only multi-byte register (section 2.2). The latch holds
bits 34:8, and bits 7, 23:19 and 39:35 read 0.

2.8 Hard-table registers
------------------------

The RTAB registers are held in the register group ``uod_reg_rtab``. RTAB_CTL
bit 0 goes to ``uod_row`` as the level ``reg_rtab_scrub_en`` from the cycle
after the write and resets to 1. The other registers read the status inputs
below, which ``uod_row`` drives from flops. The corrected-read count and its
sticky bit are cleared in ``uod_row`` by the ``reg_rtab_clear`` pulse.

===========  ==========  ============================================================
Register     Bits        Input
===========  ==========  ============================================================
RTAB_STAT    0           ``row_rtab_ce_seen``
RTAB_STAT    1           ``row_rtab_reloading``
RTAB_STAT    2           OR of ``row_rtab_lost``
RTAB_STAT    3           ``row_rtab_wb_pend``
RTAB_CECNT   7:0         ``row_rtab_ce_cnt``
RTAB_FLOST   7, 4:0      ``row_rtab_first_valid``, ``row_rtab_first_bank``
RTAB_LOST    31:0        ``row_rtab_lost``, latched on the low-byte read (section 2.2)
===========  ==========  ============================================================

RTAB_STAT bit 2 and RTAB_LOST show the lost vector without the reload, so a
reload reads as bit 1 of RTAB_STAT alone.

2.9 Self-test registers
-----------------------

The BIST registers are held in the register group ``uod_reg_bist``. BIST_CTL
drives ``reg_bist_repair``, ``reg_bist_checker``, ``reg_bist_limit`` and
``reg_bist_k`` as levels, and BIST_IDX drives ``reg_bist_idx``. A write of
BIST_CMD drives the pulses ``reg_bist_start``, ``reg_bist_abort`` and
``reg_bist_clear`` in the next cycle. A write with both the start and the
abort bit set drives the start alone. The read-only registers read the inputs
below from ``uod_bist``.

===========  ==========  ============================================================
Register     Bits        Input
===========  ==========  ============================================================
BIST_STAT    6:0         ``bist_stat``
BIST_ENTRY   27:0        ``bist_entry``, latched on the low-byte read
BIST_FAIL    15:0        ``bist_fail_cnt``, latched on the low-byte read
BIST_SKIP    23:0        ``bist_skip_cnt``, latched on the low-byte read
BIST_RPR     4:0         ``bist_rpr_cnt``
BIST_UNRPR   4:0         ``bist_unrpr_cnt``
BIST_SPFAIL  7:0         ``bist_spfail_cnt``
===========  ==========  ============================================================

``bist_entry`` follows ``reg_bist_idx`` without a register, and the index
changes at the end of its write cycle. A BIST_ENTRY read therefore shows the
new entry from the cycle after the BIST_IDX write. BIST_STAT bit 7 and
BIST_ENTRY bits 31:28 read 0 whatever ``uod_bist`` drives.

3 Verification
==============

The unit testbench ``uod_cmd_tb`` (file list ``dv/unit/uod_cmd_tb.f``) drives
both lanes and the register port of ``uod_cmd`` and ``uod_reg`` together, with
stand-ins for the slot busy vector, the initialization levels, the violation
events and every status input. A bench model written from this document
predicts every dispatch, flag, latch, configuration output, pulse, read value
and the captured organization, and the bench compares them in every cycle. The
random traffic also moves the strap pin, which must have no effect. The fault
pulses of the write and read checks fire at random in every test but
``checks``, at ``+chk_rate`` per mille each (default 20), with bursts of 50 to
400 cycles that start with chance ``+chk_burst`` per 10,000 cycles (default
10) and saturate the failed-check count. The test names below can be passed
with ``+UOD_TEST``, and the default runs all of them. The bound checkers
``uod_cmd_sva`` and ``uod_reg_sva`` run in the same simulation.

Besides the dispatch rules, ``uod_cmd_sva`` asserts that the captured
organization is x8 in the first cycle after reset, equals the pin of that
cycle from the next cycle on and then holds until the next reset, that the
half is 0 in x8, and that the codeword index and half of every column
dispatch come from the column bits of the table in section 1.7. Its cover
point ``c_org_pin_moved`` counts cycles in which the pin differs from the
captured value. ``uod_reg_sva`` asserts that STATUS bit 4 returns the
captured organization of the read cycle.

From the dispatch buses, which keep the order of the array lanes,
``uod_cmd_sva`` also asserts that no PRE or PREA is dispatched beside a WR or
WRM to a bank it closes or one cycle after an ACT, WR or WRM to such a bank,
and that no slot command is dispatched one cycle after a PRE or PREA of a
bank it covers. Its cover points ``c_pre_write_gap2`` and ``c_slot_pre_gap2``
count the executed cases at a gap of 2.

The hard-table inputs are stand-ins too. The random traffic sets refuse bits
of single banks and of all banks, and sends untrust pulses, three in four to
banks that the traffic opens and closes, and the model predicts every drop
and mark from them. ``uod_cmd_sva`` rebuilds the untrusted map from the
pulses and the open-bank vector and asserts that it equals the unit's mark
register, that no mark sits on a closed bank, that no column command is
dispatched to a bank that was untrusted in its check cycle, and that no ACT
or NRR is dispatched to a bank whose refuse bit was set in its check cycle.
``uod_reg_sva`` asserts the RTAB_CMD pulses, the scrub enable against the
last RTAB_CTL write, every RTAB read value, the RTAB_LOST latch and that the
addresses around the group read 0. The formal harness of ``uod_cmd`` keeps
the three inputs free and proves the column and refusal properties for one
tagged bank.

The temperature inputs of ``uod_reg`` are stand-ins that take random values
with the other status inputs, and the model reads TEMP_STAT from them. The
registers test covers TEMP_CTL, the TEMP_SCALE registers and the TEMP_STAT
latch with the other registers, and the random traffic reads them.
``uod_reg_sva`` asserts the TEMP_CTL and TEMP_SCALE outputs against the last
write, their read values, the TEMP_STAT low byte and latch, and that the
undefined addresses around them read 0.

=============  ==============================================================
Test           Content
=============  ==============================================================
registers      reset value and access type of every address, staging,
               latches with updates in the read cycle, the ECC_CTL arm bit
               against a write, back-to-back accesses
spacing        every rule at its minimum and one cycle early, PREA, slot
               commands after PRE, a PRE with a RD in one cycle
drops          every drop rule, slot cover at s+1, s+L-1 and s+L, busy
               banks, initialization, reserved opcodes
flags          first-violation order, clear against set, re-arming
reset          reset in mid-traffic, then a register access and a command on
               each lane in the first cycle after reset, with the strap
               alternating between resets
strap          STATUS bit 4 in the first cycle after reset and later, a strap
               level that differs during reset and moves after the capture,
               the codeword and half of chosen columns in both organizations,
               tCCD_L_WR and tCCD_M for x4 writes, 10,000 cycles of random
               traffic in x4
checks         CHK_FAULT for one and two pulses, a read and a clear in the
               cycle of a pulse, the count latch, two pulses at counts 100,
               252, 253, 254 and 255, saturation in a burst, CHK_TEST and
               CHK_TPOS readback and outputs, reset with pulses held
rtab           ACT and NRR to a refused bank (no dispatch, no open bank, no
               slot, no spacing effect), init, slot and state ahead of
               table, PRE, PREA and slots in refused banks, RD, WR and WRM
               at gaps 1 to 6 after the detecting ACT, PRE and PREA clearing
               the mark, a column command in the cycle of the PRE, a PRE in
               the pulse cycle, a pulse on a closed bank, column slot and
               state drops ahead of table, the first-violation latch
               against spacing, state, back-off and refresh, the VIOL bit 6
               clear, and reset
rcd_floor      RD, WR and WRM at gaps 1 to 3 after an ACT in x8, WR and RD
               in x4, a clean RD at gap 3 with tRCD at its floor, a dropped
               RD not counted for tRTW, the slot flag ahead of the floor
pre_floor      PRE and PREA at gaps 1 and 2 after an ACT, and at gaps 0 to 2
               after a WR, a WRM and an x4 WR, a PREA owed by two banks with
               a lower open bank, a PRE beside a WRM dropped under the tRCD
               floor, RFM, NRR, REFSB, REFAB and ECSM at gaps 1 and 2 after
               a PRE and a PREA, a REFSB that misses the bank, a PRE to a
               closed bank, the open-bank check and the state flag ahead of
               the table
bist           start refused with a bank open, with an ACT, REFAB or NRR in
               its own cycle, inside a slot, with a repair busy or taken in
               t+1, during a reload, during the period and before init done,
               accepted with the PRE of the last open bank, host commands
               dropped during the period, the end cycle and the one after,
               BIST_ENTRY after a BIST_IDX write and the entry and skip
               latches
random         40,000 cycles of random traffic on both lanes and the port
=============  ==============================================================
