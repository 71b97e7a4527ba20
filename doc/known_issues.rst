Known issues
============

This list holds every test that is kept in the suite while it fails, every
target that is missed or not yet measured, and every check that was skipped,
each with its reason. A release needs this list free of failing tests, data
corruption and hangs.

Failing tests
-------------

No test in ``dv/tests/*.list`` or ``dv/unit/`` is listed as a known failure.

Targets and checks
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Status
   * - Layout of the full design
     - ``make pnr`` has been run on ``imf_mash`` alone, which reached GDS with
       positive setup and hold slack at both corners and no router DRC
       violation. The full design (about 57,000 cells) has not been placed
       and routed, so setup and hold at the slow and fast corners after
       layout are not measured. ``make synth`` meets the clock only by the
       synthesis tool's estimate of the layout.
   * - Slack before buffering
     - ``make synth`` reports a negative worst slack before repair (about
       -108 ps, in the calibration engine's latency-correction product and
       scale multiply). Its estimate after layout meets 2,083 ps with about
       24 ps to spare. The margin is thin in ``imf_cal`` and ``imf_ramp``.
   * - Routed-netlist sign-off
     - ``make equiv`` and ``make gatesim`` run on the synthesized netlist.
       The same checks on a routed netlist, and simulation with cell
       delays, have not been run.
   * - Calibration on short idles
     - The calibration reference is valid only with an idle of at least
       advance + 128 + T_s PFD cycles, T_s the settling time of the loop after
       the return, which interface.rst gives as a rule for firmware under
       "Idle and return for a valid reference". The short chirp of
       ``cal_freeze`` (idle 200, return 32 cycles) would need 748, so the loop
       still rings through the reference interval and the reported rms stays
       in the MHz range. The recipe's idle of 800 cycles meets the rule for
       its own return with 2 cycles to spare, and misses the table's worst
       case for its range of return steps by 12.
   * - Calibration with a K of 1
     - With one chirp per pass every update learns the noise of one chirp, so
       the error wanders from chirp to chirp by about 10 kHz. The recipe's K
       of 8 averages it out.
   * - Formal proofs
     - ``make formal`` proves the APB handshake of ``imf_regs`` to a bound of
       16 clocks and the bank ownership of ``imf_pd`` and the modulator
       invariant unbounded. The table fetch handshake of ``imf_regs`` has no
       proof yet, and is covered by simulation assertions only.
   * - Register file size
     - ``imf_regs.sv`` holds slightly more than 600 lines of logic. The table
       side is already split into ``imf_regs_tab.sv``.
