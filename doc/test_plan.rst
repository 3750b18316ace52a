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
make no hits and nothing counts before crossing 1. It keeps only the pixels
that are high and the edges still to come, so a 48 x 40 region matrix at full
hit rate costs little beside the design.

The design's assertions are held off for the first four cycles of the run.
Until the first reset has passed the reset synchronizer the registers hold
random values, which the assertions would otherwise check.

Reference model
~~~~~~~~~~~~~~~

There is one reference model, ``sgr_ref_model``, for external, injected and
self-triggered events alike. It rebuilds the nibble stream of the command link
from the frames and slip nibbles that the command BFM sent and runs the
decoder over it: the lock search at all four alignments, lock loss, the
register write sequence and its errors. It keeps the registers, the base of
the reported count, the event number, the latency, the oldest valid crossing
``V``, the PRBS mode, the pixel configuration chains and the active
configuration, and it turns each trigger into an expected event when the
trigger is handled.

Hits are turned into records one crossing at a time, 20 crossings after the
crossing, when every ToT is final. The hits of one region in one crossing
form one record, minus the pixels that the active configuration masks. The
records of a crossing are kept in a ring of 2,048 crossings, which is longer
than any latency window, so an event takes its records from the ring without
a search. Each region also keeps a short list of the earlier records that may
still hold a buffer entry, and every new record is settled against that list
once, when it is built. Nothing is recomputed later.

The model predicts internal triggers itself. An injection frame fires at
crossing ``c3 + delay`` and the phase of INJ_CONF, unless another injection
is pending or a clear is running, and with CTRL bit 3 it marks that crossing.
A crossing whose records raise a hit-OR index enabled in SELFTRIG, with CTRL
bit 4 set, is marked too. Every mark becomes a trigger ``L`` crossings later,
merged with an external trigger at the same crossing. Internal triggers are
handled in crossing order together with the frames that carry external ones.
The expected ``o_inject`` pulses are in ``injections``.

The model can be run in two ways. ``compute`` takes a whole epoch of stimulus
and the header cycles received so far and replays it from the start. In
streaming use the testbench feeds each hit once its ToT is final, each frame
and slip nibble once, each received header as it arrives, and calls
``advance`` every crossing or so. The decoder then trails the current cycle by
40 crossings, so that every header that can decide a latency write has
arrived. ``finish`` handles the rest at the end of the epoch.

Bounds
~~~~~~

Most outcomes are exact. Where the design's timing decides an outcome, the
model gives bounds rather than one answer, and where even a bound would be
too loose it stops with a model error, so that tests keep clear of the case.
The receive cycle of each event header is the upper bound on when the
previous event left whole, so its queue entry, its slot and its matched
buffer entries are free by then.

In PRBS mode nothing is bounded. An event holds its event-queue entry from
its trigger until the event builder takes its header, a data event holds its
slot until the builder ends it, and the builder takes no event from the queue
while PRBS mode is on. Entered with an empty queue, exactly 64 events queue
and exactly 32 of them take slots. The 65th and later triggers are lost
(lost flag on the newest queued event, ``CNT_LOST``), and the 33rd and later
data events are header-only and flagged dropped. Entering PRBS mode with an
event possibly queued is a model error.

Outside PRBS mode the bounds are these.

================================ =================================================================
Outcome                          Bound and the timing that decides it
================================ =================================================================
Record stored or lost            A record must appear when at most ``BUFFER_DEPTH - 1`` earlier
                                 records of its region can share the buffer with it, counting an
                                 unmatched entry for ``L + D_EXP + 1`` crossings and a matched one
                                 until the next header arrives. It is surely lost when
                                 ``BUFFER_DEPTH`` earlier records must still be held. In between it
                                 may be missing, and then the overflow flag must be set. The
                                 readout time decides.
Dropped event                    Accepted only where 32 earlier data events may still hold their
                                 slots, counting each until the next event's header arrives.
Event queue full                 A trigger that could find 64 events queued is a model error.
Clear                            Data events whose header may not have left at the clear may be
                                 whole, cut short or header-only dropped. Triggers selecting
                                 crossings older than the clear's ``V`` are incomplete. ``V`` is 17
                                 crossings after the crossing of the clear's decode at every
                                 decode phase, as the specification's clear rule gives. Injection
                                 frames and hit-OR marks at the end of a clear are model errors.
Latency write                    Surely rejected when the last event's header arrives more than
                                 300 cycles after the write or an internal trigger is pending, and
                                 surely accepted when every earlier trigger and header is at least
                                 3,000 cycles older. In between, and with the self-trigger enabled,
                                 it is a model error. ``V`` after an accepted write is exact to two
                                 crossings.
Latency decrease                 For 40 crossings a record counts the entries of the previous
                                 latency as possibly held. An entry counts as surely held only
                                 within the smallest latency in force since its crossing.
Counters                         An increment within 60 cycles of a counter clear may fall on either
                                 side of it, and a lost record counts only from 20 cycles after its
                                 crossing ends.
Chain access                     An access, load or capture within 512 cycles of the previous chain
                                 access is a model error.
================================ =================================================================

Scoreboard checks
~~~~~~~~~~~~~~~~~

Events are compared one to one in trigger order, header-only events
included, so an extra, missing or reordered event fails. For every event the
reported count, tag, event number and the internal and lost flags must be
exact, and the dropped flag must be set wherever the model requires
it. A data event must carry every certain record of its crossing exactly
once, with the hitmap, phases and ToT that were driven, and no record that
was not driven in that crossing. Records are matched by region, because their
order in an event is free. When a record that the model says may be lost is
missing, the overflow flag must be set, and when nothing can be missing it
must be clear. The header's record count must equal the records received
unless the event may be cut by a clear. A truncated event must count exactly
1,024 records and carry 1,024 distinct records of its crossing, any of them,
and the truncated flag is required when more than 1,024 records must be
stored.

Register replies are compared in read order, by address and value (exact, or
within the model's range for counters), except that PIXCFG_DATA replies are
compared in their own order because later replies may overtake them. Counter
service frames must rotate through 0x10 to 0x1C starting at 0x10 after reset.

In streaming use the scoreboard checks each received event as soon as the
model has settled it, which is once the next header has arrived and the
decoder has passed it. For the rate test it reports these figures:

============================== ============================================================
Figure                         Meaning
============================== ============================================================
Hits in triggered crossings    Hits driven in every crossing that a checked event selects,
                               including records lost to a full buffer
Hits read out                  Pixels in the records received and matched, and their ratio
                               to the hits in triggered crossings
Dropped, incomplete            Received events with that flag
Lost                           Triggers the model lost to a full queue, and lost flags seen
Overflow, truncated            Received events with that flag
============================== ============================================================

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
                 first cycle after reset, and a pixel rises then and stays high into crossing 1,
                 which must give no hit. After relock the traffic is checked in full.
link_errors      Single and double bit errors in trigger, read, write, continuation, clear,
                 BCR, ECR and sync frames, between good triggers on hits. Every corrupted frame
                 is checked to be bad in the testbench, and CNT_CMD_ERRORS is read after each
                 round. Then slips of one and of two nibbles: the decoder must lose lock
                 (CNT_LOCK_LOSSES, STATUS bit 0), relock after 32 syncs at the new alignment,
                 and read out the triggers that follow exactly.
latency_change   An accepted decrease (400 to 100) after 400 crossings of hits, and an increase
                 (100 to 400), with nothing in flight, read back, and triggers on both sides
                 of the new ``V``. After the decrease, triggers select the skipped stamps
                 1,024 crossings later, so an old record that was never freed would appear.
                 Two accepted writes in a row (to 400, then 200), where the second must not
                 move ``V`` back. A write rejected while 32 events are in flight,
                 writes of 31 and MAX_LATENCY + 1, STATUS bit 1, its clear by global pulse and
                 CNT_LATENCY_REJECTS. Traffic at the end confirms the latency in force.
queue_full       PRBS mode (CTRL bit 2) with the PRBS checked on the lanes, then 104 triggers
                 on consecutive crossings each selecting one hit. No event word may enter the
                 framer in PRBS mode. After PRBS mode ends and the receiver relocks, exactly
                 64 events must come out in order, exactly 32 of them with data and the rest
                 dropped, the last with the lost flag, and CNT_LOST, CNT_DROPPED and
                 CNT_TRIGGERS must agree. Traffic afterwards continues the event numbers.
stamp_wrap       Latency 511 over 3,200 crossings, with clusters and triggers on the two
                 crossings each side of every multiple of 512, so selected crossings fall on
                 both sides of every 9-bit stamp wrap and of the epoch bit.
rate             The rate point. Every region gets a cluster with probability 0.8% per
                 crossing (``+cluster_ppm``). A cluster lies inside one region: a seed pixel
                 and each other pixel of its 2 x 2 block with probability one half, one phase
                 for the cluster, and per pixel a pulse of exactly 9 T cycles, so ToT T is
                 uniform in 1 to 15. Latency 400, and triggers at a mean of 3 MHz
                 (``+trigger_khz``), with geometric gaps of mean 13.3 crossings, until
                 ``+triggers`` (2,000) have been sent. Hits start 420 crossings before the
                 first selected crossing, so every triggered crossing meets the buffers in
                 their steady state. Full model comparison, then at least 99.9% of the hits
                 in triggered crossings must be read out, and no trigger may be dropped or
                 lost. The figures are printed (see Rate point).
column_burst     Rate traffic in every region, and one random column with a cluster in each of
                 its regions in ``BUFFER_DEPTH + 4`` consecutive crossings, all triggered, so
                 each of its regions fills with matched records awaiting readout. Clusters keep
                 arriving in that column every third crossing for 240 crossings, one in three
                 of them triggered. The column FIFO and its credits back up while the builder
                 merges every column. Full model comparison, with the overflow flag wherever
                 a record may be lost.
pixcfg           A capture after reset gives all-zero chains. A configuration written into
                 one column, and one written into all columns, read back word by word over a
                 full turn. After a load, random hits on every pixel: masked pixels make no
                 hits, the others do. Capture, reads and writes of the chains during data
                 taking leave the hits as they were, and a later load makes the new chains
                 active.
inject_sweep     Injection at all nine phases with delays 4, 5 and two random ones, each with
                 the auto-trigger. Every enabled pixel that is not masked is in the internal
                 event (tag 0) of its crossing, with the programmed phase and the ToT of the
                 response length (9 to 140 cycles). ``o_inject`` is high for exactly one
                 cycle, in the programmed crossing and phase, on the enabled pixels only,
                 masked ones included. Also: delay 2 and phase 12 act as 4 and 8, a second
                 injection frame while one is pending is ignored, an injection without the
                 auto-trigger gives no event, and an external trigger on the auto-trigger's
                 crossing gives one event with the external tag and the internal flag.
selftrig         Hit-OR groups loaded through the chain, all four in use, with some masked
                 pixels. Hits in one to three regions on crossings 1 to 5 apart, under two
                 truth tables and with CTRL bit 4 off. Exactly the crossings whose hit-OR
                 index is enabled give internal events L crossings later, with that
                 crossing's hits. External triggers on some self-triggered crossings merge
                 into one event.
upsets           A flip of a random bit in each copy of each of the six TMR registers, in
                 random order, while hits and triggers run, then one flip in each copy of
                 SELFTRIG. Every register reads its written value, ``CNT_TMR_CORRECTIONS``
                 counts one per flip, every event is exact, and global pulse bit 0 clears
                 the counters.
monitoring       Counter frames rotate 0x10 to 0x1C, only in service slots, at logical frames
                 that are multiples of 64 after reset and spaced by 5, 4 (for 3), 17 and 64
                 after writes, with none at ratio 0. Every counter but ``CNT_TRIGGERS`` reads
                 0, which never decreases. Then 24 reads back to back while eight large
                 events fill the link: the replies that arrive are in read order with the
                 right values, and ``CNT_REPLY_DROPS`` counts the rest. The model expects no
                 dropped reply, so this last part checks events against the model and the
                 replies in the test.
================ ==============================================================================

Configurations
--------------

The runs are listed in ``dv/tests/top.runs``. The first end-to-end build is
4 x 4 regions with one lane, where every test runs, ``exact_hits`` at
latencies 32, 100, 400 and 511. Striping and other sizes run at 8 x 4 regions
with two lanes, 8 x 4 regions with four-entry buffers and a maximum latency
of 63, and 4 x 8 regions with four lanes. The inject sweep and pixcfg also
run at 8 x 4 regions with two lanes.

The rate point runs at 48 x 40 regions with one lane, and the full size at
96 x 80 regions with four lanes, both with 12-entry buffers and a maximum
latency of 511. Each of these has one build, shared by its runs. A flat
Verilator build pays for every region instance on its own, and at 48 x 40 it
wrote 667 MB of C++ and held 4.3 GB before its compilation was stopped. These
two builds therefore take ``dv/tests/hier.vc``, which makes ``sgr_column`` a
hierarchical block. Every column shares one library of its regions, so
adding columns costs little. The file passes an empty parameters file as
well, because Verilator 5.052 uses the block's library in place of its
parameterized instances only when one is given, and otherwise builds the
column flat without a warning. With the block in use the top-level C++ calls
the column library (``Vsgr_column_*``) and contains no region.

A run can carry ``timeout=SECONDS`` among its arguments, which the runner
takes as its own time limit instead of passing it on, and
``run_tests.py --build-jobs`` sets the compile jobs of each build.

Rate point
~~~~~~~~~~

The rate run ``top.rate_48x40`` (seed 21) runs in ``make test``. On the RTL
as released it ran about 256,000 cycles in 986 s on the 8-core machine, about 260
cycles a second, and printed these figures.

====================================== ==========================================
Figure                                 Result
====================================== ==========================================
Hits in triggered crossings            74,658 in 2,000 triggered crossings
Hits read out                          74,655 (99.996%, target 99.9%)
Dropped, lost, incomplete triggers     0, 0, 0
Events with the overflow flag          1
``CNT_LOST_RECORDS``                   57 records over the run
Truncated events                       0
Peak event-queue occupancy             11 (from trigger decode to header arrival)
Peak slot occupancy                    12 (from trigger decode to the next header)
Peak column FIFO fill                  not observable at the ports
Lane payload use                       72.1% (header and data frames of all
                                       frames, first to last trigger)
====================================== ==========================================

The occupancies are read from the stream, so they include the link delay and
are upper bounds. The three full-size runs (``rate_96x80``,
``empty_latency_96x80`` and ``column_burst_96x80``) take longer than the
regression can afford on two cores, so they run from ``make test-full``
instead of ``make test``.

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
Latency 32 and 511                 exact_hits runs l32 and l511
Both sides of every stamp wrap     stamp_wrap
BCR flag with triggers             bcr
ECR between triggers               bcr
Region buffer full (overflow)      exact_8x4_d4_l63
Clear with an event being sent     clear
Reset in mid-traffic               reset
Access in the first cycle after    reset
reset
Rejected latency write             registers, latency_change
Accepted latency increase,         latency_change
decrease and two in a row
Stamps skipped by a decrease       latency_change
Command errors of every kind       registers, link_errors
Single and double bit errors       link_errors
Lock loss and relock after slips   link_errors
PRBS mode and relock after it      queue_full
Event queue full (lost)            queue_full
Slot table full (dropped)          queue_full, and burst if the timing fills it
================================== ==============================================================

Not covered here
----------------

The top-level tests do not yet cover strobe errors and truncation past 1,024
records. The model does not predict strobe errors or dropped register reads
(``CNT_STROBE_ERRORS`` and ``CNT_REPLY_DROPS`` are expected to stay 0), and it
checks the position of service frames only through the counter rotation.

Calibration and upset tests
---------------------------

The calibration, pixel configuration, upset and monitoring tests run in
``tb_top`` like every other test and are checked against the same model. The
front-end BFM answers every ``o_inject`` pulse with a discriminator pulse of
a programmed length, so an injected pixel makes an ordinary hit with the
crossing and phase of the pulse. The model predicts the injections and the
self-triggers from the frames and hits, so a test never tells it which
internal triggers to expect. The testbench also logs every cycle in which
``o_inject`` is high, and fails if it is high from the fourth cycle of a reset
on.

A chain access keeps STATUS bit 3 set for up to 512 cycles, so the tests wait
560 cycles after every PIXCFG_DATA access, load and capture, and every test
ends by reading ``CNT_CMD_ERRORS``, ``CNT_DROPPED`` and ``CNT_LOST_RECORDS``
as 0. The chain at 4 rows is 136 bits, which is 8.5 words. A configuration is
therefore written as 9 words with 8 pad bits in front, and a full turn of
reads takes 17 words (272 bits), after which the chain is back where it was.

To deposit a flip, the test writes one copy (``copy0_r``, ``copy1_r`` or
``copy2_r``) of the register's ``sgr_tmr_reg`` instance in ``u_config`` by
hierarchical reference, just after a clock edge, and gives the cycle to the
model. Verilator warns that the copy is written by two processes, which is
expected. The flips are at least 50 cycles apart, because the specification
counts corrections per register and per cycle, and does not say how two
registers in one cycle count.

The lane receiver numbers the logical frames it decodes, leaving out
alignment frames, so that the monitoring test can place each service frame in
its slot.

Coverage
--------

``make coverage`` runs the regression of ``make test`` again with every
testbench built for Verilator line, branch and user coverage, and each run
writes its own data file under ``build/coverage/data``. It then merges them with
``verilator_coverage`` and reports each file of ``rtl/`` in
``build/coverage/summary.md``, with annotated sources in
``build/coverage/annotated``. It fails when a run's data is missing or older
than the RTL, when lines or branches of ``rtl/`` are below 90%, or when a cover
point below is not hit. A source line counts as hit only when every block that
spans it was entered, and branch points count one by one, summed over all
instances and builds.

Three lists in ``dv/coverage`` hold everything that is left out or required,
one line each with its reason: ``exclusions`` (RTL lines), ``uninstrumented``
(runs built without coverage) and ``cover_points``. A hole is closed with a
new test checked by the reference model, never with an exclusion. The runs at
48 x 40 and 96 x 80 regions are built without instrumentation, because it
makes a top-level build about three times slower (1,380 s against 412 s for
the same 4 x 4 calibration build on a loaded machine) and the same modules are
instrumented in the smaller builds.

The cover points are in ``dv/tb/sgr_cover.sv``. The module ``sgr_cover`` is
placed in ``tb_top`` and watches the ports of ``sgr_top``, the framer input
and the TMR copies (see Observation points in the interface specification).
It follows the command link with the specification's lock rules, so a frame
counts only where a locked decoder would act on it. ``sgr_cover_buffer`` is
bound into every ``sgr_region_buffer`` and counts matched entries from its
ports, and is bound only in instrumented builds (``SGR_COVERAGE``). Cover
properties in one module each give one point, while the
generate-loop copies of a property would be merged into one point by
Verilator, so the crosses are covergroup bins instead.

======================================== ===================================================
Cover point                              Where it is hit
======================================== ===================================================
Trigger at each pattern position and     empty_latency
nibble phase (36 bins)
Four triggers in one frame               four_in_frame
BCR flag in a trigger frame              bcr
Every frame kind, good (11 bins)         registers, bcr, clear, commands, calibration tests
Every frame kind with a corrupted        commands, link_errors
second symbol (11 bins)
Invalid first symbol, reserved first     link_errors
value, sync with a wrong second symbol
Lock loss by bad frames and by           link_errors
misaligned syncs, relock
ECR or clear right after a trigger       bcr, clear
frame
Internal trigger in the crossings of a   calibration tests in tb_top
clear or ECR frame
Every header flag                        burst, queue_full, clear, latency_change,
                                         exact_8x4_d4_l63, calibration tests
Slot table full (dropped, no clear)      queue_full, burst
Event queue full (lost)                  queue_full
Truncation at 1,024 records              a build of more than 1,024 regions
Region buffer full of matched entries    queue_full, column_burst
when a record arrives
Latency 32, MAX_LATENCY, stamp and       exact_hits l32 and l511, stamp_wrap
epoch wrap at 511
Latency write accepted, and rejected     latency_change
while triggers are in flight
Built lanes 1 to 4, active lanes 1 to 4  lanes_ratio and the four-lane runs
Service ratio 0, 1 to 3, 4, 64, other    lanes_ratio, registers
Triggers in PRBS mode, PRBS mode ending  queue_full
Reset in mid-traffic, command nibble     reset
and pixel edge in the first cycle after
reset
======================================== ===================================================

Two tests exist for coverage. ``lanes_ratio`` runs traffic at every active
lane count of a four-lane build, at service ratios 0, 2, 4, 7 and 64, with the
full event check. ``commands`` sends a frame of every kind with one bit of its
second symbol flipped between good triggers on hits, then good no-op and
global pulse frames, and reads ``CNT_CMD_ERRORS`` after each.
