Design review
=============

The plan was reviewed before design work by working concrete cases through it.
A second review of the plan added five cases, and integration of the units
found ten more faults in the specification and the design. Timing closure, the
calibration engine's own testbench, the proofs and the random regression found
ten more, and later work on passes that end early four more. Each row gives
the failing case, its severity, the fix, and the test or run that covers it.
Top-level tests are in ``dv/tests/*.list`` and unit runs in ``dv/unit/``. All
of them run under ``make test``.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Test
   * - A commit during continuous frames flips the tables after the next
       frame's first entry was prefetched from the old ones, so that chirp
       runs the old start, TX mask and phase code on new profiles
     - high
     - The shadow side is locked from commit to apply. The sequencer fetches
       the next first entry from the shadow tables and applies the commit
       with it in one clock. ``arm`` is refused before the first commit, and
       ``arm`` with ``commit`` applies the commit first
     - ``commit_midframe``, ``commit_sync``, ``arm_commit``,
       ``arm_before_commit``
   * - A predistortion swap requested while disarmed waits for a chirp
       boundary that never comes, so the bank stays locked at bring-up
     - high
     - Outside a lead frame a pending swap is applied at once
     - ``pd_banks``, ``cal_bringup``
   * - The divergence test compares a new profile's first pass with another
       profile's rms and rolls back to a table that was never calibrated
     - high
     - A previous-valid bit, set by an update swap and cleared on enable,
       retarget, commit and bus access to the profile
     - ``cal_retarget``, ``cal_diverge``
   * - The unwrap wraps the phase before subtracting the expected advance,
       so a gap of rejected samples at a large advance adds a full turn
     - high
     - The expected advance is subtracted before the modulo
     - ``mon_cases`` in ``dv/unit/mon``
   * - A bus swap of the calibrated profile activates a half-written table
     - medium-high
     - Bus writes and swaps of the profile the engine owns end with PSLVERR
     - ``cal_apb_swap_update``
   * - Binning by the advanced predistortion position cancels the advance
       and wraps the last samples to node 0
     - high
     - Bins by the ramp position the sample measured, and drops positions
       past node 255
     - ``cal_advance``
   * - The CORDIC misses 3 LSB near 1/64 of full scale with log2(n) guard
       bits alone
     - high
     - The pre-rotation stages normalize I and Q by their redundant sign bits
     - ``cordic`` in ``dv/unit/mon``
   * - An integer ``CAL_BEAT_NOM`` is learned as a linear frequency error of
       up to 0.69 MHz rms
     - high
     - ``CAL_BEAT_NOM`` has 16 fraction bits and ``CAL_MEAN`` reports the
       residual for firmware to trim
     - ``cal_beat_nom_mismatch``, ``cal_linearity``

Second review of the plan
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Test
   * - The running error takes its zero at the first ramp sample, which the
       advanced correction has already moved, so a constant offset is learned
     - high
     - The zero is taken from idle samples before the predistortion window
       opens
     - ``cal_zero_ref``, ``cal_linearity``
   * - Differenced dither at the first stage can need a borrow that a carry
       of 0 or 1 cannot represent, raising the mean modulus by 0.25
     - high
     - The dither bit is the carry-in of the second accumulator
     - ``mash`` in ``dv/unit/mash``, ``dither``
   * - A pass without usable samples divides 0 by 0 and reports convergence
       or divergence
     - medium
     - A pass below ``CAL_MIN_SAMPLES`` is discarded and changes nothing
     - ``cal_los``
   * - After a frozen pass, a worse pass rolls back to a table older than the
       one measured
     - medium
     - Every completed pass without an update swap clears previous-valid
     - ``cal_freeze_worse``, ``cal_freeze``
   * - ``MON_LATENCY`` counted the monitor pipeline, although the samples
       carry the tags of their arrival, so errors were binned 8 cycles early
     - medium
     - ``MON_LATENCY`` covers the delay line and the ADC only
     - ``cal_linearity``, ``cal_advance``

Found during integration
------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Test
   * - The expected advance switched on per sample subtracts a whole sample
       interval at the ramp start, leaving the RF about 1.1 MHz high
     - high
     - The expected advance counts the ramp cycles between the two RF
       instants, and ``CAL_BEAT_NOM`` is given per ramp cycle
     - ``cal_linearity``, ``mon_random``
   * - Equal weights on both nodes of a sample make a node sum 12, 13 or 14
       samples of the recipe, leaving a 1.75 MHz ripple of about 150 kHz rms
     - high
     - Each sample is spread over its nodes with the interpolation weights
     - ``cal_linearity``
   * - The ramp recurrence started from F_(-1) = S, against its own closed
       form
     - low
     - F_0 = S
     - ``random_profiles``
   * - The sequencer fetched from the active tables before any commit, so
       unwritten entries drove unknown RAM addresses
     - low
     - No entry is fetched from the active tables before the first commit
     - ``recipe`` (RAM address assertions)
   * - A swap requested in a chirp-start cycle was applied at once
     - medium
     - Each bus request is decided in the record of its own PFD cycle
     - ``pd_swap_start``
   * - The end of a calibration pass outlasted the recipe's return, so each
       swap landed one chirp late and only three updates fitted in 32 chirps
     - medium
     - The two divisions run in parallel and the chirp events are delayed by
       the monitor's exact latency
     - ``cal_linearity`` (prints when each swap applies)
   * - After the first update the error grew every pass (60, 71, 95,
       115 kHz), because cancelling the transient at the ramp start needs
       table patterns of two to four nodes that the loop cannot follow
     - high
     - The update smooths the table with [1 2 2 2 1]/8 and mirrored ends
     - ``cal_linearity_hold``
   * - The reference taken from one idle sample carried its noise into every
       pass as an offset of about 20 kHz rms
     - medium
     - The reference is the mean of the 32 samples that end at the window
     - ``cal_zero_ref``, ``cal_linearity_hold``
   * - A delay from the RF to the monitor that is not a whole number of PFD
       cycles left a constant offset of the delay times the slope, 62.5 kHz
       at one ADC phase on the bench's plant
     - medium
     - ``MON_LATENCY`` has a fraction, which ramp samples subtract as a
       phase
     - ``cal_latency_phase``
   * - A trigger write completing on a PFD edge started the frame one cycle
       early
     - medium
     - The trigger is credited to the cycle of its completing edge
     - ``cov_trigger_pfd_edge``

Found during closure
--------------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Test
   * - With ``CAL_MIN_SAMPLES`` of zero, a pass without samples reported an
       rms of zero, set converged and updated the table
     - medium
     - A pass without ADC samples is discarded whatever the minimum holds
     - ``cal_no_samples``, ``cal_empty`` in ``dv/unit/cal``
   * - A commit while the engine was stopped by a divergence restarted it
     - medium
     - Only clearing and setting ``en`` restarts a stopped engine
     - ``cal_random`` seed 3 in ``dv/unit/cal``
   * - Samples still in the monitor pipeline when a swap applied in a frame
       gap were binned into the next pass
     - medium
     - A swap or restart drops the samples in flight
     - ``cal_random`` seed 7 in ``dv/unit/cal``
   * - A pass ended at a time set by its drain, so a chirp starting soon after
       the ramp end counted in one case and not in another
     - medium
     - A discarded, frozen or diverged pass ends at its K-th ramp end, an
       updating pass when its swap applies
     - ``cal_freeze``, ``cov_cal_limits``, ``random_regress`` seed 5, the
       ``dv/unit/cal`` runs
   * - A commit in the clock in which a pass decided to update started an
       update that nothing watched, which wrote the whole shadow bank
     - high
     - A start decided in the clock that ends a pass is dropped
     - ``cal_random`` seeds 3 and 7 in ``dv/unit/cal``
   * - A write of ``arm`` completing a few clocks after a sync decided
       whether that sync started a frame
     - medium
     - Each sync event keeps the arm state of the edge that saw it
     - ``sync_arm_window``
   * - A commit that lowered ``FRAME_COUNT`` below the frames already run
       left ``arm`` set
     - medium
     - The commit makes the busy frame the last
     - ``commit_count_lower``
   * - A swap request completing just after a chirp start merged with the
       pending swap and was lost
     - high
     - A request belongs to the cycle of its completing edge, and only
       requests of earlier cycles apply at a chirp start
     - ``swap_near_start``, ``make formal`` (``imf_pd_swaps``)
   * - A chirp-start swap became visible to the bus one PFD cycle late
     - low
     - The predistortion unit decides swaps from the sequencer's record of
       the chirp-start cycle
     - ``swap_near_start``, ``random_regress``, ``make formal``
       (``imf_pd_swaps``)
   * - The read data mux was timed from ``paddr_i`` with the input budget
       and missed the slow corner before buffering
     - low
     - The decode runs from the address held at the setup clock
     - ``apb_random``, ``make formal`` (``imf_regs_apb``), ``make synth``
   * - With freeze changes let into the closed loop, ``random_regress`` seed
       6 showed a modulus one above the model's (126 against 125), and
       seeds 10 and 24 failed the same way without them. The model counted a
       chirp that started in the output timeline up to 27 clocks before an
       enable or a profile change, because its chirp start reached the
       engine model with the monitor's delay. The design did not count it,
       as specified, so the model ended the pass one chirp early and
       predicted another table
     - medium
     - The model compares the output-timeline clock of each chirp start with
       the clock of the last enable, profile change, commit or swap. The
       design was right
     - ``cal_cut_sweep``, ``random_regress`` seeds 6, 10 and 24
   * - A disable, profile change or commit after the K-th ramp end ended a
       discarded, frozen or diverged pass or not depending on the drain,
       because its report came at a clock that the specification only
       bounded, and ``freeze`` was read at the decision
     - medium
     - These reports come exactly 55 and 130 clocks after the ramp end, and
       a pass takes ``freeze`` at its ramp end
     - ``cal_cut_sweep``, the ``dv/unit/cal`` runs (exact report clocks)
   * - A ``CAL_CTRL`` write or a commit taking effect in the clock that showed
       the report of an update or a divergence dropped its swap request, so
       the report said *updated* or *diverged* and the table did not swap
     - medium
     - The request is presented in the clock that decides the report, so
       both come or neither
     - ``cal_cut_sweep``, the ``dv/unit/cal`` runs
   * - The fix for a commit after a divergence was not in the RTL: a commit or
       a profile change still restarted a stopped engine, which
       ``cal_random`` seed 3 no longer reached
     - medium
     - A restart leaves a stopped engine stopped
     - ``cal_diverge`` in ``dv/unit/cal`` (a commit and a profile change
       after each divergence)
   * - The CORDIC iteration stages missed the slow corner by 16 ps before
       buffering after the calibration changes, because synthesis merged the
       sign copies of y into one flop that fed both adders and the angle mux
     - low
     - Both sums of every word are formed and a kept copy of the sign picks
       one after the carry chains
     - ``make synth`` (CORDIC stages +223.4 ps), ``unit/mon/cordic``
   * - The bench's coverage plan read two design nets by hierarchical name,
       so the bench no longer built on the synthesized netlist
     - low
     - The two nets are read through bench wires that the netlist build ties
       off
     - ``make gatesim``, ``make gatesim-routed``
   * - With the write enables from the full decode, synthesis kept 298
       reserved profile bits as registers
     - low
     - Each shadow profile word is written through the constant mask of its
       fields
     - ``make synth-unit UNIT=imf_regs`` (4,679 registers), ``apb_random``

Interference block
------------------

The plan of the interference block was reviewed before design work in the
same way, and the plan was changed as the first table says. Writing the
specification and integrating the units found the faults of the second table.
Tests of the block are in ``dv/ifm/*.list``, ``dv/ifm_joint/`` and the
``dv/unit/ifm_*`` benches, named here as ``make test`` prints them.

Review of the plan
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Test
   * - A window of 100 sets at one set per 8 clocks drains while the next
       window of 10 sets closes, so two drains tick on the same clocks: two
       reads on the single-port RAM, two sets in full lanes, or the second
       window ahead of the first. One-set windows after a long window leave
       more closed windows waiting than the plan kept settings for
     - high
     - One chain of drain ticks for every window, one tick every 8 clocks,
       served in order. A window queue of 4 entries holds the output
       settings and lengths, and a window that opens while 4 wait is refused
       with the overrun flag
     - ``ifm/i1_refusal``, ``unit/ifm_ctrl/ifm_ctrl_queue``,
       ``ifm/random_dense``
   * - A long window closed by ``rx_first_i`` 40 clocks after its last set,
       with all 64 words holding its tail, cannot drain in time for the new
       window's set 0
     - medium
     - The first tick of a window closed by framing is on the
       ``rx_first_i`` clock itself, so its read frees the word that set 0
       needs
     - ``ifm/i2_framing``, ``unit/ifm_ctrl/ifm_ctrl_framing``
   * - With 64 sets in 64 words, the write of set n + 64 at the first free
       clock overwrites set n before the read for its output
     - medium
     - The oldest word is read on the take or tick clock and the new set is
       written one clock later, two behind a read. The repair unit holds the
       word it read
     - ``ifm/i3_sustained_8``, ``ifm/i3_sustained_12``, the controller's
       ``WriteAfterRead`` and ``ReadOldestSet`` assertions
   * - With 8 fraction bits and a floored shift the reference level cannot
       rise at a shift of 15 and settles about 21% low at 12, giving false
       flags
     - medium
     - The level keeps 23 fraction bits and the threshold product uses it
       truncated to 8
     - ``ifm/i4_bootstrap``, ``unit/ifm_detect/detect_bootstrap``,
       ``ifm/scene_false_alarms``
   * - The reference update (subtract, variable shift, add and write) does
       not fit one clock at 2.08 ns
     - low-medium
     - Two stages, read at the beat and written within 4 clocks, before the
       stream's next beat 8 clocks later
     - ``make synth TOP=imf_ifm_top``, ``unit/ifm_detect/detect_random``

Found while specifying and integrating
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Test
   * - The magnitude of a difference of two 16-bit samples needs 17 bits,
       so a level with 16 integer bits overflows on a full-scale burst, and
       an update written with the magnitude shifted by 8 does not match 23
       fraction bits
     - high
     - The level has 17 integer and 23 fraction bits (40), and the update is
       R + floor((a x 2^23 - R) / 2^shift)
     - ``ifm/thresholds``, ``unit/ifm_detect/detect_cases``
   * - A distance encoder reading the flag history lane by lane, over the 8
       clocks of a set, meets the rewrite of the output set's own slot by
       set n + 64
     - medium
     - The mask reads the history once per output, for all 16 streams, before
       the slot can be rewritten
     - ``ifm/i3_sustained_8``, ``unit/ifm_mask/mask_random``
   * - The first recommended thresholds (floor 64, k = 8.0, shift 6) missed
       all three scene figures: repair 25.5 dB above the clean floor, 1.7 dB
       of burst energy removed and 51,568 masked samples while the levels
       trained from zero
     - medium
     - The reset values, which are the recommended settings, are a floor of
       8,192, k = 4.0 and shift 10
     - ``ifm/scene_repair``, ``ifm/scene_removal``, ``ifm/scene_false_alarms``
   * - ``CTRL.ref_clear`` read 1 for one edge after the set 0 take that
       carried the request
     - low
     - The read masks the pending bit with the controller's pulse
     - ``ifm/ref_clear``
   * - The specification left open whether a ``ref_clear`` carried by a
       window with detection off clears the levels
     - low
     - It does, so a request is never used up without effect
     - ``unit/ifm_detect/detect_cases``
   * - A refused ``rx_first_i`` set that also carries ``rx_last_i`` could
       be read as leaving a refused window open, which decides ``STATUS``
       and whether the next plain set sets the framing flag
     - low
     - The specification makes it a refused window of one set
     - ``ifm/rv_queue_collide``, ``ifm/random_dense``
   * - An access whose setup phase falls before a reset and whose access
       phase falls after it was not specified
     - low
     - It is not answered, and the requester starts it again
     - ``unit/ifm_regs/ifm_regs_directed`` (reset in mid-transfer),
       ``ifm/cov_reset_phases``
   * - With ``MAX_MASKED`` at 8,191 no window can be unrepairable, because
       the counts saturate first, and the specification did not say so
     - low
     - The specification says so, and the coverage plan excludes that bin
       with the reason
     - ``ifm/huge_window``, ``make coverage``
   * - The unit timeline placed the mask's history read at ``MaskEdge``,
       one clock later than the mask reads, which hid that the read for a
       window's first tick follows the last history write by one clock
     - low
     - The timeline gives the real read edge, and the mask checks the margin
       at elaboration
     - ``ifm/i2_framing``, ``unit/ifm_mask/mask_random``

Cascade calibration engine
--------------------------

The review of the cascade calibration engine's plan found one fault in the
chirp controller, which release 1.2 of ``imf_top`` fixes (C1), and six in the
engine. Tests of the engine are in ``dv/cpc/*.list`` and ``dv/cpc_joint/``,
named here as ``make test`` prints them.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Test
   * - C1. A run over 16 transmitters can never complete, because
       ``tx_en_o`` is the profile's ``tx_mask`` and there are 8 profiles, so
       a frame holds at most 8 single-transmitter chirps
     - high
     - A per-chirp transmitter select in word 1 of a chirp entry
       (``tx_sel``, ``tx_sel_en``)
     - ``tx_select`` and ``tx_cascade`` (``tx_en_o`` with and without the
       select against the model), the joint bench's 17-chirp frame
       (``cpc_joint/c1_joint_up``)
   * - C2. A reflector that moves during a frame turns every later window's
       phase by 4 pi d / lambda, which the solve folds into the transmitter
       phases. At 5 cm/s the target moves 37 um over 16 chirps of 46 us,
       6.8 degrees at 77 GHz
     - high
     - The frame ends with a closing window of ``ref_tx``. A run whose
       closing window differs from the first window of ``ref_tx`` by more
       than ``motion_max`` fails with the motion flag and changes nothing
     - ``cpc/c2_motion``, ``cpc/scene_faults``
   * - C3. On a down-chirp the beat frequency is negative, so every phase, the
       transmitted code included, enters the measured sum with the opposite
       sign. Codes formed as for an up-chirp double the error
     - high
     - ``RUN.tx_sign`` gives the sign with which the recorded codes are
       taken off the estimates and the codes are formed from the filtered
       phases
     - ``cpc/scene_estimation_down``, ``cpc/scene_acquisition_down``,
       ``cpc_joint/c3_joint_down``
   * - C4. A set refused for overrun shifts the NCO against the samples. The
       window goes on after a refused set and every later sample meets the
       previous set's reference. At 18 degrees per set a refusal at set 512
       of 1,024 moves the window's phase by about 9 degrees on every
       receiver, and that is folded into a_t with only the sticky overrun
       flag to show it
     - high
     - A window with a set refused before its last measured set is dropped
       whole and counted
     - ``cpc/overrun_inside``, ``cpc/overrun_after``
   * - C5. The frame record can differ from the codes the controller used. A
       ``CTRL.clear`` on the sampling edge, or a reset between
       ``frame_start_i`` and the frame's ``rx_frame_i``, leaves the engine
       recording codes the controller did not use
     - high
     - Every change of ``tx_offset_o`` lands at the edge at which the
       registered ``frame_start_i`` acts, after the controller's sample. A
       record-valid bit, cleared by reset and set by the frame start, must be
       set before a run starts
     - ``cpc/clear``, ``cpc/reset_frame_gap``, each followed by acquisition
       checked against the model
   * - C6. A transceiver that is dead for some runs must neither stop the others
       from tracking nor be held back by the step guard when it comes back
     - medium
     - A transmitter or receiver without an estimate keeps its filtered
       phase and acquired bit while the others are filtered. One that has
       never been acquired is loaded from its first estimate
     - ``cpc/c6_dead_recovered``
   * - C7. A dead transceiver that holds ``ref_rx`` leaves no receiver with an
       estimate, so faults counted from the estimates would name every
       transceiver
     - medium
     - The run fails with the reference fault, and transceiver faults come
       from the valid channels of pass 1, so the dead transceiver alone is
       named. A dead receiver elsewhere faults only itself
     - ``cpc/c7_dead_reference``

Faults found in the released blocks
-----------------------------------

These faults were found in release 1.2 after its layout. The rows give the
case that fails on the release 1.2 RTL.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Failing case
     - Severity
     - Fix
     - Test
   * - A sync edge first seen at the first or second clock of the output
       cycle after the last counted frame starts one frame more, because
       ``arm`` clears two clocks after the frame's end. The same holds for a
       trigger write, and for a frame made last by a commit that lowers
       ``FRAME_COUNT``
     - high
     - The sequencer registers the clear in the frame's last output cycle,
       so every event from the next cycle on finds ``arm`` clear. A write
       that sets ``arm`` without ``commit`` and completes at that edge keeps
       it set and starts a new count
     - ``sync_after_last_frame``, ``trigger_after_last_frame``,
       ``count_lowered_after_last_frame``, ``arm_end_sync``
   * - A sync event in the tail of a frame, after its lead end, is refused,
       but it still holds a pending commit for the three PFD cycles of its
       ageing. A commit that lowers ``FRAME_COUNT`` then lands after the
       frame's output end, ``arm`` stays set and a later sync starts a frame
       beyond the count
     - high
     - Only an event that will start a frame holds the commit. Each event in
       flight is judged by the busy state of its own PFD cycle, as its due
       edge judges it
     - ``commit_lowered_sync_tail`` (every placement of the tail sync, 62
       cases), assertion ``EventBusyKept_A``
   * - The engine's reset, falling in the setup and hold window of the
       controller's ``frame_start_o`` edge, clears ``tx_offset_o``
       asynchronously, so the controller samples a mix of old code bits and
       zeros for a whole frame
     - high
     - ``tx_offset_o``, ``rx_phase_o`` and ``corr_update_o`` come from
       flops without asynchronous reset, which change only at clock edges
       and are cleared from a two-flop synchronizer of the engine's reset
     - ``cpc/reset_offsets_active``, ``cpc/reset_offsets_frame``,
       ``cpc_joint/joint_engine_reset``, ``unit/cpc_track/cpc_track_reset``,
       the edge check of the engine benches, proof ``imf_cpc_track``
   * - The controller's reset cuts ``frame_start_o`` short, and the engine's
       record and apply, which took ``frame_start_i`` in two flops, can
       disagree about that frame
     - medium
     - ``frame_start_i`` goes into one flop, which both the record and the
       apply follow. Zero-delay simulation cannot show two flops resolving
       apart, so the tests show the single register's outcome
     - ``cpc_joint/joint_cut_strobe``, ``unit/cpc_ctrl/cpc_ctrl_random``,
       assertion ``RecordAtFrame_A``
   * - The APB property modules of all three blocks and of the commit
       proof, and the chirp register file's own assertion, require
       ``pwdata_i`` stable through the access phase of reads. A legal read
       whose write data changes stops the simulation, and the proofs that
       assume these properties leave such reads out
     - medium
     - Write data must be stable in write transfers only (AMBA APB Protocol
       Specification, "Read transfers")
     - ``read_pwdata``, ``read_pwdata_waits``, ``ifm/read_pwdata``,
       ``cpc/read_pwdata``, ``make formal``
   * - With ``sync_i`` high across the reset release, the sequencer's
       simulation check of the sync latency stops the run, because it finds
       no PFD edge before the event that the sequencer sees at the first
       clock after the release
     - low
     - The check numbers PFD edges from the reset and places such an event
       in the cycle before lead cycle 0, as the sequencer does
     - ``sync_high_reset_release``
