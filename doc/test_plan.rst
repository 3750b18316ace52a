Suttungr-ROC top-level test plan
================================

The top-level testbench ``tb_top`` runs the whole block against a
transaction-level reference model written from the interface specification.
Stimulus goes in at the ports through bus-functional models, events and
register replies come out of the lanes through a receiver model, and a
scoreboard compares what was received with what the model expects. No
expected value is taken from the design.

Environment
-----------

================== ==================================================================
Part               Function
================== ==================================================================
sgr_pll_model      Core clock, crossing strobe, cycle, crossing and phase numbering
sgr_cmd_bfm        Command link: frames of every kind, triggers at exact crossings,
                   sync frames when idle, a log of every frame and its decode cycle
sgr_fe_bfm         Discriminator pulses on chosen pixels, crossings, phases and
                   lengths, answers to ``o_inject``, and the hit list
sgr_lane_rx        Block lock, descrambling, deskew, event and service decoding
sgr_ref_model      Expected events, replies and counters from hits and frames
sgr_scoreboard     Received stream against the model, event by event
================== ==================================================================

The front-end model derives the hit list from the waveform it drives, with
the specification's rules. A hit is a leading edge, it takes the crossing and
phase of that cycle, and its ToT counts the phase-0 cycles while the pixel is
high, saturating at 15. Overlapping pulses on one pixel are one pulse, a
second leading edge in the crossing of the first makes no hit, masked pixels
make no hits and nothing counts before crossing 0. It keeps only the pixels
that are high and the edges still to come, so a 48 x 40 region matrix at full
hit rate costs little beside the design.

The model follows the decoder frame by frame (lock search, lock loss, the
register write sequence and its errors), keeps the base of the reported
count, the event number, the latency and the oldest valid crossing, and turns
each trigger into an expected event. Each record of a selected crossing is
built from the hits of one region in that crossing.

Bounds
~~~~~~

Some outcomes depend on the design's timing, and the model gives bounds for
them rather than one answer. The receive cycle of each event header is the
upper bound on when the previous event left whole, so its slot and its
matched buffer entries are free by then.

* A record that at most ``BUFFER_DEPTH - 1`` earlier records of its region can
  share the buffer with must appear. Otherwise it may be missing, and then the
  overflow flag must be set. When nothing is missing the flag must be clear.
* A dropped event is accepted only where 32 earlier data events may still
  hold their slots.
* Around a clear, events whose header may not have left may be whole, cut
  short or header-only dropped, and triggers selecting crossings up to the
  end of the clear are incomplete. Within two crossings of that boundary
  either outcome is accepted.
* A latency write is modelled only when no trigger has been sent for 20,000
  cycles. Lost triggers (a full event queue) are not modelled, and a test
  that could fill the queue fails in the model.

Scoreboard checks
~~~~~~~~~~~~~~~~~

Events are compared one to one in trigger order, header-only events
included, so an extra, missing or reordered event fails. For every event the
reported count, tag, event number and the internal, lost and truncated flags
must be exact. A data event must carry every certain record of its crossing
exactly once, with the hitmap, phases and ToT that were driven, and no record
that was not driven in that crossing. The header's record count must equal
the records received unless the event may be cut by a clear. Register
replies are compared in order, by address and value (exact, or within the
model's range for counters).

Tests
-----

Each test prints ``PASS`` as its last line. On a mismatch it stops with
``$fatal`` and prints the configuration, seed, cycle, expected and seen
values. A watchdog ends a hung run after ``+max_cycles`` cycles.

================ ==============================================================================
Test             What it checks
================ ==============================================================================
exact_hits       Random clusters of one to four pixels (spanning regions, one or two phases,
                 ToT 0 to saturation) in 0.6% of regions per crossing, triggers on 60% of the
                 crossings with hits and 2% of the others, at the latency given by
                 ``+latency``. Full event and record comparison, then every counter read back.
empty_latency    For each of the nine nibble phases, after a reset and lock, one trigger at
                 each pattern position with nothing queued. The delay from the decode cycle
                 of the trigger frame to the header entering the framer must be at most 48
                 cycles and the same for all 36 measurements. The value is printed.
four_in_frame    Twelve frames with pattern 1111, each selected crossing carrying one to three
                 clusters, so four events per frame with positions 0 to 3 in their tags.
burst            Every region hit in one crossing (one large event), then 36 to 40 triggers on
                 consecutive crossings, each selecting a crossing with exactly one hit, so each
                 hit is in its own event. Dropped events are accepted only when the slot table
                 can be full.
registers        Reset values of every register, write and read back of every writable
                 register with its reserved bits, writes to read-only addresses, reads of
                 undefined addresses, a write cut by a read, a stray continuation, latency
                 writes out of range (rejected, sticky STATUS bit 1, counter), the global
                 pulse that clears the sticky bit, and every counter.
bcr              Traffic with BCR frames, ECR frames and trigger frames carrying the BCR flag,
                 so reported counts and event numbers restart where the specification says.
clear            Two clears in the middle of traffic, with the outcomes of the Clear section
                 and every later event exact.
reset            Chip reset in the middle of traffic. Events received before it must be a
                 prefix of the expected stream. A command nibble is placed on the link in the
                 first cycle after reset, and a pixel rises then and stays high into crossing 0,
                 which must give no hit. After relock the traffic is checked in full.
================ ==============================================================================

Configurations
--------------

The runs are listed in ``dv/tests/top.runs``. The first end-to-end build is
4 x 4 regions with one lane, where every test runs, ``exact_hits`` at
latencies 32, 100, 400 and 511. Striping and other sizes run at 8 x 4 regions
with two lanes, 8 x 4 regions with four-entry buffers and a maximum latency
of 63, and 4 x 8 regions with four lanes.

Cover points
------------

================================== ==============================================================
Cover point                        Where it is hit
================================== ==============================================================
Every ToT value 0 to 15            exact_hits (pulse lengths 1 to 200 cycles)
Every phase 0 to 8, mixed phases   exact_hits, burst
Record in every address form       exact_hits (same column, next columns, absolute)
Pattern positions 0 to 3           four_in_frame, empty_latency
All nine nibble phases             empty_latency
Latency 32 and 511 (stamp wrap)    exact_hits runs l32 and l511
BCR flag with triggers             bcr
ECR between triggers               bcr
Slot table full (dropped)          burst, if the design's timing fills it
Region buffer full (overflow)      exact_8x4_d4_l63
Clear with an event being sent     clear
Reset in mid-traffic               reset
Access in the first cycle after    reset
reset
Rejected latency write             registers
Command errors of every kind       registers
================================== ==============================================================

Not covered here
----------------

The top-level tests do not yet cover injection, the self-trigger, pixel
configuration, PRBS mode, TMR upsets, strobe errors, lock loss and relock,
truncation past 1,024 records and lost triggers on a full event queue. The
model does not model injection, internal triggers or the pixel configuration
chain.
