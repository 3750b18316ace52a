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
     - ``builder`` unit test (burst after a large event); top-level
       ``burst_after_large``. Status in the table at the end.
   * - Triggers emitted a fixed delay after their own nibble give an
       empty-event latency of 32 to 59 cycles, depending on the pattern
       position.
     - high
     - All triggers of a frame leave the decoder together in the cycle after
       the frame is decoded, each with its crossing number.
     - top-level ``empty_latency`` at all positions and nine phases.
   * - After a latency increase, a clear or a reset, triggers select crossings
       that expired or were already offered, and read out as unflagged empty
       events.
     - high
     - Oldest valid crossing ``V``. Older selections become header-only events
       flagged incomplete.
     - ``ttc`` unit test; top-level ``clear_mid_traffic``.
   * - A trigger that found a free slot but a full event queue was broadcast,
       and its records blocked the column FIFOs with no header.
     - high
     - Table and queue are checked in the same cycle. A lost trigger takes no
       slot and is not broadcast.
     - ``ttc`` unit test (queue full).
   * - About 1% of cluster pixels land on a pixel that is still high and
       could never be read out, ten times the allowed loss.
     - high
     - A hit is a leading edge of the driven waveform. The front-end model
       drives the OR of overlapping pulses and expects one merged hit.
     - top-level ``exact_hits``; rate test (not built yet).
   * - A 4 x 8 region slice is about 150,000 cells, past what these machines
       route.
     - high
     - The region is laid out as a hard macro and the slice is assembled from
       copies, or the units are laid out one by one.
     - ``make pnr`` (not built yet).
   * - The event header needed more than 64 bits.
     - medium
     - Fixed budget of 2 + 32 + 6 + 7 + 6 + 11 bits.
     - lane receiver header decoding in every top-level test.
   * - Register-read replies backed up behind a one-in-64 service ratio.
     - medium
     - 8-entry reply FIFO, replies in any frame slot without an event word,
       drops counted.
     - ``framer`` unit test; top-level ``register_access``.
   * - Every corner of five parameters is 32 builds, over 17 minutes of
       compiling.
     - medium
     - A pairwise set of configurations per landing, the full sweep before a
       release.
     - ``make lint`` and ``make elab`` configuration list.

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
     - ``ttc`` unit test with the count driven near ``2^32``.
   * - A two-nibble slip keeps every symbol valid, so the decoder stays
       locked and reads tag symbols as trigger patterns.
     - high
     - Value 31 is reserved as the sync frame's second symbol and never starts
       a frame. Eight frames starting with it and no aligned sync between
       them drop the lock.
     - ``decoder`` unit test (two-nibble slip).
   * - Synthesis merges the three copies of a TMR register, which have the
       same inputs, and the voter becomes a wire.
     - high
     - The copies sit in a kept module with kept registers.
     - ``config`` unit test flips each copy in RTL. A flip test on the
       synthesized netlist is not built yet.
   * - Four lanes with one frame of skew reorder event words, and the
       receiver cannot restore the order.
     - high
     - An alignment frame on every active lane in the same slot every 256
       lane frame slots.
     - ``framer`` unit test and ``tbenv`` lane receiver test with skewed lanes.
   * - A second latency write moves ``V`` back, so crossings that expired
       under the old latency read out as complete empty events.
     - high
     - A latency write sets ``V`` to the later of ``V`` and
       ``t - L_old + 1``. Only reset moves it back.
     - ``ttc`` unit test (two latency writes).
   * - Reading back the pixel configuration shifts the live masks, so hits
       are lost while it runs.
     - high
     - Each region has an active configuration apart from the chain, loaded
       and captured by global pulse.
     - ``region`` unit test (chain with load and capture).
