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
| Region buffer of 4 to 16 entries with free list, trigger matching by broadcast stamp with epoch bit, expiry after L + D_EXP crossings | built, tested |
| Column readout: pipelined priority tree, credits, 16-entry FIFO, match counts at a fixed latency | built, tested |
| Command decoder: DC-balanced 32-symbol table, lock and relock, two-nibble-slip detection, triggers, register access, BCR, ECR, clear, injection, global pulse | built, tested |
| Trigger control: 32-slot table, 64-entry event queue, latency 32 to 511 with rejected in-flight writes, oldest-valid-crossing rule, clear | built, tested |
| Event builder with round-robin merge and truncation at 1,024 records, hit encoder (relative address, binary-tree hitmap), output framer with 1 to 4 lanes, service frames, alignment frames, PRBS-31 | built, tested |
| Triple-redundant configuration registers with correction counters, counters, pixel configuration chains with separate active configuration | built, unit-tested |
| Injection at a programmed crossing and phase with auto-trigger, hit-OR self-trigger | built, unit-tested |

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
make lint elab test mutants
```

`make lint` runs Verilator `-Wall` and slang on the shipped builds, `make elab`
reads them with Yosys and fails on a latch, a combinational loop, an undriven or
a multiply driven net, `make test` builds and runs every unit and top-level
testbench listed in `dv/unit/*/runs` and `dv/tests/*.runs` on fixed seeds, and
`make mutants` applies the one-line faults of `dv/mutants/table.tsv` to copies
of the RTL and checks that the named test catches each. `.ci/run` installs what
is missing and runs the same command. The tools are Verilator 5.052, slang,
Yosys with `read_slang`, Python 3 and GNU make.

## Measured results

| Figure | Target | Measured | Make target (run) |
|---|---|---|---|
| Empty-event latency, trigger frame decode to header at the framer, 4 x 4 regions | at most 48 cycles, the same at all nine phases and four positions | 29 cycles at every phase and position | `make test` (`top.empty_latency_4x4`) |
| Encoded size of a rate-test cluster record | at most 40 bits on average | 36.7 bits (38.8 with event padding) | `make test` (`encoder.smooth`) |
| Rate point: 99.9% of hits read out, no trigger dropped, 48 x 40 regions | as stated | not measured (see known issues) | none yet |

## Known issues

Each line is a check that is not met or not built, with its reason.

- The rate test at 48 x 40 regions (0.8% clusters, latency 400, 3 MHz triggers, 2,000 triggers) is not built. Verilator 5.052 generates separate code for every region instance, and the current top-level testbench spends most of its time in the reference model, so a 48 x 40 run of 240,000 cycles takes about 9 minutes after a 2-minute build even with the column compiled as a hierarchical block. The model and the testbench must get faster first.
- No top-level test runs at full size (96 x 80 regions, four lanes). The largest top-level builds are 4 x 8 with four lanes and 8 x 4 with two lanes.
- Verilator lints the 96 x 4 and 4 x 80 builds instead of 96 x 80 and 48 x 40, because it needs about 0.13 s per region (over 15 minutes at full size). slang reads every build whole.
- Yosys elaborates the larger builds with the region and the column read as black boxes, each of them elaborated whole at full-size parameters (`syn/elab_builds`), because it elaborates every region instance on its own.
- `make pnr` and `make synth` are not built, so no timing at 2.78 ns has been measured. The RTL review found and fixed three long paths (the merge handshake, the column record mux and the first trigger control stage), but nothing has been timed.
- The gate-level test started from X in Icarus is not built. The upset test on a synthesized netlist (`tmrnet`) uses a generic Yosys netlist of the configuration, not the ASAP7 netlist.
- The coverage and formal targets are not built yet.
- Mutant M21 is waived as equivalent: the extra generate iteration indexes past both packed lane arrays, so the added lane reads and drives nothing.
- The top-level reference model accepts bounds where only the design's timing decides an outcome. With a full event queue it accepts up to 8 more queued events and data events than 64 and 32, because the builder and the framer hold a few events that the specification does not count (see `doc/test_plan.rst`).
- The top-level testbench turns assertions off for the first four cycles of power-up, while the reset synchronizer still holds its random initial state.
