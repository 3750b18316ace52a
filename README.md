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

The interface and registers are specified in `doc/interface.rst`, the units
and their timing contracts in `doc/architecture.rst`, the tests in
`doc/test_plan.rst` and the design review in `doc/design_review.rst`.
Software sees the registers through `sw/sgr_regs.h`.

## Features

| Unit | Function |
|---|---|
| Pixel region | Leading-edge hits with crossing stamp, phase 0 to 8 and 4-bit ToT, one record per region and crossing, masks and injection enables |
| Region buffer | 4 to 16 entries with a free list, matching by broadcast stamp with an epoch bit, expiry after L + D_EXP crossings, matched entries read by slot |
| Column readout | Pipelined priority tree, credits, 16-entry FIFO, match counts at a fixed latency |
| Command decoder | 32-symbol DC-balanced table, lock and relock, two-nibble-slip detection, triggers, register access, BCR, ECR, clear, injection and global pulse |
| Trigger control | 32-slot table, 64-entry event queue, latency 32 to 511 with in-flight writes rejected, oldest valid crossing, clear |
| Event builder | Round-robin merge of the column FIFO heads, header with count and flags, truncation at 1,024 records |
| Hit encoder | Address relative to the previous record, binary-tree hitmap, 64-bit words |
| Output framer | 1 to 4 lanes, scrambler, service and alignment frames, PRBS-31, 66-to-8 gearbox |
| Configuration | Triple-redundant registers with correction counters, 13 counters, pixel configuration chains with a separate active configuration |
| Injection and self-trigger | Injection at a programmed crossing and phase with auto-trigger, hit-OR self-trigger on a programmable coincidence |

Every unit has its own testbench under `dv/unit` and runs in the top-level
tests against the reference model.

## Parameters

| Parameter | Default | Range |
|---|---|---|
| REGION_COLS | 96 | 4 to 96 |
| REGION_ROWS | 80 | 4 to 80 |
| BUFFER_DEPTH | 12 | 4 to 16 |
| N_LANES | 4 | 1 to 4 |
| MAX_LATENCY | 511 | 63 to 511 |

## Building and testing

CI runs this command through `.ci/run`.

```
make lint elab test formal mutants
```

`.ci/run` installs what is missing from Debian and stops with a message when
a tool that Debian does not package is absent (Yosys with `read_slang`,
SymbiYosys, bitwuzla and btormc). We use Verilator 5.052,
slang, Yosys 0.69, SymbiYosys with yices, bitwuzla and btormc, Python 3 and
GNU make. The netlist upset test (`tmrnet`), `make synth`, `make gate` and
`make pnr` read the ASAP7 platform of the OpenROAD flow through `FLOW_HOME`.

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` on the small shipped builds (up to 96 x 4 and 4 x 80) and slang on every shipped build | yes |
| `make elab` | Yosys reads the builds of `syn/elab_builds` and fails on a latch, a combinational loop, an undriven or a multiply driven net | yes |
| `make test` | every run of `dv/unit/*/runs` and `dv/tests/top.runs` except the sweep, on fixed seeds, with the 48 x 40 rate point, the 96 x 80 runs and the pairwise parameter corners, instrumented for coverage as `dv/coverage` lists | yes |
| `make formal` | the SymbiYosys proofs of `dv/formal` | yes |
| `make mutants` | the one-line faults of `dv/mutants/table.tsv`, each applied to a copy of the RTL and run against its test | yes |
| `make coverage` | merges the coverage data of the last `make test` and checks it against `dv/coverage` | no, until `top.truncation_48x40` passes |
| `make test-full` | the 96 x 80 runs of `make test` alone | no |
| `make sweep` | every parameter corner of `dv/tests/top.runs` (`SWEEP=pattern` narrows it) | no |
| `make lint-full` | Verilator `-Wall` on the 48 x 40 and 96 x 80 builds | no |
| `make synth` | ASAP7 synthesis of every unique block at full size, timed by OpenSTA at the slow corner | no |
| `make gate` | the synthesized 4 x 4, one-lane netlist from X in Icarus, and the exact-hit test on it in Verilator | no |
| `make pnr` | the OpenROAD flow on ASAP7, unit by unit (`syn/pnr`) | no |

## Measured results

| Figure | Target | Measured | Make target (run) |
|---|---|---|---|
| Empty-event latency, trigger frame decode to header at the framer, 4 x 4 regions | at most 48 cycles, the same at all nine phases and four positions | 29 cycles at every phase and position | `make test` (`top.empty_latency_4x4`) |
| Empty-event latency at 96 x 80 regions | as above | 32 cycles at every phase and position | `make test` (`top.empty_latency_96x80`) |
| Rate point at 48 x 40 regions, one lane, 0.8% clusters, latency 400, 3 MHz triggers, 2,000 triggers | at least 99.9% of the hits in triggered crossings read out, no trigger dropped | 74,655 of 74,658 hits (99.996%) and no trigger dropped, lost or incomplete. The 3 missing hits met a full region buffer and their event carries the overflow flag. Lane payload use 72% | `make test` (`top.rate_48x40`) |
| Full size, 96 x 80 regions, four lanes, 200 triggers at 3 MHz | every event as the model predicts | 30,282 of 30,285 hits (99.990%), no trigger dropped, lost or incomplete, and the 3 missing hits flagged as overflow | `make test` (`top.rate_96x80`) |
| Column burst at 96 x 80, one column's 80 regions full of matched records while hits keep arriving | every event as the model predicts | 72 events and 4,828 records as predicted, 34 events with the overflow flag and 10 dropped where the model allows a full slot table | `make test` (`top.column_burst_96x80`) |
| Encoded size of a rate-test cluster record | at most 40 bits on average | 36.7 bits (38.8 with event padding) | `make test` (`encoder.smooth`) |
| Merge throughput, one column with a record of a later slot behind its head | one record per cycle | 21 records of one slot in 22 cycles | `make test` (`builder.cols96`) |
| Line and branch coverage of `rtl/` | at least 90% of each | 99.2% of lines (975 of 983) and 99.4% of branches (791 of 796) over the 121 instrumented runs. Every file is at 100% except `sgr_config.sv` (98.2%) and `sgr_ttc.sv` (95.4% of lines, 96.8% of branches) | `make test`, then `scripts/coverage.py` without the 48 x 40 runs |
| Cover points of the test plan | every one hit | 101 of 103. The two truncation points are reached only by `top.truncation_48x40` | as above |
| Formal proofs at small sizes | every proof passes, bounded ones with their depth | 11 of 11 tasks pass in 174 s on two jobs. The region buffer, column, trigger control (slot ring, queue order, V window), event builder and decoder are proved by k-induction, the other trigger control assertions to 10 cycles, and lock loss is reached by a cover | `make formal` |
| Mutants | every one killed, at most two waived | 28 of 30 killed, M10 and M21 waived with the reasons in the table | `make mutants` |
| Verilator `-Wall` at 48 x 40 regions | no warning | clean, 749 s and 9.7 GB | `make lint-full` |
| Verilator `-Wall` at 96 x 80 regions | no warning | PLACEHOLDER (result, time, peak memory) | `make lint-full` |
| Worst setup slack of any block at 2.78 ns, slow corner, before layout | not negative | +1,103 ps (`sgr_column`) and +1,160 ps on the paths between units | `make synth` |
| Whole-chip estimate | none | 93.9 M cells, 16.3 M flops, 13.07 mm2 of cell area | `make synth` |
| Netlist of the 4 x 4, one-lane build, reset from X in Icarus and the exact-hit test of the top-level testbench | every control output known after reset, every event as the model predicts | no unknown output in 3,000 cycles, and 301 events and 297 records as predicted (latency 100, seed 2), in 15 minutes | `make gate` |

### CI time on two cores

The CI machine may have only two cores, and CI must pass there within 120
minutes. We aim at half an hour.

| Target | Wall time on two cores (min) |
|---|---:|
| `make lint` | PLACEHOLDER |
| `make elab` | PLACEHOLDER |
| `make test` | PLACEHOLDER |
| `make formal` | PLACEHOLDER |
| `make mutants` | PLACEHOLDER |
| `make coverage` | PLACEHOLDER |
| Total | PLACEHOLDER |

### Synthesis

`make synth` (7 minutes with two jobs) gives these blocks at full size, on
the ASAP7 RVT cells at the slow corner.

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

### Layout

The periphery is far past 40,000 cells, so `make pnr` lays out every unit
on its own from one SDC (`syn/pnr/sgr.sdc`) at 2.78 ns, with slow (WC) and
fast (BC) corners. The region is hardened first as a macro for the 4 x 8
region slice, the column arbiter and tally run alone at 80 rows, and the
event builder runs at 16 columns. Run times are the sum of the flow's step
times.

| Run | Cells | Area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | DRC | Run time (min) | Result |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---|
| region | PLACEHOLDER | | | | | | | | |
| column_arbiter (80 rows) | PLACEHOLDER | | | | | | | | |
| column_tally (80 rows) | PLACEHOLDER | | | | | | | | |
| timing | PLACEHOLDER | | | | | | | | |
| inject | PLACEHOLDER | | | | | | | | |
| cmd_decoder | PLACEHOLDER | | | | | | | | |
| config (full size) | PLACEHOLDER | | | | | | | | |
| hit_encoder | PLACEHOLDER | | | | | | | | |
| framer (4 lanes) | PLACEHOLDER | | | | | | | | |
| event_builder (16 columns) | PLACEHOLDER | | | | | | | | |
| ttc | PLACEHOLDER | | | | | | | | |
| slice (4 x 8 regions) | PLACEHOLDER | | | | | | | | |

### Parameter sweep

`make sweep` runs `exact_hits` and `empty_latency` at every parameter corner
of `dv/tests/top.runs`, the pairwise corners of `make test` included.

| Size (regions) | Builds | Runs | Passed | Failed | Empty-event latency (cycles) | Wall time (min) |
|---|---:|---:|---:|---:|---:|---:|
| 4 x 4 | 12 | 24 | PLACEHOLDER | PLACEHOLDER | PLACEHOLDER | PLACEHOLDER |
| 96 x 4 | 12 | 24 | PLACEHOLDER | PLACEHOLDER | PLACEHOLDER | PLACEHOLDER |
| 4 x 80 | 12 | 24 | PLACEHOLDER | PLACEHOLDER | PLACEHOLDER | PLACEHOLDER |
| 96 x 80 | 13 | 25 | PLACEHOLDER | PLACEHOLDER | PLACEHOLDER | PLACEHOLDER |
| Total | 49 | 97 | PLACEHOLDER | PLACEHOLDER | | PLACEHOLDER |

## What was run

Every figure above was measured on the 8-core development machine by the
make target named with it. These come from an older state of the RTL or
from a partial run:

- The 96 x 80 runs and the 48 x 40 rate point last ran before the event
  builder and hit encoder changed how a clear cuts an event. None of them
  issues a clear.
- `make gate` ran on the netlist of the RTL before that change, and the
  formal results were recorded before it too (it touched the event builder).
- The mutant figure is from the table before M35 replaced M14, whose line
  had gone.
- The coverage figures were merged without the 48 x 40 runs, whose
  cover-only build had not finished.

These have not been run at all: the corners of `make sweep` beyond the
pairwise set, and `make pnr` to a passing result for the slice, the event
builder and the trigger control.

## Known issues

- `top.truncation_48x40` fails (`dv/known_failures`). Its three events arrive
  as the model predicts, but 9 of the 13 register replies it waits for
  arrive, because its counter reads meet the reply FIFO full behind the
  truncated events, and we have not yet found whether the design or the
  model's reply-drop prediction is wrong.
- `make coverage` fails on the two truncation cover points, because only that
  run reaches them, so it stays out of CI until the run passes.
- Layout has no passing result for the 4 x 8 slice, the event builder or
  the trigger control. The SDC gives every input a zero minimum delay, which
  the clock insertion of the block (about 100 ps in the event builder) turns
  into hold violations, and hold repair stopped at its buffer cap there with
  -107.8 ps left.
- CI has not been timed end to end on two cores. An earlier attempt spent
  73 minutes on its builds before the first simulation and was stopped, and
  our estimate of 110 to 140 minutes may not fit the 120-minute limit.
- Verilator `-Wall` at 96 x 80 (`make lint-full`) needed more than 19.5 GB
  and was stopped. slang reads that build whole, and CI's Verilator lint
  covers the 96 x 4 and 4 x 80 builds.
- The trigger control's assertions other than the slot ring, the queue order
  and `V` are proved only to a depth of 10 cycles (`ttc.bmc`), including
  `a_triggers_in_order`. The induction proofs run at small sizes under the
  assumptions listed in `dv/formal/README.md`.
- Mutant M10 is waived as equivalent on reasoning alone, because eqy could
  not decide it (no difference within 12 cycles of reset, and the induction
  step fails).
- The reference model stops with a model error where it does not predict the
  outcome, so the tests keep clear of these cases: a trigger that may find
  the event queue full outside PRBS mode, a PIXCFG_DATA read while the reply
  FIFO may fill, and hits near an extra strobe.
- `drain()` does not check the model's errors, so a run that meets one of
  those cases ends at its cycle limit instead of naming it.
- Two cases of the design review have no test yet, an extra strobe at each
  of its eight offsets and an extra strobe inside a clear. The model counts
  a clear's crossings without the specification's phase-1 rule, so the
  second needs a model change first.
- Two coverage holes have no test, a frame that partly covers the crossings
  that the trigger control is walking on its own (`sgr_ttc`) and a register
  read decoded in the cycle of a pixel configuration read's reply
  (`sgr_config`).
- `top.empty_latency_*` waits 500 cycles after each phase's events, so a
  spurious late event is caught by the comparison of the next phase rather
  than within its own.
- In simulation the region buffer's key, expiry and order checks run only in
  the cycles that can break them and report one cycle late, so a failure in
  the cycle before a reset is not reported. The proofs check every cycle.
- The top-level testbench turns assertions off for the first four cycles,
  while the reset synchronizer still holds its random initial state.
- The netlist test in Verilator uses a plain nonblocking model of its one
  flop cell (`dv/gate/sgr_gate_dff.v`), because Verilator updates the PDK's
  UDP flop with a blocking assignment and can merge register stages. The
  Icarus reset check reads the PDK models.
- `make elab` reads the larger builds with the region and the column as
  black boxes and elaborates each of those whole at full size, because Yosys
  elaborates every region instance on its own.
