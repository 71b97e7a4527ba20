Interference block design
=========================

``imf_ifm_top`` connects six units around one delay line. What is visible at
its ports and registers is specified in the "Interference block" part of
:doc:`interface`. This document describes how the block is built.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 56 28

   * - Unit
     - Job
     - Storage
   * - ``imf_ifm_regs``
     - APB4 slave, settings, sticky flags, interrupt, read mux of the status
       and reference levels
     - flops
   * - ``imf_ifm_ctrl``
     - window tracking, overrun and framing checks, takes and drain ticks,
       window queue, RAM slots, per-window settings, lane schedule
     - window queue of 4 entries, input register
   * - ``imf_ifm_detect``
     - two lanes of eight streams: difference, magnitude, clip, threshold,
       reference levels
     - 16 reference levels, 16 previous samples
   * - ``imf_ifm_mask``
     - vote, per-stream and joint select, guard widening, flag history,
       distance to the mask
     - 64 x 16 flag history
   * - ``imf_ifm_stat``
     - per-window counts, summary, snapshot, window counters
     - flops
   * - ``imf_ifm_repair``
     - weight table, two lanes of multiply and round, output register
     - the held delay-line word

The delay line is one ``imf_ram_sp`` of 64 words of 256 bits, one word per
set, which maps to the ASAP7 64 x 256 macro. It is a circular buffer over
every window: the set taken k-th after reset is in slot k mod 64, and sets
leave it in the same order.

Internal timeline
-----------------

Every unit keeps a fixed place in one timeline, counted in clocks from the
edge u at which a set is taken or a drain tick is issued. The package
``imf_ifm_pkg`` holds each offset by name. A signal *at edge e* is the value
that a flop clocked by edge e captures.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Edge
     - Event
   * - u
     - a set is taken into the input register, or a drain tick is decided
   * - u + 1
     - ``op_o`` of an output (take of set n + 64, or tick), one-clock pulse.
       ``overrun_o``, ``framing_o`` and ``ref_clear_taken_o`` pulses of the
       take. The controller samples ``cfg_i`` for a set 0 taken at u. The
       RAM samples the read of the oldest slot for an output at u
   * - u + 2
     - the RAM samples the write of a set taken at u, or at u + 3 when a
       read falls on u + 2. The word of an output at u is on ``ram_rdata``
       from u + 2 to u + 9 (``WordFirst``, ``WordLast``)
   * - u + 2 + i
     - lane beat i (0 to 7) of a set taken at u on ``beat_o``
       (``BeatStart``)
   * - u + 6 + i
     - raw flags of beat i on ``flag_o`` (``DetectLat`` = 4). A stream's
       reference level is read at its beat and written within 4 clocks, so
       the stream's next beat, 8 clocks later, sees it
   * - u + 16
     - the widened mask of a set taken at u, with its widening of older
       slots, is complete in the flag history (``HistoryDone``)
   * - u + 9
     - the mask samples its history for an output at u (``MaskEdge``)
       and the repair unit captures the word
   * - u + 10
     - ``dist_o`` of the output, one-clock pulse
   * - u + 12
     - ``summary_o`` of the output (``SummaryEdge``)
   * - u + 24
     - ``out_valid_o`` high. The snapshot registers, counters and the
       window-done and unrepairable flags hold their new values
       (``Latency``)

A window closed by ``rx_last_i`` has its first tick 8 clocks after its last
take or later, and one closed by framing on an ``rx_first_i`` at least 8
clocks after its last take. The mask therefore samples the history for any
tick at least 17 clocks after the last take of its window, after
``HistoryDone``. For a take at u that sends out set n, the history of sets
up to n + 62 is complete, because set n + 62 was taken 16 clocks or more
before u.
