==================================
Ulysses-ODECC Formal Proofs
==================================

1 Proofs
========

Each proof is a SymbiYosys job on one unit at its die size. A harness
``formal/<name>_fv.sv`` instantiates the unit, constrains its inputs with
assumptions taken from the specification and states each property as a
clocked ``assert property`` of one expression. Yosys reads the RTL and the
harness through ``read_slang``, and ``make lint`` reads the whole block
through the same reader, so that a construct it refuses (a variable written
by two processes, for example) fails lint before any proof reads the unit.
``make formal`` runs ``formal/run.sh``, which runs every ``.sby`` file of
``formal/`` into the build folder and fails unless every task of every job
ends in PASS. An error, a time-out or an undecided result is a failure. The
slot-window job ``formal/long/uod_ref_window.sby`` runs far longer than
``make formal`` allows, so ``formal/run.sh`` does not run it. It is run by
hand with ``sby -f uod_ref_window.sby TASK`` in ``formal/long``
(section 3.6). The harnesses of ``formal/mutants`` are not jobs of ``make
formal``. The mutant runner writes their SymbiYosys files and runs them in
``make mutants`` (Mutation Tests, section 3.2).

Every job has a prove task and a cover task. The cover task must reach the
cover points of the harness, which show that the checked case (a forwarded
masked write, a request that waits its longest, a second ECS job) occurs in
the proof's state space, so that no assertion passes only because its
trigger cannot happen.

2 Results
=========

The table below lists the properties and their results. The times are the
wall-clock times of the prove tasks in ``make formal`` on 2 cores. A proof
by k-induction or PDR holds for every reachable state and is called
unbounded. A bounded proof holds for every trace of the given length from
reset.

==========================  ==================  ====================  ===============  ======  ======
Property                    Unit                Engine                Depth            Result  Time
==========================  ==================  ====================  ===============  ======  ======
fwd_no_byte_lost            ``uod_rmw``         smtbmc bitwuzla       unbounded        PASS    3 s
fwd_mark_kept               ``uod_rmw``         smtbmc bitwuzla       unbounded        PASS    3 s
ecs_wb_not_stale            ``uod_rmw``         smtbmc bitwuzla       unbounded        PASS    3 s
laneb_one_grant             ``uod_ref_laneb``   abc pdr               unbounded        PASS    1 s
laneb_mit_gnt_requested     ``uod_ref_laneb``   abc pdr               unbounded        PASS    1 s
laneb_ecs_gnt_requested     ``uod_ref_laneb``   abc pdr               unbounded        PASS    1 s
laneb_mit_served            ``uod_ref_laneb``   abc pdr               unbounded        PASS    1 s
laneb_ecs_served            ``uod_ref_laneb``   abc pdr               unbounded        PASS    1 s
laneb_no_idle               ``uod_ref_laneb``   abc pdr               unbounded        PASS    1 s
laneb_refresh_order         ``uod_ref_laneb``   abc pdr               unbounded        PASS    1 s
cover_held_first            ``uod_ref_laneb``   smtbmc bitwuzla       12 (cover)       PASS    1 s
cmd_no_busy_dispatch        ``uod_cmd``         abc pdr               unbounded        PASS    19 s
cmd_no_col_closed           ``uod_cmd``         abc pdr               unbounded        PASS    19 s
cmd_no_act_open             ``uod_cmd``         abc pdr               unbounded        PASS    19 s
cmd_slot_closed             ``uod_cmd``         abc pdr               unbounded        PASS    19 s
cmd_one_row_dispatch        ``uod_cmd``         abc pdr               unbounded        PASS    19 s
cmd_org_captured            ``uod_cmd``         abc pdr               unbounded        PASS    19 s
cmd_half_x8                 ``uod_cmd``         abc pdr               unbounded        PASS    19 s
cmd_no_col_untrusted        ``uod_cmd``         abc pdr               unbounded        PASS    19 s
cmd_no_act_refused          ``uod_cmd``         abc pdr               unbounded        PASS    19 s
cmd_no_nrr_refused          ``uod_cmd``         abc pdr               unbounded        PASS    19 s
reg_rvalid_latency          ``uod_reg``         abc pdr               unbounded        PASS    7 s
reg_rdata_idle              ``uod_reg``         abc pdr               unbounded        PASS    7 s
reg_ec_low_now              ``uod_reg``         abc pdr               unbounded        PASS    7 s
reg_ec_mid_latched          ``uod_reg``         abc pdr               unbounded        PASS    7 s
reg_ec_high_latched         ``uod_reg``         abc pdr               unbounded        PASS    7 s
reg_floors                  ``uod_reg``         abc pdr               unbounded        PASS    7 s
reg_rtab_lost_latched       ``uod_reg``         abc pdr               unbounded        PASS    7 s
reg_rtab_reload_pulse       ``uod_reg``         abc pdr               unbounded        PASS    7 s
reg_rtab_clear_pulse        ``uod_reg``         abc pdr               unbounded        PASS    7 s
reg_viol_clr_pulse          ``uod_reg``         abc pdr               unbounded        PASS    7 s
ecs_checked_at_position     ``uod_ecs``         smtbmc bitwuzla       40 (bounded)     PASS    28 s
ecs_pos_step                ``uod_ecs``         smtbmc bitwuzla       40 (bounded)     PASS    28 s
wr_check_quiet              ``uod_eccchk``      smtbmc bitwuzla       unbounded        PASS    1 s
rd_check_quiet              ``uod_eccchk``      smtbmc bitwuzla       unbounded        PASS    18 s
temp_sync_two_flops         ``uod_temp``        abc pdr               unbounded        PASS    80 s
temp_range_gray             ``uod_temp``        abc pdr               unbounded        PASS    80 s
temp_filter_held            ``uod_temp``        abc pdr               unbounded        PASS    80 s
temp_filter_accepts         ``uod_temp``        abc pdr               unbounded        PASS    80 s
temp_range_select           ``uod_temp``        abc pdr               unbounded        PASS    80 s
temp_no_rise_busy           ``uod_temp``        abc pdr               unbounded        PASS    80 s
temp_no_rise_hot            ``uod_temp``        abc pdr               unbounded        PASS    80 s
temp_change_to_candidate    ``uod_temp``        abc pdr               unbounded        PASS    80 s
temp_lower_at_once          ``uod_temp``        abc pdr               unbounded        PASS    80 s
temp_rise_when_quiet        ``uod_temp``        abc pdr               unbounded        PASS    80 s
temp_rise_flag              ``uod_temp``        abc pdr               unbounded        PASS    80 s
temp_hot_next               ``uod_temp``        abc pdr               unbounded        PASS    80 s
temp_cand_t_eff             ``uod_temp``        smtbmc bitwuzla       unbounded        PASS    12 s
rtab_enc_code               ``uod_rtab_enc``    smtbmc bitwuzla       all inputs       PASS    4 s
rtab_clean                  ``uod_rtab_dec``    smtbmc bitwuzla       all inputs       PASS    4 s
rtab_single                 ``uod_rtab_dec``    smtbmc bitwuzla       all inputs       PASS    4 s
rtab_double                 ``uod_rtab_dec``    smtbmc bitwuzla       all inputs       PASS    4 s
rtab_table_single (24)      ``uod_rtab_dec``    smtbmc bitwuzla       all inputs       PASS    28 s
rtab_table_double (276)     ``uod_rtab_dec``    smtbmc bitwuzla       all inputs       PASS    28 s
temp_cand_hot               ``uod_temp``        smtbmc bitwuzla       unbounded        PASS    12 s
temp_cand_pro               ``uod_temp``        smtbmc bitwuzla       unbounded        PASS    12 s
temp_set_hot_margin         ``uod_temp``        smtbmc bitwuzla       unbounded        PASS    12 s
temp_set_t_eff_floor        ``uod_temp``        smtbmc bitwuzla       unbounded        PASS    12 s
temp_set_pro_below_hot      ``uod_temp``        smtbmc bitwuzla       unbounded        PASS    12 s
mit_nrr_one_outcome         ``uod_mit_bank``    smtbmc bitwuzla       unbounded        PASS    20 s
mit_nrr_no_stray            ``uod_mit_bank``    smtbmc bitwuzla       unbounded        PASS    20 s
mit_nrr_cold_directed       ``uod_mit_bank``    smtbmc bitwuzla       unbounded        PASS    20 s
mit_held_release_own        ``uod_mit_bank``    smtbmc bitwuzla       unbounded        PASS    20 s
mit_held_cold_runs          ``uod_mit_bank``    smtbmc bitwuzla       unbounded        PASS    20 s
mit_nrr_kept_pending        ``uod_mit_bank``    smtbmc bitwuzla       unbounded        PASS    20 s
mit_nrr_one_step            ``uod_mit_bank``    smtbmc bitwuzla       unbounded        PASS    20 s
mit_nrr_step_starts         ``uod_mit_bank``    smtbmc bitwuzla       unbounded        PASS    20 s
mit_nrr_pending_step        ``uod_mit_bank``    smtbmc bitwuzla       unbounded        PASS    20 s
==========================  ==================  ====================  ===============  ======  ======

The two tree-check proofs are
k-inductions that closed within 5 and 7 cycles, the temperature
arithmetic one with a depth of 6 and the holder proof with a depth of 8. The PDR proofs take no depth.
Properties of one unit are proved in one job and share its time, except that
the temperature and entry-code jobs have two prove tasks with a time each
(sections 3.8 and 3.10). The
unit of the two tree-check rows is the checker with the encoder or the decoder
in front of it (section 3.7). The row of ``cover_held_first`` is a cover point
of the lane B job, reached at step 3, and gives the time of its cover task.
All times come from one run of ``make formal`` on the current RTL, in which
the 26 tasks of the 12 jobs took 463 s together, 339 s of them in the prove
tasks, and the whole run 6 min 9 s. The slot-window
property is not in the table, because its job is not part of ``make formal``
and has no proof. Its runs are given in section 3.6.

3 Properties
============

3.1 Masked-write forwarding
---------------------------

For two host writes to one codeword (bank, logical row and column) where the
second is a masked write (an x8 WRM or any x4 write) issued 1 to 4 cycles
after the first, the data that ``uod_rmw`` presents to the encoder for the
second write equals the merge of its new bytes into the first write's data
as written, with the fill over a half that the new mark marks alone in x4
(``fwd_no_byte_lost``). Its mark is the first write's mark in the halves
that keep an old byte in x4, and both halves whenever such a half exists in
x8 (``fwd_mark_kept``). The codeword and the
organization are free inputs held constant over the trace, so the proof
covers every codeword in both organizations, and in x4 both halves and the
same half at every gap. The first write may be a WR or a WRM, and the first
write's merged data and mark are taken from ``rmw_wr_data`` and
``rmw_wr_mark`` in its merge cycle. When more writes to the codeword fall
inside the gap, the properties hold against the youngest of them.

An ECS write-back never lands on a codeword to which a host write left the
merge stage in the four cycles before it, because the ECS read missed that
write and its corrected data is older (``ecs_wb_not_stale``).

The decoder result with its unknown halves, the ECS request and address,
the bypass bit and all other host commands are free, so the decoded old data of the second write is
arbitrary and cannot make the property pass by chance. The harness applies
one reset at the start and none later, because a reset empties the write
history by design.

3.2 Lane B arbitration
----------------------

The arbiter of ``uod_ref_laneb`` grants at most one of the refresh engine,
``uod_mit`` and ``uod_ecs`` in each cycle, grants a requester only while it
requests, and never leaves lane B idle while a requester waits. A request
held by ``uod_mit`` or ``uod_ecs`` is granted no later than the third cycle
of the request, the bound of the lane B section of the refresh scheduler
description. A refresh request loaded into the engine's register names the
lowest bank of the first group that has a candidate, in the order pending
work, a held request, a proactive candidate and the rest
(``laneb_refresh_order``). The cover task reaches a load of bank 31 from the
held group (``cover_held_first``). The harness assumes that each requester
holds its request with its operation and bank until the grant, as the
requester contract states. The refresh needs, the pending, held and
proactive vectors (``mit_pending``, ``mit_holder_full`` and ``mit_proact``),
the group pointers and the sweep inputs are free.

3.3 Command dispatch
--------------------

The harness follows one bank, a free input held constant, and rebuilds its
open state from the row dispatches of ``uod_cmd``. It checks that no row,
slot or column command is dispatched to the bank while it is busy, that a
column command is dispatched only to an open bank, that an ACT or a slot is
never dispatched to an open bank, and that the row lane dispatches at most
one row command or slot per cycle. The column
lane has one valid bit, so it cannot dispatch twice in a cycle.

The strap ``org_x4`` is a free input. The harness records its level in the
first cycle after reset and checks that the captured organization equals
that level from the next cycle on and is x8 before, and that the half bit
of the column bus is 0 whenever the captured organization is x8.

Busy is the bank's bit of ``ref_busy`` in the cycle in which the command was
checked, or a slot covering the bank dispatched in that cycle. With the busy
window of ``uod_ref`` (high from s+3 to s+L for a slot command in cycle s),
this drops every command that arrives in cycles s+1 to s+L-1. ``ref_busy``
itself is a free input, so the proof holds for any busy vector.

3.4 Register port
-----------------

``reg_rvalid`` is high exactly one cycle after each read and low in every
other cycle, and ``reg_rdata`` is zero while ``reg_rvalid`` is low. The low
byte of ECS_EC returns the count at the start of the read, and bytes 1 and 2
return the value latched by the last read of the low byte, so the three
bytes read in ascending order give one value. The effective minima and slot
lengths never fall below their floors, and the effective ECS hours stay
within 12 to 48, whatever is written. All unit status inputs are free.

3.5 ECS position
----------------

Every ECS result that moves the position belongs to the codeword read at
that position, and the position moves by exactly one codeword per kept
result, or from the last codeword of a pass (column 63 of bank 31) to 0.
Between kept results the position holds, except when a preset lands. The
harness assumes that the read lane grants only a request, that lane B grants
only a request, and that the decoder returns an ECS result exactly three
cycles after each read grant, as the column pipeline does. Mode, pacing,
test mode, preset, bypass, the go pulses and the row mapping are free, and
so are the repair-table block and the served bit of the mapping answer.

The proof is bounded at 40 cycles from reset. Within this depth a trace
reaches a row end and a second job, as the cover task shows. k-induction
fails on unreachable states of the job state machine, and PDR had not
finished after 6 minutes.

3.6 Slot window
---------------

Lane B addresses a bank only inside the window of the last slot that covered
it (``laneb_op_in_window``). For a slot on the dispatch bus in cycle t with
length L, the window runs from t+2 to t+L+1. REFCLR operations of the counter
sweep are exempt, because no slot is open during the sweep. The harness
``uod_ref_window_fv`` holds ``uod_ref_slot`` and ``uod_ref_laneb`` with all
32 banks and keeps its own window per bank, as the bound checker does.

Slot commands, their opcode and bank are free. A slot is sent only after
``ref_init_done`` and never to a bank that was busy or covered in the
previous cycle, which is what ``cmd_no_busy_dispatch`` proves of the command
front end. The four slot lengths are free, held constant, and at or above
their floors in the timing include file. The refresh credit (the bank at -5),
``mit_pending``, ``mit_proact``, ``mit_any``, ``ecs_want`` and the group
pointers are free in every cycle.

The mitigation and ECS units are replaced by requesters that keep the
handshake and the requester contract of the refresh scheduler description
(section 5.1), as listed below. Each time bound is looser than the contract
by one or two cycles, so the models allow all that the contract allows,
except where the last item says otherwise.

* A mitigation step starts at its go, raises ``mit_step_busy`` of its bank
  in the next cycle and ends by itself. Its length is sized by the radius
  that the go carries (``ref_mit_go_radius2``), 62 cycles without waits at
  radius 1 and 102 at radius 2, and the radius register ``reg_mit_radius2``
  is free in every cycle. A step has at most one ACT or PRE ready at a time
  and at most 6 in all at radius 1 and 10 at radius 2. Ready operations are
  presented one at a time on ``mit_lb_*``, held with their fields until the
  grant, and a request is presented whenever a step has one ready. Cycles
  with an operation ready and not granted are waits. The last grant comes no
  later than 56 or 96 cycles after the go and ``mit_step_busy`` falls no
  later than 64 or 104 cycles after it, both not counting waits, where the
  contract gives 55 and 62 at radius 1 and 95 and 102 at radius 2.
* An ECS chunk starts at its go in the bank that ``ecs_bank`` shows, keeps
  ``ecs_busy`` high until ``ecs_done`` and presents at most 2 operations in
  the same way. ``ecs_done`` comes no later than ``ref_ecs_go_budget`` + 1
  cycles after the go, not counting waits.
* ``ecs_bank`` holds from each ``ecs_done`` until the next go, as the
  contract requires, and also from reset until the first go, which the
  contract does not require.

The sizes were reduced as follows. The RTL has no parameter for the number
of banks, so all 32 banks remain. The counter sweep runs in its short test
mode with k = 0, the shortest legal sweep, which takes 86 cycles. The tasks
``prove_short``, ``bmc_short`` and ``cover_short`` skip the sweep altogether.
Their job script changes the reset value of the sweep state register to its
done state and that of ``ref_init_done`` to 1 in the proof model, so slots
may start in the first cycle after reset and the arbiter starts from its
reset pointer. The RTL itself is not changed. The slot lengths cannot be
shortened below their floors, so a window ends at the earliest 121 cycles
after its slot command, in cycle 122 of the short tasks.

The table below gives the runs of the job. They ran on 2 cores of a shared
machine under heavy load, and the times are wall-clock times from the start
of the task. No run proved the property. These runs modelled every step at
the length of radius 2, and no task of the job has been run with steps sized
by the radius.

============  ===============  =============  ====================================  ======
Task          Engine           Sweep          Result                                Time
============  ===============  =============  ====================================  ======
prove         abc pdr          short, k = 0   reached frame 4, stopped, no result   21 min
prove_short   abc pdr          skipped        reached frame 5, stopped, no result   44 min
bmc_short     abc bmc3         skipped        PASS for cycles 0 to 14, stopped      50 min
cover_short   smtbmc bitwuzla  skipped        PASS, all 3 cover points reached      10 min
============  ===============  =============  ====================================  ======

With neighbor refresh the harness also drives the NRR slot, T_NRR and the
held-request input, and a fourth cover point reaches the step of an NRR
slot. The cover task was run again on that harness and reached all 4 cover
points. The prove and bounded tasks were not run again.

The bounded run covers the first 15 cycles after reset, in which a slot can
start, its REFs reach lane B and the first mitigation step and ECS chunk
issue their first operations, as the cover task shows at steps 5 and 6.
Every bounded frame took longer than the one before (the 15th took nearly
10 minutes), so the 122 cycles in which the first window can end are far out
of reach. An operation outside its window would most likely fall at the
window's end, so the bounded run says little about the property.
``bmc_short`` asks for 200 cycles and was stopped by a time limit, and both
PDR runs were stopped by hand.

3.7 Tree checks
---------------

The harness ``uod_eccchk_wr_fv`` holds ``uod_enc`` and one ``uod_eccchk``,
wired as ``u_chk_wr`` is in ``uod_top``. The merged write from the merge stage
is free in every cycle: valid, data, mark, host bit, bank and column. The
check-bit override and the error injection are tied off, and so is the
checker test. The write check then never fails (``wr_check_quiet``). Every
mark reaches the compare, as the cover task shows. ``uod_enc`` has no
organization input, and the free mark covers the half marks of x4 as well as
the poison of x8.

The harness ``uod_eccchk_rd_fv`` holds ``uod_dec`` and one ``uod_eccchk``,
wired as ``u_chk_rd`` is in ``uod_top``. The array read data, the read valid,
source and half and the bypass bit are free in every cycle, and the
organization is free and held constant over the trace. With the checker
test off the read check never fails (``rd_check_quiet``), whatever the array
returns. The cover task reaches a clean result, a corrected data bit, a
corrected check bit, an uncorrectable result in x8 and an x4 result with one
half mark.

Both proofs are k-inductions on the SMT solver. Each syndrome row is an XOR
over up to 136 bits, which the clauses of PDR cannot hold, and PDR had not
finished the write job after 2.5 minutes. The checker compares two XOR trees
of different shape over the same bits, which Bitwuzla settles in seconds.

3.8 Temperature scaling
-----------------------

The harness ``uod_temp_fv`` holds ``uod_temp`` with every input free in every
cycle: the sensor pin, TEMP_CTL, the eight scales, MIT_THR, MIT_PTHR, the
radius, ``alert``, ``mit_pending`` and the count-update bit ``mit_upd_s2``
of ``uod_mit``. The properties are those of the bound
checker ``uod_temp_fv_sva``, which the harness reads with the unit, so the
proof and the simulation check the same text. Each is a clocked assertion of
one expression with the reset as its disable condition.

The harness keeps its own two flops per bit on the pin and checks that the
synchronized code S equals them (``temp_sync_two_flops``), and that the
decoded range is the range whose Gray code is S (``temp_range_gray``). The
checker counts the cycles for which the range decoded from S (``temp_range_sync``)
has held its value. The accepted range changes only to a range held in each
of the 16 previous cycles (``temp_filter_held``), and a range held for 16
cycles is the accepted range (``temp_filter_accepts``). The range in use is the software
range while TEMP_CTL bit 7 is set and the accepted range otherwise
(``temp_range_select``).

The change rule of the interface specification, section 15.3, is checked
against the candidate registers of the unit. The checker calls a cycle quiet
when ``alert`` is low, no pending bit is set, the H in force is not below
that of the previous cycle and ``mit_upd_s2`` is low, and it reads the
lowering from the values in force, not from the unit's lowering flag. The
hot threshold in force never rises after a cycle that was not quiet
(``temp_no_rise_busy``). The rule that the bank's proof harnesses assume is
also stated on the inputs alone: the hot threshold in force never rises
after a cycle with a count update, ``alert`` high or a pending bit set
(``temp_no_rise_hot``, section 4.2). When
the set in force changes, all three values equal the candidate of the
previous cycle (``temp_change_to_candidate``). A candidate whose H is at or
below the H in force is in force in the next cycle (``temp_lower_at_once``),
and so is a rise after a quiet cycle (``temp_rise_when_quiet``). The
rise-waiting bit is the compare of the candidate's H with the H in force
(``temp_rise_flag``), and ``temp_hot_thr_next`` is the next H in force
(``temp_hot_next``).

The checker delays MIT_THR, MIT_PTHR, the radius and the scale of the range
in use by two cycles and computes the formula of section 15.2 from them. The
candidate T_eff, H and P equal that result from the third cycle after reset
on (``temp_cand_t_eff``, ``temp_cand_hot``, ``temp_cand_pro``). The checker
also keeps the radius of the candidate that was last taken into force. H in
force is T_eff - 2r for that radius (``temp_set_hot_margin``), T_eff in force
is at least 10 + 4r (``temp_set_t_eff_floor``), and P in force is at most H
(``temp_set_pro_below_hot``). The first two exempt the reset set
(T_eff = H = P = 2047) until the first candidate computed from the
registers is in force.

The arithmetic holds for every 11-bit MIT_THR and MIT_PTHR, both radii and
all 16 scales, with no bound on the values. The task ``arith`` proves these
six properties by k-induction on Bitwuzla with a depth of 6 cycles, which is
enough because two cycles fix the candidate from the values that the checker
delays. The task ``prove`` proves the other twelve by PDR. Progress of a
waiting rise is a property of one cycle (``temp_rise_when_quiet``), so it is
proved unbounded and needs no depth. The latencies of the table in section
15.3 (k+19 and w+4) follow from the filter, select, arithmetic and
change-rule properties taken together, and are not stated as a property of
their own.

The cover task reaches an accepted range of 7, a rise that waited three busy
cycles and was then applied, a lowering in a busy cycle, a rise waiting in
the first cycle of a lowering with ``alert`` low and no pending bit, a rise
waiting in a cycle that only a count update keeps from being quiet, a
candidate T_eff raised to its floor, a scaled window raised to 1 and a
candidate P of 0.

3.9 Neighbor refresh holder
---------------------------

The harness ``uod_mit_bank_fv`` holds one ``uod_mit_bank`` at its full size
(12 table entries, 6 list entries, 18-bit rows and 11-bit counts). The
properties are those of the bound checker ``uod_mit_bank_fv_sva``, which the
harness reads with the unit, as in section 3.8. The checker watches the ports
and, for the pending-step property, the hot flags and rows of the entries.
It keeps plain flops of its own: the go kind and the cycles after it, the
outstanding NRR row, the row that went into the holder and the steps of the
last NRR. A step is chosen two cycles after its go and has started when
``mit_step_busy`` is still high in the next cycle, whose ``mit_step_prow`` is
its aggressor. Pending work at the choice is a hot entry (``mit_hot_any``).

A row loaded with ``mit_nrr_load`` ends at the choice of its NRR step or at
``mit_nrr_close``. In the cycle after its end exactly one outcome is seen: a
directed step on that row chosen without pending work, the holder filling
from empty, or ``mit_nrr_drop`` with the holder already full
(``mit_nrr_one_outcome``). Neither a holder fill nor a drop is seen in any
other cycle (``mit_nrr_no_stray``). An NRR choice without pending work starts
the directed step on its row (``mit_nrr_cold_directed``).

The holder empties exactly when a step of a held choice starts without
pending work with the held row as aggressor (``mit_held_release_own``), and
such a choice always starts that step (``mit_held_cold_runs``). At an NRR or
held choice with pending work the request is kept: the NRR row goes to the
holder or is dropped, and a held request stays held
(``mit_nrr_kept_pending``). With the two outcome properties this shows that
a request is used only by a step chosen without pending work, so that a
directed step never starts while the bank has pending work.

An NRR choice always starts a step (``mit_nrr_step_starts``), and the
steps started from NRR choices between two loads number at most one
(``mit_nrr_one_step``), so an NRR slot runs exactly one step.

The proof is a k-induction on Bitwuzla with a depth of 8. The harness
asserts, and so proves, eleven helper properties that tie the checker's
flops to registers of the unit (the step state and kind, the NRR row and
valid bit and the held row), which the induction needs because a row can
wait in the holder for any time. PDR found no result for the job within
15 minutes.

The checker also asserts that the step of an NRR or held choice with
pending work has a hot entry's row as aggressor
(``mit_nrr_pending_step``), and the prove task proves it by the same
induction. The harness takes the change rule of the temperature unit as it
stands since release 1.7: the hot threshold never rises after a cycle in
which the bank had pending work, nor in the cycle after a lowering
(interface specification, section 15.3). Under the rule of release 1.6,
which allowed a rise in the first cycle of a lowering, a bounded run of 20
cycles failed the property at step 18. A wave entry W and a table entry E
became hot when the threshold fell in the cycle after the go, the pick
registered for the choice ranked W first, and the threshold rose again at
the choice, so the step ran on W, now cold, while E was hot. The temperature
unit's proof (section 3.8) shows that its change rule no longer allows that
rise.

The cover task reaches a directed step, an NRR row that goes into the holder
at its choice and one that goes there at a close, a drop and a held step
that releases the holder.

3.10 Hard-repair entry code
---------------------------

The job ``formal/uod_rtab_dec.sby`` proves the extended Hamming code of a
hard-repair entry (interface specification, section 13.1) on
``uod_rtab_enc`` and ``uod_rtab_dec``. Its prove task reads the harness
``uod_rtab_dec_fv``, which encodes a free 18-bit data word, XORs a free error
pattern into the entry and decodes the result. The pattern has a free weight
of 0, 1 or 2 and two free bit indices below 24, distinct at weight 2, so the
solver may choose every pattern of those weights. The properties are
immediate assertions:

* ``rtab_enc_code``: the encoder's entry equals the entry built from the
  code's definition, data bits placed at the non-power-of-two positions 3
  to 23 in ascending order and each check bit the XOR of the positions with
  its bit set. The construction is written in the harness without the masks
  of ``uod_rtab.vh``.
* ``rtab_clean``: at weight 0 neither flag is set and the data is the
  encoded word, so every encoded entry decodes clean.
* ``rtab_single``: at weight 1 the corrected flag is set, the uncorrectable
  flag is clear and the data is the encoded word.
* ``rtab_double``: at weight 2 the uncorrectable flag is set and the
  corrected flag is clear.

The task ``table`` reads the second harness ``uod_rtab_dec_table_fv``, which
does not rely on free indices. It holds one decoder for each of the 24
weight-1 and 276 weight-2 patterns, fixed at elaboration, on the entry of one
free data word, and asserts the single and double properties above on every
one of them (300 assertions).

The encoder and the decoder are combinational, and the harnesses hold no
state. Every cycle of a trace therefore takes any value of the data word and
the pattern, and the base case at depth 1 checks every input value. The
induction step has no state to carry and passes at once, so the result holds
for all inputs, with no bound. Both tasks run with smtbmc and Bitwuzla. The
cover task reaches a corrected data bit, a corrected check bit, a corrected
overall parity bit and a double flip within the data bits.

4 Input Assumptions
===================

The assumptions of every harness are listed below. Each comes from the
specification's input rules or from the behaviour of a neighbouring unit.

=====================  ===================================================================
Harness                Assumptions
=====================  ===================================================================
uod_rmw_fwd_fv         one reset at the start, valid column opcodes only, organization
                       constant over the trace (either value)
uod_ref_laneb_fv       one reset at the start, requests held with operation and bank until
                       the grant, march requests only in the test period
                       (``mit_holder_full`` and ``mit_proact`` free)
uod_cmd_fv             one reset at the start
uod_reg_fv             one reset at the start
uod_ecs_fv             one reset at the start, grants only of requests, ECS results
                       exactly three cycles after each read grant
uod_eccchk_wr_fv       one reset at the start, check-bit override, error injection and
                       checker test off
uod_eccchk_rd_fv       one reset at the start, organization constant over the trace
                       (either value), checker test off
uod_ref_window_fv      one reset at the start, slots only after the sweep and never to a
                       busy bank, slot lengths constant and at or above their floors,
                       requesters that keep the requester contract (section 3.6)
uod_temp_fv            one reset at the start (``mit_upd_s2`` free)
uod_rtab_dec_fv        error weight 0, 1 or 2, bit indices below 24 and distinct at
                       weight 2
uod_rtab_dec_table_fv  none
uod_mit_bank_fv        one reset at the start, the threshold in force a register of the
                       next one and never rising after a cycle with the bank's pending bit
                       high or in the cycle after a lowering, the scheduler contract of
                       section 4.1, no count update in the two cycles after a go
=====================  ===================================================================

4.1 Scheduler contract of the holder proof
------------------------------------------

The holder proof takes the inputs of the bank as the refresh scheduler and
the row unit drive them, as listed below. The first five are assertions of
the checker, named ``mit_nrr_in_*``, which the job turns into assumptions,
so every simulation checks them. The last three are assumptions of the
harness only.

* A go comes only while ``mit_step_busy`` is low, because the scheduler
  starts a job in a bank only after the bank's last job ended.
* The go kind is one of the five step kinds of the scheduler.
* An NRR row is loaded only while the bank is idle, no go came in the
  previous cycle and no earlier row of the bank is waiting for its go or
  close. An NRR slot covers its bank for T_NRR cycles and drops every
  command to it, and its row arrives in cycle 4, the cycle of its earliest
  go (interface specification, sections 10.1 and 16.1).
* After a load the scheduler sends either one go of kind NRR, in the cycle
  of the load or later, or one ``mit_nrr_close`` in a cycle without a go.
* No go of another kind comes while a loaded row waits for its go or close,
  because an NRR slot runs only its own step.
* The hot threshold in force is the register of ``mit_threshold_next``,
  as ``temp_hot_next`` proves of ``uod_temp``, and it does not rise after a
  cycle in which the bank's ``mit_pending`` was high, nor in the cycle after
  a lowering, a weaker form of ``temp_no_rise_busy``.
* No count update reaches the bank in the two cycles after a go. A host ACT
  must be closed by a PRE before the slot command, so its update comes no
  later than the slot's earliest go, and the bank's own activations end
  with its previous job.
* Reset is applied once, at the start.

All other inputs are free in every cycle, among them the lookups and count
updates with their hit flags, indices and counts, the proactive threshold,
the radius that the go carries (``mit_go_radius2``), the grants and skips of
lane B and the rows. The unit also
tolerates a count update in the cycle after a go, which its own unit
testbench drives in the test ``nrr_choice``, but the proof does not cover
that case.

An NRR whose own lookup found its bank's hard table uncorrectable never
reaches the bank. ``uod_mit`` loads no row for it and passes its slot's go to
the bank as a pending step (Mitigation Unit, section 3.1), so the contract
above holds with such NRRs as well, and the harness needs no new input or
assumption. The holder checker runs in the unit test ``nrr_lost``, which
drives such NRRs, and no ``mit_nrr_in_*`` item failed there.

4.2 Rise rule of the bank harnesses
-----------------------------------

Both harnesses of ``uod_mit_bank`` assume that the hot threshold does not
rise while the bank has hot rows: the holder proof above, and the
sequential proof of the mutant rows M74 and M77, whose assumption 2 lets
``mit_threshold_next`` exceed ``mit_threshold`` only in a cycle in which no
entry of the bank is hot (Mutation Tests, section 3.3). The argument that
the block keeps this assumption runs as follows, for a rise applied at the
end of cycle x, so that H(x+1) > H(x), where H(x) is the H in force in
cycle x.

1. ``temp_no_rise_hot`` (proved) gives that cycle x had no count update,
   ``alert`` low and no pending bit set. ``temp_no_rise_busy`` (proved)
   gives H(x) >= H(x-1), because the first cycle of a lower H is never
   quiet.
2. An entry of the bank that is hot in cycle x and was not written by a
   count update at the end of x-1 was hot in cycle x-1 as well. Its hot flag in
   cycle x is its count compared with ``mit_threshold_next`` of x-1, which is
   H(x), and H(x) >= H(x-1), so by the hot-flag lemma of the sequential
   harness (every flag equals its count compared with the threshold in
   force) it was hot in x-1. The bank's MIT_PEND bit in cycle x is
   registered from its hot flags of x-1, so it is set, against step 1.
3. An entry written hot at the end of x-1 holds a count at or above H(x),
   and so at or above H(x-1). For a new row that count is the update's
   count, so the update of x-1 was at or above the H in force then, and the
   alert is high in cycle x, against step 1. For a tracked row the count is
   the larger of the update's count and the entry's own count (the hit-count
   lemma of the harness), so either the update was hot, as before, or the
   entry was hot in x-1, as in step 2.

So no entry of any bank is hot in cycle x, which is assumption 2 for every
bank, and with step 1 also the holder proof's weaker form. A count update
in cycle x itself writes its entry's hot flag against H(x+1), so it never
shows as hot in cycle x. The last term of ``temp_no_rise_hot`` holds the
rise in that cycle for the alert's sake (interface specification, section
15.3) and is not needed for the assumption. The argument is an induction
over cycles: it uses the lemmas in cycle x-1, and every assumption of the
harness can be kept in any state by holding its inputs, so a lemma proved
under the contract holds in cycle x-1 of any trace that keeps the contract
up to there.

Steps 2 and 3 rest on three facts that no proof covers and that are
reasoning on the RTL only: that ``uod_mit`` registers each bank's pending
bit from that bank's hot flags of the cycle before (``mit_pending <=
mit_hot_any | mit_step_hot`` in ``uod_mit_bank``), that ``uod_mit_alert``
raises the alert in the cycle after a count update at or above the H in
force, and that ``uod_top`` wires ``alert``, ``mit_pending`` and
``mit_upd_s2`` of ``uod_mit`` into ``uod_temp`` and the thresholds of
``uod_temp`` into every bank. No harness holds both units. In simulation
the bound checker of ``uod_mit`` asserts the second fact
(``a_alert_on_hot``) and the conclusion itself in every bank and cycle
(``a_rise_not_hot``: no rise of the threshold with a hot entry or a count
update), and the checker of the threshold register asserts that
``temp_hot_thr`` is the register of ``temp_hot_thr_next``.

The same argument holds for the rule of release 1.7 without the count-update
term, because it uses only the update of cycle x-1, which the alert holds.
That rule let a rise apply at the end of the cycle of a count update that
made a row hot under the old H only, whose entry then never showed as hot,
so assumption 2 held under it too, and the case broke the link between the
alert and MIT_PEND instead (design review, TS-5).

5 Simulation Checkers
=====================

Every property above also runs as concurrent SVA in the simulator. The
bound checker ``uod_ref_sva`` asserts the slot window as ``a_op_in_window``,
with the same windows as the harness of section 3.6. The bound checker
``uod_reg_sva`` already asserts the conditions of
``reg_rvalid_latency``, ``reg_rdata_idle`` and ``reg_floors``, the last as
two assertions, and ``uod_cmd_sva`` those of ``cmd_org_captured``, as three
assertions, and ``cmd_half_x8``. The other
properties are in ``dv/sva/uod_formal_props_sva.sv``, which binds one checker
into each of ``uod_rmw``, ``uod_ref_laneb``, ``uod_cmd``, ``uod_reg``,
``uod_ecs`` and ``uod_top``.

The checkers use the same expressions as the harnesses. Where a harness
follows one free codeword or bank, its checker follows all of them at once.
The forwarding checker keeps the last four host writes that left the merge
stage with their tags and data and compares both masked writes and ECS
write-backs against them, and the command checker keeps the open and
busy state of all 32 banks. The ECS checker also asserts that a kept result
has a read grant three cycles earlier, which the harness assumes.

The tree-check checker in ``uod_top`` runs while the test modes and the
checker test come and go, so it asserts ``wr_check_quiet`` only for a pulse
whose write saw neither the override nor the injection armed in its merge
cycle and whose checker saw its test bit low, and ``rd_check_quiet`` only for
a pulse whose checker saw its test bit low. Tests that force a fault into
the datapath give the plusarg ``UOD_CHK_FORCED`` and are exempt.

The temperature checker ``dv/sva/uod_temp_fv_sva.sv`` is the file that the
proof of section 3.8 reads, bound into ``uod_temp`` in the same way, so its
properties need no second copy. It takes the range from the unit's Gray
decode of the synchronizer's output, whose input the proof checks against
two flops on the pin. ``temp_sync_two_flops`` and ``temp_range_gray``
are the properties of the harness itself and have no simulation twin,
because a testbench may move the pin in the time step of a clock edge, where
a second pair of flops in the checker could sample it differently from the
unit.

The holder checker ``dv/sva/uod_mit_bank_fv_sva.sv`` is likewise the file
that the proof of section 3.9 reads. It is bound into every
``uod_mit_bank``, listed in ``dv/sva.f`` and in the file list of the
mitigation unit testbench, and asserts both the properties and the
contract items of section 4.1. In simulation it does not check the aggressor
of a choice in whose cycle a count update was written, because it compares
the aggressor with the entries of the next cycle.

The entry decoder has no clock, so its checker ``uod_rtab_dec_sva`` states
the properties of section 3.10 as deferred immediate assertions
(``assert final``), checked on the settled values of each time step. A
concurrent assertion would need a clock that the decoder does not have. It
is bound into every ``uod_rtab_dec`` and listed in ``dv/sva.f`` and in the
file list of ``uod_rtab_tb``. In simulation the checker does not know the
error pattern, so it states the properties by distance to the code: an entry
that is a codeword decodes clean, an entry one flip from a codeword is
corrected to that codeword's data, and any other entry is flagged
uncorrectable. With an extended Hamming code these are the weight-0, weight-1
and weight-2 properties. Codewords are recognized by their even weight and a
zero XOR of the Hamming positions of their ones, without the masks of the
include file. An entry with an unknown bit, such as the read data of the
table RAM before its first read, is not checked.

Every top-level test of the test list is compiled with ``dv/sva.f``, which
binds these checkers, so they run in every top-level run, and a failed
property fails the run. ``make regress`` runs every line in both simulators,
and ``make test`` runs the lines marked ``ci=simulator`` in the simulator
alone.

6 Planted Faults
================

Each proof was run against deliberate test bugs, each planted in a copy of
the RTL and never in the product, to show that its properties can fail. The
table below lists them.

=================  ======================================================  =======================
Unit               Fault                                                   Failed property
=================  ======================================================  =======================
``uod_rmw``        oldest history match wins instead of the youngest       fwd_no_byte_lost
``uod_rmw``        history compare drops entry 3                           fwd_no_byte_lost
``uod_rmw``        ECS write-back kept on a history match                  ecs_wb_not_stale
``uod_rmw``        history entry 0 takes an empty mark                     fwd_mark_kept
``uod_rmw``        x4 keep mask placed in the addressed half               fwd_no_byte_lost
``uod_ref_laneb``  engine before ECS after a mitigation grant              laneb_ecs_served
``uod_cmd``        slot dispatched last cycle left out of the busy check   cmd_no_busy_dispatch
``uod_cmd``        column command accepted without the open-bank check     cmd_no_col_closed
``uod_cmd``        strap capture never marked done, so the pin is sampled  cmd_org_captured,
                   in every cycle                                          cmd_half_x8
``uod_reg``        ECS_EC latched on a read of byte 1                      reg_ec_high_latched
``uod_cmd``        column command accepted without the table check         cmd_no_col_untrusted
``uod_cmd``        ACT accepted without the table check                    cmd_no_act_refused
``uod_reg``        RTAB_LOST latched on a read of byte 1                   reg_rtab_lost_latched
``uod_ecs``        position advances by two                                ecs_pos_step
``uod_ecs``        results kept after an abort                             ecs_checked_at_position
``uod_ecs``        job column loaded from the position instead of the      none
                   start position
``uod_ref_laneb``  REF sent to the sweep bank instead of the refresh bank  laneb_op_in_window
``uod_eccchk``     checker column of data bit 5 with row 0 inverted        wr_check_quiet
``uod_enc``        expected syndrome of a high-half mark set to the low    wr_check_quiet
                   half's
``uod_dec``        corrected check bit 128 left uncorrected                rd_check_quiet
``uod_dec``        data bit 0 left uncorrected in x4                       rd_check_quiet
``uod_temp``       filter accepts a code held for 15 cycles                temp_filter_held
``uod_temp``       filter accepts a code held for 17 cycles                temp_filter_accepts
``uod_temp``       software range select ignored                           temp_range_select
``uod_temp``       quiet test reads pending bits 15:0 only                 temp_no_rise_busy
``uod_temp``       first cycle of a lower H taken as quiet (lowering flag  temp_no_rise_busy
                   left out)
``uod_temp``       count update left out of the quiet test                 temp_no_rise_hot
``uod_temp``       P in force taken from stage 1 instead of the candidate  temp_change_to_candidate,
                                                                           temp_lower_at_once
``uod_temp``       strict compare for a lowering (equal H waits)           temp_rise_flag
``uod_temp``       a rise never applied, even in a quiet cycle             temp_rise_when_quiet
``uod_temp``       rise-waiting bit taken from the apply term              temp_rise_flag
``uod_temp``       next H always the candidate's                           temp_hot_next
``uod_temp``       scaled window of 1 to 15 left at 0                      temp_cand_pro
``uod_temp``       margin of stage 2 from the current radius instead       temp_cand_hot,
                   of the delayed one                                      temp_cand_pro
``uod_temp``       scale taken for the accepted range instead of the       temp_cand_t_eff,
                   range in use                                            temp_cand_hot,
                                                                           temp_cand_pro
``uod_temp``       floor of radius 2 set to 14                             temp_cand_t_eff,
                                                                           temp_cand_hot,
                                                                           temp_cand_pro
``uod_temp``       synchronized code taken as the range, no Gray decode    temp_range_gray
``uod_sync``       one flop per bit instead of two                         temp_sync_two_flops
``uod_mit_bank``   drop reported also beside an empty holder               mit_nrr_one_outcome
``uod_mit_bank``   holder released by every held choice                    mit_held_release_own,
                                                                           mit_nrr_kept_pending
``uod_mit_bank``   close leaves the NRR row without an outcome             mit_nrr_one_outcome
``uod_mit_bank``   directed NRR step takes the held row                    mit_nrr_cold_directed,
                                                                           mit_nrr_one_outcome
``uod_mit_bank``   bank hot from the chosen entry only, not the hot flags  none (induction fails)
``uod_mit_bank``   NRR or held step taken only from a hot pick             none (induction fails)
``uod_mit_bank``   step returns to the choice instead of idle              none (induction fails)
=================  ======================================================  =======================

The ``uod_ecs`` fault with no failed property survives because a go in the
cycle in which a preset lands is declined, so the loaded column is never
used. This was found by reading the RTL and was not proved with an
equivalence checker. The first fault of
``uod_rmw`` was also run in the top-level test wrm_gap_sweep, and the third
in the datapath unit bench, and the forwarding checker failed in both. The
slot-window fault was run with the job of task ``bmc_short`` at a depth of
12 cycles, and ``laneb_op_in_window`` failed at step 5. Each fault of the tree
checks failed in the base case of its prove task with a trace from reset, the
write faults at step 4 and the read faults at step 6. The checker fault was
also run in the top-level test ``rw_stream``, and ``wr_check_quiet`` failed.

Each fault of ``uod_temp`` and ``uod_sync`` failed with a trace from reset,
in the task that holds its property, between steps 2 and 20. PDR names the
first property that it finds broken, so a fault in the task ``prove`` can
break more properties than its row lists. The base case of ``arith`` names
every property broken in its failing step.

The ``uod_mit_bank`` faults were run with the task ``prove`` of the holder
job. The first four failed in its base case with a trace from reset at steps
4 to 7. The other three passed the base case of 8 cycles and failed the
induction step, so ``make formal`` fails on them, but with no trace from
reset. Two of them differ from the unit only after a threshold rise at the
choice, and the third only after a whole step, both beyond 8
cycles. The first fault was also run in the simulator with the mitigation
unit testbench and its test ``nrr_choice``, and ``mit_nrr_one_outcome``
failed.

7 Limits
========

* The holder proof assumes that no count update reaches the bank in the two
  cycles after a go (section 4.1). The late hot entry that the unit keeps
  for an update in the cycle after a go is therefore not covered by it.
* The holder checker and harness read the unit's hot flags, entry rows,
  step state and kind, NRR row and held row by name, so a rename in
  ``uod_mit_bank`` must be copied into them. The choice is taken to fall two
  cycles after the go, as the mitigation design document gives.

* That lane B addresses a bank only inside its slot window is not proved
  formally (section 3.6). PDR gave no result and the bounded check stops
  short of the first cycle in which a window can close. The bound checker
  ``uod_ref_sva`` asserts the window in simulation.
* The slot-window harness replaces ``uod_mit`` and ``uod_ecs`` by models of
  the requester contract, so even a finished proof would hold only for
  requesters that keep the contract.
* The ECS proof is bounded at 40 cycles, so a fault that shows only after a
  longer run, such as one at the pass end of a full pass without preset, is
  not excluded by it.
* The register proof checks the latch of ECS_EC only, and not the other
  latched registers.
* The entry-code proof covers one encoder and one decoder. The eight
  decoders of a table word, their compare with the row and the table's
  read and write paths in ``uod_row`` are left to simulation.
* No harness applies a reset after the first cycle, so behaviour across a
  reset in mid-traffic is left to simulation.
* The write-check proof ties the check-bit override and the error injection
  off, so it does not show that every write that they alter is skipped. The
  checker test is tied off in both tree-check proofs, so neither shows that a
  test fails every check.
* The tree-check harnesses repeat the wiring of the two checker instances in
  ``uod_top`` and do not read ``uod_top`` itself, so a change of that wiring
  must be copied into them.
* The temperature proof models the synchronizer as two flops that sample the
  pin at each clock edge. Metastability and the third edge that section 15.1
  of the interface specification allows are not modelled. The pin is free in every cycle, so S can take any
  sequence of codes, intermediate codes included, and the filter properties
  hold for all of them.
* The temperature proof covers ``uod_temp`` alone. Its wiring into
  ``uod_mit``, ``uod_act`` and ``uod_reg`` and the bound of section 15.5 of
  the interface specification are left to simulation, and so are the steps
  of section 4.2 that tie ``temp_no_rise_hot`` to the bank harnesses'
  assumption.
* The temperature checker and harness read the unit's candidate registers,
  synchronizer output and decoded range by name (``temp_cand_t_eff_s2``,
  ``temp_cand_hot_s2``, ``temp_cand_pro_s2``, ``temp_code_sync``,
  ``temp_range_sync``), so a rename in ``uod_temp`` must be copied into them.

8 Self-Test Proofs
==================

The self-test unit ``uod_bist`` has two jobs of its own. ``uod_bist_walk``
proves the bank, row and spare order of the walker ``uod_bist_walk`` alone.
``uod_bist`` proves on the whole unit, with its sequencer, walker, march and
fail list, that the test period ends within a bound after an abort. Both run
in ``make formal`` with the other jobs. The command and register properties
of the self-test start, which belong to the jobs ``uod_cmd`` and ``uod_reg``,
are listed with their simulation checkers in section 8.4.

8.1 Jobs
--------

The jobs and their tasks are listed below. The times come from the run of
``make formal`` of section 2.

=================  ========  ===================  ==========================  ======  ======
Job                Task      Engine               Depth                       Result  Time
=================  ========  ===================  ==========================  ======  ======
``uod_bist_walk``  prove     smtbmc bitwuzla      k-induction, 4 cycles       PASS    112 s
``uod_bist_walk``  cover     smtbmc bitwuzla      40 cycles                   PASS    17 s
``uod_bist``       prove     smtbmc bitwuzla      k-induction, 4 cycles       PASS    6 s
``uod_bist``       cover     smtbmc bitwuzla      40 cycles                   PASS    44 s
=================  ========  ===================  ==========================  ======  ======

Both prove tasks are unbounded. Each closes by induction because its harness
states the invariants that the induction needs as assertions
(``helper_*``), which are proved with the properties. The end proof was
first tried with ``abc pdr``, which had not finished after 4 minutes and was
stopped.

8.2 Walker order
----------------

The walker is proved at die size: 32 banks, 8 hard spares a bank with any
free mask, and any row limit, so that a bank holds N = 2^k logical rows for
k from 0 to 16 with the limit set, or 131,072. A position is a bank with a
logical row or a spare index. Its key orders banks first, then the logical
rows, then the spares by index, which is the walk order of section 18.2 of
the interface specification. A position is in range when it is a logical row
below N or a spare whose bit is set in the bank's free mask.

The harness follows one witness position, whose bank, spare flag, row and
index are free inputs held constant over the trace. It counts how often the
witness is visited (``walk_next`` at the witness) or skipped (``walk_skip``
at or before the witness in its bank, with the witness in range). A move in
a cycle of ``walk_stop`` is not a visit, because the walker keeps its
position then. A walk that ``walk_stop`` ends, also in the cycle of its
start, is not checked for completeness. The properties are listed below.

===================  ==========  ===================================================
Property             Kind        Statement
===================  ==========  ===================================================
``walk_once``        unbounded   The witness is visited or skipped at most once in
                                 a test.
``walk_all``         unbounded   When a walk ends without a stop, the witness has
                                 been visited or skipped once if it is in range and
                                 never otherwise.
``walk_order``       unbounded   Every visit has a higher key than the previous visit
                                 of the same test.
``walk_skip_total``  unbounded   When a walk ends without a stop, BIST_SKIP plus the
                                 number of visits equals the positions of all 32
                                 banks, N plus the free spares of each bank.
``walk_ends``        unbounded   While the walker holds a position, fewer than
                                 32 (N + 8) moves have been made.
===================  ==========  ===================================================

With ``walk_once`` and ``walk_all``, every position in range is visited or
skipped exactly once, so the positions skipped are the positions in range
less the visits, and ``walk_skip_total`` makes BIST_SKIP equal to that
number. Every move consumes at least one position, so the walk ends at the
latest with the move that consumes the last one (``walk_ends``).

The harness assumes the walker's handshake with ``uod_bist``, listed below.

* ``walk_next`` and ``walk_skip`` are never high in one cycle. In
  ``uod_bist`` a skip is decided either when a row is due or at the bank
  grant, never both in one cycle.
* ``walk_clear`` comes only while ``walk_valid`` is low. ``uod_bist`` takes a
  clear only outside the period.
* The free mask holds while the walker stays in one bank. The mask is the
  bank's hard valid bits inverted, and the period refuses every repair and
  reload that could change them until the march has ended.

The cover task sets the row limit with k up to 2, so that a whole walk of 32
banks fits in its 40 cycles. It reaches a visit of a spare, a skip that takes
a later spare and the end of a walk with a skip.

8.3 End after an abort
----------------------

The abort counts from the cycle in which the unit takes it, the cycle in which
``reg_bist_abort`` is high with ``cmd_bist_go`` or while the unit drains,
marches or runs a repair. That is one cycle after the BIST_CMD write (section
18.5 of the interface specification). The properties are listed below.

========================  ==========  ==============================================
Property                  Kind        Statement
========================  ==========  ==============================================
``bist_abort_end``        unbounded   With the answer bounds below, ``bist_end``
                                      comes no later than 218 cycles after the
                                      abort is taken.
``bist_abort_end_own``    unbounded   With no bound on the answers, ``bist_end``
                                      comes no later than 210 cycles after the abort
                                      is taken plus the cycles after it in which the
                                      unit waited for an answer.
``bist_end_in_period``    unbounded   ``bist_end`` is high only while
                                      ``bist_active`` is.
========================  ==========  ==============================================

The bound allows for a row whose bank is granted in the cycle of the abort,
which completes with its ACT, tRCD (7 cycles), three elements of 64 codewords
and its PRE with tRP (7 cycles). The march is over in the cycle after the
release, and the end then waits for the refresh side to go idle. A waiting
cycle is one in which a lane B request or a lookup is held without its
answer, a repair runs without its done pulse, or ``bist_end_req`` is high
without ``ref_bist_idle``. A bank request is not counted, because the unit
withdraws a request without a grant in the cycle after the abort is taken,
and the bounds hold with no bank grant at all after the abort.

The answer bounds of ``bist_abort_end`` are given below. They are the
harness's choice, and the specification gives no such bound.

======================  ===================================  ===========
Answer                  Request                              Most cycles
                                                             without it
======================  ===================================  ===========
``ref_bist_gnt``        ``bist_bank_req``, before the abort  4
``ref_lb_bist_gnt``     ``bist_lb_req``                      2
``row_bist_map_valid``  ``bist_map_req``                     4
``row_bist_rpr_done``   ``bist_rpr_req`` (repair running)    8
``ref_bist_idle``       ``bist_end_req``                     4
======================  ===================================  ===========

The harness also assumes that every answer comes only while its request is
held (a repair done only after the repair request), and that a start comes
only outside the period and is never also refused. The job reads the
walker, the march and the fail list at their die size, with no state cut. The array
data, the lookup result, the free masks, the lost banks, the repair results
and the BIST_CTL fields are free, so any mix of tested, failing and skipped
rows can precede the abort.

The cover task reaches an abort in the drain, an abort while a row waits for
lane B, a bank request withdrawn after an abort (``cover_abort_withdraw``) and
an end after an abort. An abort during a repair is not reached,
because a repair needs a tested failing row, more than 200 cycles into the
period. The proof covers that case, but no trace shows it reachable.

8.4 Simulation checkers
-----------------------

``dv/sva/uod_bist_fv_sva.sv`` holds two checkers. ``uod_bist_walk_fv_sva``
is bound into ``uod_bist_walk`` and asserts the five walker properties with
the harness's expressions. It draws a new witness with ``$urandom`` at each
start, a logical row up to one past the last row so that a row out of range
is also drawn. It asserts the three assumptions of section 8.2 as
``walk_in_one_move``, ``walk_in_clear_idle`` and ``walk_in_free_steady``.
``uod_bist_end_fv_sva`` is bound into ``uod_bist`` and asserts
``bist_abort_end_own``, with the waiting cycles of section 8.3, and
``bist_end_in_period``. ``bist_abort_end`` has no
simulation twin, because the block's own answers can take longer than the
harness's bounds. ``bist_abort_end_own`` holds it without them. Both
checkers are listed in ``dv/sva.f``.

The new properties of the command and register jobs are mirrored in
``dv/sva/uod_formal_props_sva.sv`` under the same names, as listed below.

============================  ==================  =================================
Formal property               Job                 Checker (bound into)
============================  ==================  =================================
``cmd_period_no_dispatch``    ``uod_cmd``         ``uod_cmd_bist_fv_sva`` (uod_cmd)
``cmd_bist_one_result``       ``uod_cmd``         ``uod_cmd_bist_fv_sva`` (uod_cmd)
``cmd_bist_go_idle``          ``uod_cmd``         ``uod_cmd_bist_fv_sva`` (uod_cmd)
``cmd_rcd_floor``             ``uod_cmd``         ``uod_cmd_bist_fv_sva`` (uod_cmd)
``reg_bist_start_pulse``      ``uod_reg``         ``uod_reg_bist_fv_sva``
                                                  (uod_reg_bist)
``reg_bist_abort_pulse``      ``uod_reg``         ``uod_reg_bist_fv_sva``
                                                  (uod_reg_bist)
``reg_bist_clear_pulse``      ``uod_reg``         ``uod_reg_bist_fv_sva``
                                                  (uod_reg_bist)
``reg_bist_entry_latched``    ``uod_reg``         ``uod_reg_bist_fv_sva``
                                                  (uod_reg_bist)
============================  ==================  =================================

The command harness follows one tagged bank, and its checker keeps the ACT
age of all 32 banks for ``cmd_rcd_floor``. The register harness checks
``reg_rdata`` one cycle after a read of BIST_ENTRY bytes 1 to 3, and its
checker checks the group's byte ``reg_bist_rdata`` in the cycle of the read.
``uod_reg`` registers the OR of the group bytes into ``reg_rdata``, so that
merge is checked by the harness and not by the checker.

The checkers ran without a failure in the top-level tests ``rw_single``,
``bist_random_stuck``, ``bist_repair`` and ``bist_abort_inflight`` with seed
1 in the simulator. The unit testbench ``uod_bist_tb`` lists
``dv/sva/uod_bist_fv_sva.sv``, and its test ``bist_unit`` passed with seeds 1
to 3 in the simulator and in Verilator with the withdrawal of section 8.3. The
assertions ``walk_order``, ``walk_skip_total``, ``cmd_bist_go_idle``,
``reg_bist_entry_latched`` and ``bist_abort_end_own`` were also altered in
copies of their files so that they must fail, and each altered copy failed in
``bist_repair`` or ``bist_abort_inflight``. This shows that the four checkers
are bound and reached. The other assertions were not altered.

8.5 Planted faults
------------------

The faults below are deliberate test bugs, each planted in a copy of the RTL
and never in the product.

=================  ======================================================  ===========================
Unit               Fault                                                   Failed property
=================  ======================================================  ===========================
``uod_bist_walk``  next spare searched from the current one, not above it  ``walk_order`` (step 5)
``uod_bist_walk``  skip amount without the free spares                     ``walk_skip_total`` (step 36)
``uod_bist``       row started at a grant in spite of an earlier abort     none (induction fails)
``uod_bist``       bank request kept after an abort until its grant        none (induction fails)
=================  ======================================================  ===========================

Each walker fault failed a helper in the induction of the prove task and in
a bounded run of 40 cycles with the row limit at k up to 2. With the helpers
removed, that bounded run failed the property in the table at the step
given. Each ``uod_bist`` fault fails ``helper_left`` in the induction step
only, so ``make formal`` fails on it, but with no trace from reset. A trace
of the first would need the abort after a first row, more than 200 cycles
into the period, and one of the second a grant held past the depth of 4
cycles. In simulation the second fault fails ``a_bank_withdrawn`` of
``uod_bist_sva`` and the check of ``test_abort_grant`` in ``bist_unit``.

8.6 Limits
----------

* The walker proof covers the walker alone. That ``uod_bist`` tests the row
  of every visit, and only that row, is not proved. A row whose bank grant
  comes in the cycle in which the abort is taken is tested, and the walker
  stops without stepping past it.
* A skip in the cycle in which the abort is taken still adds its rows to
  BIST_SKIP. The walk is then stopped, so the proof does not check it.
* The answer bounds of ``bist_abort_end`` are not those of ``uod_ref`` and
  ``uod_row``, which can make the march wait longer (a bank grant waits for
  the bank's refresh and mitigation steps). After the abort the bank grant is
  not needed. ``bist_abort_end_own`` holds for any waits, and neither
  property shows that the answers come at all.
* An abort that the unit ignores (after the march with no repair running)
  starts no count, and the end of a period without an abort is not proved.
* The end harness reads the unit's phase, row step, drain count, march state,
  timer, element and the list's repair flags by name, so a rename in
  ``uod_bist``, ``uod_bist_march`` or ``uod_bist_list`` must be copied into
  it.
* No harness applies a reset after the first cycle.
