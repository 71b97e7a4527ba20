Architecture
============

Imphal-FMCW is built from eight units around one clock and one reset. The
register file holds the configuration, the sequencer decides what every PFD
cycle does, and a fixed-latency pipeline turns that decision into a modulus
for the divider. A monitor and a calibration engine close the loop from the
delay-line beat back to the predistortion tables. What is visible at the
ports and registers is specified in :doc:`interface`. This document describes
how the block is built.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Unit
     - Job
     - Storage
   * - ``imf_regs``
     - APB4 slave, shadow and active configuration, commit, sticky flags,
       interrupt, table fetch for the sequencer
     - chirp table (two 256 x 40 RAMs), phase codes (two 256 x 128 RAMs)
   * - ``imf_seq``
     - sync capture, frame and chirp sequencing, commit timing, the event
       record
     - none
   * - ``imf_ramp``
     - 39-bit FCW through idle, ramp and return
     - none
   * - ``imf_pd``
     - window position, two table reads per PFD cycle, interpolation,
       correction add, bank select and swap, table access arbitration
     - two 2048 x 18 RAMs, one per bank
   * - ``imf_mash``
     - pipelined MASH 1-1-1 with dither, modulus clamp, divider register
     - none
   * - ``imf_mon``
     - eligibility, pipelined CORDIC vectoring (``imf_cordic``), rejection,
       unwrap, slope error
     - none
   * - ``imf_cal``
     - running error, binning, pass control, table update, rms, convergence
       and divergence
     - accumulators (one 256 x 32 RAM)
   * - ``imf_evt``
     - output-timeline delay of the record, event outputs, counters
     - none

``imf_pkg`` holds the shared types, widths, register offsets and latencies.
``imf_top`` only instantiates and connects. Every RAM sits behind the
single-port wrapper ``imf_ram_sp``, which maps to the ASAP7 fake SRAM macros
in synthesis, and ``sync_i`` passes through the synchronizer wrapper
``imf_sync``.

PFD strobe and clock slots
--------------------------

``pfd_stb_i`` marks one clock in three. Every register that carries a
frequency word, a table position or a modulus is enabled by it, so the
datapath advances once per PFD cycle. Every combinational path is still
timed at the full 480 MHz clock, and the design has no multicycle
exception. Where one PFD cycle of work needs more than one clock of logic, it
is split into clock stages inside the PFD cycle. The three clocks of a PFD
cycle are also used as RAM slots by the predistortion unit.

Lead and output timelines
-------------------------

The sequencer, ramp, predistortion and modulator work in a lead timeline that
runs D = 9 PFD cycles ahead of the divider. The budget is fixed in
``imf_pkg``.

.. list-table::
   :header-rows: 1

   * - Stage
     - PFD cycles
   * - sequencer record to ramp FCW
     - 1
   * - ramp FCW to corrected FCW
     - 2
   * - corrected FCW to ``div_mod_o``
     - 5
   * - modulus presented ahead of its cycle
     - 1

``imf_evt`` delays the event record by D cycles and drives every event output
from the delayed copy, so nothing in the output timeline reads the
configuration. The record carries the phase, profile, ramp-relative index,
ADC window and chirp number that the output side needs. The 128 phase-code
bits and the TX mask are too wide for the delay line. The sequencer parks them
in a holding register at the lead chirp start, and ``imf_evt`` copies them when
the delayed chirp start arrives. The shortest chirp is 136 PFD cycles, far
longer than D, so the holding register is never overwritten early.

A chirp entry with ``tx_sel_en`` narrows the profile's TX mask to transmitter
``tx_sel`` in the preparation pipeline, so the holding register and
``imf_evt`` carry the final mask. ``imf_evt`` also samples ``tx_offset_i`` at a
frame's first output chirp start and adds the codes to every phase word of the
frame as it loads ``tx_phase_o``. The first chirp needs the value sampled at
that very edge, so the add sits in front of the pin register rather than in
the lead timeline.

The sync pin is synchronized and its arrival phase within the PFD cycle is
carried alongside, so the sequencer knows the output cycle P in which the pin
was first seen high. It starts the lead timeline of the first chirp at
P + 12 - D, which fixes the sync-to-chirp latency at 12 cycles.

Configuration and commit
------------------------

Profiles sit in flops, shadow and active. The chirp and phase-code tables are
RAM pairs whose roles flip at a commit. Because a frame's first entry is
prefetched before its sync, a commit cannot simply flip the tables at the
frame boundary, since the prefetched entry would come from the old table. The
sequencer therefore fetches the next first entry from the shadow side and then
applies the commit in one clock, keeping the prefetched entry. The shadow
side is locked from the commit write until the apply.

Predistortion
-------------

Each profile's index step is computed by firmware, so the window position
advances by one add per cycle and needs no divider. In a PFD cycle the unit
reads T[i] and T[i+1] from the RAM of the profile's active bank in two slots,
interpolates with a 19 x 10 multiply, kept as a sum and a carry word in one
clock stage and added to T[i] in the next, and adds the correction at FCW
bit 10 with saturation. RAM b holds bank b of every
profile, so a profile's active and shadow banks are always in different RAMs,
and the calibration engine can read the active bank and write the shadow bank
in the same clock. Bus and calibration accesses use the slots that
predistortion leaves free.

Swaps are applied at chirp boundaries of the lead timeline, and at once
outside frames, because nothing reads the table then. ``CAL_ADVANCE`` has six
bits and the minimum idle is 64 cycles, so the window cannot cross a chirp
boundary.

Modulator
---------

Three 24-bit accumulators each own one pipeline stage, and each stage works
on the previous stage's residue from the previous PFD cycle. The carries are
delayed so that the noise-cancelling network combines the carries of one
input sample. The dither bit enters as the carry-in of the second
accumulator. This shapes it like d[n] - d[n-1] at the first stage, but every
carry stays 0 or 1, so the output stays in -3 to +4 and the mean stays exact.
See :doc:`mash` for the alignment.

Monitor and calibration
-----------------------

The monitor folds each beat vector into the right half plane and normalizes
it by its redundant sign bits before the CORDIC iterations, so vectors near
1/64 of full scale keep the phase accuracy. Each sample carries the tags of
the output-timeline record at its arrival, so the monitor's own pipeline delay
does not enter the bin position, and ``MON_LATENCY`` covers only the delay
line and the ADC. See :doc:`mon`.

The calibration engine integrates the slope error into a running phase error
whose zero is taken from idle samples before the predistortion window opens,
when the loop has settled. It bins the scaled error by the ramp position the
sample measured, so the advance is not cancelled, and needs four accumulator
accesses per 12-clock sample period. Valid bits in flops replace a clearing
pass. The end of a pass uses a sequential divider and square root, then
updates all 256 nodes reading the active and writing the shadow bank. See
:doc:`pd_cal`.

Changes to the plan
-------------------

The following points differ from the original plan, each for the reason
given.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Change
     - Reason
   * - dither added at the second accumulator
     - the differenced dither at the first stage can need a borrow, which a
       carry of 0 or 1 cannot represent
   * - zero reference taken from idle samples before the window
     - the first ramp sample is already moved by the advanced correction, so
       taking it as zero leaves a constant offset
   * - a pass below ``CAL_MIN_SAMPLES`` is discarded
     - a pass without signal would otherwise set converged or diverged on 0/0
   * - previous-valid cleared by every pass without an update swap
     - after a frozen pass the shadow bank no longer holds the table before
       the one being measured
   * - the expected beat advance counts ramp cycles between samples
     - switching it on per sample subtracts a whole interval at the ramp
       start and leaves a constant frequency offset
   * - samples spread over their nodes with interpolation weights
     - equal weights let a node sum a varying number of samples, which leaves
       a ripple at the node rate
   * - ``MON_LATENCY`` excludes the monitor pipeline
     - the samples already carry the tags of their arrival cycle
   * - slope error carries 8 fraction bits
     - rounding ``CAL_BEAT_NOM`` to whole phase LSB would undo its 16
       fraction bits and bias the learned slope
   * - ``CAL_ADVANCE`` is 6 bits and the minimum idle is 64
     - the window can then never cross a chirp boundary, so no clipping logic
       is needed
   * - bus before calibration on the bank RAMs
     - bus accesses keep a short bound, while an update tolerates the stall
   * - chirp entries written through a staging register
     - the entry is 40 bits wide and the RAM has no write mask
