Cascade engine register file and tracking
=========================================

This note describes two units of the cascade calibration engine:
``imf_cpc_regs``, the APB4 register file, and ``imf_cpc_track``, which turns
each solved run into filtered phases and corrections. The register map, the
bus timing and the tracking arithmetic are those of the interface
specification, part "Cascade calibration engine". This note covers how the
units meet them.

Register file
-------------

The register file follows the interference block's idiom. The setup address
is registered, so the decode, the range checks and the read multiplexer run
from a flop in the first access clock (edge s + 1). The answer is registered
there too, so ``pready_o``, ``pslverr_o`` and ``prdata_o`` come straight from
flops at edge s + 2. A write is decoded at s + 1 and applied at s + 2 from
the held data and strobes, merged byte by byte under the implemented bits of
the register.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Access
     - Timing
   * - register read
     - values at edge s + 1, answer at s + 2
   * - register write
     - registers and ``cfg_o`` change at s + 2, command pulses on ``cmd_o``
       from s + 2 to s + 3
   * - table read or write
     - request to the phase RAM between s + 1 and s + 2, word back between
       s + 2 and s + 3, answer at s + 4
   * - refused table access
     - no request, ``pslverr_o`` at s + 4

Every access to 0x400 and above is a table access and takes three wait
states, whether it succeeds or not. You get the error when the engine is not
idle at edge s + 1 or when you write a channel result. The request carries the
channel, the word of a result (``high``), the 18 data bits and the three low
strobes. The solve merges a REF write into the word it reads, so a write with
no strobe set rewrites the word unchanged.

The range checks of ``RUN.chirps`` and ``MEAS.len`` use the value that the
merged write would leave. Reserved bits are not stored.

Commands, flags and counters
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Meaning
   * - ``cmd_o.arm``
     - pulse after a CTRL write with ``start`` set
   * - ``cmd_o.cont``
     - the ``cont`` bit, a level
   * - ``cmd_o.cont_off``
     - pulse after a CTRL write that takes ``cont`` from 1 to 0
   * - ``cmd_o.clear``, ``cmd_o.cnt_clear``
     - pulses after a CTRL write with the bit set

``CTRL.start`` reads as the controller's armed bit. The flags are set by the
units' event pulses and by ``result_i.valid`` for the four fault flags.
A W1C write clears at its completion edge, and an event at that edge wins.
``irq_o`` is the registered OR of the enabled flags.

The eight 16-bit counters saturate and are cleared at the edge on which
``cmd_o.cnt_clear`` is high, which drops an event at that edge.
``CNT_RUNS.accepted`` counts accepted and reloaded runs, ``CNT_FAILS.failed``
counts results with any of the three run faults.

``FAULT``, ``CHIP_FAULT``, ``RESID`` and ``MOTION`` are latched at
``result_i.valid``. ``EST``, ``FILT``, ``ACQUIRED``, ``CODES`` and the
rejection count come from the tracking unit, and ``RECORD`` and ``STATUS``
from the controller.

Tracking
--------

The tracking unit holds 32 filters of 26 bits, transmitters 0 to 15 first and
receivers after them. It works on one estimate a clock through a five-stage
pipeline, twice per run.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - 1
     - pick the estimate E (with the recorded code taken out for a
       transmitter when ``tx_applied`` is set) and the filter X
   * - 2
     - D = 2^8 E - X modulo 2^26
   * - 3
     - guard pass: compare D with both limits; update pass: add the
       rounding half and shift by ``mu``
   * - 4
     - load 2^8 E, move X by the rounded step, or keep X
   * - 5
     - write the new X and acquired bit to a shadow bank and round X to
       its correction in the pending shadow

The guard pass decides whether the run is accepted, rejected or reloaded. A
rejected run ends after it, and a failed run ends on the clock after its
result. An accepted or reloaded run takes the update pass. The result edge
(``done_o``) comes within 100 clocks of ``result_i.valid``, which an
assertion and the unit bench check. At that edge the shadow banks become the
filters and the pending corrections, and the estimates, the rejection count and the events are written. A bus read
therefore never sees a half-updated run. The unit reads ``run_i`` and
``result_i`` while it works, and both stay put until the result edge.

Clear and frame starts
----------------------

A clear acts at the edge on which ``cmd_i.clear`` is high. It waits when the
run state is solve or a result is being processed, and then acts at the
result edge in place of the run's update, after the run's events.

The unit takes the frame start from the controller's register as
``frame_i``, one edge after ``frame_start_i``. The table gives what happens
at an edge with ``frame_i`` high.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - At a frame start edge
     - Effect
   * - corrections pending from before
     - ``tx_offset_o`` and ``rx_phase_o`` take them, ``corr_update_o`` is
       high in the next clock, ``evt_o.applied`` pulses
   * - a result edge or a clear at the same edge
     - the new corrections become pending and wait for the next frame start
   * - nothing pending
     - the outputs stay

The output registers have no asynchronous reset. They clear to zero at
every edge at which ``imf_sync_reset`` shows the reset, and the clear wins
over a load. :doc:`cpc` gives the timing.

Checks
------

Both units carry concurrent assertions. The register file checks the APB4
handshake (ready one clock, at s + 2 or s + 4, error only with ready, read data
zero elsewhere), writes and commands only after a good completion, one
request per table access and never a result write, and the setting ranges.
The tracking unit checks that its outputs change only after a frame start
edge, that they are zero while the synchronized reset is still seen after a
release and no frame start applies then, that the pending bank is stable
from its write to its use, that no clear is lost, that the result edge comes
within 100 clocks, and that ``run_i`` and ``result_i`` hold while it works.

The unit benches in ``dv/unit/cpc_track`` and ``dv/unit/cpc_regs`` check the
two units against references written in the benches.
