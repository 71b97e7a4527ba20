Cascade calibration engine design
=================================

``imf_cpc_top`` connects five units around two RAMs. What is visible at its
ports and registers is specified in the "Cascade calibration engine" part of
:doc:`interface`. This document describes how the engine is built and how
its units hand work to each other. The unit notes :doc:`cpc_stream`,
:doc:`cpc_solve` and :doc:`cpc_regs` go into each unit's pipeline.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 56 28

   * - Unit
     - Job
     - Storage
   * - ``imf_cpc_regs``
     - APB4 slave, settings, results, status, counters, sticky flags,
       interrupt, access to the reference table and the channel results
       while idle
     - flops
   * - ``imf_cpc_ctrl``
     - overrun and framing, window tags, run state, settings snapshot, frame
       start register, frame code record, windows per transmitter, closing
       window, measured sets
     - flops
   * - ``imf_cpc_corr``
     - NCO, cosine and Hann tables, reference per set, two lanes of complex
       multiply-accumulate, clip bits, flush bank, flush into the matrix
     - 16 complex sums, flush bank, matrix RAM (256 x 128)
   * - ``imf_cpc_solve``
     - normalize, ``imf_cordic``, reference subtraction, validity, receiver
       and transmitter means, residuals, motion, faults
     - phase RAM (256 x 64)
   * - ``imf_cpc_track``
     - estimates, step guard, acquisition, filters, pending and active
       corrections, clear
     - 32 filters, pending and active banks

``imf_cpc_pkg`` holds the widths, the register map and the structures that
pass between the units. Both RAMs are ``imf_ram_sp`` and map to the ASAP7
macros of 256 x 128 and 256 x 64 bits. The matrix word holds I in bits 47:0,
Q in bits 95:48 and the clip bit in bit 96. The phase RAM word holds the
reference phase in bits 17:0, the channel phase in 35:18, the magnitude in
52:36, the exponent in 58:53, the valid bit in 59 and the clip bit in 60.

Hand-over between the units
---------------------------

The register file registers every setting and command. A write that
completes at edge c changes the settings at edge c, and the command pulses
(arm, clear, counter clear and the clearing of ``cont``) reach the units at
edge c + 1.

The controller sends every measured set of a window that has not been
dropped to the correlator one edge after its take, marking measured set 0
and the last measured set. The mark of the last measured set is the window's
count. The correlator then has the window's sums in its flush bank within 16
clocks (``CpcFlushLat``). A measured window is flushed into the matrix, one
read and one write per word, long before the next window's last measured
set, which is at least 64 sets later. The closing window stays in the flush
bank. Exactly 16 clocks after the closing window's mark the controller
starts the solve.

The solve reads the matrix through the correlator's read port, one word
every second clock, and owns the phase RAM. While the engine does not solve,
the register file's table requests reach the phase RAM in the clock after
the access's first access-phase edge, and the word comes back one clock
later. A write to the reference table is merged into the word in that clock
and written back at once.

When the solve's result is complete, the tracking unit works through the 32
estimates twice, once for the step guard and once for the update, and writes
the filters, acquired bits, rejection count and pending corrections at the
run's result edge, which it signals to the controller. The controller leaves
the solve state there.

Frame starts and the outputs
----------------------------

``frame_start_i`` goes into a single flop in the controller. Its output,
``frame_o`` of the controller and ``frame_i`` of the tracking unit, is the
frame start that acts: when ``frame_start_i`` is high at edge f, the
controller records the codes on ``tx_offset_o`` and the tracking unit applies
the pending corrections at edge f + 1. Both follow the same flop, so a pulse
that the chirp controller's reset cuts short gives a record and an apply, or
neither.

The tracking unit owns ``tx_offset_o``, ``rx_phase_o`` and ``corr_update_o``.
They come straight from its active registers, which the status readback of
the codes and the frame record also read. These 417 flops have no
asynchronous reset, because the chirp controller samples ``tx_offset_i``
under a reset of its own. They load the pending corrections at an edge with
``frame_i`` high and hold otherwise. ``imf_sync_reset`` passes ``rst_ni``
through two flops without reset, and while its output is high the registers
clear to zero at every edge. The clear takes priority over a load. When ``rst_ni`` falls between edges e0 and e1, the chain sees it at
e1 and e2 and the registers clear at e3, so the outputs read zero from edge
e4. The chain also holds the clear for two edges after ``rst_ni`` rises.
Neither a result nor a clear command can make corrections pending that soon,
which an assertion checks.

A reset that falls just before an edge at which a frame start acts cuts
``frame_o`` and the pending bit, and the load at that edge may then settle
to any value. The chirp controller sampled ``tx_offset_i`` two edges
earlier and samples it next at the following frame start, and the clear has
overwritten the registers by then.

Rates and latency
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Figure
     - Limit
     - Design
   * - Input
     - one set every 8 clocks, none lost
     - two lanes of eight streams, one stream a clock
   * - Flush
     - within the next measured window (at least 512 clocks)
     - 34 clocks
   * - Solve
     - result edge at most 4,096 clocks after the closing window's last
       measured set
     - 1,659 clocks measured with every transmitter enabled
   * - Apply
     - from edge f + 2, where f is the first edge at or after the result edge
       with ``frame_start_i`` high
     - the controller registers ``frame_start_i`` at f, and the tracking
       unit's output registers load at f + 1
   * - Output clear in reset
     - zero from the fifth edge after ``rst_ni`` falls, with ``rst_ni`` low
       for at least five edges
     - zero from edge e4 when ``rst_ni`` falls between edges e0 and e1
