============================
Ulysses-ODECC Known Issues
============================

1 Open Items
============

The list below holds every failing test, missed target, unbuilt feature and
known weakness of the block as it stands, with its reason. A failing test
stays in the test list and is named in the known-issues list of the tests,
which keeps it from failing ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Routed netlist not simulated
     - ``make pnr`` places and routes the whole block and meets its pass
       criteria at both corners (Ulysses-ODECC Synthesis Results, section 3).
       The routed netlist is proved equal to the RTL by ``make eqcheck``
       (section 4 of the same document) but has not been simulated from
       unknown values.
   * - Register-file macros timed at one corner
     - The platform's register-file macros have a single Liberty view, at the
       typical corner (0.7 V, 25 C). Both layout corners time the macro pins
       with these figures, so setup and hold at the macros are not checked
       against slow-corner or fast-corner macro timing.
   * - Full-size ECS pass in the ECS unit only
     - ``make ecs-full`` runs one pass over all 2^28 codewords through the ECS
       and transparency units, with stand-ins for the refresh scheduler, the
       row mapping and the datapath that grant ECS whenever it asks. It runs
       outside CI because it takes about 11 minutes of simulation. At the top
       level and in CI, passes run in the row-limited test mode only.
   * - Wave-row bound argued, not proved
     - The mitigation unit's limit of 4r wave rows per bank, on which the
       table and list sizes rest, is argued in the mitigation document and
       searched by a model over about 50,000 adversarial episodes, but not
       proved.
   * - Conservative slot admission
     - A step is admitted only when its worst case fits with lane B shared by
       every running job, and each running step is charged for all of its
       operations, whatever it has left. A burst of 32 RFMs at the 120-cycle
       floor therefore runs one radius-2 step (six at radius 1), and a REFAB
       or REFSB slot at 136 runs one radius-2 step even when two banks have
       a step to run. Pending work stays pending and the alert stays high
       until the host repeats the RFM, and a held request waits for a later
       REFAB or REFSB slot that admits its step.
   * - Slot-window property not proved formally
     - That lane B never touches a bank outside its slot window is asserted
       in simulation by the bound checker. A formal harness around the slot
       and lane B units, with the mitigation and ECS units replaced by models
       of their requester contract, runs outside ``make formal`` because it
       is slow. PDR gave no result, and the bounded check, with the counter
       sweep skipped, reached 15 cycles, short of cycle 122 in
       which the first window can end. The Formal Proofs document gives the
       runs in section 3.6.
   * - ECS formal proof bounded
     - The ECS position properties are proved to a depth of 40 cycles only.
   * - Poison aliasing
     - A single-bit error on a poisoned codeword aliases to a correctable
       syndrome at 128 of 136 positions. This is a limit of the code, stated
       in the interface specification.
   * - Limit of x4 half marks
     - An x4 half mark is accepted only when its half holds the fill, so a
       double-bit error can pass as a half mark only on data that already
       lies within two bits of the fill. On a codeword whose low half equals
       the fill, 3 double-bit patterns beyond the 1,536 miscorrected ones
       return wrong data with ``host_rue`` low on an x4 half read, 7 when the
       high half equals the fill, and at most 1 when a half is one bit from
       the fill (``scripts/ecc_tables.py``, run by ``make test``, and the
       top-level test ``x4_fill_residual``). A read of a marked half returns
       the fill, so data copied by software from a flagged half can reach
       this case. Every stored half mark equals some valid codeword hit by a
       double error, so x4 cannot meet the double-bit figure for every
       codeword. It meets it for every codeword whose halves each differ
       from the fill in two or more bits, and x8 meets it for every codeword.
       The interface specification states this limit in section 5.1.
   * - What the tree checks leave out
     - The write check and the read check find a fault that leaves a
       codeword inconsistent with its check bits. Wrong data that is encoded
       consistently, from a fault in the merge, the forwarding or an address,
       is not seen, nor is anything after the result registers: the x4 half
       select, the bypass multiplexer, the read port and the capture
       registers. A single stuck syndrome bit cannot turn a clean codeword
       uncorrectable, because a clean syndrome with one bit set is a check
       column, so ``chk_sc1`` checks a correctable codeword turned
       uncorrectable and a clean one miscorrected instead. The write proof
       ties the test modes off, so that every altered write is skipped, and
       that the checker test fails every check, are shown in simulation only.
   * - Checker keep check counts all XOR cells
     - ``make synth`` fails when a checker instance is missing or has fewer
       than 128 weighted XOR cells. The count includes the XORs of the test
       inversion and of the compare, so it shows that the trees are present,
       not that every row of a tree is whole.
   * - Fewer mutant rows on the tree checkers
     - The lines that the self-checking trees added or changed hold only two
       data lines to which an operator of the mutant draw applies, so the
       draw added four rows (two of each class) instead of six. All four are
       killed (Mutation Tests, section 4).
   * - Equivalence without the control rule
     - The equivalence proofs of ``make eqcheck`` run with the checker's rule
       against pulses on clocks and clears turned off, because with it on the
       output flop of the reset synchronizer has no partner of its own in the
       reference and the check ends without an answer. Glitches on ``clk``
       and on the asynchronous clears are therefore not covered.
   * - Gate-level simulation of few tests
     - ``make gls`` runs the tests listed in ``GLS_TESTS`` on the synthesized
       netlist, without timing. Only ``wrm_flip_example``, ``rw_stream``,
       ``x4_rw_stream``, ``chk_selftest``, ``log_full_rate``,
       ``temp_change_rule``, ``temp_sensor``, ``nrr_idle``,
       ``rtab_reload_map`` and ``bist_regs`` have been run on a netlist. The
       forced-fault tests and the fault pulse monitor name nets inside the
       block and cannot run there.
   * - ECS counts predicted by the ECS tests
     - The expected ECS counts, worst row and tally of a pass are computed by
       helper functions of the ECS tests from the array model's record of the
       codewords that ECS read and their contents, not by the
       transaction-level reference model, which has no model of the ECS
       counts.
   * - Row-tally rule of a clear proved in simulation only
     - That a transparency clear restarts the row tally is checked by the
       ECS bound checker and the ECS tests. The ECS formal harness leaves the
       clear free, so the position properties hold with clears at any time,
       but the tally rule itself is not proved.
   * - Mutant proofs without eqy
     - The equivalent mutant rows are proved with one SAT call on a miter in
       which every register is cut into ports (Mutation Tests, section 3.1),
       because the partitioned eqy proof of one row ran past the time limit,
       or from reset by k-induction on a miter whose registers are outputs
       (section 3.2). Neither method can prove a fault that changes a
       register's reset value even where no port shows it, so row M14 stays
       waived by reasoning.
   * - Same-cycle rule of a clear checked within a window
     - The interface specification does not give the latency from an ECS
       array read to its result, so ``ecs_clear_mid_chunk`` cannot place the
       first codeword counted after a clear exactly. Each trial passes when
       the snapshot matches the count from some codeword within a window of
       8 cycles before the clear up to the first read after it. The exact
       cycle rule is checked in the ECS unit testbench and by its bound
       checker.
   * - Log above its flop estimate
     - The errant-address log was estimated at about 1,000 flops. The
       netlist of ``make synth`` holds 1,230 in ``uod_log``, of the 1,231 of
       the RTL: 944 in the 16 entries, 160 in the per-bank tags of the open
       physical row, which the repair rule needs, 79 in the event and write
       stage and 48 in the counters.
   * - Bound across a lowering of T_eff
     - T_eff + 8 holds while T_eff is constant. Across a lowering from T1 to
       T2 the interface specification (section 15.5) gives T1 + 8 for rows
       tracked at the lowering, T1 + 2B + 2r for an untracked row tracked at
       its first activation after the lowering's episode, and T1 + B + V in
       general, where V is the number of times the row was activated while
       hot and found no room in the table or the pending list. V is reported
       by MIT_OVFCNT but has no limit in terms of T1, T2, r, B and the table
       and list sizes alone, because untracked rows left above the new hot
       threshold can fill a later job's list. A row above the new hot
       threshold that is never activated is not reported. No fixed number of
       extra entries closes this, and the block keeps the released table
       and list sizes.
   * - Worst case across a lowering not built
     - ``temp_lowering_worst`` measures 206 activations (T1 + B + V with
       V = 2 gives 210) on the 13-row example and 195 on the case of new
       rows. No test builds the case of T1 + 2B + 2r = 220, which needs all 8
       back-off ACTs of the lowering's episode to overflow while the job's
       own victims fill the list, and no test shows V rising in a later
       episode. Both are derived by reasoning only.
   * - Temperature proof of the unit alone
     - The formal proof covers ``uod_temp`` with every input free. Its
       wiring into the mitigation, counter and register units and the
       bounds of section 15.5 of the interface specification are checked in
       simulation only, and metastability of the synchronizer flops is not
       modelled. A pin change that the synchronizer takes after three edges
       instead of two does not occur in the zero-delay simulations.
   * - ECS pass slowed by NRR traffic in REFSB slots
     - A held request runs ahead of ECS in its bank, and a directed step
       takes most of a REFSB slot at its floor length. In ``nrr_ecs_share``
       with REFSB traffic that keeps a request held in the ECS bank, ECS ran
       in none of the 31 slots that met such a request, and the row-limited
       pass took 63 REFSB slots against 32 without NRRs. The share of
       section 10.3 of the interface specification still holds (ECS ran in
       32 of 63 slots that could serve it), but a host that keeps the ECS
       bank's holder full in every REFSB slot lengthens the pass.
   * - NRR choice after a late count update tested in the unit only
     - An NRR or held step whose bank turns hot in the cycle after its go is
       tested by the mitigation unit test ``nrr_choice`` only. No sequence
       of host commands puts a count update of the bank in that cycle. The
       last host ACT to the bank comes at least two cycles before the NRR,
       because the bank must be closed and the row lane carries one command
       a cycle, so its update lands no later than the earliest go. The slot
       then drops every host command to the bank, and lane B serves the bank
       for that slot alone. The top-level test ``nrr_choice_lowering`` sweeps
       a lowering of T_eff across the choice instead. A lowering makes every
       tracked row at or above the new hot threshold hot in one cycle, the
       highest entry among them, and both release 1.6 and the current design
       ran exactly one step at every offset from 8 cycles before to 24 after
       the NRR.
   * - Row-lookup answer time of ECS argued
     - The row unit's checker requires an ECS lookup to be answered within
       64 cycles. NRRs share the lookup port with host ACTs, so up to 32 ACTs
       and 32 NRRs could follow each other. At the top level ECS asks only in
       a slot that covers at least 8 banks, which bounds the runs at 48; this
       is reasoning, and the checker is the only check.
   * - Fewer mutant rows on the changes of release 1.7
     - The lines changed since the release 1.6 commit hold only two data
       lines to which an operator of the mutant draw applies, so the draw
       added four rows (two of each class) instead of eight. The later fixes
       of the temperature unit's change rule and of the table insertion
       changed only control lines, so a draw limited to them cannot give a
       data row, and the table script refused it (``--per-class 1``). No row
       was drawn on those lines. The fixes of the self-test unit in release 1.9
       changed two control lines and no data line, and that draw was refused
       in the same way (Mutation Tests, section 4).
   * - A rise of the hot threshold can wait under continuous count updates
     - A cycle with a count update on either lane is not quiet (interface
       specification, section 15.3), also when the update leaves its row
       cold. A host or a maintenance job that activates a row in every cycle
       therefore holds a waiting rise back for as long as it does so. This
       keeps the lower threshold in force, which is the safe side, and no
       test measures how long a rise can wait under such traffic.
   * - Entry decoder checked by deferred assertions
     - The entry decoder of the hard table has no clock, so its bound checker
       uses deferred immediate assertions rather than concurrent ones. The
       decoder is proved for every input by the entry-code job (Ulysses-ODECC
       Formal Proofs, section 3.10), and the row unit's own checker asserts
       the table rules concurrently.
   * - Table model bounds the background reads
     - The reference model does not know the cycle of a table scrub read or
       of an ECS lookup, which the specification bounds but does not give.
       A planted table error is a finding that may happen from the next cycle
       and must have happened within 9,216 cycles while the scrub runs, and
       registers are compared only where every allowed order gives one value.
       The random test therefore plants no flip inside a lookup's window or
       during a reload, and places double flips in traffic banks only with
       the scrub and ECS off.
   * - Untrusted-row checks mirror the RTL
     - The bound checker and the proof harness of the command unit rebuild
       the untrusted mark from the row unit's pulse and the open-bank state,
       as the RTL does, so they are a second implementation rather than one
       derived from the specification. The top-level tests
       ``rtab_act_double`` and ``rtab_random_flips`` check the outcome
       against the reference model.
   * - Self-test finds stuck cells, not every coupling fault
     - The march of the Ulysses-ODECC Interface Specification (section 18.2)
       writes every cell with 0 and 1 and reads it back after each write, so
       it finds every stuck cell at either value. It is a three-element march
       with one read of each value, so a cell that a write to another cell
       disturbs is found only when the order of the elements happens to
       expose it. The tests plant stuck cells only.
   * - Self-test end after an abort proved under assumed answer times
     - The proof that the period ends within 218 cycles of an abort assumes
       bounds on the answer times of the refresh scheduler and the row unit
       (Ulysses-ODECC Formal Proofs, section 8), which the specification does
       not give. The general form, 210 cycles plus the cycles spent waiting
       for answers, holds with no such bound and runs in simulation as a
       concurrent assertion. That the answers come at all is not proved.
   * - Self-test reference model covers no abort or lost bank
     - The reference model predicts the fail list, the counts, the repairs
       and the array contents of a test that runs to its end with every bank
       in service. The tests of an abort, a lost bank and a reset in the
       period check their outcomes against expectations written in the tests
       from the specification instead.
   * - Credit at +5 when a self-test starts
     - A bank at +5 can set the refresh flag in a self-test period
       (Ulysses-ODECC Interface Specification, section 18.6). The period's
       REFs start at the end of its 16-cycle drain, one a cycle on lane B, so
       a timer tick due within about 50 cycles of the start can do so. No
       test starts a period with a credit at +5.
   * - Throughput of the full die by arithmetic
     - The self-test's cycles a row are measured on 512 rows of a row-limited
       run over all 32 banks, with the refresh timer at its reset value and
       the alert quiet (``bist_throughput``). The figure for the full die is
       that rate times 4,194,560 rows, not a run.
   * - Reference model reads at the command
     - The reference model predicts a RD's data from the array as it stands
       in the RD's own cycle, not at its array read two cycles later. A test
       that plants a flip through the backdoor must therefore keep clear of
       a RD in flight. The random traffic tests did not, and a PRE one cycle
       after a RD at the floor of tRTP let a flip reach a read that the
       model had predicted clean, which a change of the random sequence
       showed in ``x4_random_traffic`` seed 4. Their guard now waits for
       the RD as well. The other tests that plant flips were not checked
       against this rule one by one.
   * - Lines run in the simulator alone in CI
     - To fit CI on two cores, ``make test`` runs 32 long lines in the
       simulator only (Ulysses-ODECC Top-Level Test Plan, section 12.5).
       Their Verilator runs, and the coverage data that only they give (1
       line point and 5 branch points of the merged data), come from ``make
       regress`` alone, which CI does not run.
   * - Lane B after a PRE kept by pipeline depth alone
     - A slot command 2 cycles after a PRE of a covered bank is executed, and
       its first lane B ACT of that bank comes 7 cycles after the PRE on lane
       A, the array's minimum, with no cycle to spare (Ulysses-ODECC
       Interface Specification, section 9.5). The margin rests on the depth
       of the slot start in the scheduler, the mitigation unit and the ECS
       unit. No bound checker of the block ties the two lanes together, and
       only the array model's check, which runs in every top-level test,
       would see a change that shortens that path.
   * - Checks the reference model leaves to the tests
     - The reference model does not drop the column commands under the tRCD
       floor (section 9.4) itself. ``trcd_floor`` drives them and tells the
       model. The first-violation bank of a spacing flag raised by a PREA or
       by a slot command that covers several banks is not compared, and the
       array model's check that the two row lanes never address one bank in
       a cycle leaves out a PREA on lane A.
   * - Structural top above the line guide
     - ``rtl/uod_top.v`` holds about 1,250 lines that are neither blank nor
       comments, above the guide of about 600 lines of logic. It holds no
       process and no assignment, and 775 of those lines are port
       connections of the unit instances, so it was not split.
