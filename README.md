# Suttungr-ROC

Suttungr-ROC is the digital hit-buffering, trigger-matching and readout logic of
a 384 x 320 pixel hybrid readout chip, from the discriminator outputs of the
analog front ends to the parallel inputs of the output serializers. It is
written in SystemVerilog and runs on one 360 MHz core clock, nine times the
40 MHz bunch crossing rate.

```
 i_cmd_data --> command decoder --> trigger control --- matrix fan-out ---> 96 x 80 regions (4 x 4 pixels,
                     |                 ^    ^                                12-entry latency buffers)
                     v                 |    |                                    |            |
               configuration <---------+    +--- injection / self-trigger <------+ hit-OR     | match, records
               (TMR registers,                                                                v
                counters, pixel         event builder <--- column readouts (priority tree, 16-entry FIFO)
                configuration)              |
                     |                      v
                     +---- replies ----> hit encoder --> framer (scrambler, gearbox) --> o_lane_data[1..4 lanes]
```

## Features

| Feature | State |
|---|---|
| Pixel regions: leading-edge hits with crossing stamp, phase 0 to 8 and 4-bit ToT, one record per region and crossing, masks, injection enables | built, tested in unit and top-level tests |
| Region buffer of 4 to 16 entries with free list, trigger matching by broadcast stamp with epoch bit, expiry after L + D_EXP crossings, matched entries read by slot | built, tested |
| Column readout: pipelined priority tree, credits, 16-entry FIFO, match counts at a fixed latency | built, tested |
| Command decoder: DC-balanced 32-symbol table, lock and relock, two-nibble-slip detection, triggers, register access, BCR, ECR, clear, injection, global pulse | built, tested |
| Trigger control: 32-slot table, 64-entry event queue, latency 32 to 511 with rejected in-flight writes, oldest-valid-crossing rule, clear | built, tested |
| Event builder with round-robin merge from the column FIFO heads and truncation at 1,024 records, hit encoder (relative address, binary-tree hitmap), output framer with 1 to 4 lanes, service frames, alignment frames, PRBS-31 | built, tested |
| Triple-redundant configuration registers with correction counters, counters, pixel configuration chains with separate active configuration | built, tested at the top level |
| Injection at a programmed crossing and phase with auto-trigger, hit-OR self-trigger | built, tested at the top level |

The interface is specified in `doc/interface.rst`, the units and their timing
contracts in `doc/architecture.rst`, the tests in `doc/test_plan.rst` and the
design review in `doc/design_review.rst`. Software sees the registers through
`sw/sgr_regs.h`.

## Parameters

| Parameter | Default | Range |
|---|---|---|
| REGION_COLS | 96 | 4 to 96 |
| REGION_ROWS | 80 | 4 to 80 |
| BUFFER_DEPTH | 12 | 4 to 16 |
| N_LANES | 4 | 1 to 4 |
| MAX_LATENCY | 511 | 63 to 511 |

## Building and testing

The test command is

```
make lint elab test coverage formal mutants
```

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` on the small shipped builds (up to 96 x 4 and 4 x 80) and slang on every shipped build | yes |
| `make elab` | Yosys reads the builds and fails on a latch, a combinational loop, an undriven or a multiply driven net | yes |
| `make test` | every unit and top-level run of `dv/unit/*/runs` and `dv/tests/top.runs` on fixed seeds, the 48 x 40 rate point, the 96 x 80 runs and the pairwise parameter corners included, instrumented for coverage except the runs listed in `dv/coverage/cover_only` and `dv/coverage/uninstrumented` | yes |
| `make formal` | the SymbiYosys proofs of `dv/formal` (see `dv/formal/README.md`) | yes |
| `make mutants` | the one-line faults of `dv/mutants/table.tsv`, each applied to a copy of the RTL and run against its test | yes |
| `make coverage` | merges the coverage data that the last `make test` wrote and checks it against the lists of `dv/coverage` | no, until `top.truncation_48x40` passes |
| `make test-full` | the 96 x 80 runs alone | no |
| `make sweep` | every parameter corner of `dv/tests/top.runs`, the pairwise set of CI and the other minimum and maximum combinations with two and three lanes (`SWEEP=pattern` narrows it) | no |
| `make lint-full` | Verilator `-Wall` on the 48 x 40 and 96 x 80 builds | no |
| `make synth` | ASAP7 synthesis of every unique block at full size and OpenSTA at the slow corner | no |
| `make gate` | the synthesized 4 x 4, one-lane netlist from X in Icarus, and the exact-hit test on it in Verilator | no |
| `make pnr` | the OpenROAD flow on ASAP7 (see `syn/pnr`) | no |

`.ci/run` installs what is missing and runs the test command. The tools are
Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys with yices,
bitwuzla and btormc, Python 3 and GNU make. Yosys with `read_slang`,
SymbiYosys and its solvers are not Debian packages, so `.ci/run` stops with a
message where they are missing rather than installing them. The upset test and
`make synth` read the ASAP7 cells of the installed flow through `FLOW_HOME`.

## Measured results

| Figure | Target | Measured | Make target (run) |
|---|---|---|---|
| Empty-event latency, trigger frame decode to header at the framer, 4 x 4 regions | at most 48 cycles, the same at all nine phases and four positions | 29 cycles at every phase and position | `make test` (`top.empty_latency_4x4`) |
| Empty-event latency at 96 x 80 regions | as above | 32 cycles at every phase and position | `make test` (`top.empty_latency_96x80`) |
| Rate point at 48 x 40 regions, one lane, 0.8% clusters, latency 400, 3 MHz triggers, 2,000 triggers | at least 99.9% of the hits in triggered crossings read out, no trigger dropped | 74,655 of 74,658 hits read out (99.996%), no trigger dropped, lost or incomplete; the 3 missing hits were lost to a full region buffer and their event carries the overflow flag; lane payload use 72% | `make test` (`top.rate_48x40`) |
| Full size, 96 x 80 regions, four lanes, 200 triggers at 3 MHz | every event as the model predicts | 30,282 of 30,285 hits read out (99.990%), no trigger dropped, lost or incomplete; the 3 missing hits were lost to a full region buffer and flagged | `make test` (`top.rate_96x80`) |
| Column-heavy burst at 96 x 80: one column's 80 regions full of matched records while hits keep arriving | every event as the model predicts | 72 events and 4,828 records as predicted, 34 events with the overflow flag and 10 dropped where the slot table can be full, as the model allows | `make test` (`top.column_burst_96x80`) |
| Encoded size of a rate-test cluster record | at most 40 bits on average | 36.7 bits (38.8 with event padding) | `make test` (`encoder.smooth`) |
| Merge throughput, one column with a record of a later slot behind its head | one record per cycle | 21 records of one slot in 22 cycles | `make test` (`builder.cols96`) |
| Line and branch coverage of `rtl/` over the regression | at least 90% of each | 99.2% of lines (975 of 983) and 99.4% of branches (791 of 796) over the 121 instrumented runs, every file of `rtl/` at 100% except `sgr_config.sv` (98.2%) and `sgr_ttc.sv` (95.4% of lines, 96.8% of branches) | `make test`, then `scripts/coverage.py` without the 48 x 40 runs |
| Cover points of the test plan | every one hit | 101 of 103 hit over those runs; the two truncation points are hit only by `top.truncation_48x40`, whose cover-only 48 x 40 build had not finished when these figures were taken | as above |
| Formal proofs at small sizes | every proof passes, bounded ones with their depth | 11 of 11 tasks pass: region buffer, column, trigger control (slot ring, queue order, V window), event builder and decoder by k-induction, the trigger control's other assertions bounded at 10 cycles, lock loss reached by a cover; 174 s on two jobs | `make formal` |
| Mutants | every one killed, at most two waived | 28 of 30 killed, M10 and M21 waived as equivalent | `make mutants` |
| Worst setup slack of any block at 2.78 ns, slow corner, before layout | not negative | +1,103 ps (`sgr_column`), +1,160 ps on the paths between units | `make synth` |
| Whole-chip estimate | none | 93.9 M cells, 16.3 M flops, 13.07 mm2 of cell area | `make synth` |
| Netlist of the 4 x 4, one-lane build: reset from X in Icarus, and the exact-hit test of the top-level testbench | every control output known after reset, every event as the model predicts | no unknown output in 3,000 cycles; 301 events and 297 records as predicted (latency 100, seed 2), on the netlist of the RTL before the last change to the builder and encoder under a clear; 15 minutes in all | `make gate` |

`make synth` (7 minutes with two jobs on the 8-core machine) gives these
blocks at full size, on the ASAP7 RVT cells at the slow corner.

| Block | Cells | Flops | Area (um2) | Worst slack (ps) |
|---|---:|---:|---:|---:|
| sgr_region | 11,856 | 2,069 | 1,650.9 | +1,506 |
| sgr_column (80 rows, regions kept as instances) | 28,518 | 3,896 | 3,864.6 | +1,103 |
| sgr_matrix (fan-out and sums, columns kept as instances) | 3,434 | 427 | 529.2 | +1,144 |
| sgr_ttc | 41,960 | 6,479 | 5,793.1 | +1,314 |
| sgr_event_builder (96 columns) | 40,897 | 5,524 | 5,795.8 | +1,353 |
| sgr_hit_encoder | 9,653 | 1,323 | 1,291.6 | +1,840 |
| sgr_framer (4 lanes) | 9,725 | 2,134 | 1,531.7 | +1,974 |
| sgr_config | 3,077 | 507 | 437.6 | +1,305 |
| sgr_cmd_decoder | 1,113 | 243 | 171.9 | +1,382 |
| sgr_inject | 439 | 64 | 59.7 | +1,877 |
| sgr_timing | 229 | 39 | 31.0 | +1,360 |

The layout runs of `make pnr` that finished, at 2.78 ns with slow (WC) and
fast (BC) corners. The periphery is far past 40,000 cells, so every unit runs
on its own, and the event builder runs at 16 columns. Minutes are the sum of
the flow's step times on a shared machine.

| Run | Cells | Area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | DRC | Minutes | Cores | Result |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|
| timing | 302 | 37 | 1640.7 | 9.1 | 1805.9 | 4.5 | 0 | 5 | 1 | pass |
| inject | 712 | 78 | 1327.4 | 4.9 | 1667.6 | 1.7 | 0 | 5 | 1 | pass |
| cmd_decoder | 1,720 | 214 | 1364.2 | 25.1 | 1691.9 | 8.1 | 0 | 14 | 1 | pass |
| config (full size) | 4,155 | 517 | 1310.0 | 20.7 | 1668.1 | 4.8 | 0 | 44 | 1 | pass |
| column_tally (80 rows) | 985 | 133 | 1370.3 | 4.3 | 1684.1 | 4.0 | 0 | 5 | 1 | pass |
| column_arbiter (80 rows) | 1,349 | 147 | 933.1 | 10.7 | 1027.9 | 0.3 | 0 | 13 | 2 | pass |
| hit_encoder | 12,765 | 1,549 | 829.6 | 73.2 | 984.2 | 19.9 | 0 | 97 | 2 | pass |
| region (routed to M7, before the macro power grid) | 13,744 | 1,813 | 813.2 | 79.8 | 1405.4 | 23.8 | 0 | 108 | 4 | pass |
| framer (4 lanes) | 12,703 | 1,764 | 872.0 | 75.6 | 999.5 | 23.4 | 0 | 64 | 1 | pass |
The timing, inject, cmd_decoder, config and column_tally runs are from the
RTL before the region rework and the merge change, and were not repeated. The
region, column_arbiter and hit_encoder ran on the RTL before the merge change,
and the framer on the RTL before the last change to the builder and encoder
under a clear.

## Known issues

Each line is a check that is not met, not run or not built, with its reason.

- The top-level `drain()` waits for the events and replies that the model expects and does not stop on a model error, so a run that meets a model limit ends at its cycle limit instead of naming the limit. The 96 x 4, one-lane parameter corner (`top.exact_96x4_d16_1lane_m511`) first ran with the cluster rate of the four-lane runs, about 0.56 triggers a crossing, which one lane cannot carry. Its event queue filled, triggers were lost and replies dropped as the specification says, and the model, which does not predict lost triggers, waited until the time-out. The run now uses the cluster rate of the other one-lane corner. The model does not predict triggers lost to a full event queue outside PRBS mode.
- CI has not been timed end to end on two cores in this state, and it may not fit its 120 minutes there. A two-core run (`taskset` on two cores of the 8-core machine) of the state just before the last changes to the encoder testbench, the mutant table and one corner run spent 73 minutes on its 46 builds before the first simulation started, and was stopped unfinished. Its instrumented top-level builds took 230 to 680 s each, and the 48 x 40 build with the cover points alone took 44 minutes on one core. Its C++ is 51 MB against 20 MB for the plain 96 x 80 build, much of it code of the testbench's front-end model, and the cover-only builds took about 0.085 s a pixel at both 4 x 80 and 48 x 40. With the runs (about 90 minutes of CPU time, of which the 48 x 40 rate point and the 96 x 80 runs take about an hour), formal and mutants, the estimate on two cores is 110 to 140 minutes, against the half hour that CI aims at. The runner builds everything before the first run.
- Layout is incomplete. The 4 x 8 slice has no result: its synthesis passes (32 region macros and 62,640 cells), and its power grid stopped because the region macro was routed up to M7. The region now gets the flow's block power grid with pins on M5 and routes up to M5, but the region and the slice have not been run again. The event builder at 16 columns stopped in clock-tree synthesis, whose hold repair reached its buffer cap (2,938 buffers) with -107.8 ps left on an input-to-flop path: the SDC gives every input a zero minimum delay against about 100 ps of clock insertion in that block, and the minimum input delays must carry the clock latency of the driving flops. The trigger control (about 48,000 cells) was stopped at global route in one attempt and not finished in a second. The region, slice, event builder and trigger control runs have each had at most two attempts, and none has a passing layout figure beyond the region's above.
- The exact-hit test on the netlist gives Verilator a plain nonblocking model of the one flop cell that synthesis uses (`dv/gate/sgr_gate_dff.v`) in place of the PDK's UDP model, because Verilator updates that UDP with a blocking assignment and can then merge two register stages (a chain of three PDK flops is wrong on 282 of 300 cycles in Verilator and right in Icarus). The Icarus reset check reads the PDK models, and the test fails on any other sequential cell in the netlist.
- `top.truncation_48x40` fails (listed in `dv/known_failures`): its three events arrive as the model predicts, but the test waits for 13 register replies and 9 arrive, because the counter reads meet the full reply FIFO behind the truncated events and the model's reply-drop prediction disagrees with the design there. It is the only run that hits the two truncation cover points, so `make coverage` fails on them and is left out of CI until it passes. Every other cover point is hit.
- The 96 x 80 runs and the 48 x 40 rate point last ran before the event builder and hit encoder changed how a clear cuts an event, so their figures above are from that RTL. None of them issues a clear.
- `make sweep` has run only its pairwise corners, which are in `make test`. Its other 86 runs on 43 builds, 12 of them at 96 x 80, have never run.
- Verilator `-Wall` at 96 x 80 (`make lint-full`) needs more than 19.5 GB and was stopped there, on a machine of 24 GB. At 48 x 40 it is clean (749 s, 9.7 GB). slang reads every build whole, and CI's Verilator lint covers the 96 x 4 and 4 x 80 builds.
- The trigger control's assertions other than the slot ring, the queue order and `V` are proved only to a depth of 10 cycles (`ttc.bmc`), `a_triggers_in_order` among them. The induction proofs run at small sizes, and the column proof uses stand-in regions and assumes a clear of at least 24 cycles (`dv/formal/README.md` lists every assumption).
- Mutants M21 and M10 are waived as equivalent. M21 is an extra generate iteration that indexes past both packed lane arrays. M10 sets the ToT pointer valid bits after a reset or clear, and the writes they enable land only on entries in which the pixel did not fire. eqy gave "equivalence unknown" for M10 at the level of decoded records (no difference within 12 cycles of reset, the induction step fails), so its waiver rests on that reasoning.
- The design review of the error rules found that a clear counts 16 crossings, while a one-cycle crossing made by an extra strobe inside the clear has no phase-1 cycle and sends no marker, so the design ends the clear one crossing later than the specification says. The specification does not yet count only crossings with a phase-1 cycle, and no test has an extra strobe inside a clear.
- The reference model treats a PIXCFG_DATA read while the reply FIFO may fill, and hits near an extra strobe (which the specification allows to be wrong up to one crossing after the next regular strobe), as model errors, so tests keep clear of both. The design review's test of every extra-strobe offset is not written.
- Coverage leaves out runs where instrumentation costs too much: the 48 x 40 runs and the hierarchical 96 x 4 and 4 x 80 corner builds carry the cover points only, and the 96 x 80 runs are built plain. The same RTL modules get their line coverage in the flat builds. Two holes have no test: a frame that partly covers the crossings the trigger control is walking on its own (`sgr_ttc`), and a register read decoded in the cycle of a pixel configuration read's reply (`sgr_config`).
- `top.empty_latency_*` wait 500 cycles after each phase's events, so a spurious late event would be caught by the comparison of the next phase rather than within that phase.
- In simulation the region buffer's key, expiry and order checks run only in the cycles that can break them and report one cycle late, so a failure in the cycle before a reset is not reported. The proofs check them in every cycle.
- The column arbiter meets hold at the fast corner by 0.3 ps, after a 2 ps hold margin in its layout settings. The SDC's zero minimum input delay against about 48 ps of clock insertion makes the layouts add many hold buffers (1,674 of the hit encoder's 12,765 cells).
- The top-level testbench turns assertions off for the first four cycles of power-up, while the reset synchronizer still holds its random initial state.
- Yosys elaborates the larger builds with the region and the column as black boxes, each of them elaborated whole at full size (`syn/elab_builds`), because it elaborates every region instance on its own.
