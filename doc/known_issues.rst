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
     - ``make pnr`` lays out each block whole (about 67,000 cells after
       synthesis for the chirp controller, 33,000 for the interference block
       with ``TOP=imf_ifm_top`` and 72,000 for the cascade engine with
       ``TOP=imf_cpc_top``), not unit by unit, because the router completes
       each within the times that ``tools/README.rst`` gives. The RAM
       macros' timing libraries carry one set of figures, which both corners
       use. The router's own check is the only DRC, because the platform has
       no sign-off deck for ASAP7, and no LVS was run.
   * - Routed-netlist sign-off
     - ``make pnr`` proves the routed netlist of the chirp controller and of
       the interference block equal to the RTL from reset. The cascade
       engine's proof ends with no answer (see "Cascade engine sign-off").
       ``make gatesim-routed`` runs a test and the unknown-state check on
       the routed netlist of each block. Simulation with cell delays was not
       run.
   * - Synthesis margin
     - ``make synth`` shows no negative slack before buffering. The worst
       path of the chirp controller keeps +57.9 ps (the mean divider of
       ``imf_cal``), and the figure moves by 50 to 100 ps between runs of
       nearly the same design. Synthesized alone with the unit's port budget
       of 600 ps, ``imf_cal`` shows -158.2 ps (``make synth-units``) on the
       path from its ``cal_cfg_i`` port through the pass-end check to the
       start of the mean divider, whose enable fans out to 47 to 78 loads
       before buffering. In the whole design that port is driven by
       registers of ``imf_regs``, the path meets timing, and the layout
       meets both corners with +265.8 ps of setup slack at the slow corner.
       The path was not moved to a later clock, because the specification
       fixes the clock at which a configuration change ends a pass.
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
       so the error wanders from chirp to chirp. No test measures the
       residual error with a K of 1, so the size of that wander is not
       known. The recipe's K of 8 averages it out.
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
     - In the chirp controller M29 is proved equivalent. In the interference
       block M56 is waived: it moves the capture of a set's fields in the
       mask from the last flag beat to the one before, which carries the same
       fields, so no test can tell the two apart. It was not proved
       equivalent by ``dv/mutants/equiv.sh``, because the equivalence holds
       only for the beats that the detection lanes send. In the cascade engine M87 is proved
       equivalent and M99 is waived: it changes the value of a counter that
       is only tested for zero in one state, and the proof by induction did
       not find the invariant that ties the two counters (see
       ``dv/mutants/README.rst``).
   * - CI time
     - ``.ci/run`` on a clean clone with an empty environment took 18
       minutes 48 s on the 8 cores of this machine. Held to 2 cores it took
       47 minutes 7 s on release 1.2, sharing the machine with another run
       for its first 19 minutes, and was not timed again. The coverage build
       leaves out runs that add no counted point (12 seeds of ``random_regress``
       and the engine's scene tests), which ``verification.rst`` justifies
       point by point for today's stimulus. A change of that stimulus needs
       the comparison again.
   * - File sizes
     - ``imf_seq.sv``, ``imf_cal_acc.sv``, ``imf_cal.sv`` and
       ``imf_cpc_regs.sv`` hold 619 to 683 lines that are neither blank nor
       comments, declarations and assertion tails included, and were not
       split further.
   * - Cascade engine sign-off
     - ``make equiv TOP=imf_cpc_top`` ends with no answer within its budget
       of 3,600 s: the checker finds no relation between the registers and
       leaves 708 registers of the reference without a partner. The routed
       netlist's proof inside ``make pnr TOP=imf_cpc_top`` ends the same
       way, so ``make pnr`` of the engine fails at that step although its
       layout passes at both corners. The checker's suggestion to choose the
       values of the registers without reset after the reset, which would
       weaken the claim, was not tried, and no unit-by-unit proof was run.
       The netlist and the routed netlist pass ``smoke`` and the
       unknown-state check.
   * - Cascade engine proofs
     - ``imf_cpc_count`` assumes that ``run_done_i`` comes only in the solve
       state after the solve start, and ``imf_cpc_flush`` assumes sets at
       least 8 clocks apart, last measured sets at least 64 clocks apart and
       solve reads only more than 16 clocks after a closing window's last
       set. No proof discharges these assumptions. Each of them runs as an
       assertion in every simulation of the engine's bench.
   * - Cascade engine bench
     - ``dv/cpc`` and ``dv/cpc_joint`` read one net inside the top,
       ``run_done``, to learn a run's result edge, which the model needs to
       apply the tracking step and the pending corrections on the exact
       edge. The specification gives that edge only as a bound. The netlist
       runs keep the net by name. The bench does not check the matrix words
       directly, only through the 256 channel results read after each run.
       The acquisition figure is reached after the first accepted run
       already, because an unacquired estimate is loaded whole, so the
       target's two runs are not a demanding test. The coverage test
       ``cov_clear_result`` aims a clear at the solve latency that a first
       run measures, and only reports a miss of that edge.
   * - Cascade engine RTL
     - ``imf_cpc_solve.sv`` holds about 730 lines of logic, over the 600
       that the house style splits at. ``imf_cpc_corr.sv`` carries its
       generated cosine and Hann tables inline, one entry a line, about 770
       lines, and synthesis warns that their reads could pass the tables'
       ends, which the address folding rules out but no proof shows. The
       timing rework of ``imf_cpc_corr`` (digit products and read-ahead of
       the stored sums) was not proved equivalent to the first version; its
       unit bench and the engine's tests check it. The solve needs 1,659
       clocks, within the 4,096 the specification allows, because pass 3
       does not overlap a row's residual sweep with the next row's reads.
   * - Benches
     - The joint benches and the engine's bench repeat the APB access tasks
       and clock generation of the older benches instead of sharing an
       include. The bench files are not formatted with Verible, because
       ``make lint`` checks ``rtl/`` only, and slang, which ``make lint``
       runs on the RTL builds, reports errors in two bench files when given
       the simulator's timescale
       (``dv/cpc/imf_cpc_model_pkg.sv`` uses two names before their
       declaration, ``dv/ifm/imf_ifm_tb_cov.svh`` declares one name twice)
       that the simulator and Verilator accept.
   * - Chirp controller bench
     - The model applies an idle commit in the clock in which its write
       completes, where the design applies it some clocks later. A commit
       that lowers ``FRAME_COUNT`` and is written less than 6 PFD cycles
       before a frame ends in the output timeline may make that frame or the
       next one the last, and the model takes only the first outcome. No
       test places a commit there. A write of ``arm`` and ``commit`` that
       finds ``arm`` set less than 6 PFD cycles before the end of the last
       counted frame may apply before or after the arm clear. The model does
       not know the apply clock, so it leaves ``arm`` uncompared after the
       frame's end and follows the outcome that the next ``CTRL`` read shows.
       Without such a read it takes the early apply at the next sync event,
       which is wrong for a sync event after a late apply. No test places
       one there. The tests of the commit held by a sync in a frame's tail
       use the pin source. For the trigger source only the assertion
       ``EventBusyKept_A`` in ``imf_seq`` checks the same rule, in every
       run.
   * - Reset crossing between the blocks
     - The engine's crossing outputs change only at clock edges, and it
       takes ``frame_start_i`` in one flop. Simulation has no setup and hold
       window, so no test shows a flop resolving a metastable value, and a
       chirp controller reset that cuts ``frame_start_o`` short is seen by
       the engine's flop as low. The tests check the outcome that the
       structure gives and that the outputs never change between edges.
   * - Interference block bench
     - The specification leaves some values free, and ``dv/ifm`` does not
       check them: ``REF_LEVEL`` for 32 clocks after a take, the clip flag
       from 2 to 17 clocks after the take that sets it (and ``irq_o`` while
       it is unknown), ``prdata_o`` on a refused read and ``pslverr_o``
       outside ``pready_o``. No test reaches the saturation of the 32-bit
       window counters, which would take over 4 billion windows. The
       full-size ordering proof (64 slots, a queue of 4) did not finish in
       10 minutes, so ``make formal`` proves it at 4 and 8 slots, and the
       same properties run at full size as assertions in every simulation.
       ``imf_ifm_ctrl`` loses a delay-line write with ``SetPeriod`` below 3,
       a value that only the proofs' reduced builds could choose.
