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
make lint elab test formal mutants
```

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` on the small shipped builds (up to 96 x 4 and 4 x 80) and slang on every shipped build | yes |
| `make elab` | Yosys reads the builds and fails on a latch, a combinational loop, an undriven or a multiply driven net | yes |
| `make test` | every unit and top-level testbench listed in `dv/unit/*/runs` and `dv/tests/top.runs` on fixed seeds, the 48 x 40 rate point included, except the 96 x 80 runs | yes |
| `make formal` | the SymbiYosys proofs of `dv/formal` (see `dv/formal/README.md`) | yes |
| `make mutants` | the one-line faults of `dv/mutants/table.tsv`, each applied to a copy of the RTL and run against its test | yes |
| `make test-full` | the three top-level runs at 96 x 80 regions and four lanes | no |
| `make coverage` | the regression again with coverage instrumentation, then the merge and the checks of `dv/coverage` | no |
| `make lint-full` | Verilator `-Wall` on the 48 x 40 and 96 x 80 builds | no |
| `make synth` | ASAP7 synthesis of every unique block at full size and OpenSTA at the slow corner | no |
| `make gate` | the synthesized 4 x 4, one-lane netlist from X in Icarus, and the exact-hit test on it | no |
| `make pnr` | the OpenROAD flow on ASAP7 (see `syn/pnr`) | no |

`.ci/run` installs what is missing and runs the test command. The tools are
Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys with yices,
Python 3 and GNU make. Yosys with `read_slang`, SymbiYosys and yices are not
Debian packages, so `.ci/run` stops with a message where they are missing
rather than installing them. The upset test and `make synth` read the ASAP7
cells of the installed OpenROAD flow through `FLOW_HOME`.

## Measured results

| Figure | Target | Measured | Make target (run) |
|---|---|---|---|
| Empty-event latency, trigger frame decode to header at the framer, 4 x 4 regions | at most 48 cycles, the same at all nine phases and four positions | 29 cycles at every phase and position | `make test` (`top.empty_latency_4x4`) |
| Empty-event latency at 96 x 80 regions | as above | 32 cycles at every phase and position | `make test-full` (`top.empty_latency_96x80`) |
| Rate point at 48 x 40 regions, one lane, 0.8% clusters, latency 400, 3 MHz triggers, 2,000 triggers | at least 99.9% of the hits in triggered crossings read out, no trigger dropped | 74,655 of 74,658 hits read out (99.996%), no trigger dropped, lost or incomplete; the 3 missing hits were lost to a full region buffer and their event carries the overflow flag; lane payload use 72% | `make test` (`top.rate_48x40`) |
| Full size, 96 x 80 regions, four lanes, 200 triggers at 3 MHz | every event as the model predicts | 30,282 of 30,285 hits read out (99.990%), no trigger dropped, lost or incomplete; the 3 missing hits were lost to a full region buffer and flagged; every event as the model predicts | `make test-full` (`top.rate_96x80`) |
| Encoded size of a rate-test cluster record | at most 40 bits on average | 36.7 bits (38.8 with event padding) | `make test` (`encoder.smooth`) |
| Worst setup slack of any block at 2.78 ns, slow corner, before layout | not negative | +1,099 ps (`sgr_column`), +1,140 ps on the paths between units | `make synth` |
| Whole-chip estimate | none | 94.0 M cells, 16.3 M flops, 13.1 mm2 of cell area | `make synth` |
| Formal proofs at small sizes | every proof passes, bounded ones with their depth | 11 of 11 tasks pass (depths in `dv/formal/README.md`), 93 s on two cores | `make formal` |
| Mutants | every one killed, at most two waived | 28 of 30 killed, M10 and M21 waived as equivalent | `make mutants` |
| CI on two cores | at most 120 minutes | about 60 minutes with two jobs: lint and elab 6.5, test 44.5 (the rate point alone 15), formal 1.5 and mutants 7.5, measured with `taskset` on two cores of the 8-core machine while other jobs ran on the rest | `.ci/run` |

`make synth` (13 minutes with two jobs on the 8-core machine) gives these
blocks at full size, on the ASAP7 RVT cells at the slow corner.

| Block | Cells | Flops | Area (um2) | Worst slack (ps) |
|---|---:|---:|---:|---:|
| sgr_region | 11,856 | 2,069 | 1,650.9 | +1,506 |
| sgr_column (80 rows, regions kept as instances) | 29,233 | 3,896 | 3,916.8 | +1,099 |
| sgr_ttc | 41,960 | 6,479 | 5,793.1 | +1,314 |
| sgr_event_builder (96 columns) | 49,672 | 7,612 | 7,183.2 | +1,404 |
| sgr_hit_encoder | 9,686 | 1,323 | 1,293.8 | +1,821 |
| sgr_framer (4 lanes) | 9,843 | 2,134 | 1,537.8 | +1,933 |
| sgr_config | 3,077 | 507 | 437.6 | +1,305 |
| sgr_cmd_decoder | 1,113 | 243 | 171.9 | +1,382 |

The layout runs of `make pnr` that finished, each run on its own with one
core, at 2.78 ns with slow (WC) and fast (BC) corners:

| Run | Cells | Area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | DRC | Minutes | Result |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---|
| timing | 302 | 37 | 1640.7 | 9.1 | 1805.9 | 4.5 | 0 | 5 | pass |
| inject | 712 | 78 | 1327.4 | 4.9 | 1667.6 | 1.7 | 0 | 5 | pass |
| cmd_decoder | 1,720 | 214 | 1364.2 | 25.1 | 1691.9 | 8.1 | 0 | 14 | pass |
| config (full size) | 4,155 | 517 | 1310.0 | 20.7 | 1668.1 | 4.8 | 0 | 44 | pass |
| column_tally (80 rows) | 985 | 133 | 1370.3 | 4.3 | 1684.1 | 4.0 | 0 | 5 | pass |
| column_arbiter (80 rows) | 1,342 | 146 | 933.5 | 8.4 | 1028.2 | -0.2 | 0 | 8 | fails hold at BC |

The periphery is far past 40,000 cells, so every unit runs on its own, and the
event builder runs at 16 columns. The region, the 4 x 8 slice, the trigger
control, the hit encoder, the framer and the event builder have not finished a
layout (see known issues).

## Known issues

Each line is a check that is not met, not run or not built, with its reason.

- `top.column_burst_96x80` fails: the runner stopped it at its one-hour limit with no result (it is in `dv/known_failures`). The full-size design simulates at about 35 cycles a second, so it is not yet known whether the run is only slow or the readout stalls under the column-heavy burst. The column-heavy case is covered at unit level by the column test of full regions behind a slow FIFO, which passes.
- CI takes about an hour on two cores (see Measured results), twice the half hour it aims at.
- The three 96 x 80 runs (`top.rate_96x80`, `top.empty_latency_96x80`, `top.column_burst_96x80`) run from `make test-full`, not in CI, because each takes about 16 minutes after a 150 s build (`rate_96x80` 965 s, `empty_latency_96x80` 980 s on the 8-core machine), and `column_burst_96x80` was stopped by the runner's one-hour limit. Together they would take the two-core CI past its 120-minute limit.
- `make coverage` is built but has not been run over the whole regression. An instrumented top-level build takes about three times as long as a plain one, and the one attempt on the loaded development machine did not finish. Over the 62 unit runs it measured 98.3% of lines and 99.7% of branches. The 103 cover points of `dv/coverage/cover_points` have not been checked, so the target is not in CI yet.
- Verilator `-Wall` at 96 x 80 (`make lint-full`) needs more than 19.5 GB and was stopped there, on a machine of 24 GB. At 48 x 40 it is clean (749 s, 9.7 GB), after it found a fill literal in a top-level reset assertion that was over its replication limit, which is fixed. slang reads every build whole, and CI's Verilator lint covers the 96 x 4 and 4 x 80 builds.
- Layout is incomplete. The region's detailed route was killed when the machine ran out of memory after 65 minutes, and its restart was stopped unfinished, so the region macro and the 4 x 8 slice have no result. The trigger control, hit encoder, framer and event builder runs were not finished. The column arbiter misses hold by 0.24 ps at the fast corner after one attempt. `make pnr` has never run end to end as one target.
- `make gate` ran its reset check on the released RTL: the flat 4 x 4 netlist (293,000 cells) started from X in Icarus leaves reset with no unknown output in 3,000 cycles. The exact-hit test on the netlist was still building in Verilator after 24 minutes, so it has no result.
- Two ports are driven later in their parent than their own synthesis run assumes (`sgr_event_builder` `o_item_valid`, 356 ps against 310 ps, and `sgr_framer` `o_word_ready`, 190 ps against 180 ps). The paths between units are timed at the top through the units' timing models and have +1,140 ps, so the block figures for those two ports are slightly optimistic.
- The formal proofs are bounded except the decoder's and the trigger control's slot ring (k-induction). A data event of the trigger control needs 33 crossings, beyond the bounded depth, so its slot properties rest on the induction proof. Lock loss is not reached by a formal cover. The column proof uses stand-in regions and the column and builder harnesses assume a clear of at least 24 cycles (`dv/formal/README.md` lists every assumption).
- Mutants M21 and M10 are waived as equivalent. M21 is an extra generate iteration that indexes past both packed lane arrays. M10 sets the ToT pointer valid bits after a reset or clear, and the writes they enable land only on entries in which the pixel did not fire. M10 is equivalent by that reasoning and was not proved with eqy or mcy.
- The specification does not give the exact cut-off between a clear and a pending injection. An injection that falls a few cycles after the clear's decode still fires, because its strobe has already left the injection unit.
- While a merge group holds a record in its park register, a column of that group with more records of the current slot is popped only every other cycle. The merge then falls below one record per cycle until the park register empties. The rate point still reads out every record.
- The region buffer rework costs simulation time: an idle region takes up to twice as long to simulate as before it.
- The reference model expects `CNT_REPLY_DROPS` and `CNT_STROBE_ERRORS` to stay at zero, so the monitoring test checks its reply drops with its own count. A latency write while the self-trigger is on or near a pending injection stops the model instead of being predicted, and the model applies masks at the hit's cycle with no bound near a configuration load, so tests keep clear of both.
- No top-level test runs a clear during PRBS mode, or a clear after the 40th data event with a column two slots ahead of the builder. No top-level build has three lanes.
- The top-level testbench turns assertions off for the first four cycles of power-up, while the reset synchronizer still holds its random initial state.
- Yosys elaborates the larger builds with the region and the column as black boxes, each of them elaborated whole at full size (`syn/elab_builds`), because it elaborates every region instance on its own.
