=====================================
Ulysses-ODECC Microarchitecture
=====================================

1 Conventions
=============

The block runs on one clock (``clk``, 400 MHz) with one active-low reset,
asserted asynchronously and released through the synchronizer wrapper
``uod_rst_sync``. Every unit receives the synchronized reset ``rst_sync_n``.

Cycle numbers in this document count from the cycle in which a host command
is present on its lane at the top-level port (cycle 0). A signal with the
suffix ``_pN`` carries a command in its cycle N. All inter-unit signals are
driven from flops unless the table marks them combinational.

Codeword bits are data ``[127:0]`` and check bits ``[135:128]``. A physical
row address has 18 bits. Bit 17 selects the spare region, whose row index
(0 to 11) sits in bits 3:0. The per-row counter field holds the count in
bits 10:0 and even parity over all 12 bits in bit 11, so an all-zero field
is valid.

The block serves an x8 or an x4 die, selected by the strap ``org_x4``.
``uod_cmd`` loads the pin into a flop on the first clock edge after
``rst_sync_n`` rises and holds it until the next reset, and the flop resets
to x8. Its output ``cmd_org_x4`` is a level for the rest of the block. No
column command can reach a unit before init done, so no unit sees the
organization change under a command. Section 4 lists what the x4
organization changed.

2 Pipeline offsets
==================

The fixed offsets below are held in the pipeline include file and are the
same for every command of a kind.

==========================================  ======  =========================
Event                                       Cycle   Include name
==========================================  ======  =========================
Host command on its lane                    0
Command checked in ``uod_cmd``              1
Dispatch to ``uod_row``, ``uod_rmw``,       2       (``_p2`` signals)
``uod_ref``
Array read issued (RD, WRM, x4 WR)          2       ``UOD_COL_RD_OFS``
Array read data                             3       ``UOD_ARL``
Write data and mask at the port             4       ``UOD_WL``
Read data at the port                       5       ``UOD_RL``
Merge and check bits (WR, WRM)              5
Array write issued (WR, WRM)                6       ``UOD_COL_WR_OFS``
ACT, PRE or PREA on array lane A            4       ``UOD_ROWA_OFS``
Counter field returned (either lane)        ACT+1   ``UOD_CNT_RL``
Counter field written back (either lane)    ACT+2   ``UOD_CNT_WB_OFS``
==========================================  ======  =========================

3 Internal interfaces
=====================

The top level ``uod_top`` holds only instances and nets. The tables below
give the meaning and timing of every net between units. Widths are those of
the nets in ``uod_top``.

3.1 Command dispatch (uod_cmd)
------------------------------

``uod_cmd`` registers both host lanes in cycle 0, checks the commands in
cycle 1 against the bank state, the busy vector, the spacing minima and the
initialization state, and presents accepted commands in cycle 2. A dropped
command never appears on a dispatch bus.

=====================  ==========  ==================================================
Net                    To          Meaning
=====================  ==========  ==================================================
cmd_row_valid_p2       uod_row     host ACT, PRE or PREA accepted
cmd_row_op_p2          uod_row     array opcode (``UOD_AOP_ACT``, ``_PRE``, ``_PREA``)
cmd_row_bank_p2        uod_row     bank index bg*4+ba
cmd_row_row_p2         uod_row     logical row (ACT)
cmd_slot_valid_p2      uod_ref     REFAB, REFSB, RFM or ECSM accepted
cmd_slot_op_p2         uod_ref     ``UOD_SLOT_*``
cmd_slot_bank_p2       uod_ref     RFM: bank; REFSB: bank with bg 0 (covers ba in
                                   every bank group); others: 0
cmd_col_valid_p2       uod_rmw     RD, WR or WRM accepted
cmd_col_op_p2          uod_rmw     ``UOD_COP_*``
cmd_col_bank_p2        uod_rmw     bank index
cmd_col_row_p2         uod_rmw     open logical row of that bank (codeword tag)
cmd_col_col_p2         uod_rmw     codeword index (``col[5:0]`` in x8,
                                   ``col[6:1]`` in x4)
cmd_col_half_p2        uod_rmw     addressed half (``col[0]`` in x4, 0 in x8)
cmd_org_x4             uod_rmw,    captured organization (level)
                       uod_dec,
                       uod_reg
cmd_open_banks         uod_reg     open-bank bit map
cmd_viol_*             uod_reg     sticky flags by class, first violation latch
=====================  ==========  ==================================================

``reg_viol_clr`` is a one-cycle write-1-to-clear pulse per class. A flag
being set in the same cycle stays set. The first-violation latch holds the
class and bank of the first violation seen while every flag was clear, and
re-arms once every flag is clear again. When several violations occur in one
cycle the lowest class index is latched, and the row lane before the column
lane.

``mit_bo_viol_valid`` and ``ref_ref_viol_valid`` are one-cycle event pulses
with a bank, which ``uod_cmd`` records in the back-off and refresh classes.

Slot busy. For a slot command arriving in cycle s with length L, ``ref_busy``
is high for every covered bank from cycle s+3 to cycle s+L. ``uod_cmd``
covers check cycle s+2 itself from ``cmd_slot_*_p2``. A host command to a
covered bank arriving in cycles s+1 to s+L-1 is therefore a slot violation,
and one arriving in cycle s+L is accepted.

Row commands are refused with the init class until both ``row_init_done``
(fuse load finished) and ``ref_init_done`` (counter initialization finished)
are high in the command's cycle 0. Column commands need an open bank, so they are refused with the
state class during that time.

Hard-table state. ``row_rtab_refuse`` is a registered bank vector from
``uod_row`` that ``uod_cmd`` applies to ACT and NRR in their cycle 1, after
the init, slot and state checks, with the table class. The pulse
``row_rtab_untrust_valid`` with ``row_rtab_untrust_bank`` comes in cycle 4
of an ACT whose lookup found an uncorrectable entry. ``uod_cmd`` uses it in
the column check of the same cycle and then holds it as the bank's untrusted
mark until the bank closes, and drops RD, WR and WRM to a marked bank with
the table class.

3.2 Row mapping and lane A (uod_row)
------------------------------------

``uod_row`` maps the logical row of a host ACT through the bank's soft and
hard repair entries and drives array lane A in cycle 4. PRE and PREA pass
through with the same offset, so lane A keeps the host's order. Lane A
carries host operations only.

=======================  ==========  ================================================
Net                      Dir         Meaning
=======================  ==========  ================================================
arr_a_*                  port        lane A, cycle 4
row_init_done            out         fuse load finished (level)
ecs_map_req/bank/row     in          ECS mapping request, held until answered
row_ecs_map_valid/prow   out         one-cycle answer with the physical row
mit_nbr_prow             in          aggressor physical row (combinational)
row_nbr_prow_m2..p2      out         rows at -2, -1, +1, +2 in the same region,
                                     combinational
row_nbr_valid            out         bit 0: -2, bit 1: -1, bit 2: +1, bit 3: +2;
                                     low where the neighbour falls outside the
                                     region (no wrap)
reg_sppr_req/row         in          soft repair of ``reg_rpr_bank`` (pulse)
reg_hppr_req/row         in          hard repair of ``reg_rpr_bank`` (pulse)
reg_sppr_clr             in          release the soft entries of ``reg_rpr_bank``
row_rpr_busy/err         out         program in progress, sticky error
row_soft_used/hard_used  out         entry valid bits of ``reg_rpr_bank``
row_ram_*                out/in      hard table, one 192-bit word per bank (8
                                     entries of 24 bits with their check bits)
row_rtab_refuse          out         banks that refuse ACT and NRR, to ``uod_cmd``
row_rtab_untrust_*       out         untrusted ACT in its cycle 4 (pulse, bank),
                                     to ``uod_cmd``
row_nrr_lost_p4          out         beside ``row_nrr_valid_p4``: the NRR's row is
                                     dropped, to ``uod_mit``
row_ecs_map_served       out         beside ``row_ecs_map_valid``: 1 served, 0 not
                                     served, to ``uod_ecs``
row_rtab_block_ecs       out         a bank is lost or a reload runs, to ``uod_ecs``
reg_rtab_scrub_en        in          table scrub enable (level)
reg_rtab_reload/clear    in          reload, clear of the corrected-read count
                                     (pulses)
row_rtab_*               out         table status for the RTAB registers
=======================  ==========  ================================================

The table check sits in the sub-module ``uod_row_tab``, which ``uod_row``
instantiates. It decodes the 8 entries of every word read with 8 instances
of ``uod_rtab_dec``, encodes every word written with 8 instances of
``uod_rtab_enc``, owns the RAM write port, and holds the lost vector, the
corrected-read count, the table scrub timer and word pointer, the write-back
slot and the reload decision.

3.3 Column datapath (uod_rmw, uod_enc, uod_dec)
-----------------------------------------------

``uod_rmw`` drives the array read lane combinationally in cycle 2 from the
``_p2`` command and the ECS request, host first, and tags each read with its
source (``UOD_SRC_*``). ``uod_dec`` returns every decoded result in cycle 5
with its tag. ``uod_rmw`` presents each array write to ``uod_enc``
combinationally in cycle 5, and ``uod_enc`` registers the write lane, so the
write is on the port in cycle 6.

An ECS codeword read is granted (``rmw_ecs_col_gnt``, combinational) only in
a cycle with ``cmd_col_valid_p2`` low, because every accepted host column
command uses the read lane in its cycle 2 or the write lane in its cycle 6.
``uod_rmw`` writes a corrected ECS codeword back itself in the write slot four
cycles after the read. The row must stay open for at least five cycles after
the last granted read. ECS may withdraw a read request that has not been
granted when its budget runs out, but never changes the address of a waiting
request. The grant rule is the same in x4, where every host column command
uses the read lane in its cycle 2.

A host command needs an array read when its opcode is not WR or
``cmd_org_x4`` is set, so in x4 a WR takes the masked-write path with a keep
mask that holds the other half. The nets added for the x4 organization are
listed below.

=====================  ==========  ==================================================
Net                    To          Meaning
=====================  ==========  ==================================================
rmw_rd_half            uod_dec     half of a host read, with ``rmw_rd_valid``
dec_res_unk            uod_rmw     unknown halves of the result (bit 0 low, bit 1
                                   high), with ``dec_res_valid``
rmw_wr_mark            uod_enc     mark of the written codeword, replaces
                                   ``rmw_wr_poison``
=====================  ==========  ==================================================

The self-checking trees add the nets below. Their timing and the checks are
described in the Column Datapath and ECC Code document, section 10.

=====================  ==========  ==================================================
Net                    To          Meaning
=====================  ==========  ==================================================
enc_wr_exp_syn         u_chk_wr    syndrome of the written mark, with ``arr_wr_en``
enc_wr_skip            u_chk_wr    write altered by override or injection, not checked
dec_res_chk            u_chk_rd    corrected check bits, with ``dec_res_valid``
dec_res_syn            u_chk_rd    syndrome of the result, with ``dec_res_valid``
reg_chk_test_wr/rd     u_chk_wr,   checker test enables (CHK_TEST)
                       u_chk_rd
reg_chk_tpos           u_chk_wr,   codeword bit inverted under test (CHK_TPOS)
                       u_chk_rd
chk_wr_fail            uod_reg     write check failed (pulse, cycle 7)
chk_rd_fail            uod_reg     read check failed (pulse, cycle 6)
=====================  ==========  ==================================================

``dec_res_data`` always carries corrected data, because bypass acts only on
the host read port, so every merge takes corrected old data. ``uod_dec``
places the addressed half of an x4 read on ``host_rdata[63:0]`` and drives
``host_rue`` from the unknown halves, and the capture outputs
(``dec_last_*``) take the flags as driven on the port. The write history
carries the 2-bit mark in place of the poison bit, and ``uod_enc`` XORs the
check bits with the syndrome of a nonempty mark.

3.4 Slots, jobs and lane B (uod_ref)
------------------------------------

``uod_ref`` owns the maintenance slots, the refresh credit and pointers, the
per-bank busy vector and array lane B. Jobs of ``uod_mit`` and ``uod_ecs``
issue row operations on lane B through its arbiter.

Lane B request. A requester (``mit_lb_*`` or ``ecs_lb_*``) holds ``req``
with op, bank and physical row until it sees ``gnt`` (combinational, same
cycle). The granted operation is on the lane B port in the next cycle. The
requester times the array's own row timing from the grant (ACT to PRE at
least ``UOD_ARR_TRAS``, PRE to ACT at least ``UOD_ARR_TRP``, ACT to the first
column read at least ``UOD_ARR_TRCD``). ``mit_lb_reset`` marks a counter-reset
ACT, and ``ref_lb_reset`` carries it alongside the lane B port for
``uod_act``.

Mitigation steps. ``ref_mit_go`` is a one-cycle pulse that lets bank
``ref_mit_go_bank`` run one mitigation step of kind ``ref_mit_go_kind``
(``UOD_MJOB_RFM``: the highest entry whatever its count, ``_PENDING``: pending
work, ``_PROACT``: the highest entry at or above the proactive threshold).
``mit_step_busy`` is high for the bank from the cycle after the pulse until
its last lane B operation has been granted and its row timing has run out,
and ``uod_mit`` never starts a step on its own. ``uod_ref`` issues a go only
when the step fits in the slot with lane B shared among the jobs of every
open slot. A bank whose step did not fit keeps its pending work.

ECS jobs. ``ref_ecs_go`` is a one-cycle pulse that lets ``uod_ecs`` run one
chunk (``ref_ecs_go_manual`` high: exactly one codeword) within
``ref_ecs_go_budget`` cycles, counted from the pulse to the grant of its
final PRE plus ``UOD_ARR_TRP``. ``ecs_busy`` is high from the cycle after the
pulse until ``ecs_done`` pulses, by which time its row is closed. ``ecs_bank``
is the bank of the current ECS position and ``ecs_want`` says that automatic
ECS has credit. ECSM slots offer a manual go whatever the mode, and
``uod_ecs`` answers it at once with ``ecs_done`` when it is not in manual
mode. ``uod_ref`` never gives
ECS a bank with pending mitigation work.

=====================  ======  ===============================================
Net                    Dir     Meaning
=====================  ======  ===============================================
ref_busy               out     per-bank slot busy, see 3.1
ref_init_done          out     counter initialization finished (level)
ref_ref_viol_*         out     refresh credit would pass +5 (event, bank)
ref_sel_credit         out     credit of bank ``reg_ref_sel``, two's complement
ref_sel_ptr            out     refresh group pointer of bank ``reg_ref_sel``
mit_pending            in      bank has pending work (entry at or above T, or
                               an unfinished job)
mit_proact             in      highest entry at or above the proactive
                               threshold
mit_any                in      bank table holds any entry
=====================  ======  ===============================================

3.5 Activation counting (uod_act)
---------------------------------

``uod_act`` watches both lane ports. For an ACT in cycle a it receives the
counter field in cycle a+1 together with ``mit_*_track_hit`` and
``mit_*_track_cnt`` (the tracked count of that row in the bank's aggressor
table, from ``uod_mit``), and drives the counter write and the update event
in cycle a+2, both from flops.

New count, in this order: a counter-reset ACT (``ref_lb_reset``) writes 1;
a field with bad parity becomes max(T, tracked count) + 1, with T the
``temp_t_eff`` in force from ``uod_temp``, and increments ``act_perr_cnt``; otherwise the count plus 1, saturating at 2,047. The field
is written with correct parity.

``act_a_upd_*`` and ``act_b_upd_*`` carry bank, physical row and the new
count to ``uod_mit`` (lane A is host, lane B is maintenance).
``act_b_upd_reset`` marks the counter-reset ACT.

3.6 Mitigation (uod_mit)
------------------------

``uod_mit`` keeps the per-bank aggressor tables and pending lists, decides
each step's rows, requests lane B operations for running steps, and drives
the alert. It counts host ACTs per bank from lane A while the alert is high
and reports a host ACT beyond ``reg_mit_bolim`` with ``mit_bo_viol_*``.
Its hot and proactive thresholds are the values in force from ``uod_temp``
(``temp_hot_thr``, ``temp_hot_thr_next`` and ``temp_pro_thr``), and it
returns ``alert`` and ``mit_pending`` to ``uod_temp`` for the change rule.

3.7 ECS and transparency (uod_ecs, uod_trn)
-------------------------------------------

``uod_ecs`` reports each finished codeword (``ecs_ev_cw_*``), each finished
row with its tally (``ecs_ev_row_*``), and the end of a pass
(``ecs_ev_pass_end``, in the same cycle as the last row event). ``uod_trn``
counts them and snapshots at the pass end. ``reg_trn_clear`` zeroes the live
and snapshot values and the pass counter. ``ecs_pos`` is the current
position (column in 5:0, bank in 10:6, row in 27:11).

3.8 Registers (uod_reg)
-----------------------

``uod_reg`` owns every configuration register and exports the effective
value of each timing minimum, which is the larger of the programmed value and
its floor. Command pulses (``reg_*_req``, ``reg_*_clr``, ``reg_ecs_preset``,
``reg_trn_clear``) last one cycle, in the cycle after the register write that
caused them. STATUS bit 4 shows ``cmd_org_x4``.

The register file is split into a port module and six register groups, all
instantiated inside ``uod_reg``, so ``uod_top`` sees one module. The port
module decodes each access into a read and a write, and every group decodes
its own addresses from them. Each group drives a read byte for its own
addresses and 0 for all others, and the port module ORs the bytes and
registers the result into ``reg_rdata``. A read therefore returns the state
at the start of its cycle with ``reg_rvalid`` one cycle later, as before the
split. The modules are listed in the following table, with their lines of
logic (non-blank, non-comment lines).

==================  ===================================================  =====
Module              Registers                                            Lines
==================  ===================================================  =====
``uod_reg``         ID, REV, STATUS, OPEN, VIOL, VIOL_FCLASS,            376
                    VIOL_FBANK, every command pulse except the log
                    and table pulses, read path
``uod_reg_time``    T_RCD to T_RTP, T_RFCAB, T_RFCSB, T_RFM, T_ECSM,     312
                    T_REFI, REF_INIT, REF_SEL, REF_CREDIT, REF_PTR
``uod_reg_ecc``     ECC_CTL to ECC_LFLAGS, CHK_FAULT, CHK_CMD,           132
                    CHK_TEST, CHK_TPOS
``uod_reg_maint``   MIT_CTL to MIT_CMD, ECS_CTL to ECS_PASSCNT,          245
                    RPR_BANK to RPR_HARD
``uod_reg_log``     LOG_CTL to LOG_ENTRY, log clear pulse                98
``uod_reg_temp``    TEMP_CTL, TEMP_STAT, TEMP_SCALE0 to TEMP_SCALE7      101
``uod_reg_rtab``    RTAB_CTL to RTAB_LOST, table reload and clear        70
                    pulses
``uod_reg_bist``    BIST_CTL to BIST_SPFAIL, self-test start, abort      121
                    and clear pulses
==================  ===================================================  =====

``log_entry`` is combinational in ``uod_log`` from ``reg_log_idx``, so a
LOG_IDX write in cycle c is seen by a read of LOG_ENTRY's low byte in cycle
c+1. ``uod_reg_log`` latches bits 58:8 of the entry on that read and reads
bits 63:59 as 0. The nets between the log registers and ``uod_log`` are
listed in section 3.9.

3.9 Errant-address log (uod_log)
--------------------------------

``uod_log`` takes every decoder result and the array write of the same
cycle 5, and the ACTs of both array row lanes. It applies an event at the
end of cycle 6. Its nets are listed below.

==========================  ====  ===========================================
Net                         Dir   Meaning
==========================  ====  ===========================================
dec_res_qmark               in    result is a qualified x4 half mark, with
                                  ``dec_res_valid``
rmw_log_bank/row/col        in    bank, logical row and codeword column of
                                  the result, with ``dec_res_valid``
rmw_log_fwd                 in    masked-write read that took its old data
                                  from the write history (gaps 1 to 4)
rmw_wr_row                  in    logical row of the array write, with
                                  ``rmw_wr_valid``
row_log_ret_valid/bank      in    one-cycle retire record of a soft or hard
                                  repair, from flops
row_log_ret_row/tag         in    the repaired logical row and the tag of its
                                  new physical row
row_log_rel_valid/bank      in    one-cycle record of a release of soft
                                  entries, from flops
row_log_rel_mask/rows       in    for each set bit j, the logical row that
                                  soft entry j mapped (17 bits a row)
reg_log_en                  in    LOG_CTL bit 0 (level)
reg_log_clr                 in    LOG_CMD clear (pulse)
reg_log_idx                 in    LOG_IDX
log_entry                   out   entry of slot ``reg_log_idx`` in the
                                  LOG_ENTRY layout, combinational
log_events/lost/missed      out   LOG_EVENTS, LOG_LOST and LOG_MISSED
==========================  ====  ===========================================

3.10 Self-test (uod_bist)
-------------------------

``uod_bist`` runs the self-test period of the Ulysses-ODECC Interface
Specification, section 18. Its nets to the other units are listed below.
Their timing within a row is given in the Ulysses-ODECC Self-Test and
Self-Repair, section 4.2.

==========================  =====  ==========================================
Net                         From   Meaning
==========================  =====  ==========================================
reg_bist_start              reg    start pulse, cycle t+1 of a BIST_CMD write
                                   in cycle t, to ``uod_cmd``
reg_bist_abort/clear        reg    abort and clear pulses, cycle t+1
reg_bist_repair/checker/    reg    BIST_CTL fields (levels), taken at the
limit/k                            start
cmd_bist_go/refused         cmd    start accepted or refused, cycle t+2
row_rpr_take                row    a register repair or soft release is
                                   taken in this cycle (combinational)
bist_active                 bist   period level, from t+3 to one cycle after
                                   ``bist_end``
bist_end                    bist   end pulse in cycle x: BIST_STAT shows done
                                   from x+1, and ``uod_cmd`` accepts commands
                                   arriving from x+1
bist_bank_req/sel           bist   the march wants this bank for its next row
ref_bist_gnt                ref    the bank is the march's until
                                   ``bist_bank_rel`` (combinational)
bist_bank_rel               bist   the row is closed and tRP has passed
bist_end_req                bist   no new refresh job, step or grant
ref_bist_idle               ref    no job, refresh or REF hold in any bank
bist_lb_req/op/bank/prow    bist   ACT and PRE of the march on lane B, held
                                   until ``ref_lb_bist_gnt``
bist_map_req/bank/row       bist   lookup of a logical row, held until
                                   ``row_bist_map_valid``
row_bist_map_prow/served    row    physical row, and 0 when the bank is lost
bist_free_bank,             bist,  free hard entries of a bank, from the
row_bist_free               row    valid flops (combinational)
bist_col_req/bank/col/      bist   march operation on the column lanes
rd/wr/pat                          (from flops): read now, raw write at Dw
rmw_raw_valid/pat           rmw    raw write to ``uod_enc`` in cycle 5
bist_rpr_req/bank/row/good  bist   repair of one listed row, with the spares
                                   that passed
row_bist_rpr_done/result/   row    result of that repair (``UOD_BRPR_*``)
entry                              and the entry taken
bist_stat, bist_entry,      bist   status and counts for ``uod_reg_bist``
bist_*_cnt
==========================  =====  ==========================================

4 x4 Organization
=================

The x4 organization is part of release 1.1. It changed the units and files
below. ``uod_row``, ``uod_ecs``, ``uod_trn``, ``uod_ref``, ``uod_act`` and
``uod_mit`` are unchanged, because they work on rows and whole codewords.

=========================  =========================================================
Unit or file               Change
=========================  =========================================================
uod_top                    port ``org_x4``, ``host_col_col`` widened to 7 bits
uod_cmd                    strap capture, column decode into codeword index and
                           half, ``cmd_org_x4`` and ``cmd_col_half_p2``
uod_rmw                    array read for every x4 write, keep mask of the other
                           half, write data placed in the addressed half, 2-bit
                           mark from the unknown halves, mark in the write history
uod_dec                    the three mark syndromes, unknown halves, ``host_rue``
                           per half and half placement in x4, bypass on the host
                           read port only
uod_enc                    check bits XORed with the syndrome of the mark
uod_reg                    STATUS bit 4
``uod_hmatrix.vh``         mark syndromes ``UOD_MARK_LO_SYN`` and
                           ``UOD_MARK_HI_SYN`` beside ``UOD_POISON_SYN``
                           (0xFF), written by the generator and checked for their
                           pairwise rule by the table script
``uod_geom.vh``,           host column width, half and mark widths, STATUS bit
``uod_regmap.vh``,
register header
=========================  =========================================================

Release 1.2 qualifies the half marks with a fill. ``uod_rmw`` writes
``UOD_HALF_FILL`` over a half marked alone in x4 and poisons the whole
codeword in x8, and ``uod_dec`` accepts a half mark only in x4 and only over
the fill. The generator writes the fill into ``uod_hmatrix.vh`` and picks
the half marks again (0x84 and 0x90) by the residual of the fill rule.

5 Protected Hard-Repair Table
=============================

Release 1.8 stores every hard entry with 6 check bits and takes banks whose
table word is uncorrectable out of service. It changed the units and files
below.

=========================  =========================================================
Unit or file               Change
=========================  =========================================================
uod_top                    192-bit ``u_hard_ram``, the table nets of sections 3.1
                           and 3.2
uod_row                    new sub-module ``uod_row_tab`` with the entry codec,
                           uncorrectable entries left out of the hard compare,
                           the untrusted ACT pulse, reload through the fuse load
                           sequence, repairs refused in lost banks and during a
                           reload
``uod_rtab_enc``,          extended Hamming encoder and decoder of one entry
``uod_rtab_dec``           (combinational)
uod_cmd                    ACT and NRR refusal, the untrusted mark, the table
                           violation class
uod_reg                    VIOL bit 6, new group ``uod_reg_rtab``
uod_ecs                    no chunk while ``row_rtab_block_ecs`` is high, a
                           not-served answer ends the chunk without advancing
uod_mit                    an NRR row dropped by its own lookup
RAM wrapper model          testbench hooks ``flip_bit``, ``write_word`` and
                           ``read_word``
``uod_geom.vh``,           entry and word widths, ``UOD_VIOL_TABLE`` with
``uod_ops.vh``,            ``UOD_NUM_VIOL`` of 7, the RTAB registers
``uod_regmap.vh``,
register header
=========================  =========================================================

6 Self-Test and Self-Repair
===========================

Release 1.9 adds the self-test and self-repair of the array. It changed the
units and files below.

=========================  =========================================================
Unit or file               Change
=========================  =========================================================
uod_bist                   new unit with the sub-modules ``uod_bist_walk``
                           (walker), ``uod_bist_march`` (row sequence, codeword
                           stream and raw compare) and ``uod_bist_list`` (fail
                           list, counts, repair queue and status)
uod_cmd                    the start decision, the period's drops and the tRCD
                           floor; the violation flags moved into the new
                           sub-module ``uod_cmd_viol``
uod_ref                    the period as a slot of kind ``UOD_SLOT_TEST`` in every
                           bank, refresh by credit, the march's bank grant, the
                           end handshake, refresh first on lane B in the period
uod_row                    the march's lookups and free spares, the repair
                           choice; the fuse load and the repair sequencer moved
                           into the new sub-module ``uod_row_rpr``, and the
                           entry decoder takes its syndrome from the encoder
uod_rmw, uod_enc           march reads with the source ``UOD_SRC_BIST`` and raw
                           writes on the ECS codeword path
uod_log                    march results are not events
uod_reg                    new group ``uod_reg_bist``
``uod_ops.vh``,            the source, slot kind, repair results and pattern
``uod_regmap.vh``,         fields, the BIST registers and ``UOD_BIST_DRAIN``
``uod_timing.vh``,
register header
=========================  =========================================================

7 Unit Documents
================

Each unit's behaviour is described in a document of its own, listed below
with the units it covers.

===============================================================  =====================
Document                                                         Units
===============================================================  =====================
Ulysses-ODECC Command Front End and Registers                    uod_cmd, uod_reg
Ulysses-ODECC Row Mapping, Repair and Activation Counting        uod_row, uod_act
Ulysses-ODECC Column Datapath and ECC Code                       uod_rmw, uod_enc,
                                                                 uod_dec, uod_eccchk
Ulysses-ODECC Refresh Scheduler, Slots and Lane B                uod_ref
Ulysses-ODECC Mitigation Unit                                    uod_mit
Ulysses-ODECC ECS and Transparency                               uod_ecs, uod_trn
Ulysses-ODECC Errant-Address Log                                 uod_log
Ulysses-ODECC Temperature Scaling                                uod_temp, uod_sync
Ulysses-ODECC Self-Test and Self-Repair                          uod_bist
===============================================================  =====================

Verification is described in the Ulysses-ODECC Top-Level Test Plan and the
Ulysses-ODECC Formal Proofs, the synthesis results in the Ulysses-ODECC
Synthesis Results, the review of the plan in the Ulysses-ODECC Design Review,
and the open items in the Ulysses-ODECC Known Issues.
