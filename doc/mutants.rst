===============
Mutation Tests
===============

The mutation tests measure whether the unit tests notice a small fault in the
RTL. A fault is a change of one operator or constant on one line. Each fault
is applied to a copy of the RTL in the build folder, and the unit bench of the
faulted file is run on that copy. The fault is killed when the test fails.
These faults are deliberate test bugs, and none of them is ever applied to
``rtl/``. The table of faults is ``dv/mutants/mutants.tsv``.

1 Drawing the Lines
===================

``scripts/mutants_draw.py`` draws the lines once, for the whole block. The
candidates are the logic lines of ``rtl/uod_*.v`` and of the ``rtl/lib`` files
that the simulation file list names. ``uod_top.v`` holds only instances and
is left out, and so are the include files, because one of them is generated
and the others hold constants. Declarations, parameters, loop headers and
generate conditions are not logic lines. A line in the reset branch of a data
register is also left out, because no port shows that value before the first
valid transfer.

Row M55 is the one row that lies in an include file, and it was not drawn
there. It was drawn on the ``write_at`` function of ``uod_reg_log.v``. When
every register group took its access functions from ``uod_reg_access.vh``,
the row was moved to the same fault on the line of that file, which now
faults the write decode of all the register groups at once.

The candidate lines are listed by file and line number and shuffled once by
``shuf``. Its random source is a SHA-256 stream of a fixed seed string
(``uod-mutants``), so the same RTL always gives the same draw. The shuffled
lines are taken in order. Each line gets the first operator of section 2 that
applies to it, at its leftmost place, and a line where none applies is
skipped. A line is a control line when it is a branch condition or when the
signal that it drives is a single bit, a state, a valid, request or grant
signal, a flag, a counter or a pointer. All other lines are data lines. The
draw stops when it holds 15 lines of each class.

The table in use was drawn from the committed RTL in which every unit existed.
A row leaves the table only when its mutant does not build or its line is
gone. A later draw (``--append``) keeps every row and only adds rows.

A draw for a change of the RTL is made with ``--changed-since REV``. The
candidates are then only the lines that the RTL adds or modifies relative to
the git revision ``REV``, as ``git diff -U0 REV -- rtl/`` lists them, and the
script refuses to draw while ``rtl/`` holds uncommitted changes. The shuffle,
the operators and the classes are those above. In this mode ``--per-class``
counts only the rows that the draw adds, so ``--append --changed-since REV
--per-class 3`` adds three control and three data rows to the table. When the
changed lines give too few rows of either class, the draw fails and the table
is left as it was.

Each row runs the unit bench whose file list compiles its file, with the
first test name that the regression test list gives for that bench.
The register file (``uod_reg.v`` and its group modules) has no bench of its
own. The command unit bench compiles it, instantiates it and checks every
register read against its register map, so its rows run
``uod_cmd_tb cmd_unit``. A row on a file that no unit bench
compiles runs the top-level test named by ``--top-test NAME``, which must be
a ``top`` line of the test list.

2 Operators
===========

The operators are tried in the order of the following table.

=====  ===============================  ==========================================
Order  Operator                         Notes
=====  ===============================  ==========================================
1      ``==`` and ``!=`` swapped
2      ``&&`` and ``||`` swapped
3      ``&`` and ``|`` swapped          binary and reduction forms
4      ``<`` and ``<=`` swapped         comparisons only, never an assignment
5      ``>`` and ``>=`` swapped         shifts are not touched
6      ``+ 1`` to ``+ 2``, ``- 1`` to   not inside a bit range or a replication
       ``- 2``                          count
7      ``1'b1`` and ``1'b0`` swapped
8      a ``~`` or ``!`` dropped
9      the arms of ``? :`` swapped      both arms on the line
=====  ===============================  ==========================================

3 Running the Mutants
=====================

``scripts/mutants_run.py`` runs the table, and ``make mutants`` calls it.
Every row gets its own copy of ``rtl/`` and ``dv/``, and its line is rewritten
by exact replacement of the old text with the new. A row whose old text is no
longer found on its line is applied to the nearest line that holds the same
code. Every copy is parsed with slang before the run. The row's test then runs
in the simulator with the command, seed and plusargs of the regression, and
the run is judged as in ``make test``. A row whose test names the bench
``top`` runs the top-level testbench (``dv/tb.f``, top module ``tb_top``) with
the bound checkers, and its parse and equivalence proof read the RTL of
``rtl/uod.f``.

The unchanged design is run first on every bench that the rows use, and a row
whose bench fails there is not run. A row whose status reads ``equivalent``
must, when it survives, also be proved equal to the original module, as
described in section 3.1. A row whose status reads ``equivalent-sequential``
must instead be proved equal from reset, as described in section 3.2. The
outcomes are listed in the following table.

==============  ==========================================================  ========
Outcome         Meaning                                                     Fails
==============  ==========================================================  ========
killed          the test failed, its cycle watchdog included                no
survived        the test passed                                             yes
survived, with  the row is waived or proved equivalent                      no
reason
build-error     the copy does not parse, or the simulator did not build it  yes
line-gone       no line of the file holds the old text                      yes
timeout         the run passed the wall-clock limit                         yes
baseline-fail   the unchanged design fails the row's test                   yes
no-bench        the file list of the row's bench does not exist             yes
unproved        the equivalence proof did not pass                          yes
==============  ==========================================================  ========

A build error and a time-out are never counted as kills. At most two rows may
be waived, each with its reason in the status column.

The ``--units`` option runs only the rows of the named units (``uod_enc``,
``uod_mit`` or ``lib``, for example), so that the rows of a unit can join CI
when the unit's own tests pass.

3.1 Equivalence Proof
---------------------

The rows were first proved with eqy, which split the faulted module into
partitions at its named signals. Row M21 then needed 1,018 partitions and ran
past the time limit, so the runner now proves every row with the single miter
below, which states the same equality in one call of Yosys's SAT solver.

The proof is a Yosys script that the runner writes into the row's folder
(``equivalence.ys``). Both copies of the faulted module are read and
flattened, and every register is cut into ports. Its present state becomes an
input, and its next state, clock, reset and reset value become outputs. The
two copies are joined into one combinational miter in which they share every
input, the register states included. The SAT solver then shows that no input
makes any output of the two copies differ, where an undefined value in the
original module matches any value.

The two copies start from the same state, and each next state and each output
is the same function of that state and the inputs, so the copies stay equal
for any number of cycles. The result is therefore an unbounded proof, found
without enumerating cycles or partitions. A fault that changes the reset value
or the encoding of a register cannot be proved this way, even where no port
ever shows the difference (row M14 is such a case).

A fault whose module is held in range by the module around it, as when the
inputs of a sub-module are formed by its parent, is proved in that enclosing
module. Its status then reads ``equivalent in MODULE``, and the miter is built
around the named module with the faulted sub-module inside it.

The proof passes only when Yosys exits with zero and its log holds the
solver's success line. A counterexample, a crash, a missing Yosys or a run
past the wall-clock limit of ``make mutants`` (``TEST_TIMEOUT``, 900 s) ends
the row as ``unproved``.

3.2 Sequential Proof
--------------------

The proof of section 3.1 compares the copies in every register state, also in
states that no run from reset reaches. A fault that changes the module only in
such states fails it. A row of this kind has the status
``equivalent-sequential`` and is proved from reset by SymbiYosys instead.

Both copies are read through ``read_slang`` and flattened, and Yosys's
``expose -dff`` makes every register an output. ``miter -equiv`` joins the
original and the faulted copy into one module in which they share every input,
with one assertion that every output of the two copies, the registers
included, is equal in every cycle. A harness of the module,
``formal/mutants/<module>_seq.sv``, instantiates this miter. It holds reset in
the first cycle, constrains the inputs by the module's contract with its
surroundings (section 3.3), and states lemmas on the original module's
registers, which it reads through the miter's ``gold_`` outputs. The lemmas
are the invariants that an induction of one cycle needs. For ``uod_mit_bank``
no row is held by two entries, a lookup in flight still matches the entries,
every hot flag equals the compare of its count with the threshold in force,
the registered lowest cold entry is one-hot and current, the registered pick's
index is below 18, and the PRE flag of a step is set only in ``STEP_RUN``. In
``STEP_SELECT2`` the choice is hot exactly when a hot flag is set, and a late
choice has an index below 18.

The runner writes the SymbiYosys files and runs them in two steps, with the
engine smtbmc and the solver bitwuzla. Once in every run, beside the baseline
runs, the original module is joined with itself, without the equality
assertion. Its lemmas are proved by k-induction of depth 1, and a cover job
of 10 cycles must reach every cover point of the harness, which shows that
the contract leaves a counter reset, a hit update and each case of the choice
reachable. Each row then proves its miter's assertion by k-induction of depth
1, with the lemmas as assumptions. This is sound because the lemmas hold in
every state reached from reset under the same contract. A proof by
k-induction holds for any number of cycles, so the result is unbounded. Like
the proof of section 3.1 it pairs the registers of the copies, so it cannot
prove a fault of a reset value either.

A row passes only when its own job and both jobs of its module end in PASS.
A failed, undecided or erroneous job, a missing tool or harness and a run
past ``TEST_TIMEOUT`` end the row as ``unproved``. The row's line of the
report gives the time of its job and of the two jobs of its module.

3.3 Contract of the Bank
------------------------

The harness ``formal/mutants/uod_mit_bank_seq.sv`` constrains the inputs of
``uod_mit_bank`` as in the following table, which also names the rows that
need each assumption. These are all its assumptions.
Every other input, the counts, the hot flag of the update, the go and its
kind, the NRR row, its close and the lane B grant and skip included, is free
in every cycle, and so is the reset after the first cycle.

===  ===============================================  ===============================================  ========
No.  Assumption                                       Reason                                           Rows
===  ===============================================  ===============================================  ========
1    ``mit_threshold`` equals ``mit_threshold_next``  The hot threshold in force is a register whose   M74
     of the cycle before                              D input is ``temp_hot_thr_next`` (mitigation
                                                      design, section 2).
2    ``mit_threshold_next`` is above                  A rise waits for a cycle in which no bank has    M74
     ``mit_threshold`` only in a cycle in which no    pending work (interface specification, section
     entry of the bank is hot                         15.3), and a hot row is pending work (section
                                                      11.2).
3    no lookup in the cycle after a lookup            Two ACTs to one bank are at least two cycles     M74, M77
                                                      apart (mitigation design, section 1).
4    an update follows a lookup two cycles earlier    The new count of an ACT arrives in cycle a+2,    M74, M77
     and carries its row, hit flag and index          and ``uod_mit`` carries the lookup's result to
                                                      it (mitigation design, section 1).
5    ``mit_same_row_s2`` is the compare of            ``uod_mit`` forms it from the rows of the two    M74, M77
     ``mit_prow_s2`` with ``mit_prow_s0``             lanes for the forward of section 1 of the
                                                      mitigation design.
6    a counter reset arrives only while               The reset ACT is the aggressor ACT of the        M74
     ``mit_op_pre`` is high                           bank's own step (mitigation design, section 3).
                                                      Lane B places it in the cycle after its grant,
                                                      and its update follows two cycles later, while
                                                      the PRE grant comes at least tRAS after the ACT
                                                      grant.
===  ===============================================  ===============================================  ========

Every assumption was checked to be needed by a bounded run of the same
miter from reset, without the lemmas and with that assumption left out. The
run finds a trace in which M74 differs from the original within 8 cycles
without assumption 1, 2, 3, 4 or 6 and within 13 cycles without 5. It finds
one in which M77 differs within 13 cycles without assumption 3 or 4 and
within 17 cycles without 5. M77 was not run without assumption 1, 2 or 6.
Its proof runs under all six, because the harness serves every row of the
module.

Assumption 2 is the rule of the specification. The rule that ``uod_temp``
applied up to release 1.6 allowed a rise in the first cycle of a lowering,
because ``alert`` and MIT_PEND are registered from the hot flags of the cycle
before. A bounded run of the harness with assumption 2 replaced by that rule
as one bank sees it found a trace of 8 cycles in which M74 changes the step.
A lowering made a cold wave entry and a table entry with a higher count hot
in the ``STEP_SELECT1`` cycle of an NRR step, a rise to a value between the
two counts was decided in the same cycle, and in ``STEP_SELECT2`` the
registered pick, the wave entry, was cold again while the table entry was
hot. The original module broke the bound checker's ``a_choice_sees_hot`` in
that trace. Release 1.7 holds a rise decided in the first cycle of a
lowering (interface specification, section 15.3), which rules that trace
out. The bounded run was not repeated with the rule of release 1.7, so the
proof of M74 rests on assumption 2. The temperature proof's
``temp_no_rise_hot`` and the hot-flag rules give that assumption for every
bank, by the argument of section 4.2 of the Formal Proofs document, whose
steps through ``uod_mit`` are reasoning on the RTL checked in simulation.

4 Results
=========

The table was drawn from the committed RTL in which all eleven units first
existed, and every row was run. Rows M01, M12 and M22 then left the table
because later timing work rewrote their lines in ``uod_mit_bank.v`` and
``uod_mit_pick.v``, and a later draw added M31 to M33. For the x4
organization, a draw limited to the lines that it added or changed since the
release 1.0 commit (``--changed-since``) added M34 to M39, three of each
class, and the table was committed before they were run. The fill of half
marks then rewrote the lines of M37 and M38, which left the table, and a
draw limited to the lines that it added or changed since the release 1.1
commit added M40 to M43, two of each class, committed before they were run.
For the self-checking trees, a draw limited to the lines that they added or
changed since the release 1.2 commit added M44 to M47, committed before they
were run. Those lines hold only two data lines to which an operator of
section 2 applies, so the draw could not give three of each class and took
two of each. Rows M44 to M46 moved with the register-file split from
``uod_reg.v`` to ``uod_reg_ecc.v``, which holds the same lines, and only
their file and line columns changed, and all three were run again on the
split files with ``--ids`` and killed. For the errant-address log, a draw
limited to the lines that the log, the register-file split and the log's
feeds in ``uod_rmw``, ``uod_dec`` and ``uod_row`` added or changed since the
release 1.3 commit added M48 to M57, five of each class, committed before
they were run. The rows on ``uod_log`` ran the top-level test
``log_full_rate``, which ``--top-test`` named. Nine of the ten were killed at
their first run with ``--ids``. M52, which drops the spare bit of the tag of
a lane B activation, survived, because no ECS read of a spare row reached
the log in that test. The new test ``log_ecs_spare`` checks the tag of ECS
events on spare rows, M52 now names it, and it is killed. For temperature
scaling, a draw limited to the lines that it added or changed since the
release 1.4 commit added M58 to M65, four of each class, committed before
they were run. Seven fell on ``uod_temp`` and one on the synchronizer
wrapper, and all eight ran the unit testbench ``uod_temp_tb`` and were
killed at their first run with ``--ids``. For neighbor refresh, a draw
limited to the lines that it added or changed since the release 1.5 commit
added M66 to M73, four of each class, committed before they were run. Five
fell on ``uod_mit`` and ``uod_mit_bank`` and ran ``uod_mit_tb all``, and
three on ``uod_ref_slot``, whose test column names the scheduler bench's
neighbor refresh test ``ref_nrr`` instead of ``ref_unit``, which sends no
NRR slot; the column was set before any run. All eight were killed at
their first run with ``--ids``.

After release 1.6, the choice of an NRR or held step was changed to see a
row that turns hot in its select cycle, ``uod_mit`` lost its threshold
aliases and had its pick load rewritten, and the register groups took their
access functions from one include file. M32's line in ``uod_mit`` now forms
the load from the take term, so the row was moved to the same fault on that
line (the ``&`` before the existing-row term made ``|``), and ``victims_r2``
kills it. M55 moved to the include file, as section 1 describes, and is
killed. A draw limited to the lines changed since the release 1.6 commit
then added M74 to M77, committed before they were run. Those lines hold only
two data lines to which an operator of section 2 applies, the index and the
row read of the choice in ``uod_mit_bank``, so the draw could not give four
of each class and took two of each. All four fell on ``uod_mit`` and
``uod_mit_bank``. They run ``uod_mit_tb all``, which runs every faulted line,
so the test column was kept. M75 (the hot compare of lane A made ``>``) and
M76 (the arms of the choice's index swapped) were killed at their first run
with ``--ids``. M74 and M77 survived, and the proof of section 3.1 fails for
both. The sequential proof of section 3.2 was then added, and it proves both
equal to the original from reset (section 5). The rule that an insertion
never replaces an entry made hot by a lowering in the cycle of the insertion
then moved the lines of ``uod_mit_bank.v``, and the line column of its rows
was updated. The whole table was run again on that tree.

For the protected hard-repair table and the rise rule of release 1.8, a draw
limited to the lines changed since the release 1.7 commit added M78 to M85,
four of each class, committed before they were run. The fix that keeps an NRR
whose lookup found the table uncorrectable out of its bank rewrote the line
of M72 in ``uod_mit``, so M72 left the table (its line is gone), and M83 fell
on the rewritten line with the same fault. Five rows were killed at their
first run with ``--ids``. Three survived: M78 (the ECS want term's first
``&`` made ``|``) and M85 (the lost vector's ``|`` made ``&``) ran tests that
do not reach their lines, the full-pass ECS bench and ``row_unit``. Their
test columns now name ``uod_ecs_tb ecs_unit`` and ``uod_row_tb row_tab``,
written for this release, which kill both. M80 fell on the range check of
``read_word``, a testbench access task of the RAM's simulation model that no
port of the model depends on, so the row is equivalent for the RAM, and the
proof of section 3.1 shows it. The check itself is not covered by a mutant. The read-address select of
the hard table gained the scrub as a fourth requester, which rewrote the
line of M30 in ``uod_row``, so M30 left the table as well (its line is
gone), after the whole table had been run on the release 1.8 tree.

For the self-test of release 1.9, a draw limited to the lines changed since
the release 1.8 commit added M86 to M97, six of each class, committed before
they were run. The split of the row unit moved the line of M05 into
``uod_row_rpr.v`` and the split of the command unit moved the line of M16 into
``uod_cmd_viol.v``, each with its text unchanged, so only their file and line
columns changed. M16's proof in the new sub-module alone failed, because the
masks that keep its default unread come from the decode of ``uod_cmd``, and
the row is now proved in ``uod_cmd`` (section 3.1). Ten new rows were killed
at their first run with ``--ids``. M96 (the free term of the self-test repair
choice made an ``|``) survived ``row_unit``, which sends no self-test repair,
and its test column now names ``uod_row_tb row_bist``, which kills it. M91
set the reset value of the march's row-failure flag to 1. Every row start
clears the flag before its result is read, so no port shows the fault, and
the proof of section 3.1 cannot show a change of a reset value. The bound
checker of ``uod_bist`` now compares each row's result with a compare of its
own and asserts that no row has failed before the first is tested, which
kills M91 in the same test. The later fixes of the self-test unit (the
repair start, the abort in the go cycle, the control capture and the
withdrawn bank request) changed ten lines, of which two are control lines
and none a data line to which an operator of section 2 applies, so a draw
limited to them (``--changed-since`` the commit before the fixes,
``--per-class 1``) was refused by the table script, as for release 1.7, and
no row was drawn on them. Rows M05, M86, M87, M88 and M93 of
``uod_row_rpr.v`` moved two lines down with the named state widths, with
their text unchanged, and only their line columns changed.

The later mends of release 1.9 (the drops of a PRE and a slot command under
the array's floors, the step admission by radius with the radius carried on
the go, the refresh order, the REF_SEL readback, the refresh violation event
and the injection take) removed the readback register of ``uod_ref_credit``,
so M07 left the table (its line is gone). A draw limited to the lines changed
since the release 1.9 commit (``--changed-since 4f8c510 --per-class 3``,
seed 23) then added M98 to M103, three of each class, committed before they
were run. Four were killed at their first run with ``--ids``. M100 loads the
step timer of ``uod_mit_bank`` with all ones as a step enters its run state,
which delays the step's first operation by 30 cycles, and the mitigation
unit's bench does not time its steps against a slot. M103 (the held group of
the refresh order made an ``|``) ran ``ref_unit``, which holds no NRR
request. Their test columns now name ``top nrr_idle`` and ``uod_ref_tb
ref_nrr``, which kill both.

The figures come from ``scripts/mutants_run.py`` on the whole table, which
is what ``make mutants`` runs. They are summarized by class in the following
table.

=========  ====  ======  ==========  ======  ========
Class      Rows  Killed  Equivalent  Waived  Survived
=========  ====  ======  ==========  ======  ========
control    48    45      2           1       0
data       47    42      5           0       0
all        95    87      7           1       0
=========  ====  ======  ==========  ======  ========

The rows fell on the units as in the following table.

==========  ========================  ====  ======  ======================
Unit        Test                      Rows  Killed  Not killed
==========  ========================  ====  ======  ======================
uod_mit     uod_mit_tb all            18    15      M14 (waived), M74, M77
                                                    (equivalent)
uod_mit     top nrr_idle              1     1
uod_cmd     uod_cmd_tb cmd_unit       8     7       M16 (equivalent)
uod_ref     uod_ref_tb ref_unit       8     6       M21, M33 (equivalent)
uod_ref     uod_ref_tb ref_nrr        4     4
uod_ecs     uod_ecs_tb ecs_unit       5     4       M20
uod_act     uod_row_tb row_unit       3     3
uod_row     uod_row_tb row_unit       8     8
uod_row     uod_row_tb row_tab        1     1
uod_row     uod_row_tb row_bist       1     1
uod_bist    uod_bist_tb bist_unit     3     3
uod_trn     uod_ecs_tb ecs_unit       1     1
uod_rmw     uod_datapath_tb datapath  8     8
uod_dec     uod_datapath_tb datapath  2     2
uod_enc     uod_datapath_tb datapath  1     1
uod_reg     uod_cmd_tb cmd_unit       8     8
uod_eccchk  uod_datapath_tb datapath  1     1
uod_log     top log_full_rate,        5     5
            top log_ecs_spare
uod_temp    uod_temp_tb temp_unit     7     7
lib         uod_temp_tb temp_unit     1     1
lib         uod_row_tb row_unit       1     0       M80 (equivalent)
==========  ========================  ====  ======  ======================

Every kill is a failed check of the bench or of a bound checker. No row
failed to build or ran out of time.

5 Survivors
===========

The rows that the first runs did not kill are listed in the following table.
Rows M16, M20, M21, M33 and M80 are proved equal to the original module on
every run, by the proof of section 3.1 (M16 inside ``uod_cmd``), and rows M74 and M77 by the sequential
proof of section 3.2. Row M14 is the one waiver, and it is equal to the
original by the reasoning given.

====  =================  ==========================================================
Row   Handling           Reason
====  =================  ==========================================================
M14   waived             ``mit_step_timer`` in ``uod_mit_bank`` is read only in
                         STEP_RUN and STEP_DONE, and the only entry to STEP_RUN
                         loads it with zero, so its reset value is never seen. The
                         proof of section 3.1 pairs the registers and sees the
                         reset values differ, and so does the proof of section
                         3.2. A sequential miter proof that compared the ports
                         only (SymbiYosys, abc pdr) did not finish in 20
                         minutes.
M16   equivalent in      ``lowest_bank`` in ``uod_cmd_viol`` returns its default
      uod_cmd            only for an empty mask. A violation is raised only for a
                         known command, which covers at least one bank, so the
                         default never reaches a port. A partitioned eqy proof
                         cut the logic at the named bank masks and could not show
                         this, and the row was waived until the proof of section
                         3.1 showed it. Since the violation flags moved into
                         ``uod_cmd_viol``, whose masks are inputs, the proof runs
                         in ``uod_cmd``.
M33   equivalent         ``lowest_bank`` in ``uod_ref_laneb`` returns all ones
                         instead of zero for an empty vector. An empty candidate
                         vector loads neither the refresh request nor its bank
                         register, so the default never reaches a register.
M20   equivalent         The ECS chunk length is a minimum. For equal operands
                         both compares pick the same value.
M21   equivalent         Every arm of the loop writes every bit of
                         ``ref_slot_cover_p2``, so the default assignment is never
                         seen.
M74   equivalent,        ``mit_bank_hot`` in ``uod_mit_bank`` joins the choice's hot
      sequential         flag and the live hot flags with ``|``, and the fault makes
                         it ``&``. The signal is read only in STEP_SELECT2, where
                         the choice and the hot flags agree in every state reached
                         from reset under the contract of section 3.3, which the
                         lemmas of the harness prove. The proof of section 3.1
                         fails on a register state that no run reaches (an entry
                         hot but not valid). The proof assumes the rise rule of
                         the specification (section 3.3).
M77   equivalent,        The default of the choice's row read in ``uod_mit_bank``
      sequential         is used only for an index above 17. A step takes the row
                         only when the registered pick found an entry, whose index
                         is then below 18, or when an update in STEP_SELECT1 left
                         its entry hot, whose index is that of the written entry
                         and below 18 because no row is held by two entries. The
                         proof of section 3.1 fails on a register state that no
                         run reaches (the pick found at index 26).
M78   killed             The first ``&`` of the ECS want term made ``|``, so ECS
                         asks for slot time while it is off or blocked. The
                         full-pass bench always runs ECS in automatic mode and
                         never blocks it, so the row now names ``ecs_unit``.
M80   equivalent         The range check of ``read_word`` in the RAM's simulation
                         model never fires. The function is a testbench access
                         that no port of the model reads, so the model's ports
                         are unchanged, which the proof of section 3.1 shows.
M85   killed             The lost vector keeps only banks that are lost already,
                         so no bank is ever marked lost. ``row_unit`` plants no
                         table error, so the row now names ``row_tab``.
====  =================  ==========================================================

The proofs of section 3.1 for M74 and M77 were run once with ``--ids`` on a
copy of the table that marked both rows equivalent. Both ended as unproved,
and the solver's counterexamples are the states named above. Rows M74 and M77
also passed ``uod_mit_tb nrr_choice`` with seeds 1 and 2 and ``uod_mit_tb
all`` with seed 2, and M74 passed the top-level tests ``nrr_bound``,
``nrr_rfm_held``, ``nrr_held_then_own`` and ``nrr_drop``, each run once on the
row's copy outside ``make mutants``.

The proofs of the equivalent rows took the times in the following table in
one run of ``make mutants`` of the whole table with ``JOBS=3``, on a machine
that was running the regression and the layout at the same time. Each time is
the wall time of the proof, from the row's line in the report. The two jobs
of section 3.2 on the original ``uod_mit_bank`` took 23.1 s (lemmas) and 7.3 s
(cover) in the same run, once for both rows.

===  ===============================================  ========  ======
Row  Method                                           Run time  Result
===  ===============================================  ========  ======
M16  combinational miter in ``uod_cmd`` (3.1)         5.9 s     proved
M20  combinational miter, registers cut (3.1)         0.3 s     proved
M21  combinational miter, registers cut (3.1)         33.2 s    proved
M33  combinational miter, registers cut (3.1)         1.7 s     proved
M74  miter from reset, k-induction of depth 1 (3.2)   19.5 s    proved
M77  miter from reset, k-induction of depth 1 (3.2)   27.9 s    proved
M80  combinational miter, registers cut (3.1)         1.2 s     proved
===  ===============================================  ========  ======

``make mutants`` runs in ``make ci``. Every row is killed, proved or waived,
and the run above passed.
