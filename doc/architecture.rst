Suttungr-ROC architecture
=========================

The block has two halves. The matrix holds ``REGION_COLS`` columns of
``REGION_ROWS`` regions, and each column has its own readout at the bottom
edge. The periphery holds the command decoder, crossing timing, trigger control
(TTC), injection and self-trigger, configuration, event builder, hit encoder
and output framer. The halves talk through three narrow paths: the matrix
control bundle (broadcast bus, crossing marker, injection strobe, clear and
pixel configuration) that reaches every region through a fixed pipeline, the
per-column counts and summaries, and the column FIFOs that the event builder
drains.

::

  i_cmd -> decoder -> TTC ---- matrix control fan-out ----> regions -> column readouts
                       ^  ^                                     |            | FIFOs, counts
           config <----+  +---- injection / self-trigger <------+ summary    v
              |                                                event builder -> hit encoder -> framer -> o_lane_data
              +------------- register replies, counters ------------------------------------^

This page describes the units and the timing contracts between them. What is
seen at the ports is in the interface specification.

Unit contracts
--------------

Every handshake between units is valid/ready: a transfer happens in a cycle
with both high, and a raised valid holds its data until the transfer. Pulses
are one cycle long. All units take the synchronized reset from
``sgr_reset_sync``.

Timing
~~~~~~

``sgr_timing`` registers ``i_bx_strobe`` once. Its output ``o_timing`` in
cycle ``m`` describes port cycle ``m - 1``: ``running`` once crossing 0 has
started, ``bx_start`` when that port cycle is phase 0, its phase and its 32-bit
crossing count ``bx``. The stamp of a crossing is ``bx[9:0]``. A strobe that
arrives when the free-running phase is not 8 realigns the phase and raises
``o_strobe_error``, and so does a phase-8 cycle followed by no strobe.

Command decoder
~~~~~~~~~~~~~~~

The decoder registers the nibble once, so the registered nibble and
``i_timing`` describe the same port cycle. The decode cycle of a frame is the
cycle after its ``n3`` at the port. In the cycle after that, ``o_frame_valid``
and ``o_frame`` carry the frame: ``bx`` is the crossing of ``n0``, and the
trigger pattern, tag, BCR, ECR, clear and injection fields are set only for a
good frame of that kind. ``o_frame_valid`` is high once per frame period while
locked, for bad frames too. ``o_reg_cmd`` pulses ``wr_valid`` or ``rd_valid``
in the same cycle as ``o_frame_valid`` of the frame that completes the command.

Trigger control
~~~~~~~~~~~~~~~

``sgr_ttc`` takes ``o_frame`` and merges the four crossings' internal triggers
from its map. It handles the frame's triggers in the next four cycles at most,
one per cycle, so a trigger leaves on the broadcast bus at a fixed delay from
the frame, plus its position among the frame's triggers. Triggers take
priority on the bus, one expiry per crossing fills another cycle, and sweep
expiries use what is left.

The matrix crossing marker is sent ahead of time: ``o_bx_start`` at the matrix
input in cycle ``m`` means that port cycle ``m + FANOUT_DELAY -
DISC_SYNC_STAGES`` is phase 0 of the crossing whose stamp is ``o_stamp``.

The latency write handshake: the configuration raises ``o_latency_wr_valid``
for one cycle with the new value, and the TTC answers with one pulse of
``o_latency_wr_accept`` or ``o_latency_wr_reject`` within two cycles. The
configuration writes its TMR register only on accept, and the TTC sees the new
``i_latency`` from the cycle after. The TTC notes the change crossing for
``V`` and starts the expiry sweep after a decrease.

``o_event`` leaves the 64-entry event queue in trigger order. A data event is
queued in the same cycle as its trigger item goes on the bus. The event
builder returns each slot with ``i_slot_release_valid`` when the event has been
sent, in slot order. ``o_clear`` is high for the 16 crossings of a clear and is
placed on the matrix control bundle and given to the event builder.

Injection and self-trigger
~~~~~~~~~~~~~~~~~~~~~~~~~~

``sgr_inject`` drives the matrix injection strobe ``FANOUT_DELAY + 1`` cycles
before the port cycle of the injection, because the region registers
``o_inject``. It marks crossings in the TTC's trigger map through
``o_int_trig_valid`` and ``o_int_trig_stamp``, at most one per cycle.

Configuration
~~~~~~~~~~~~~

``sgr_config`` holds the registers, the TMR copies and the counters, answers
register reads through ``o_reply_valid`` (the reply FIFO is in the framer) and
drives the pixel configuration controls of the matrix bundle. A pixel
configuration shift is a one-cycle ``o_cfg_shift`` pulse, at most one every
``PIXCFG_READ_PERIOD`` cycles. ``i_cfg_dout[x]`` is the bit at the top of
column ``x``'s chain, valid 24 cycles after a shift entered the matrix and
stable until the next shift. With ``o_cfg_recirculate`` set, the column feeds
that bit back into its bottom at the shift instead of ``o_cfg_din``.

Matrix
~~~~~~

Everything on the matrix control bundle reaches every region exactly
``FANOUT_DELAY`` (8) cycles after it enters ``sgr_matrix``. The column base
gates ``cfg_shift`` with its column selection before it goes up the column.

Region contract (``sgr_region``), in cycles as the region sees them:

* ``i_disc`` passes the two-flop synchronizer inside the region, so the
  synchronized sample in region cycle ``m`` is port cycle ``m - 2``. The
  crossing marker seen in cycle ``m`` makes port cycle ``m - 2`` phase 0.
* A trigger item in cycle ``m`` gives ``o_match`` in cycle ``m + 1``, high
  when an unmatched entry with that stamp was matched.
* ``o_req`` is registered and reflects whether the oldest matched entry has
  slot ``i_read_slot``. It is valid from the second cycle after either changes.
* ``i_grant`` in cycle ``m`` (only while ``o_req`` is high) gives
  ``o_record_valid`` and ``o_record`` in cycle ``m + 1`` and frees the entry.
* ``o_overflow`` and ``o_hitor`` (one bit per line) are pulses two cycles after
  the crossing marker that ends the crossing they describe.
* ``i_ctrl.inject`` in cycle ``m`` gives ``o_inject`` in cycle ``m + 1`` on
  enabled pixels.
* ``i_ctrl.clear`` frees every entry and forgets every pending pulse.

Column contract (``sgr_column``): the match bits of a trigger item that
entered the matrix in cycle ``m`` are counted into ``o_col_count`` in cycle
``m + MATCH_COUNT_DELAY``, with ``o_count_valid``. The column reads one slot at
a time in slot order, up to the newest matched slot, and ``o_col_passed`` is
the slot pointer (slot plus wrap bit) below which every record is in the
column FIFO. Records leave the FIFO in slot order. The matrix adds the column
summaries into ``o_summary`` once per crossing.

Event builder, hit encoder and framer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The event builder sums the column counts (each data event's sum arrives in
slot order), takes events from the queue in order, and sends each as one
``ENC_HEADER`` item, its ``ENC_RECORD`` items and one ``ENC_END`` item. The hit
encoder turns them into link words: a header word with ``control`` set, then
the packed record words, padded at ``ENC_END``. The framer schedules link
words, replies, service, alignment and idle frames, scrambles and gears them
onto the lanes.

Latency budget
--------------

Empty-event latency, in cycles from the decode cycle of the trigger frame to
the header entering the framer:

========================================== ======
Stage                                      Cycles
========================================== ======
decoder output                             1
TTC: slot, stamps, queue                   3
fan-out to every region                    8
region match                               1
match bits back and column count           11
96-column sum                              4
builder header                             2
encoder                                    3
margin                                     15
limit                                      48
========================================== ======
