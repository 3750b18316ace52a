# Formal proofs

`make formal` runs SymbiYosys on every `.sby` file here and writes the results
to `build/formal/summary.md`. Each proof wraps one unit in a small harness that
drives its inputs the way the unit's neighbours may, and proves the assertion
block at the end of the unit's own RTL. The same assertions run in every
Verilator test, because the tests build with `--assert`.

Yosys reads the RTL with `read_slang -D FORMAL`. It takes immediate assertions
and concurrent assertions of one expression, so each multi-cycle property
(`|=>`, `##`, `$stable`) is kept for simulation under `ifndef FORMAL` and has a
one-expression twin built on helper registers. Proof-only helpers and the
covers sit under `ifdef FORMAL`. Yosys defines `SYNTHESIS`, which turns the
assertion blocks off. `assertions_on.sv` undefines it, so the files listed after
it in a proof carry their assertions and the shared files listed before it
(`sgr_fifo`, `sgr_ttc_maps`) do not.

read_slang ignores the `anyconst` and `anyseq` attributes. An input that
must be free in every cycle is left undriven, and a free constant is a register
without reset that holds its own value.

## Proofs

| Proof | Unit and size | Mode | Depth | What it shows |
|---|---|---|---|---|
| decoder.prove | `sgr_cmd_decoder` | k-induction | 12 | No frame or trigger while unlocked, no trigger from a frame whose symbols are not both in the table, 32 consecutive sync frames lock and fewer than 32 never do, 8 consecutive corrupted frames lose lock and a loss needs 8 bad frames or 8 slips |
| decoder.reach | `sgr_cmd_decoder` | bounded, refuted | 140 | A trigger frame is acted on after lock (reachability of the lock and trigger cases) |
| region_buffer.bmc | `sgr_region_buffer`, BUFFER_DEPTH=4, MAX_LATENCY=63 | bounded | 16 | Free and matched sets disjoint, matched entries read exactly once and in match order, an expiry frees every unmatched entry of its crossing, unmatched entries hold distinct crossings, at most one match per trigger and one matched entry per slot |
| column.bmc | `sgr_column`, REGION_ROWS=4, stand-in regions | bounded | 30 | Credits plus records in flight plus FIFO fill is 16, one grant per region per slot, records enter the FIFO in slot order (so they leave in it), a gathered slot finishes within REGION_ROWS cycles with credit |
| ttc.prove | `sgr_ttc`, MAX_LATENCY=63 | k-induction | 4 | A slot is owned by at most one event and never given out again before its release (the owner set is the ring between the pointers, at most 32), no slot in a clear, the position arithmetic of stage 2 and the walk extension |
| ttc.bmc | `sgr_ttc`, MAX_LATENCY=63 | bounded | 10 | Events leave the queue in trigger order and unchanged, triggers decided in crossing order, V within L + D_EXP + 4 of the count across the 32-bit wrap, one bus item per cycle, every other assertion of the unit |
| builder.bmc | `sgr_event_builder`, REGION_COLS=4 | bounded | 12 | Header, records and end of one event before the next, slots returned once and in order, header count equal to the records sent, progress once every column has passed the slot |

Each `cover` task must reach every cover of its unit (a match, a grant, a
release, an expiry, a clear that ends an event) within its depth. The ring
proof of the trigger control keeps only the slot assertions and the stage 2
arithmetic (`chformal` removes the others in that task) and lets the builder
return the oldest slot in use at any time. A data event of the trigger control
needs a selected crossing younger than V, which comes 33 crossings after the
start, beyond the bounded depth, so `ttc.bmc` checks incomplete and
header-only events and the trigger control's covers do not include a slot
allocation. The decoder
needs 130 cycles to lock, which is too deep for a cover search, so its
`reach` task asserts that no trigger is ever acted on and passes when the
bounded check refutes that assertion.

## Harness assumptions

Every harness resets in its first cycle and may reset again at any time.

- Decoder: nothing else. Nibbles, their valid and the timing input are free.
- Region buffer: a close only with a crossing marker and never two markers in
  consecutive cycles (one record per crossing). Triggers select a closed
  crossing that has not expired and take consecutive slots, at most 32 in use.
  Expiries go in crossing order and the crossing count never gets more than
  L + D_EXP ahead of them, as the trigger control guarantees. An expiry may come
  early, so that expiries fall inside the depth. Grants come only while `o_req`
  is high, and the read slot moves on only after a trigger of that slot and
  three quiet cycles with `o_req` low.
- Column: the stand-in region (`sgr_formal_region.sv`) keeps a request up until
  its grant, answers a grant with a record one cycle later and drops the request
  after a grant until the read slot moves. Trigger items take consecutive slots
  from 0 after a clear. A clear lasts at least 24 cycles (the specification's
  lasts 136 or more). Record payloads are zero.
- Trigger control: crossings of nine cycles from a free starting count, so the
  32-bit wrap falls inside the depth, shortened by strobe errors as the
  specification allows. Frames at most one per frame period, three or four
  crossings after their first nibble, and of one kind each. The latency resets
  within 32 to 63 and changes only on an accepted write. Slots come back in
  order and only for data events that the builder has taken.
- Event builder: data events and their counts follow the triggers in slot
  order, at most four in flight. Each column reads its slots in order, puts
  exactly the counted records into a two-entry FIFO and passes a slot when its
  records are all in. A clear lasts at least 24 cycles and restarts the slots.
  Record payloads are zero.

## Planted faults

`python3 scripts/run_formal.py --faults` applies each line of `faults.tsv` to a
copy of its file and checks that the named property fails.

## Known failures

`known_failures` lists proofs that fail on the design as it stands, one line
each with its reason. `make formal` reports them and does not fail on them.

## Results

All eleven tasks pass (`make formal`). The last full run took 428 s of wall
time with two jobs on a machine shared with other jobs at a load of about 20,
so the run is over its 5-minute aim. The decoder's reachability check (140
cycles, 325 s) and the trigger control's bounded check (234 s) are the
longest. The planted faults of `faults.tsv` each make their proof fail on the
named property.
