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
       every running job, so a burst of 32 RFMs at the 120-cycle floor runs
       one step. The others stay pending and the alert stays high until the
       host repeats the RFM.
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
   * - Double-bit target missed on x4 half reads
     - The requirement allows at most 1,536 of the 9,180 double-bit patterns
       to be miscorrected. In x4, 1,602 patterns can return wrong data with
       ``host_rue`` low on a read of one half (``scripts/ecc_tables.py``, run
       by ``make test``): the 1,536 miscorrected ones and 66 that decode to
       the half mark 0x09 or 0x12 with a flipped data bit in the half that
       the mark leaves known. A write that keeps bytes of that half only then
       writes it back with normal check bits, in either organization. Every
       even syndrome that is no column is reached by 64 double-bit errors,
       so no choice of half marks avoids this. The generator picks the pair
       with the fewest such patterns (0xFA and 0xAF gave 114). x8 reads still
       flag every one of them and meet the requirement. The Ulysses-ODECC
       Column Datapath and ECC Code document gives the counts in section 8.
   * - Equivalence without the control rule
     - The equivalence proofs of ``make eqcheck`` run with the checker's rule
       against pulses on clocks and clears turned off, because with it on the
       output flop of the reset synchronizer has no partner of its own in the
       reference and the check ends without an answer. Glitches on ``clk``
       and on the asynchronous clears are therefore not covered.
   * - Gate-level simulation of few tests
     - ``make gls`` runs the tests listed in ``GLS_TESTS`` on the synthesized
       netlist, without timing. Only ``wrm_flip_example``, ``rw_stream`` and
       ``x4_rw_stream`` have been run on a netlist.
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
       because the partitioned eqy proof of one row ran past the time limit.
       This method cannot prove a fault that changes a register's reset value
       even where no port shows it, so row M14 stays waived by reasoning.
   * - Same-cycle rule of a clear checked within a window
     - The interface specification does not give the latency from an ECS
       array read to its result, so ``ecs_clear_mid_chunk`` cannot place the
       first codeword counted after a clear exactly. Each trial passes when
       the snapshot matches the count from some codeword within a window of
       8 cycles before the clear up to the first read after it. The exact
       cycle rule is checked in the ECS unit testbench and by its bound
       checker.
