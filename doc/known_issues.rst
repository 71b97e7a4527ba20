Known issues
============

This list holds every test that is kept in the suite while it fails, every
target that is missed, and every check that was skipped or holds only in
part, each with its reason. No entry is a known data corruption or hang.

Tests kept while they fail
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Status
   * - ``cal_linearity_type2`` (``dv/tests/plant.list``)
     - The linearity target is missed on the second plant, whose loop filter
       integrates (type 2, third order, 1 MHz loop, 2:1 VCO gain). The rms
       RF error over the ADC window is 1,957.9 kHz uncorrected and
       1,946.1 kHz at chirp 31, against 100 kHz. The part that repeats from
       chirp to chirp is about 165 kHz and the rest, 1,820 kHz rms, changes
       from chirp to chirp. It is the modulator's quantization noise, which
       this loop passes above its pole, and a table that learns what repeats
       cannot remove it. The plant's filter poles follow the reference
       design's ratio and were not tuned to the modulator.
   * - ``cal_random`` seed 4 with ``+READ_LATENCY=2`` (``dv/unit/cal``)
     - The run returns the bank read data two clocks after the grant, where
       the table interface of ``pd_cal.rst`` fixes one clock. The engine's own
       assertion ``ReadDataInTime`` fires and the written words are wrong, as
       expected for a request outside the interface. It stays in the list as
       a failing run because it was written as a test of the engine.

Targets and checks
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Status
   * - Layout
     - ``make pnr`` lays out the whole design (about 61,000 cells after
       synthesis), not unit by unit, because the router completes it in
       about 8 to 14 minutes. The RAM macros' timing libraries carry one set
       of figures, which both corners use. The router's own check is the only
       DRC, because the platform has no sign-off deck for ASAP7, and no LVS
       was run.
   * - Routed-netlist sign-off
     - ``make pnr`` proves the routed netlist equal to the RTL from reset,
       and ``make gatesim-routed`` runs ``recipe`` and the unknown-state
       check on it. Simulation with cell delays was not run.
   * - Netlist simulation
     - ``make gatesim`` stops before either run, because the coverage code of
       the top-level bench (``dv/tb/imf_tb_cov.svh`` and
       ``dv/tests/cov_tests.svh``) reads ``u_dut.u_cal`` and ``u_dut.u_pd``,
       which the flat netlist does not contain. The simulator reports the
       same six errors for ``recipe`` and ``reset_midframe``. The bench needs
       those references kept out of its netlist build.
   * - Synthesis margin
     - ``make synth`` shows no negative slack before buffering, but the
       worst paths (a CORDIC stage of ``imf_mon``, the position register of
       ``imf_pd`` and the accumulator pipeline of ``imf_cal``) keep only
       105 to 121 ps. The figure moves between runs of nearly the same
       design. It went from +49.9 to +104.9 ps, and ``imf_pd`` from above
       +247 ps to +113.2 ps, when only the profile write of ``imf_regs``
       changed.
   * - Calibration on short idles
     - The calibration reference is valid only with an idle of at least
       advance + 128 + T_s PFD cycles, T_s the settling time of the loop
       after the return, which ``interface.rst`` gives as a rule for
       firmware under "Idle and return for a valid reference". The short
       chirp of ``cal_freeze`` (idle 200, return 32 cycles) would need 748,
       so the loop still rings through the reference interval there. The
       recipe's idle of 800 cycles meets the rule for its own return with 2
       cycles to spare.
   * - Calibration with a K of 1
     - With one chirp per pass every update learns the noise of one chirp,
       so the error wanders from chirp to chirp by about 10 kHz. The
       recipe's K of 8 averages it out.
   * - Proofs
     - The progress proof of ``imf_cal`` bounds the stages from the K-th
       ramp end to the report, but not the drain of the accumulator
       pipeline, which takes the note's 16 clocks, and not the update's
       900-clock bound, whose bounded run did not finish. Simulation checks
       both (the engine's own testbench holds every report and update to the
       bounds of ``interface.rst``).
   * - Random regression
     - In the closed loop ``random_regress`` lets disables, freeze changes,
       profile changes and commits meet passes and updates. An idle commit
       still waits while a pass report is due, because it applies at a
       clock that the specification leaves open within 6 PFD cycles and the
       model applies it at once. A commit applied at the end of a frame is
       known to the model only to its PFD cycle, so within 12 clocks of a
       fixed report clock the model takes either outcome and follows the one
       that ``CAL_PASSES`` shows. The other limits of the stimulus are listed
       in ``verification.rst``.
   * - Mutants
     - M29 is proved equivalent. M78, drawn on the deviation subtraction in
       stage 4 of ``imf_mon``, survives because the draw gave it
       ``unit/mon/cordic``, a bench of ``imf_cordic`` alone that never reaches
       that line. The same patch on a copy of the sources fails
       ``unit/mon/mon_cases`` and ``unit/mon/mon_random`` seed 1, but the row
       keeps the test that the draw chose.
   * - Figures after the pass-end change
     - The report timer and the swap request of ``imf_cal`` changed after the
       release figures were taken. ``make test`` lists for calibration,
       coverage tests, mutant tests and the random regression, the engine's
       unit bench and the ``imf_cal_progress`` proof were run again and
       pass. ``make synth`` and ``make equiv`` were run again after the later
       change to the CORDIC iteration stages, and ``make synth-unit`` for
       ``imf_mon`` alone. ``make coverage``, ``make mutants``, ``make pnr``
       and the other units' ``synth-unit`` runs were not, so those figures in
       the README are from before the change.
   * - CI time
     - ``make ci`` took 31 minutes on an otherwise idle machine of 8 cores,
       about the half hour it aims at. On a machine of 2 cores it takes
       longer, mostly in the coverage runs, and was not timed. It was not timed
       again after four closed-loop regression seeds and ``cal_cut_sweep``
       were added, which take about 4 minutes of simulation more.
   * - File sizes
     - ``imf_seq.sv``, ``imf_cal_acc.sv`` and ``imf_cal.sv`` hold 600 to
       630 lines that are neither blank nor comments, declarations and
       assertion tails included, and were not split further.
   * - Interference block bench
     - The specification leaves some values free, and ``dv/ifm`` does not
       check them: ``REF_LEVEL`` for 32 clocks after a take, the clip flag
       from 2 to 17 clocks after the take that sets it (and ``irq_o`` while
       it is unknown), ``prdata_o`` on a refused read and ``pslverr_o``
       outside ``pready_o``. No test reaches the saturation of the 32-bit
       window counters, which would take over 4 billion windows. Line and
       branch coverage is measured on the chirp controller's bench only, so
       the interference block has no coverage figure.
