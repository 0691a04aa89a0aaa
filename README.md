# Ulysses-ODECC

Ulysses-ODECC is the on-die ECC and reliability block of a 32 Gb DDR5 die,
bonded x8 or x4, written in Verilog-2005 for a 400 MHz array clock on ASAP7. It sits
between the die's command decoder and the cell array, protects every column
access with a 128+8 SEC Hamming code, and in the background scrubs the array,
counts row activations, refreshes the victims of hammered rows and maps failed
rows to spares.

## Block diagram

```
                 host row lane    host column lane   write data   register port
                       |                 |               |              |
                       v                 v               |              v
                  +---------------------------+          |        +----------+
                  |  uod_cmd  bank state,     |          |        | uod_reg  |
                  |  spacing, violations      |          |        | config,  |
                  +---------------------------+          |        | status   |
                    |          |            |            |        +----------+
              ACT/PRE|     slots|      RD/WR/WRM          |
                    v          v            v            v
              +---------+ +---------+  +---------+  +---------+   write check (u_chk_wr)
              | uod_row | | uod_ref |  | uod_rmw |->| uod_enc |--> array write lane
              | mapping,| | refresh,|  | merge,  |  +---------+
              | repair, | | slots,  |  | history |<-| uod_dec |<-- array read lane
              | fuses   | | lane B  |  +---------+  +---------+--> host read data
                                                                  read check (u_chk_rd)
              +---------+ +---------+       ^
                  |          ^  |  ^        |
            lane A|   steps  |  |  | chunks |
                  |   +---------+  +---------+   +---------+
                  |   | uod_mit |  | uod_ecs |-->| uod_trn |
                  |   | tables, |  | scrub   |   | counts, |
                  |   | alert   |  +---------+   | worst   |
                  |   +---------+                +---------+
                  |        ^
                  |   +---------+
                  +-->| uod_act |<-- counter fields of lanes A and B
                      +---------+
                           ^
                           | T_eff, and the thresholds to uod_mit
                      +----------+
                      | uod_temp |<-- temp_code (sensor range)
                      +----------+

        rows on lane B (uod_ref), codewords (uod_rmw), lookups and repairs (uod_row)
                           ^
                      +----------+
                      | uod_bist |<-- array read data (raw compare)
                      | march,   |
                      | fail list|
                      +----------+
```

## Features

- (136,128) Hamming code on every column access: all single-bit errors
  corrected, double-bit errors flagged except the 1,536 patterns the code
  miscorrects, two cycles from array data to corrected data.
- Reads and full writes at one codeword per cycle with a fixed read latency
  of 5 and write latency of 4; masked writes by read-modify-write with
  forwarding between back-to-back writes to one codeword, and poison on a
  masked write onto an uncorrectable codeword.
- x4 organization selected by the ``org_x4`` strap: 64-bit bursts at one
  burst per cycle with the same latencies, every x4 write an internal
  read-modify-write of its codeword, and poison marked per half, with a
  fixed fill in the marked half, so that writing both halves of a codeword
  always leaves it clean.
- Self-checking encoder and decoder trees: two ``uod_eccchk`` checkers
  recompute the syndrome of every codeword written to and read from the
  array with trees of their own, report a failed check in a fault register
  with sticky bits and a count, and can be tested by software at any
  codeword bit.
- Command front end with the open-row state of 32 banks, 16 programmable
  spacing minima and sticky violation flags by class.
- Refresh scheduler with per-bank credit and group pointers, maintenance slots
  for REFab, REFsb, RFM, manual ECS and NRR, and a second array row lane for
  maintenance.
- Activation counting in the array's per-row counter fields, aggressor tables
  and victim refresh of blast radius 1 or 2, and the alert to the host. Each
  bank tracks 12 rows and a pending list of 6 hot rows, where the
  requirements ask for a top-4 table, because four entries cannot hold the
  T+8 bound. A counter field with bad parity becomes the larger of T_eff and
  the tracked count, plus one, where the requirements set it to the
  threshold, because a count set to T could fall below the tracked one.
- Error check and scrub over all 2^28 codewords in automatic or manual mode,
  with the corrected and uncorrectable counts, the worst row and a pass
  counter in snapshot registers.
- Soft repair (4 entries per bank) and fuse-loaded hard repair (8 entries per
  bank) with fuse programming.
- Protected hard-repair table: every hard entry stored with six check bits
  of an extended Hamming code, single flips corrected and double flips
  detected on every read at the released lookup timing, a table scrub with
  write-back of corrected words, banks with an uncorrectable entry taken out
  of service for ACT, NRR and hard repair while refresh and mitigation go
  on, and a reload from the fuses that brings them back.
- Errant-address log of the last 16 codeword addresses at which a decoded
  read found an error, with a recency rank, an occurrence count that tells a
  repeating fault from a transient one, and entries kept apart across
  repairs, readable slot by slot while it runs.
- Temperature-scaled alert thresholds: the die sensor's Gray-coded range on
  ``temp_code``, synchronized and filtered over 16 cycles, or a range set by
  software, selects one of eight scales of MIT_THR and of the proactive
  window. A lower threshold takes effect at once, and a higher one waits
  until no episode is running.
- Host-directed neighbor refresh: NRR names a row of a precharged bank, and
  the block refreshes that row's physical neighbours in an NRR slot and
  resets its counter, or holds the request in the bank's one holder while
  the bank has pending mitigation work and runs it in a later refresh slot.
- Self-test and self-repair of the array: a register command starts a test
  period in which the block serves no host command, marches every row and
  free hard spare of every bank (or the first 2^k rows) with raw patterns at
  one codeword per cycle, lists the failing rows and repairs them with free
  hard entries whose spares passed, while it refreshes and mitigates by
  itself.

## Repository

| Folder | Content |
|---|---|
| rtl/ | RTL, file list `rtl/uod.f`, include files in `rtl/include/` |
| dv/ | top-level testbench, unit benches, bound checkers, test list |
| doc/ | interface specification, microarchitecture, design review, test plan |
| sw/ | C register header |
| syn/ | timing constraints and layout settings |
| scripts/ | table generators, test runner and checks |
| tools/ | make include and scripts of the team's simulation, synthesis, layout and equivalence tools, with their versions |

## Use

`make ci` is the test command, and `.ci/run` installs the Python packages of
the flow, checks that the open tools are present and calls it. `make ci` runs
the following targets in order:

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall`, slang and the formal proofs' reader (Yosys `read_slang`, then `proc` and `check`) on the shipped file list, each failing on any warning |
| `make test` | every line of `dv/tests/tests.list` in the simulator, and every line not marked `ci=simulator` in Verilator |
| `make coverage-report` | line, branch and checker cover-point coverage of the Verilator runs of `make test`, and the testbench cover points of its runs in both simulators |
| `make elab` | the synthesis tool's check for latches, loops and undriven or multiply driven nets |
| `make formal` | the SymbiYosys proofs of `formal/` |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv`, 95 rows |

`make regress`, `make synth`, `make pnr`, `make eqcheck`, `make gls`,
`make coverage` and `make ecs-full` run outside CI. `make regress` runs every
line of the test list in both simulators and then the coverage report of
those runs, and `make coverage` does the same with Verilator alone. A test
list line marked `ci=simulator` runs in the simulator alone under
`make test`. The 32 marked lines are the longest Verilator runs whose
checker cover points other lines also reach, so that CI fits its time on
two cores. They are listed in the Ulysses-ODECC Top-Level Test Plan,
section 12.5, and `make regress` runs them in Verilator as well.
`make pnr` lays out the whole block in one
piece, not unit by unit, and fails unless every pass criterion of the layout
is met at both corners. `make synth` fails when either tree checker is
missing from the netlist or has lost its syndrome trees, or when an entry
decoder of the hard table is missing or has fewer XOR cells than an entry's
parity needs, and it reports the cells and the worst paths of the self-test
unit, which it keeps as a module. `make pnr-report`
prints the figures of the last run again. The tools behind each target are listed in `tools/README.rst`.

## Measured results

The table gives the requirement's targets and what the named make target
measured on this tree. Figures from the test list are the same in the
simulator and in Verilator.

| Target | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Reads and full writes back to back across bank groups | 1 codeword per cycle | 1.000 codeword per cycle (`rw_stream`) | `make test` |
| Array data to corrected output | 2 cycles | 2 cycles, RL 5 (`rl_fixed`) | `make test` |
| Masked write holds its codeword | at most 8 cycles | 4 cycles, array read in cycle 2 to write-back in cycle 6 (`uod_datapath_tb`) | `make test` |
| Single-bit errors corrected | all 136 | 136 (`ecc_single_all`) | `make test` |
| Double-bit patterns miscorrected | at most 1,536 of 9,180 | 1,536, the other 7,644 flagged (`ecc_double_all`, matching the table recomputed from the matrix) | `make test` |
| x4: reads, writes and masked writes back to back across bank groups, both halves of a codeword in consecutive cycles | 1 burst per cycle | 1.000 burst per cycle (`x4_rw_stream`) | `make test` |
| x4: array data to corrected output | 2 cycles, RL and WL as in x8 | 2 cycles, RL 5, WL 4 (`x4_rw_stream`, `uod_datapath_tb`) | `make test` |
| x4: a write holds its codeword | at most 8 cycles | 4 cycles, every x4 write reads in cycle 2 and writes in cycle 6 (`uod_datapath_tb`) | `make test` |
| x8: double-bit patterns written back unflagged by a masked write onto a flagged double error | none | none of the 7,644 flagged patterns, for any mask (`scripts/ecc_tables.py`, `x8_wrm_mark_alias`) | `make test` |
| x4: double-bit patterns returned wrong without a flag on a half read, codewords whose halves each differ from the fill in two or more bits | at most 1,536 of 9,180 | 1,536, the miscorrected ones (`scripts/ecc_tables.py`; `x4_double_sweep` over all 9,180 patterns at the top level) | `make test` |
| x4: limit of half marks, more patterns silent on a codeword whose low or high half equals the fill, or a half one bit from it | stated limit | 3 (low half) and 7 (high half), at most 1 (`scripts/ecc_tables.py`, `x4_fill_residual`); listed in the known issues | `make test` |
| Activations of a row before its victims are refreshed | at most T+8 | at most T+8 (worst `t8_ecs_cursor` at T+8, `alert_two_banks` T+7, `hammer_t8` T+1; unit bench worst T+6) | `make test` |
| Activations of a row under a scaled threshold T_eff, hammering on all 32 banks | at most T_eff + 8 | 14 (T_eff 14, the floor at radius 1), 19 (18, floor at radius 2), 32 and 33 (32, scale 7, radius 1 and 2) (`temp_bound_scales`) | `make test` |
| Temperature range settled on the synchronized input to T_eff in force | within 20 cycles | 19 cycles, accepted after 16 (`temp_sensor`, `uod_temp_tb`) | `make test` |
| Activations across a lowering of T_eff from 200 to 100, radius 2 | within the specification's derived bound (interface specification, section 15.5) | 13-row example: the 13th row 206, against T1 + 2B + 2r = 220 for its case and T1 + B + V = 210 with its 2 overflows counted, the 12 rows tracked at the lowering 195 against T1 + B = 208; case of new rows: 195 in all, the new rows 105 (`temp_lowering_worst`) | `make test` |
| Proactive window after scaling | never empty while MIT_PTHR is below the hot threshold | a row at P gets a proactive step at scales 7 and 3 of MIT_THR 64, MIT_PTHR 56, radius 2 (`temp_proactive`); P against the formula for every MIT_THR, MIT_PTHR, scale and radius (temperature proof) | `make test`, `make formal` |
| Alert after the host ACT that makes a row hot | within 10 cycles | at most 7 cycles (`uod_mit_tb`) | `make test` |
| Full ECS pass over 2^28 codewords | visits each codeword once | once each, 364,904,444 cycles in the ECS unit with ideal slots, 11 minutes of simulation | `make ecs-full` |
| Line and branch coverage of the RTL, and the test plan's cover points | 90 %, every cover point | 97.5 % lines, 97.3 % branches, 377 cover points: 361 hit, 16 excluded with reasons, 0 missed | `make coverage-report` after `make test` |
| Stuck-at faults on the encoder's check bits, the decoder's syndrome bits, the array write register and the result bus | reported by a check on the first access that each alters | 576 of 576 in x8 and 576 of 576 in x4, each on its first altering access (`chk_forced_faults`) | `make test` |
| Cells of the two tree checkers | about 1,500 | 997 (500 write check, 497 read check), kept as modules with 440 and 439 weighted XOR cells | `make synth` |
| Setup slack at 2.5 ns, slow corner, before layout | not negative | +141.8 ps into `ref_job_slack` of the slot scheduler (+82.0 ps into `mit_a_track_hit` at the first synthesis of release 1.9, release 1.8 +111.3 ps into `mit_lb_prow`), 235,163 cells, 37,680 flops, area 34,888.9 um2 | `make synth` |
| Layout of the whole block at 2.5 ns, WC and BC corners | every net routed, no router DRC violation, no negative setup or hold slack | all met, see the release table below | `make pnr` |
| Errant-address log at full read rate across bank groups | one event per cycle, none lost, x8 and x4 | 52 errant reads issued in 52 cycles, all 52 logged, the 24 oldest of 40 addresses evicted and the 16 newest in rank order, in x8 and x4 (`log_full_rate`) | `make test` |
| Log and its counters against the reference model | equal after every test that reads them | equal in every read of the 11 log tests, x8 and x4 lines | `make test` |
| Flops of the errant-address log | about 1,000 (estimate) | 1,230 in the netlist (of 37,680), listed in the known issues | `make synth` |
| Formal proofs | pass | 12 jobs with 26 tasks, all pass on the release 1.9 tree, the two tree checks, the temperature unit's filter, change rule and arithmetic, the NRR request holder, the hard table's entry code, the self-test walker's order and the end of the test period after an abort among them | `make formal` |
| One-line RTL mutants | at most 2 waived | 95 rows: 87 killed, 7 proved equivalent (M74 and M77 from reset, under the contract of the bank's inputs given in the mutation test document), 1 waived with its reason | `make mutants` |
| Single flips in any of the 24 bits of a hard entry | every one corrected on the lookup path, mapping and lookup timing unchanged | 192 of 192 (24 bits in each of the 8 entry positions) corrected through the lookup, lane A row, RD data and count checked (`rtab_code_table`); every single flip of every entry value proved corrected (entry-code proof) | `make test`, `make formal` |
| Double flips within one entry | every one detected, the bank lost before any column command reaches the row opened by the detecting ACT | 2,208 of 2,208 (276 in each of the 8 positions) detected, each bank lost and brought back by a reload (`rtab_code_table`); column commands 3 or more cycles after the detecting ACT dropped, 1 and 2 executed with the spacing flag at the tRCD floor (`rtab_act_double`); every double flip of every entry value proved detected | `make test`, `make formal` |
| Refresh, RFM and PRE in lost banks and during a reload, and the ECS pass | go on, every codeword visited once | every REF executed with no refresh flag through a reload at one fuse bit every 4 cycles (416 refreshes for 7 REFAB and 24 REFSB, `rtab_reload_traffic`); PRE, REFAB, REFSB and RFM served in a lost bank (`rtab_act_double`); 2,048 codewords of a row-limited pass read once each across a reload and a lost bank (`rtab_ecs_lost`) | `make test` |
| Single flip in a word that no command touches | written back within one scrub sweep | written back within 8,192 cycles, words 256 cycles apart (`rtab_scrub_sweep`) | `make test` |
| Reload | every lost bank back with the fuse image's mapping, soft entries kept | mappings as the fuse image gives them after every reload, soft entries kept (`rtab_reload_traffic`, `rtab_reload_map`, `rtab_code_table`) | `make test` |
| Lookup stage with the entry decoders, slow corner | met at 2.5 ns with the word read in cycle 2 | +726.4 ps into the mapped-row registers (`row_nrr_prow_p4`); the eight decoders hold 694 cells | `make synth` |
| Self-test of the full die without repairs, alert quiet | at most 2^30 cycles, 256 cycles a row on average (interface specification, section 18.8) | 211.29 cycles a row, 512 rows in 108,183 cycles of a row-limited run over all 32 banks (`bist_throughput`, in the simulator, 108,181 in Verilator); full die by arithmetic 131,080 rows x 32 banks at that rate, 886,289,228 cycles (2.216 s at 400 MHz) against 1,073,741,824; the unit bench 208.1 cycles a row with immediate grants | `make test` |
| Single stuck cells in a codeword of a tested row | every one detected, exactly that row listed | all 544 cases (136 bits stuck at 0 and at 1, each with the zero and the checkerboard background) in 34 test periods of 16 faults, x8 and x4: exactly the faulty row listed, nothing else, counts as the reference model predicts (`bist_stuck_table`, in both simulators) | `make test`, `make regress` |

## Release 1.9

Release 1.9 adds the self-test and self-repair of the array (interface
specification, section 18), sets the outcome of column commands under the
tRCD floor (section 9.4) and of PRE and slot commands under the array's
floors (section 9.5), and sizes the admission of each maintenance step by
its radius (section 10.3). No latency, rate or earlier register address
changed.

A write of BIST_CMD bit 0 in cycle t requests a test, which the block starts
or refuses in cycle t+1 together with the row command of cycle t. The start
is refused, with BIST_STAT bit 5 and no other change, before init done, with
a bank or a slot open, during a reload or a repair, beside an executed ACT,
NRR or slot command of cycle t, and while a test runs. An accepted start
begins the test period, in which every host command from cycle t+1 on, REF
included, is dropped with the slot flag, and reloads and register repairs
are refused. In the period the block refreshes every bank whose credit is
above zero ahead of other lane B work and runs pending mitigation steps as
in a REFab slot. Proactive steps, held NRR requests and ECS chunks wait for
the end.

The march tests banks 0 to 31, in each the logical rows from 0 upwards (all
131,072, or the first 2^k with the row limit set) and then the free hard
spares. Each row is opened and closed on lane B and its ACT is counted.
Three elements over its 64 codewords, at one codeword a cycle, write the
background, read it and write the inverse, and read the inverse. Writes and
compares are raw, all 136 bits without check-bit generation, so a cell stuck
at either value always fails its row. The background is all zeros or, with
BIST_CTL bit 1, a checkerboard. A bank that is lost when one of its rows is
due is not tested, and its remaining rows are counted in BIST_SKIP.

A failing logical row goes once into a fail list of 16 entries, and one that
finds the list full sets the overflow bit. BIST_FAIL counts every failing
logical row and BIST_SPFAIL every failing free spare, which is not listed.
With BIST_CTL bit 0 set and no abort, the listed rows are then repaired in
list order inside the period. A row takes the lowest free hard entry above
every entry that maps it whose spare passed in this test, programmed through
the fuse port. A row mapped by a soft entry ends as soft with no fuse
programmed, a row with no such hard entry as no spare, and a row of a lost
bank as lost.

When the march and the repairs are done, no new refresh job or mitigation
step starts, the running lane B jobs finish, and the period ends in cycle e
with every bank precharged. A host command is executed from cycle e+1,
exactly when a BIST_STAT read in its own cycle shows bit 0 clear, and
pending work stays in MIT_PEND for the host. An abort (BIST_CMD bit 1) lets
the row or the repair in progress complete and starts no other. Reset ends
the period at once and clears every self-test register, count and entry,
and a repair whose fuse program was acknowledged before it stays in the
fuses.

A RD, a WRM or an x4 WR 1 or 2 cycles after the ACT of its bank would read
the array before the row has opened, so it is now dropped with the state
flag and no `host_rvalid`. An x8 WR there is executed with the spacing flag
as before. Release 1.8 executed all of them with the spacing flag.

A PRE 1 cycle after the ACT of its bank, or in the cycle of an executed WR
or WRM to that bank or the next, would close the row before the counter
write-back or the codeword write that the bank still owes. It is dropped
with the state flag and the bank stays open, and so is a PREA while any bank
is in such a window. A slot command 1 cycle after an executed PRE or PREA of
a bank that it covers is dropped with the state flag as well, because lane B
would otherwise open that bank sooner than the array's 7 cycles after the
PRE. The array takes the writes of a cycle before its row operations
(section 6.3).

A maintenance step starts only when the rest of its slot holds the step's
own row cycles at its radius, 25 + 44r cycles, and the worst delay that the
jobs on lane B can cause it (section 10.3). It runs with the radius for which
it was admitted. In REFab and REFsb slots lane B refreshes the banks with
pending work first, then those with a held NRR request, then those with a
proactive candidate, so with nothing else on lane B a lone step of any bank
starts in every slot at or above the floors.

The fuse load and the repair sequencer of the row unit moved into the new
sub-module `uod_row_rpr`, and each entry decoder of the hard table now forms
its syndrome with an instance of the entry encoder, so the check-bit
equations exist once. The violation flags of the command unit moved into
`uod_cmd_viol` (Ulysses-ODECC Microarchitecture, section 6).

A reading of the self-test RTL against the specification, and the tests
written from it, found four faults in the first RTL of this release, which
are fixed. The repairs started in the cycle of the last row's release,
before that row's result was in the list, so a failing last row or a
passing last spare was missed. An abort written in the cycle after the
start was ignored, and a BIST_CTL write in that cycle changed the test that
was starting. An abort while the march waited for a bank let the period run
on through that bank's mitigation steps, where the march now gives up the
bank. The specification states each outcome (sections 18.1, 18.4 and 18.5),
and the unit testbench and the top-level tests check it.

CI now builds the Verilator models with `--unroll-count 4`, which took the
top-level model from 15 GB and 746 MB of C++ to 9.4 GB and 173 MB, and runs
the 32 longest Verilator lines in the simulator alone (Ulysses-ODECC
Top-Level Test Plan, section 12.5).

The new registers are listed in the table below. BIST_ENTRY, BIST_FAIL and
BIST_SKIP are latched on their low-byte read, and the state field of an
entry reads 0 empty, 1 failing, 2 repaired, 3 no spare, 4 lost or 5 soft.

| Address | Register | Content |
|---|---|---|
| 0xD0 | BIST_CTL | bit 0 repair, 1 checkerboard background, 2 row limit, 7:3 k (2^k rows a bank) |
| 0xD1 | BIST_CMD | bit 0 start, 1 abort, 2 clear (write only) |
| 0xD2 | BIST_STAT | bit 0 running, 1 repairing, 2 done, 3 failed, 4 aborted, 5 refused, 6 overflow |
| 0xD3 | BIST_IDX | 3:0 fail-list entry shown in BIST_ENTRY |
| 0xD4 | BIST_ENTRY | 32 bits: 16:0 logical row, 21:17 bank, 24:22 state, 27:25 hard entry of a repaired row |
| 0xD8 | BIST_FAIL | 16 bits, failing logical rows, saturating at 65,535 |
| 0xDA | BIST_SKIP | 24 bits, rows skipped in lost banks |
| 0xDD | BIST_RPR | 4:0 listed rows repaired |
| 0xDE | BIST_UNRPR | 4:0 listed rows left unrepaired |
| 0xDF | BIST_SPFAIL | failing free spares, saturating at 255 |

The review of the self-test plan found ST-1 to ST-5, which the Ulysses-ODECC
Design Review lists with their tests in section 10: the start beside a
command still in decode (ST-1), the end with lane B jobs running (ST-2),
repairs inside the period (ST-3), the choice of a tested spare (ST-4) and
refresh under long mitigation waves (ST-5). The four faults of the first RTL are listed there as ST-6 to ST-9.

The tests added for this release are listed below, with what each showed.
The figures are those of the simulator's runs of `make test`. The test plan
gives the top-level tests in full (Ulysses-ODECC Top-Level Test Plan,
sections 14 and 15).

| Test | What it showed |
|---|---|
| `bist_stuck_table` (x8 and x4) | all 544 cases, the 272 single stuck faults (136 bits at either value) of one codeword of a row-limited run, each with the zero and the checkerboard background, in 34 test periods of 16 faults: exactly the faulty row listed and nothing else, counts as the reference model predicts |
| `bist_random_stuck` (x8 seeds 1 and 2, x4 seed 1) | listed rows exactly the faulty ones, no fault-free row listed, the overflow bit set beyond 16, every tested codeword holding the inverse of its background, and one ACT on each tested row in the array's activation counts |
| `bist_repair` (ST-4) | 479 rows tested, 9 failing, 16 skipped, 6 repaired, 3 unrepaired, 3 failing spares: a stuck free spare passed over for the next entry, rows failing in their hard spares given an entry above, a soft-mapped row read as soft with no fuse program, a full bank and a bank whose free spares fail read as no spare |
| `bist_throughput` | 512 rows in 108,183 cycles, 211.29 cycles a row, in a row-limited run over all 32 banks with the alert quiet |
| `bist_start_sweep` (ST-1) | a start swept against an ACT, a REFAB and an NRR at offsets -3 to +3 and a hard repair at -3 to -1 and +1 to +3: the start taken exactly for an offset of 1 or more, with the command dropped or the repair refused, and refused otherwise |
| `bist_end_inflight` (ST-2, x8 and x4), `bist_abort_inflight` (ST-2, x8) | the end and an abort with mitigation steps and REFs in flight: every bank closed when BIST_STAT first reads bit 0 clear, the host ACT of the first cycle after served and every earlier one dropped, MIT_PEND holding the work left |
| `bist_repair_period` (ST-3) | host commands dropped until the last repair had been programmed, and resets in the march and in a repair, each with an access in the first cycle after reset as specified |
| `bist_waves` (ST-5) | waves in all 32 banks at T_REFI 200: every credit in range, no refresh flag, the T+8 bound held in the array model |
| `bist_lost_bank` | a bank lost by a double flip skipped and counted, 9 rows in BIST_SKIP, the 31 other banks tested |
| `bist_regs` (x8 and x4) | the self-test registers read during and after the period as specified, also on the synthesized netlist (`make gls`) |
| `trcd_floor` (3 lines, x8 and x4) | RD and WRM 1 and 2 cycles after an ACT dropped with the state flag and no `host_rvalid` |
| `pre_write_floor` (x8 and x4), `pre_act_floor` (x8 and x4) | PRE and PREA 0 to 4 cycles after a WR or WRM and 1 to 4 cycles after an ACT: dropped with the state flag in the windows of section 9.5 with the bank left open, executed otherwise, every write read back from its row and every executed ACT counted in the row's counter field |
| `slot_after_pre` | RFM, NRR, ECSM, REFSB and REFAB 1, 2 and 3 cycles after a PRE and after a PREA: dropped with the state flag at 1, executed at 2 and 3 with lane B's first ACT of the bank 7 and 8 cycles after the lane A PRE |
| `held_nrr_ref_slot` | a held NRR request of banks 2, 5, 7, 16, 21, 28 and 31 run in the first REFSB or REFAB that covers it, at 136 and at the reset lengths, radius 1 and 2, 42 cases, on the victims that the reference model gives |
| `nrr_back_to_back` | NRR pairs at gaps 1, 2 and 3 over five bank pairs: the first bank's directed step, the second request held and run later in a REFAB on the model's victims, and no checker failure |
| `inject_rearm` (x8 and x4) | an arming written 1 to 10 cycles after the take of the previous one, ECC_CTL read in every cycle: the first host write whose cycle 0 is c-4 or later injected, the arm bit clear from the injected write's cycle 6, and equal positions flipping one bit |
| `ref_sel_readback`, `viol_refresh_clear` | REF_CREDIT and REF_PTR of the new bank from the read in the cycle after a REF_SEL write; a VIOL clear 0 to 40 cycles after a tick that overflowed the credits clears the refresh flag until the next such tick |
| unit `uod_cmd_tb cmd_unit`, `uod_ref_tb ref_unit` and `ref_nrr`, `uod_datapath_tb datapath` | the command unit's PRE and slot drops (22 cases), the scheduler's admission by radius, refresh order (15 cases) and one refresh violation event a tick, and the injection re-arm at every cycle from tA+3 to tA+8 |
| `bist_abort_repair` (x8 and x4) | an abort 0 to 230 cycles after the repairing bit is seen, in 18 periods: BIST_STAT 1C, the repair in progress finished, no other started, the rest failing, counts and fuse programs matching the entries; an abort 3 cycles after the last repair ignored |
| `bist_abort_grant` | an abort at 535 offsets over a march that waits for banks with mitigation waves: every tested row complete, at most the row in progress after the abort, the end at most 229 cycles after the abort; on the first RTL of this release the period waited up to 627 cycles for the bank's steps |
| `bist_start_abort` (x8 and x4) | a BIST_CMD write of 0x03 runs a full test and ignores its abort; an abort in the next cycle stops the test before any row, which the first RTL of this release ignored |
| `bist_lost_listed` | a listed row whose bank is lost before its repair, by the repair's own table read or by the scrub: state lost, no fuse program, BIST_UNRPR 1, the other bank's row repaired |
| unit `uod_bist_tb bist_unit` (3 lines) | 208.1 cycles a row over 378 rows with immediate grants; the bench checks the walk, the fail list, the counts and the status against its own model, with aborts, a clear and a reset (Ulysses-ODECC Self-Test and Self-Repair, section 7) |
| unit `uod_row_tb row_bist`, `uod_cmd_tb bist`, `uod_cmd_tb rcd_floor` | these check the self-test lookups, free spares and repair results of the row unit (Ulysses-ODECC Row Mapping, Repair and Activation Counting, section 8), and the start decision, the drops of the period and the tRCD floor of the command unit (Ulysses-ODECC Command Front End and Registers, section 3) |

The CI figures of this release are given below.

| Check | Requirement | Result | Target that measured it |
|---|---|---|---|
| Every line of the test list in both simulators | every run passes | 494 runs passed in the two-core run: the 263 lines in the simulator and the 231 not marked `ci=simulator` in Verilator; the 32 marked lines then ran in Verilator from their own list, where `rtab_random_flips` seed 3 failed the test's own check that the alert rose (its reloads had refused most of the traffic); with the test hammering on until the alert rises, its three lines pass in both simulators | `.ci/run` (`make test`), then `make test` on the marked lines |
| CI wall time on eight cores | within 120 minutes | 26.3 min (1,580 s), every step passed, 494 runs, on a clean clone of the final tree with an empty HOME | `.ci/run` |
| CI wall time on two cores | within 120 minutes | 78.4 min (4,702 s), every step passed, 494 runs, on a clean clone pinned to two cores of an eight-core machine with an empty HOME, with other simulations on the remaining six cores for its first 45 minutes; that tree lacked only the later change of `rtab_random_flips`, which CI runs in the simulator alone | `.ci/run` |
| Line and branch coverage of the RTL, and the cover points | 90 %, every new cover point hit or excluded | 97.5 % lines, 97.3 % branches; 377 cover points, 361 hit, the 16 earlier exclusions, 0 missed, so every point added by this release is hit | `make coverage-report` |
| Formal proofs | pass | all 12 jobs pass in the two-core CI run, 26 tasks whose times add up to 345 s; the walker proof, in which every logical row and free spare of every bank is visited or skipped exactly once in a walk that is not stopped, in 86 s; the period ends at most 218 cycles after an abort is taken, under answer bounds of the refresh scheduler and the row unit that the harness assumes before the abort and the specification does not give (Ulysses-ODECC Formal Proofs, sections 8.2 and 8.3) | `make formal` |
| One-line RTL mutants | every row killed, proved or waived | 95 rows: 87 killed, 7 proved equivalent, 1 waived (M14, an earlier row), in the two-core CI run; M86 to M97 were drawn on the self-test's lines and M98 to M103 on the lines changed by the later mends of this release, each draw committed before any run, and all are killed, M100 and M103 after their tests became `top nrr_idle` and `uod_ref_tb ref_nrr` (Mutation Tests, section 4) | `make mutants` |

The sign-off ran outside CI on the RTL of this release. Synthesis met the
clock at its first run, and the layout of the whole block passed at its
first attempt, in 252.7 s of the flow's stages after synthesis and 5 min
36 s for the whole `make pnr` call, on six threads of a machine that was
also running simulations.

| Check | Requirement | WC (slow) | BC (fast) | Target that measured it |
|---|---|---|---|---|
| Setup slack at 2.5 ns after layout | not negative | +638.4 ps, TNS 0 | +1,247.2 ps, TNS 0 | `make pnr` |
| Hold slack after layout | not negative | +45.4 ps, TNS 0 | +18.3 ps, TNS 0 | `make pnr` |
| Recovery and removal of the synchronized reset | not negative | +1,202.9 ps and +245.9 ps | +1,867.8 ps and +120.6 ps | `make pnr` |
| Unrouted nets and router DRC violations | none | 0 and 0 | 0 and 0 | `make pnr` |
| Cells without fillers, and area with the five macros | | 270,460 cells, 37,526.4 um2 | same layout | `make pnr` |

Synthesis, the equivalence proofs and the gate-level runs gave the figures
below.

| Check | Requirement | Result | Target that measured it |
|---|---|---|---|
| Setup slack at 2.5 ns, slow corner, before layout | not negative | +141.8 ps into `ref_job_slack` of the slot scheduler (+82.0 ps into `mit_a_track_hit` at the first synthesis of release 1.9, release 1.8 +111.3 ps into `mit_lb_prow`), 235,163 cells, 37,680 flops, 34,888.9 um2 | `make synth` |
| Self-test unit, kept as a module | | 4,627 cells, worst path into the unit +226.6 ps | `make synth` |
| Synthesized netlist against the RTL | proved equal | equivalent, 128 s | `make eqcheck` |
| Routed netlist against the RTL | proved equal | equivalent, 147 s | `make eqcheck` |
| Synthesized netlist under top-level tests | passes its checks | the nine tests of release 1.8 and `bist_regs` pass | `make gls` |
| Control outputs of the netlist started from unknown values | known from the first cycle after reset | known in every cycle of the ten runs | `make gls` |

## Release 1.8

Release 1.8 protects the hard-repair table (interface specification, section
13.1 to 13.6) and fixes the rule by which a higher hot threshold comes into
force (section 15.3). No latency, rate or earlier register address changed:
an ACT still reaches array lane A in its cycle 4, an NRR's row reaches
mitigation in its cycle 4 and an ECS lookup is answered two cycles after its
grant.

Every hard entry (valid bit and 17-bit row) is stored with six check bits of
an extended Hamming code, 24 bits an entry and 192 bits a bank word, so the
RAM wrapper now maps five 32x46 register files. The fuse image and the fuse
port are unchanged. Every read of the table decodes all eight entries of its
word in the compare stage of the lookup: single flips are corrected before
any compare, and double flips are detected. A read with a corrected entry is
counted and offers its corrected word to a one-word write-back slot. A
table scrub reads one word every 256 cycles at the lowest priority of the
read port, starting when the fuse load after reset ends. A write-back is
cancelled by any write to its word from the detecting read's cycle onward,
and a word with an uncorrectable entry is never written back.

A read that finds an uncorrectable entry marks its bank lost. A lost bank
refuses ACT and NRR with the new table violation (VIOL bit 6, class 6) and
hard repairs with RPR_STAT bit 1, and serves PRE, PREA, REFAB, REFSB, RFM and
ECSM, so refresh and mitigation never stop. The ACT whose own lookup found
the error opens its row, which is marked untrusted: RD, WR and WRM to it are
dropped with the table flag until its PRE. An NRR whose own lookup found the
error is dropped and reported as an NRR drop. ECS starts no chunk while a
bank is lost or a reload runs, and a lookup that meets either is answered as
not served and ends its chunk without advancing. Software brings lost banks
back with a reload (RTAB_CMD bit 0), which runs the fuse load again from bit
0. While it runs every bank counts as lost, repairs are refused, soft entries
are kept and refresh goes on. The lost vector clears at the end of every
load.

The new registers are listed in the table below.

| Address | Register | Content |
|---|---|---|
| 0xC0 | RTAB_CTL | bit 0 table scrub enable, reset 1 |
| 0xC1 | RTAB_CMD | bit 0 reload, bit 1 clear RTAB_CECNT and RTAB_STAT bit 0 (write only) |
| 0xC2 | RTAB_STAT | bit 0 corrected read seen, 1 reload running, 2 a bank is lost, 3 write-back waiting |
| 0xC3 | RTAB_CECNT | corrected table reads, saturating at 255 |
| 0xC4 | RTAB_FLOST | bit 7 valid, 4:0 first lost bank |
| 0xC8 | RTAB_LOST | 32-bit vector of lost banks, latched on its low-byte read |

The rise rule: a count update and its entry's hot flag are compared with two
different thresholds in the update's cycle, so a rise applied at the end of
that cycle could leave the alert standing with no bank pending (TS-5 in
the Ulysses-ODECC Design Review, section 8). A cycle with a count update on either lane is now not quiet,
so an episode never sees its threshold rise. The term is the OR of the two
registered update valids of the counter unit, with no new compare on the
threshold path.

The review of the table plan found RT-1 to RT-5, which the Ulysses-ODECC
Design Review lists with their tests in section 9.

The tests added for this release are listed below, with what each showed.
Every line passes in both simulators (`make test`). The test plan gives them
in full (Ulysses-ODECC Top-Level Test Plan, section 13).

| Test | What it showed |
|---|---|
| `rtab_code_table` (8 lines, one entry position each) | 192 single flips corrected, 2,208 double flips detected, checked on lane A, in RD data, RTAB_CECNT, the written-back word, RTAB_LOST and RTAB_FLOST, and each bank back after a reload |
| `rtab_act_double` (RT-1) | the detecting ACT's row untrusted (column commands 3 to 6 cycles after it dropped with the table flag and no rvalid), PRE, REFAB, REFSB and RFM served, later ACTs refused, the spare back after a reload |
| `rtab_reset_slow_fuse` (RT-2, 3 lines) | random RAM contents and one fuse bit every 4 cycles: no bank lost, count 0, normal service |
| `rtab_reload_traffic` (RT-3) | a reload under REFAB, REFSB and RFM traffic: every REF executed, no refresh flag, ACTs refused from cycle w+1 to the load end |
| `rtab_ecs_lost` (RT-4, 4 lines) | a reload, a scrub read of a double flip and queued host lookups swept against ECS lookups: an unserved chunk leaves ECS_POS unchanged, and a whole row-limited pass reads every codeword once |
| `rtab_wb_commit_race` (RT-5, 2 lines) | a correctable flip read one cycle before, in and two cycles after a repair commit, by a lookup and by the scrub: the repair survives every time |
| `rtab_scrub_sweep` | a flip in an untouched word written back within one sweep, none with the scrub disabled, a double flip never written back |
| `rtab_random_flips` (3 lines, one x4) | random traffic with single and double flips and reloads: no wrong read without a flag, no command lost except as specified, T+8 held, every codeword visited once by ECS |
| `rtab_reset_reload`, `rtab_reset_scrub` | reset in a reload and with a scrub read or a write-back waiting: the next load runs from bit 0, the slot is empty, and an access in the first cycle after reset behaves as specified |
| `rtab_regs`, `rtab_nrr_lost`, `rtab_reload_map` | the registers and their same-cycle rules, an NRR dropped by its own lookup, and a reload that keeps the mappings of hard repairs, also on the synthesized netlist |
| `temp_rise_hot_act` (2 lines) | a rise by TEMP_SCALE0 and by MIT_THR swept from 4 cycles before to 4 after the ACT that makes a row hot: the row mitigated, the alert falling only with MIT_PEND at 0; it failed at offset 0 on release 1.7 |
| unit `uod_mit_tb rise_hot_update` (2 lines) | the update swept from 3 cycles before to 3 after the rise's decision on lanes A and B; on release 1.7 it failed at offset 0 with "hot threshold rose from 146 to 196 at the end of cycle 878, in which a count update of 150 made a row of bank 5" |
| unit `uod_row_tb row_tab`, `uod_rtab_tb rtab_unit`, `uod_cmd_tb rtab`, `uod_ecs_tb`, `uod_mit_tb nrr_lost` | the table logic of each unit against the benches' own models, all 2^18 entry values encoded and decoded, the refusals and the untrusted mark, the not-served ECS answer |

The CI figures of this release are given below. One `.ci/run` ran on a clean
clone with an empty HOME, on the eight cores of a machine that was running
the equivalence proofs and the gate-level tests of the sign-off for the
first 10 minutes of it.

| Check | Requirement | Result | Target that measured it |
|---|---|---|---|
| Every line of the test list in both simulators | every run passes | 434 of 436 runs passed; `rtab_ecs_lost` lines 1 and 2 failed in Verilator alone, because Verilator walks an associative array with negative keys in unsigned order and the test's sweep check took that order; the test now walks the offsets in signed order, and both lines then passed in both simulators in a run of their own | `.ci/run` (`make test`), then `make test` on the two lines |
| CI wall time on eight cores | within 120 minutes | 41.6 min for `make lint` and `make test` of that run, which stopped there because of the two failures; `make elab`, `make formal` and `make mutants` then passed in the same folder | `.ci/run` |
| CI wall time on two cores | within 120 minutes | not measured for this release; estimated at about 65 minutes from the 45 minutes of release 1.7 and the run times of the added lines (listed in the known issues) | none |
| Line and branch coverage of the RTL, and the cover points | 90 %, every new cover point hit or excluded | 98.6 % lines, 97.5 % branches, 296 cover points: 284 hit, the 12 exclusions of release 1.7, 0 missed; the report ran in the folder of that CI run, with the two fixed lines' Verilator data from their own run and the entry encoder, which has no statements, left out of the scope | `make coverage-report` |
| Formal proofs | pass | all 10 jobs pass, 22 tasks whose times add up to 390 s | `make formal` |
| One-line RTL mutants | every row killed, proved or waived | 78 rows: 70 killed, 7 proved equivalent, 1 waived | `make mutants` |

The sign-off ran outside CI on the RTL of this release. Synthesis met the
clock at its first run, and the layout passed at its first attempt.

| Check | Requirement | WC (slow) | BC (fast) | Target that measured it |
|---|---|---|---|---|
| Setup slack at 2.5 ns after layout | not negative | +418.8 ps, TNS 0 | +1,150.6 ps, TNS 0 | `make pnr` |
| Hold slack after layout | not negative | +38.6 ps, TNS 0 | +20.1 ps, TNS 0 | `make pnr` |
| Recovery and removal of the synchronized reset | not negative | +1,311.7 ps and +211.2 ps | +1,881.2 ps and +102.4 ps | `make pnr` |
| Unrouted nets and router DRC violations | none | 0 and 0 | 0 and 0 | `make pnr` |
| Cells without fillers, and area with the five macros | | 258,634 cells, 36,068.2 um2 | same layout | `make pnr` |

| Check | Requirement | Result | Target that measured it |
|---|---|---|---|
| Synthesized netlist against the RTL | proved equal | equivalent, 953 s | `make eqcheck` |
| Routed netlist against the RTL | proved equal | equivalent, 320 s | `make eqcheck` |
| Synthesized netlist under top-level tests | passes its checks | the eight tests of release 1.7 and `rtab_reload_map` pass | `make gls` |
| Control outputs of the netlist started from unknown values | known from the first cycle after reset | known in every cycle of the nine runs | `make gls` |

## Release 1.7

Release 1.7 brings CI within its time limit on a two-core machine, completes
the sign-off that release 1.6 left open, and fixes the faults that a second
reading of releases 1.4 to 1.6 and its tests found (Ulysses-ODECC Design
Review, section 8). No latency, rate, write offset or register address
changed.

CI runs every line of the test list in both simulators. The Verilator model
now compiles the design and Verilator's runtime at `-O2` and the testbench's
own class, which holds the tests and most of the generated code, at `-O0`,
each generated file on its own. The four longest top-level lines take 256
CPU seconds in Verilator instead of 1,089, with the same logs and coverage
data, and no compiler needs more than 3 GB. The test runner starts the
builds first and then the lines marked `long`, and the simulator keeps its
compiled benches in the build folder. The coverage report counts the
testbench cover points of both simulators. The wall times are given in the
test plan (Ulysses-ODECC Top-Level Test Plan, section 12.4) and in the table below.

The RTL changes are these:
- An NRR or held step whose bank turns hot between its go and its choice
  runs the pending step from the row that turned hot, where it used to start
  no step (NR-5). The choice and the hot flags now see the same rows.
- A rise of the hot threshold is held for one more cycle when it is decided
  in the first cycle of a lowering, so an episode never sees its threshold
  rise (TS-3, interface specification, section 15.3).
- A table insertion never replaces an entry that a lowering has made hot in
  the insertion cycle (TS-4).
- The register groups share one pair of access decode functions, and the
  mitigation unit takes the thresholds of the temperature unit by their own
  names.

The NRR request holder is now proved (Ulysses-ODECC Formal Proofs, section
3.9), and the specification states that a row command is accepted exactly
when a STATUS read in its own cycle shows init done. Mutant rows M32 and M55
moved with their lines, and four rows (M74 to M77) were drawn on the changed
lines and committed before any run. M75 and M76 are killed, and M74 and M77
are proved equal to the original from reset by a sequential proof that
`make mutants` runs on every call.

| Check | Requirement | Result | Target that measured it |
|---|---|---|---|
| NRR slot whose bank turns hot before its choice | exactly one step | one step on the row that turned hot, in an NRR, a held and an empty-bank case; release 1.6 ran none (`uod_mit_tb` test `nrr_choice`); a threshold lowering swept from 8 cycles before to 24 after an NRR runs one step at every offset (`nrr_choice_lowering`) | `make test` |
| Rise decided in the first cycle of a lowering | no episode sees its threshold rise | no rise under pending work at gaps of 0 to 6 cycles, with each cause of a change (`uod_temp_tb` test `rise_after_lowering`); release 1.6 failed at gap 0 | `make test` |
| Insertion in the cycle a lowering makes the table hot | no hot entry replaced | every tracked row kept, with the lowering one cycle before, in and after the insertion (`uod_mit_tb` test `lowering_insert`); release 1.6 lost the row | `make test` |
| CI wall time on two cores | within 120 minutes | 44.8 min (2,689 s), every line in both simulators, 358 runs passed; release 1.6 did not finish (estimated over 3 hours) | `.ci/run` |
| CI wall time on eight cores | about 30 minutes | 16.9 min (1,011 s), the same 358 runs passed; release 1.6 took 52.9 min in the CI run that landed it | `.ci/run` |
| Every line in both simulators, then the coverage report | every run passes, 90 % coverage, every cover point | 358 runs passed, 98.8 % lines, 97.8 % branches, 239 cover points with 0 missed, in 723 s on eight cores | `make regress` |

The sign-off ran outside CI on the RTL of this release. Synthesis met the
clock at its first run, and the layout passed at its first attempt.

| Check | Requirement | WC (slow) | BC (fast) | Target that measured it |
|---|---|---|---|---|
| Setup slack at 2.5 ns after layout | not negative | +619.3 ps, TNS 0 | +1,229.3 ps, TNS 0 | `make pnr` |
| Hold slack after layout | not negative | +45.4 ps, TNS 0 | +14.3 ps, TNS 0 | `make pnr` |
| Recovery and removal of the synchronized reset | not negative | +874.4 ps and +267.4 ps | +1,709.2 ps and +127.4 ps | `make pnr` |
| Unrouted nets and router DRC violations | none | 0 and 0 | 0 and 0 | `make pnr` |
| Cells without fillers, and area | | 257,764 cells, 35,711.5 um2 | same layout | `make pnr` |

| Check | Requirement | Result | Target that measured it |
|---|---|---|---|
| Synthesized netlist against the RTL | proved equal | equivalent, 505 s | `make eqcheck` |
| Routed netlist against the RTL | proved equal | equivalent, 213 s | `make eqcheck` |
| Synthesized netlist under top-level tests | passes its checks | the eight tests of release 1.6 pass | `make gls` |
| Control outputs of the netlist started from unknown values | known from the first cycle after reset | known in every cycle of the eight runs | `make gls` |

## Release 1.6

Release 1.6 adds host-directed neighbor refresh (interface specification,
section 16). The row lane opcode 7, reserved until now, is NRR (bg, ba,
row): the host names a logical row of a precharged bank, and the block maps
it through the repair tables in the command's own lookup cycle, opens an NRR
slot of T_NRR cycles on the bank and runs exactly one step in it. With no
pending work in the bank the step is a directed step: the victims of the
named physical row at the programmed radius are activated in the usual order
(a spare row's victims are the spare's physical neighbours, with no wrap),
then the row itself, which sets its counter to 1 and removes its table
entry. With pending work the slot runs a pending step instead and the NRR's
row waits in the bank's one request holder, to run in a later REFab or REFsb
slot ahead of proactive steps and ECS. An NRR that meets pending work while
the holder is full is dropped and reported. RFM slots are unchanged. T_NRR
(0x54, floor 120), NRR_PEND (0x58), NRR_DROP (0x5C) and MIT_STAT bit 1 are
new, and `sw/uod_regs.h` holds them. The row command checks now take the
initialization level in the command's own cycle, so a row command in the
cycle before STATUS shows init done is dropped; earlier releases executed it.
No latency, rate or write offset of the datapath changed.

A directed step runs only in a bank with no pending work, so the bound of
T + 8 (T_eff + 8 with scaled thresholds) stands with NRRs in any mix. With
this release every item of the requirements' later work (the x4
organization, the self-checking trees, the errant-address log, the
temperature-scaled thresholds and neighbor refresh) is built and tested at
the top level. The figures below were measured on the RTL of this release.

| Check | Requirement | Result | Target that measured it |
|---|---|---|---|
| NRR in a bank with no pending work | exactly the row's victims refreshed in the slot, its counter 1 | radius 1: rows 299 and 301, then 300; radius 2: 398, 399, 401, 402, then 400; counter 1, table entry gone (`nrr_idle`, `nrr_region_ends`, `nrr_repaired`) | `make test` |
| Activations of a row before its victims are refreshed, hammering on all 32 banks with NRRs to random rows interleaved | at most T + 8 | 41 against T + 8 = 48 (T 40, radius 2), two seeds (`nrr_bound`) | `make test` |
| ECS share under REF traffic with NRRs | ECS keeps its share (section 10.3) | REFab: ECS in 43 of 43 serving slots, pass in 43 slots against 25 without NRRs; REFsb: ECS in 32 of 63 serving slots, pass in 63 slots against 32 (`nrr_ecs_share`) | `make test` |
| NRR rows lost | only by a reported drop | every NRR run, held or dropped with MIT_STAT bit 1 and its bank (`nrr_bound`, `nrr_drop`); an NRR slot that a running RFM step kept from starting its own holds the row, which the next REFab runs (`nrr_slot_closed`) | `make test` |

The release sign-off ran outside CI on the RTL of this release. The first
synthesis missed the clock by 19.7 ps on the lane B pick of the mitigation
unit; the RTL was changed (Ulysses-ODECC Synthesis Results, section 1) and
the figures below are those of the changed RTL. The layout passed at the
first attempt.

| Check | Requirement | WC (slow) | BC (fast) | Target that measured it |
|---|---|---|---|---|
| Setup slack at 2.5 ns after layout | not negative | +639.2 ps, TNS 0 | +1,242.3 ps, TNS 0 | `make pnr` |
| Hold slack after layout | not negative | +40.7 ps, TNS 0 | +15.3 ps, TNS 0 | `make pnr` |
| Recovery and removal of the synchronized reset | not negative | +1,161.7 ps and +213.4 ps | +1,837.9 ps and +102.4 ps | `make pnr` |
| Unrouted nets and router DRC violations | none | 0 and 0 | 0 and 0 | `make pnr` |
| Cells without fillers, and area | | 254,524 cells, 35,375 um2 | same layout | `make pnr` |

| Check | Requirement | Result | Target that measured it |
|---|---|---|---|
| Synthesized netlist against the RTL | proved equal | equivalent, 743 s | `make eqcheck` |
| Routed netlist against the RTL | proved equal | not known: the proof was still running when this was written, and the routed netlist of release 1.7 was proved in its place | `make eqcheck` |
| Synthesized netlist under top-level tests | passes its checks | the seven tests of release 1.5 and `nrr_idle` pass | `make gls` |
| Control outputs of the netlist started from unknown values | known from the first cycle after reset | known in every cycle of the eight runs | `make gls` |

## Release 1.5

Release 1.5 adds temperature-scaled alert thresholds (interface
specification, section 15). The new input ``temp_code`` carries the die
sensor's range in Gray code. It passes a two-flop synchronizer per bit, and
the new unit ``uod_temp`` accepts a range after the synchronized code has
held it for 16 cycles, or takes the range that software sets in TEMP_CTL.
TEMP_SCALE0 to TEMP_SCALE7 give a factor (s+1)/16 per range, and the block
derives T_eff = max(10 + 4r, floor(MIT_THR x (s+1) / 16)) and a proactive
threshold that keeps a scaled window below the hot threshold, in two
registered stages with no divider. A lower T_eff takes effect at once, and
a higher one waits for a cycle with the alert low and no pending work.
TEMP_STAT shows the accepted range, the range in use, the thresholds in
force and a rise waiting. The registers are at 0xB0 to 0xBF, and
``sw/uod_regs.h`` holds them. With the scales at their reset value and
MIT_THR at least 10 + 4r the thresholds equal those of release 1.4, and a
threshold register write now reaches them from the fourth cycle after it.
No latency, rate or write offset of the datapath changed.

T_eff + 8 holds while T_eff is constant. Across a lowering of T_eff the
specification derives a weaker bound, T1 + B + V, in which V counts the
overflows of the row and has no limit in terms of the sizes alone (listed in
the known issues). The release sign-off ran outside CI on the RTL of this
release and gave the figures below.

| Check | Requirement | WC (slow) | BC (fast) | Target that measured it |
|---|---|---|---|---|
| Setup slack at 2.5 ns after layout | not negative | +550.7 ps, TNS 0 | +1,204.0 ps, TNS 0 | `make pnr` |
| Hold slack after layout | not negative | +42.5 ps, TNS 0 | +16.4 ps, TNS 0 | `make pnr` |
| Recovery and removal of the synchronized reset | not negative | +1,135.4 ps and +181.3 ps | +1,785.8 ps and +86.3 ps | `make pnr` |
| Unrouted nets and router DRC violations | none | 0 and 0 | 0 and 0 | `make pnr` |
| Cells without fillers, and area | | 247,319 cells, 34,349 um2 | same layout | `make pnr` |

| Check | Requirement | Result | Target that measured it |
|---|---|---|---|
| Synthesized netlist against the RTL | proved equal | equivalent, 139 s | `make eqcheck` |
| Routed netlist against the RTL | proved equal | equivalent, 599 s | `make eqcheck` |
| Synthesized netlist under top-level tests | passes its checks | `wrm_flip_example`, `rw_stream` at 1.000 codeword per cycle, `x4_rw_stream` at 1.000 burst per cycle, `chk_selftest`, `log_full_rate` and the temperature tests `temp_change_rule` and `temp_sensor` pass | `make gls` |
| Control outputs of the netlist started from unknown values | known from the first cycle after reset | known in every cycle of the seven runs | `make gls` |

## Release 1.4

Release 1.4 adds the errant-address log (interface specification, section
14). Every decoded array read whose result is corrected, or uncorrectable
other than a qualified x4 half mark, is an event: host reads, the old-codeword
reads of masked and x4 writes, and ECS reads. The new unit ``uod_log`` takes
one event per cycle in cycle 6 and compares it with all 16 entries at once.
A hit makes the entry the newest, a miss fills an empty slot or replaces the
oldest. An entry counts occurrences, not reads: a hit adds one only after an
array write to its codeword. Entries carry the tag of the physical row of
their events, and a repair marks the entries of the row's new physical row,
so an error on a healthy spare never merges with the history of the row it
replaced. The registers are LOG_CTL, LOG_CMD, LOG_IDX, LOG_EVENTS, LOG_LOST,
LOG_MISSED and LOG_ENTRY at 0x90 to 0xA7, and ``sw/uod_regs.h`` holds them.
The register file is split into a port module and four register groups,
none past 320 lines of logic. No latency, rate or write offset changed.

The log holds 1,230 flops in the netlist, above the estimate of about 1,000 (listed in the
known issues). Its worst path, from the event key through the compares and
the rank update, has +518.6 ps of slack at the slow corner before layout
(`make synth`). The release sign-off ran outside CI on the RTL of this
release and gave the figures below.

| Check | Requirement | WC (slow) | BC (fast) | Target that measured it |
|---|---|---|---|---|
| Setup slack at 2.5 ns after layout | not negative | +610.3 ps, TNS 0 | +1,228.8 ps, TNS 0 | `make pnr` |
| Hold slack after layout | not negative | +52.7 ps, TNS 0 | +14.7 ps, TNS 0 | `make pnr` |
| Recovery and removal of the synchronized reset | not negative | +1,293.8 ps and +172.1 ps | +1,905.6 ps and +82.2 ps | `make pnr` |
| Unrouted nets and router DRC violations | none | 0 and 0 | 0 and 0 | `make pnr` |
| Cells without fillers, and area | | 247,473 cells, 34,298 um2 | same layout | `make pnr` |

| Check | Requirement | Result | Target that measured it |
|---|---|---|---|
| Synthesized netlist against the RTL | proved equal | equivalent, 2,076 s | `make eqcheck` |
| Routed netlist against the RTL | proved equal | equivalent, 248 s | `make eqcheck` |
| Synthesized netlist under top-level tests | passes its checks | `wrm_flip_example`, `rw_stream` at 1.000 codeword per cycle, `x4_rw_stream` at 1.000 burst per cycle, `chk_selftest` and the log's `log_full_rate` pass | `make gls` |
| Control outputs of the netlist started from unknown values | known from the first cycle after reset | known in every cycle of the five runs | `make gls` |

## Release 1.3

Release 1.3 adds self-checking encoder and decoder trees (interface
specification, section 5.6). The write check recomputes the syndrome of every
codeword on the array write lane and compares it with 0 or the syndrome of
its mark, skipping only writes altered by check-bit override or injection.
The read check recomputes the syndrome of every decoder result, with the
corrected check bits, and compares it with 0 or, for an uncorrectable
result, the decoder's own syndrome, and it never skips. A failed check sets
its sticky bit and counts in CHK_FAULT one cycle after the checked cycle.
CHK_TEST and CHK_TPOS invert one codeword bit at a checker's own input for
software to test it. No latency, rate or write offset changed. Synthesis
keeps each checker as a module of its own, because in a fault-free design
each compare is a constant that would otherwise be removed. The two checkers
hold 1,031 cells (`make synth`). The release sign-off runs outside CI, on
the RTL of this release, and gave the figures below. The Ulysses-ODECC
Synthesis Results document gives the conditions of each run.

| Check | Requirement | WC (slow) | BC (fast) | Target that measured it |
|---|---|---|---|---|
| Setup slack at 2.5 ns after layout | not negative | +635.7 ps, TNS 0 | +1,236.6 ps, TNS 0 | `make pnr` |
| Hold slack after layout | not negative | +48.9 ps, TNS 0 | +17.8 ps, TNS 0 | `make pnr` |
| Recovery and removal of the synchronized reset | not negative | +905.9 ps and +242.0 ps | +1,709.8 ps and +113.2 ps | `make pnr` |
| Unrouted nets and router DRC violations | none | 0 and 0 | 0 and 0 | `make pnr` |
| Cells without fillers, and area | | 232,944 cells, 32,355 um2 | same layout | `make pnr` |

| Check | Requirement | Result | Target that measured it |
|---|---|---|---|
| Synthesized netlist against the RTL, checkers kept | proved equal | equivalent, 347 s | `make eqcheck` |
| Routed netlist against the RTL | proved equal | equivalent, 282 s | `make eqcheck` |
| Synthesized netlist under top-level tests | passes its checks | `wrm_flip_example` passes, `rw_stream` passes at 1.000 codeword per cycle, `x4_rw_stream` passes at 1.000 burst per cycle, and the checker test `chk_selftest` passes | `make gls` |
| Control outputs of the netlist started from unknown values | known from the first cycle after reset | known in every cycle of the four runs | `make gls` |

## Release 1.2

Release 1.2 qualifies the half marks of the x4 organization with a fill and
returns x8 to the poison rules of release 1.0 (interface specification,
sections 5.1, 5.3 and 5.5). In x8 every syndrome that matches no column
reads uncorrectable with both halves unknown, and a masked write onto an
uncorrectable codeword that keeps a byte writes the poison syndrome. In x4 a
half marked alone is written with the fixed fill 0x3A2E9F5F5193062A, and the
decoder takes a half mark only over that fill. The double-bit figures are in
the table above: x8 meets the requirement on reads and masked writes for
every codeword, and x4 half reads meet it for every codeword whose halves
each differ from the fill in two or more bits. The stated limit is 3 or 7
more patterns for a codeword with a half equal to the fill and at most 1 for
a half one bit from it. The release sign-off ran outside CI, on the RTL of
that release, with the conditions that the Ulysses-ODECC Synthesis Results
document gives for the current one, and gave the figures below.

| Check | Requirement | WC (slow) | BC (fast) | Target that measured it |
|---|---|---|---|---|
| Setup slack at 2.5 ns after layout | not negative | +713.0 ps, TNS 0 | +1,282.2 ps, TNS 0 | `make pnr` |
| Hold slack after layout | not negative | +45.5 ps, TNS 0 | +15.8 ps, TNS 0 | `make pnr` |
| Recovery and removal of the synchronized reset | not negative | +916.4 ps and +291.5 ps | +1,736.2 ps and +138.3 ps | `make pnr` |
| Unrouted nets and router DRC violations | none | 0 and 0 | 0 and 0 | `make pnr` |
| Cells without fillers, and area | | 232,067 cells, 32,304 um2 | same layout | `make pnr` |

| Check | Requirement | Result | Target that measured it |
|---|---|---|---|
| Synthesized netlist against the RTL | proved equal | equivalent, 563 s | `make eqcheck` |
| Routed netlist against the RTL | proved equal | equivalent, 1,091 s | `make eqcheck` |
| Synthesized netlist under top-level tests | passes its checks | `wrm_flip_example` passes, `rw_stream` passes at 1.000 codeword per cycle, and `x4_rw_stream` passes at 1.000 burst per cycle | `make gls` |
| Control outputs of the netlist started from unknown values | known from the first cycle after reset | known in every cycle of the three runs | `make gls` |

The layout is of the whole block in one piece. The equivalence proofs run
with the checker's rule against glitches on clocks and clears turned off, and
the routed netlist has not been simulated. Both are listed in the known
issues.

## Earlier releases

Release 1.0 built every unit of the first release and release 1.1 added the
x4 organization, each with the same sign-off on its own RTL. Release 1.1
missed the x4 double-bit figure (1,602 patterns silent on half reads against
1,536), and its half marks let an x8 masked write onto a double error that
aliases a half mark write the flipped bit back with normal check bits.
Release 1.2 replaces both.

## Known issues

The open items, with their reasons, are listed in the Ulysses-ODECC Known
Issues document in `doc/`. No data corruption or hang of the block itself is
among them. The limit of x4 half marks is a limit of the code: a stored half
mark equals some valid codeword hit by a double error, so a double error on
data that already holds the fill in one half can be returned unflagged on an
x4 half read, as a miscorrected one can.
