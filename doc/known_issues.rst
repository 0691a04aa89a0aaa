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
   * - Layout not run
     - ``make pnr`` has only been tried on a small stand-in design. The block
       (about 197,000 cells) has not been placed and routed, so no routed
       slack, DRC or hold figure exists, and no routed netlist has been proved
       equal to the RTL or simulated from unknown values.
   * - Full-size ECS pass not run
     - A pass over all 2^28 codewords has no make target yet. Passes are run
       in the row-limited test mode only, at the top level and in the ECS unit
       testbench.
   * - Random start in Verilator
     - A flop whose asynchronous reset is already low at time zero sees no
       reset edge in Verilator before the first clock, so the bound checkers
       see random state there. Random-start tests therefore run in the main
       simulator only (tests marked ``random-state`` in the test list).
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
   * - Cover points
     - Three of the 18 cover points of the bound checkers were not reached by
       the test list in the run that measured coverage.
   * - DR-6 phases
     - The top-level refresh credit test checks the limits synchronized to
       the timer tick. The two host phases are run as separate cases only in
       the refresh scheduler's unit testbench.
   * - Poison aliasing
     - A single-bit error on a poisoned codeword aliases to a correctable
       syndrome at 128 of 136 positions. This is a limit of the code, stated
       in the interface specification.
   * - Forwarding and test modes
     - A masked write within four cycles of an overridden or injected write
       to the same codeword merges into the data before the override or
       injection. This case is documented and not exercised.
