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
              +---------+ +---------+  +---------+  +---------+   read data
              | uod_row | | uod_ref |  | uod_rmw |->| uod_enc |--> array write lane
              | mapping,| | refresh,|  | merge,  |  +---------+
              | repair, | | slots,  |  | history |<-| uod_dec |<-- array read lane
              | fuses   | | lane B  |  +---------+  +---------+--> host read data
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
  read-modify-write of its codeword, and poison marked per half so that
  writing both halves of a codeword always leaves it clean.
- Command front end with the open-row state of 32 banks, 16 programmable
  spacing minima and sticky violation flags by class.
- Refresh scheduler with per-bank credit and group pointers, maintenance slots
  for REFab, REFsb, RFM and manual ECS, and a second array row lane for
  maintenance.
- Activation counting in the array's per-row counter fields, aggressor tables
  and victim refresh of blast radius 1 or 2, and the alert to the host.
- Error check and scrub over all 2^28 codewords in automatic or manual mode,
  with the corrected and uncorrectable counts, the worst row and a pass
  counter in snapshot registers.
- Soft repair (4 entries per bank) and fuse-loaded hard repair (8 entries per
  bank) with fuse programming.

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
| `make test` | every line of `dv/tests/tests.list` in the simulator and in Verilator |
| `make coverage-report` | line, branch and cover-point coverage of the Verilator runs of `make test` |
| `make elab` | the synthesis tool's check for latches, loops and undriven or multiply driven nets |
| `make formal` | the SymbiYosys proofs of `formal/` |
| `make mutants` | the 30 one-line RTL faults of `dv/mutants/mutants.tsv` |

`make synth`, `make pnr`, `make eqcheck`, `make gls`, `make coverage` and
`make ecs-full` run outside CI. `make pnr` lays out the whole block in one
piece, not unit by unit, and fails unless every pass criterion of the layout
is met at both corners. `make pnr-report` prints the figures of the last run
again. The tools behind each target are listed in `tools/README.rst`.

## Measured results

The table gives the requirement's targets and what the named make target
measured on this tree. Figures from `make test` are the same in the simulator
and in Verilator.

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
| x4: double-bit patterns returned wrong without a flag on a half read | at most 1,536 of 9,180 | 1,602, missed: the 1,536 miscorrected ones and 66 that decode to a half mark (`scripts/ecc_tables.py`); listed in the known issues | `make test` |
| Activations of a row before its victims are refreshed | at most T+8 | at most T+8 (worst `t8_ecs_cursor` at T+8, `alert_two_banks` T+7, `hammer_t8` T+1; unit bench worst T+6) | `make test` |
| Alert after the host ACT that makes a row hot | within 10 cycles | at most 7 cycles (`uod_mit_tb`) | `make test` |
| Full ECS pass over 2^28 codewords | visits each codeword once | once each, 364,904,444 cycles in the ECS unit with ideal slots, 11 minutes of simulation | `make ecs-full` |
| Line and branch coverage of the RTL, and the test plan's cover points | 90 %, every cover point | 98.4 % lines, 96.9 % branches, 100 of 107 cover points hit and 7 excluded with their reasons (44 of bound checkers, 63 of the testbench) | `make coverage-report` after `make test` |
| Setup slack at 2.5 ns, slow corner, before layout | not negative | +97.2 ps, 201,400 cells, 32,788 flops, area 30,001 um2 | `make synth` |
| Layout of the whole block at 2.5 ns, WC and BC corners | every net routed, no router DRC violation, no negative setup or hold slack | all met, see the release table below | `make pnr` |
| Formal proofs | pass | 5 jobs, 24 properties, all pass (22 unbounded, 2 to a depth of 40 cycles) | `make formal` |
| One-line RTL mutants | at most 2 waived | 36 drawn: 31 killed, 4 proved equivalent, 1 waived with its reason; the 6 rows drawn on the x4 lines all killed | `make mutants` |

## Release 1.1

Release 1.1 adds the x4 organization to the features of release 1.0, which
passed the same sign-off on its own RTL. Two x8 behaviours changed with it,
as the interface specification states in section 5.5: a masked write onto an
uncorrectable codeword marks only the halves that keep a byte, and a masked
write under decoder bypass merges corrected data. The release sign-off runs
outside CI, on the RTL of this tree, and gave the figures below. The
Ulysses-ODECC Synthesis Results document gives the conditions of each run.

| Check | Requirement | WC (slow) | BC (fast) | Target that measured it |
|---|---|---|---|---|
| Setup slack at 2.5 ns after layout | not negative | +629.1 ps, TNS 0 | +1,235.5 ps, TNS 0 | `make pnr` |
| Hold slack after layout | not negative | +53.1 ps, TNS 0 | +16.5 ps, TNS 0 | `make pnr` |
| Recovery and removal of the synchronized reset | not negative | +1,200.5 ps and +217.6 ps | +1,845.5 ps and +106.8 ps | `make pnr` |
| Unrouted nets and router DRC violations | none | 0 and 0 | 0 and 0 | `make pnr` |
| Cells without fillers, and area | | 232,546 cells, 32,260 um2 | same layout | `make pnr` |

| Check | Requirement | Result | Target that measured it |
|---|---|---|---|
| Synthesized netlist against the RTL | proved equal | equivalent, 149 s | `make eqcheck` |
| Routed netlist against the RTL | proved equal | equivalent, 585 s | `make eqcheck` |
| Synthesized netlist under top-level tests | passes its checks | `wrm_flip_example` passes, `rw_stream` passes at 1.000 codeword per cycle, `x4_rw_stream` passes at 1.000 burst per cycle, and the checker test `chk_selftest` passes | `make gls` |
| Control outputs of the netlist started from unknown values | known from the first cycle after reset | known in every cycle of the four runs | `make gls` |

The layout is of the whole block in one piece. The equivalence proofs run
with the checker's rule against glitches on clocks and clears turned off, and
the routed netlist has not been simulated. Both are listed in the known
issues, together with the x4 double-bit figure above, which misses the
requirement.

## Known issues

The open items, with their reasons, are listed in the Ulysses-ODECC Known
Issues document in `doc/`. No data corruption or hang of the block itself is
among them. The x4 double-bit figure is a limit of the code with per-half
marks: a double-bit error in the array that decodes to a half mark can be
returned unflagged on an x4 half read, as a miscorrected one can.
