Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, and again later by reading the plan against the
requirements. Each row is a case that broke the plan as it stood, worked
through by hand. The fix is part of the specification and the RTL. The last
column names the test or run that covers the case and says whether it exists
and passes in the current regression (``make test``).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A slot returned when every column has passed it is reused by the 33rd
       trigger of a burst after a large event, and its record is merged into
       the old event.
     - high
     - A slot returns only when the event builder has sent its event whole.
     - ``builder`` unit test (burst after a large event) and top-level
       ``burst_4x4`` and ``burst_8x4_2lanes``. Both pass.
   * - Triggers emitted a fixed delay after their own nibble give an
       empty-event latency of 32 to 59 cycles, depending on the pattern
       position.
     - high
     - All triggers of a frame leave the decoder together in the cycle after
       the frame is decoded, each with its crossing number.
     - top-level ``empty_latency_4x4``, ``empty_latency_4x8`` and the
       8 x 4 run, all four positions at all nine phases. They pass with a
       constant 29 cycles at 4 x 4.
   * - After a latency increase, a clear or a reset, triggers select crossings
       that expired or were already offered, and read out as unflagged empty
       events.
     - high
     - Oldest valid crossing ``V``. Older selections become header-only events
       flagged incomplete.
     - ``ttc`` unit test and top-level ``clear_4x4``, ``reset_4x4`` and
       ``latency_change_4x4``. They pass.
   * - A trigger that found a free slot but a full event queue was broadcast,
       and its records blocked the column FIFOs with no header.
     - high
     - Table and queue are checked in the same cycle. A lost trigger takes no
       slot and is not broadcast.
     - ``ttc`` unit test (queue full) and top-level ``queue_full_4x4``. Both
       pass.
   * - About 1% of cluster pixels land on a pixel that is still high and
       could never be read out, ten times the allowed loss.
     - high
     - A hit is a leading edge of the driven waveform. The front-end model
       drives the OR of overlapping pulses and expects one merged hit.
     - top-level ``exact_*`` runs, which drive overlapping pulses. They pass.
       The rate test at 48 x 40 regions is not built yet.
   * - A 4 x 8 region slice is about 150,000 cells, past what these machines
       route.
     - high
     - The region is laid out as a hard macro and the slice is assembled from
       copies, or the units are laid out one by one.
     - ``make pnr`` is not built yet.
   * - The event header needed more than 64 bits.
     - medium
     - Fixed budget of 2 + 32 + 6 + 7 + 6 + 11 bits.
     - lane receiver header decoding in every top-level test. They pass.
   * - Register-read replies backed up behind a one-in-64 service ratio.
     - medium
     - 8-entry reply FIFO, replies in any frame slot without an event word,
       drops counted.
     - ``framer`` unit test and top-level ``registers_4x4`` and
       ``monitoring_4x4``. They pass.
   * - Every corner of five parameters is 32 builds, over 17 minutes of
       compiling.
     - medium
     - A pairwise set of configurations per landing, the full sweep before a
       release.
     - the build lists of ``make lint``, ``make elab`` and ``make test``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``V`` changes only on reset, clear and latency writes. About 54 s after
       a reset the selected crossing is ``2^31`` ahead of ``V`` and every
       trigger becomes incomplete.
     - high
     - ``V`` advances every crossing to at least ``now - L - D_EXP``, so it
       stays within about a thousand crossings of the count.
     - assertion ``a_oldest_recent`` in ``sgr_ttc``, checked in every
       simulation (it fires when the advance is removed), and the ``ttc``
       runs with the count driven near ``2^32``. They pass.
   * - A two-nibble slip keeps every symbol valid, so the decoder stays
       locked and reads tag symbols as trigger patterns.
     - high
     - Value 31 is reserved as the sync frame's second symbol and never starts
       a frame. Eight frames starting with it and no aligned sync between
       them drop the lock.
     - ``decoder`` unit test (two-nibble slip) and top-level
       ``link_errors_4x4``. They pass.
   * - Synthesis merges the three copies of a TMR register, which have the
       same inputs, and the voter becomes a wire.
     - high
     - The copies sit in a kept module with kept registers.
     - ``config`` unit test flips each copy in RTL, ``tmrnet`` flips every bit
       of every copy in the synthesized netlist of the configuration (plain and
       after aggressive merging) and counts three flip-flops per bit, and
       top-level ``upsets_4x4``. They pass.
   * - Four lanes with one frame of skew reorder event words, and the
       receiver cannot restore the order.
     - high
     - An alignment frame on every active lane in the same slot every 256
       lane frame slots.
     - ``framer`` unit test and ``tbenv`` lane receiver test with lanes skewed
       by several frames. They pass.
   * - A second latency write moves ``V`` back, so crossings that expired
       under the old latency read out as complete empty events.
     - high
     - A latency write sets ``V`` to the later of ``V`` and
       ``t - L_old + 1``. Only reset moves it back.
     - ``ttc`` unit test (two latency writes) and top-level
       ``latency_change_4x4``. They pass.
   * - Reading back the pixel configuration shifts the live masks, so hits
       are lost while it runs.
     - high
     - Each region has an active configuration apart from the chain, loaded
       and captured by global pulse.
     - ``region`` unit test (chain with load and capture) and top-level
       ``pixcfg_4x4``, which reads the chain back during data taking. They
       pass.

RTL review
----------

The RTL was read against the specification once every unit had been built.
These are the faults that were shown with a case.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A clear frame dropped the internal triggers due at its own four
       crossings, with no event and no count.
     - high
     - The triggers are issued and flagged incomplete, like every trigger
       during a clear.
     - ``ttc`` unit model.
   * - The chip reset was ANDed straight into the synchronized reset, so an
       assertion acted at once instead of two cycles later.
     - medium
     - Both edges pass the two-stage synchronizer.
     - ``reset_4x4`` and the synchronizer's own assertion.
   * - The handshake between the column FIFOs and the merge tree had no
       register across the width of the chip.
     - timing
     - Registered buffers per group of columns in the merge tree.
     - ``builder`` unit runs at 4 to 96 columns.
   * - Each column segment selected its record with the full row index,
       building a mux over every region of the column.
     - timing
     - Each segment muxes only its own regions.
     - ``column`` unit runs at 4, 40 and 80 rows.
   * - Two chained 32-bit adders and two mux levels in the first trigger
       control stage.
     - timing
     - The stage is split.
     - ``ttc`` unit runs.
   * - A clear cancelled a pending injection, and the specification did not
       say so.
     - low
     - The specification now states it.
     - ``inject`` unit test.

Review of the area and accounting changes
-----------------------------------------

Three parts of the plan changed after synthesis: the region reads matched
entries by slot instead of from a match-order list, the merge tree pops the
column FIFO heads directly instead of buffering two records per column, and the
event queue and slots are accounted at the event builder, which takes no event
in PRBS mode. A reviewer who had only the requirements and the plan worked
cases through these parts and through the empty-event latency budget. The
region change and the latency budget gave no case. These did.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The plan did not say what a clear does to the wrap bits of the column
       read pointers and of the builder's slot pointer. With the builder at
       slot 30 and a column already at slot 0 of the next ring turn, the
       first event after a clear would never count as passed, and the readout
       would stop.
     - high
     - The RTL already clears every column slot pointer and the builder's
       next-slot pointer whole, wrap bit included. The architecture document
       now states it.
     - Top-level ``clear_4x4`` (two clears under traffic). It passes. A clear
       placed after the 40th data event, with a column two slots ahead of the
       builder, is not a separate run yet.
   * - The specification says a clear cancels a pending injection and starts
       within two cycles of its decode, but gives no exact cut-off. An
       injection that falls six cycles after the clear's decode still fires,
       because its strobe left the injection unit before the clear started.
     - low
     - The specification gives the cut-off. An injection due in port cycle
       ``d + 11`` or later of the clear frame's decode ``d`` is cancelled, one
       due up to ``d + 10`` fires. The injection unit cancels on the clear
       frame itself, two cycles before the clear, which is the earliest cut-off
       the fan-out allows. The clear starts in cycle ``d + 3``, not within two
       cycles as the specification said.
     - ``inject`` unit test, which sweeps the clear frame from five cycles
       before to five cycles after the cut-off. It passes.
   * - While a group holds a record in its park register, the arbiter pops a
       column of the group that still has records of the current slot only
       every other cycle, so 20 records of one column take 40 cycles.
     - low
     - Each column FIFO shows the slot and valid bit of the entry behind its
       head. A column being popped is popped again at once only when that
       entry belongs to the current slot, so no later record is taken early,
       and the park registers are gone.
     - ``builder`` unit test at 4 to 96 columns with this case at slot 4
       (column 1 with one record of slot 4 and one of slot 5, column 0 with 20
       records of slot 4 one per cycle). The 21 records take 22 cycles, where
       the old merge took 41. It passes.
