Verification plan
=================

The top-level testbench drives ``imf_top`` through its ports only and checks
every PFD-rate output on every PFD cycle against a transaction-level model
written from the interface specification. The model and the tests were written
without reading the RTL, so where the two disagree you decide from the
specification which one is fixed.

Testbench
---------

The bench top is ``dv/tb/imf_tb.sv``. It contains the clock and strobe
generator, a sync source, the APB driver, the output scoreboards, a cycle
watchdog and the plant models of the PLL and the delay-line beat, which feed
the monitor inputs. The file list is ``dv/tb/imf_tb.f``.

All bench inputs change at falling clock edges, so every rising edge sees
stable values. The strobe runs one clock in three, also during reset. The
bench counts its own time from reset release: clock edge 0 is the first rising
edge after release, and lead cycle 0 is the first PFD edge after it.

The APB driver takes requests from a mailbox and runs one transfer at a time.
It checks that ``pready_o`` is low in the first access clock, that register
accesses complete in the second clock, that table accesses and ``PD_SWAP``
writes complete within 12 clocks whether or not a frame runs, that
``prdata_o`` is zero outside a completing read and that ``pslverr_o`` is only
high with ``pready_o``. The model predicts PSLVERR and
the read data of every transfer, and the driver compares both.

Outputs are sampled at the falling edge after each PFD edge. At the other two
falling edges of the cycle the bench checks that no PFD-rate output has
changed. While ``rst_ni`` is low it checks the reset values of the outputs, and
from reset release until PFD cycle 8 it expects ``div_mod_o`` to hold 118.

``frame_start_o`` is a one-clock strobe. The bench expects it high at the
falling edge after a PFD edge that starts a frame's first chirp on the
outputs, and low at every other falling edge, during reset and before PFD edge
0 too. Like the other event outputs, it is compared after a PFD edge only
while a test leaves the event checks on. ``tx_offset_i`` stays zero unless a test drives it, and a test changes
it only at a falling edge, so each rising edge samples the value set at the
falling edge before it.

You select a test with ``+TEST=<name>`` and its seed with ``+SEED=<n>``. The
last line of a run is ``TEST <name> PASSED`` or ``TEST <name> FAILED (<n>
errors)``, and a failed run ends with an error so that the simulator exits
nonzero. ``+MAX_CLK=<n>`` sets the watchdog, and ``+APB_TRACE`` prints every
completed transfer with its clock and PFD cycle.

Reference model
---------------

``dv/model/imf_model_pkg.sv`` mirrors the register map: shadow and active
profiles and frame registers, the two chirp and two phase-code tables with
their staging registers and role swap at commit, the predistortion banks with
``sel`` and ``pend``, the MASH settings and the sticky flags. It marks table
entries that were never written and reports any use of one as an error.

Sequencing is modelled per chirp. At a sync event the model captures the frame
and schedules its first chirp in lead cycle P + 12 - 9. At each chirp start it
applies the bank swaps requested in earlier cycles and builds a chirp record with the clamped lengths,
the start words S and S_next, the TX mask, the phase code and the active bank.
From that record it produces, for every lead cycle, the ramp FCW, the
interpolated correction, the corrected FCW and the modulus from the MASH
recurrence with its LFSR and clamp. The event outputs of lead cycle L are
expected in output cycle L + 9, and the modulus of lead cycle L on
``div_mod_o`` during PFD cycle L + 8.

The TX mask of a chirp record is the profile's ``tx_mask``, ANDed with the
one-hot of ``tx_sel`` when the entry has ``tx_sel_en`` set. The model stores
word 1 of an entry with its reserved bits cleared, so reads of them are
compared with zero. At each PFD edge the bench hands the model the value of
``tx_offset_i`` that the edge samples, and the model keeps it when that edge
starts a frame's first chirp in the output timeline. The expected
``tx_phase_o`` of every output cycle is the record's phase code plus the held
codes, per transmitter and modulo 256. Reset clears the held codes.

The model takes the ramp as F_0 = S and F_k = sat(F_(k-1) + slope), with the
return starting from sat(F_(ramp_len-1) + slope). A write to ``PARK``,
``MASH_SEED``, ``MASH_CTRL`` or ``MOD_LIMITS`` acts from the lead cycle whose
PFD edge is at or after the completing edge, so a write that completes on a
PFD edge already acts in that cycle. The bench hands such a write to the model
before the model steps that cycle. A ``PARK`` write whose first such cycle lies
in a lead frame leaves the held FCW alone.

A bus swap request belongs to the cycle of its completing edge, and the model
takes it after it has stepped that cycle. A request in a chirp-start cycle
therefore stays pending for the next chirp without a collision. The swaps
requested from the last chirp start of a frame on are applied in the first
cycle after the frame, and a request in that cycle joins them, with the
collision flag if the profile already had one pending. A swap applied at the
start of lead cycle L toggles at the second edge of L. The model keeps the old
``sel`` and ``pend`` for a ``PD_STATUS`` read that completes before the PFD
edge of L + 1 and for a bank write that completes at or before that edge, so
both are predicted at every clock.

Arming follows the specification. With E the first PFD edge after the last
output cycle of the last counted frame, the model clears ``arm`` when it steps
the cycle of E, before it takes the sync events and bus writes of that edge,
so events get the outcome of the specification. A ``CTRL`` write that
completes at the edge that sees a rising edge of ``sync_i`` sets or clears
``arm`` before the model judges the event, and the commit of the same write
still waits, so the frame runs on the old configuration. ``CTRL`` and
``STATUS`` reads show ``arm`` and the output-busy bit as they stand after the
setup edge, two clocks before the read completes. A read that completes at E
therefore shows ``arm`` set, and reads that complete at E and E + 1 show
STATUS bit 3 set. STATUS bit 3 is compared whenever a frame has run since
reset and no frame is pending or running in the lead timeline.

A write of ``arm`` and ``commit`` sets ``arm`` when its commit applies. When
such a write finds ``arm`` set less than 6 PFD cycles before E, the
specification lets the apply come before or after the clear at E - 1. The
model applies the commit at once and keeps both outcomes. From E on it
compares neither the ``arm`` bit of CTRL nor STATUS bits 0 and 1, and the
bench hands it the data of every CTRL read. A read set up before E - 1 that
shows ``commit`` clear means an early apply. A later read that shows ``arm``
set means an apply after the clear, so the model sets ``arm`` again and counts
``FRAME_COUNT`` from there. One that shows ``commit`` still set makes the model
set ``arm`` 6 PFD cycles after the write, unless a later read shows it set
sooner. A sync event after E that finds the outcome undecided takes the early
apply, and the model prints a line saying so.

A sync while a frame is busy sets the sync-during-frame flag whether ``arm``
is set or not. A commit that is pending at the end of a lead frame applies 4
PFD cycles after that end, and so does an idle commit written less than 4
cycles after it. A sync event that a busy frame ignores does not delay that
commit. Other idle commits apply at once in the model, which is inside the
allowed 6 cycles. A test that has measured the apply clock of the first commit
hands it to the model, which then predicts every access around it exactly.

Calibration chain
~~~~~~~~~~~~~~~~~

The model closes the calibration loop from the beat samples that the bench
drives, so the modulus is checked on every PFD cycle of every calibration
test. ``dv/model/imf_mon_model_pkg.sv`` models the linearity monitor and
``dv/model/imf_cal_model_pkg.sv`` the calibration engine. The monitor model
takes each ``mon_valid_i`` strobe at the edge that samples it, with the
output-timeline record of its arrival cycle: the cycle of the previous PFD
edge for a strobe sampled at a PFD edge, otherwise the current cycle. It
applies the 12-clock rule, the eligibility and the chirp boundary, and computes
the phase and magnitude with the fixed-point CORDIC of the monitor note, stage
by stage, so both are bit-exact rather than within the accuracy bounds. The
magnitude test, the run of rejections against ``max_gap`` and the unwrap with
n x ``CAL_BEAT_NOM`` modulo 2^34 follow.

The engine model receives its inputs in clock order: register writes and
commits at their completing edge, monitor results 27 clocks after arrival,
and the chirp starts and ramp ends of the output timeline also 27 clocks late.
At the ramp end that completes a pass it reads the active bank of the model,
writes the new table to the shadow bank and posts a swap request. The status
fields and flags 4, 5 and 7 take the pass result at the same time.

The specification fixes the report of a discarded, frozen or diverged pass at
55 or 130 clocks after the ramp end, but leaves the report of an update, and
with it the swap request, anywhere from 355 to 1,030 clocks after it, plus one
clock for every bus access to a bank RAM since then. The model posts each
request with a window from 355 to 1,005 clocks, the sum of the event delay, the
drain, the division, the root, the decision, the update bound and the report
register, and 130 plus or minus two for a rollback.
At each lead chirp start the model applies the requests whose window has closed
and keeps those whose window has not opened. When the window holds the chirp
start and the chirp is of the requesting profile, the model runs two modulus
streams from that cycle, one with the swap applied and one without. The first
modulus that only one stream predicts decides which one the model keeps, and
engine inputs after that chirp start wait for the decision. Outside a frame a
request applies 4 clocks after its window closes.

The model takes ``freeze`` with the K-th ramp end, and counts a chirp only when
its output-timeline start comes after the clock of the last enable, profile
change, commit or swap of the profile, although the chirp start reaches the
engine model 27 clocks later with the monitor's delay. When a disable, a
profile change or a commit ends the engine's pass, the model compares its
clock with the report clock of the pass. A report due later is undone: the
status fields and flags 4, 5 and 7 return to their values before it, the swap
request is dropped and the shadow bank of a cut update is marked unknown. A
report already due stays. A commit applied at the end of a frame is known to
the model only to its PFD cycle, so one that lands within 12 clocks of a fixed
report clock leaves that report open too. Inside an open window the model
keeps both outcomes: status reads are not compared, and the first ``CAL_PASSES`` read
that the test hands it, or the first modulus of a chirp of the profile that
only one outcome predicts, decides which one it follows.

Reads of ``CAL_STATUS``, ``CAL_RMS``, ``CAL_MEAN`` and ``CAL_PASSES``, flags 4,
5 and 7 and STATUS bit 6 are compared with the model except from the ramp end
of a chirp of the calibrated profile until the window of its pass has closed.
``PD_STATUS`` is compared between frames, and by ``cal_sync_model`` inside
them, for every profile without an outstanding engine swap. Table reads of the
calibrated profile are compared once no engine result or swap is outstanding.
Flag 6 is compared except within 4 clocks of a monitor flag pulse.

A pass that is discarded, frozen or diverged ends at the ramp end of its K-th
chirp and an update ends when its swap applies, so the model counts the next
chirp of the profile from that clock on, while the report of the pass is still
on its way. The report only changes the busy bit of a stopped engine. K is read
when a chirp is counted at its start, so a change of K applies from the next
counted chirp, and the pass ends with the first chirp that brings its count
to K or past it. The top-level bench delays the chirp
starts and ramp ends by the same 27 clocks as the monitor results, so the
model sees them in the order of the output timeline.

Tests
-----

The list that the runner uses is ``dv/tests/main.list``. Each line holds a
test, its seed and optional plusargs, and a trailing ``xfail`` marks a listed
known issue.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it checks
   * - ``recipe``
     - Profile 0 with the recipe values (start N 118 + 0xC00000 / 2^24, slope
       0x266666, ramp 6400, idle 800, return 160, ADC window 320 + 5760), one
       entry, two loops, one frame. Every output on every cycle, FRAME_CTR,
       CHIRP_CTR, ``CTRL.arm`` clearing after FRAME_COUNT frames, and FLAGS.
   * - ``random_profiles``
     - Up to eight random profiles with up-, down- and zero-slope chirps, a
       random chirp table of up to six entries with offsets, jitter and phase
       codes, up to three loops, two or three frames, random advance, seed and
       dither. Three seeds.
   * - ``random_init``
     - A short random configuration run after a reset, meant to be started
       from a random initial state of the DUT, with full checks.
   * - ``sync_latency``
     - 1,000 frames of the shortest chirp with the sync first seen on each of
       the three clocks of a PFD cycle in turn. The bench measures the cycle of
       the first ``chirp_start_o`` after each sync on the outputs, requires 12
       every time and reports the mean and variance per edge and overall.
   * - ``sync_midframe``
     - Syncs before the first chirp and during the ramp are ignored and set the
       sync-during-frame flag, W1C clears it, and a sync while disarmed starts
       nothing and sets no flag. A sync inside a frame after ``arm`` was
       cleared sets the flag.
   * - ``frame_count``
     - FRAME_COUNT 3 with four syncs and ``arm`` written again after two frames
       runs three frames. ``arm`` still reads 1 after the last frame has ended
       in the lead timeline, a sync before its end in the output timeline sets
       the sync-during-frame flag, and ``arm`` reads 0 afterwards.
       FRAME_COUNT 0 runs until ``arm`` is cleared, the running frame finishes
       and the next sync is ignored.
   * - ``min_clamp``
     - Idle, ramp and return below their minimums are raised and set the
       configuration flag, a chirp that needs no clamp sets none, and
       ``last`` below ``first`` with zero loops runs ``first`` once and flags
       at commit.
   * - ``mod_boundary``
     - Ramps that cross an integer N below MOD_MIN and above a lowered MOD_MAX,
       FCW saturation at both ends of the range, and wider limits with dither.
       The model's clamped modulus and the range flag.
   * - ``frac_zero``
     - Integer N with zero slope and dither off. PARK written to N 121 with
       zero fraction so that it acts in lead cycle 0: ``div_mod_o`` is 121 on
       every cycle from PFD cycle 8 to the end of a frame. Then residues of an
       earlier fraction: the running sum of (modulus - N) from the first cycle
       with zero fraction stays within -3 .. 3 on every cycle. Bit-exact
       stream throughout.
   * - ``dither``
     - Dither on with a random seed, seed zero (replaced by 1), and dither
       switched off and on mid-run. Bit-exact stream. Two seeds.
   * - ``commit_midframe``
     - A new configuration committed during a frame under continuous frames.
       ``CTRL.commit`` reads 1 while pending, shadow writes and staging-word
       writes end with PSLVERR, a second commit write merges without error,
       and the next frame's first chirp runs the new profile, offset, TX mask
       and phase code. A last word written alone afterwards takes the staging
       words from before the commit. Two seeds.
   * - ``commit_sync``
     - Commit write and sync in the same clock, and sync one clock earlier.
       The frame starts on the old configuration and the commit applies at its
       end.
   * - ``arm_commit``
     - ``arm`` and ``commit`` in one write after reset: the commit applies and
       ``arm`` is set.
   * - ``arm_before_commit``
     - ``arm`` before any commit is refused with the configuration flag, and a
       sync starts nothing.
   * - ``pcode``
     - All 256 phase codes random, 16 entries with random codes on the
       shortest legal chirp and on clamped profiles, three loops. Each chirp's
       words on the exact cycle. Two seeds.
   * - ``apb_random``
     - Reset values, then 3,000 random transfers over registers, profiles,
       tables, predistortion banks, swap requests and unmapped words, with
       random strobes. PSLVERR and read data against the model, IRQ from the
       configuration flag and its W1C, and shadow writes while a commit is
       pending. Two seeds.
   * - ``reset_midframe``
     - Reset asserted between clock edges during a frame, once during a table
       read and once during a register write. Outputs during reset, an access
       in the first clock after release, reset values, then a full frame.
   * - ``pd_banks``
     - Bring-up of both banks of two profiles while disarmed, with a write to
       the active bank refused and each swap applied outside a frame. Frames
       with predistortion and a random advance, bit-exact. Two swap requests
       inside one chirp set the collision flag, and writes to the pending and
       the active bank end with PSLVERR. Banks and swaps of a profile owned by
       calibration end with PSLVERR. Two seeds.
   * - ``pd_swap_start``
     - A swap request that completes in a chirp-start cycle stays pending
       until the following chirp.
   * - ``write_timing``
     - PARK, MASH_SEED, MASH_CTRL and MOD_LIMITS written so that each write
       completes on each of the three clocks of a PFD cycle, checked by the
       modulus stream. PARK written on the edges around the first and last
       lead cycle of a frame, where a write whose first cycle is in the frame
       is ignored and one whose first cycle follows it sets the held FCW.
   * - ``commit_window``
     - CTRL.commit polled after an idle commit, after a commit pending at the
       end of a frame, and after an idle commit written one cycle after a lead
       frame ended. It reads 1 until 4 PFD cycles after the frame end and 0
       from 6 cycles after the commit write or the frame end.
   * - ``arm_apply``
     - After reset, the first commit written on a PFD edge and CTRL read at
       each of 24 clocks after it give the apply clock. ``arm`` written alone
       at each of those clocks is refused with the configuration flag up to
       and including the apply clock and accepted after it.
   * - ``loops_max``
     - One frame of 65,535 loops of the shortest chirp (136 PFD cycles each,
       about 26.7 million clocks). ``+LOOPS=<n>`` shortens it. CHIRP_CTR at the
       end.

Transmitter select and phase corrections
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/tx.list`` holds the tests of the transmitter select and the phase
corrections. Besides the scoreboards, each test records what the outputs
showed for every chirp (the OR of ``tx_en_o`` over the chirp and
``tx_phase_o`` at its start) and the clock of every high ``frame_start_o``,
and compares them with values it computes from its own table, apart from the
model.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it checks
   * - ``tx_offset_frames``
     - 14 frames of three entries and two loops of the shortest chirp with
       random phase codes. Around the PFD edge F of each frame's first chirp
       start, ``tx_offset_i`` changes in turn only at the edge before F, only
       at F, only at the edge after F, at every clock from F - 6 to F + 6, 20
       clocks before F and then every 37 clocks through the frame, and at every
       clock. Every chirp of the frame carries the value sampled at F, the
       strobe comes once at F, and ``tx_phase_o`` keeps the corrected word
       after the frame. A reset with codes held and one more frame follow. Two
       seeds.
   * - ``tx_select``
     - Four profiles with the masks 0xA5C3, 0xFFFF, 0 and 0x5A3C and 26
       entries: each transmitter selected on the first profile, selects with
       ``tx_sel_en`` clear, selects on the other profiles, and word 1 written
       with reserved bits set. Word 1 of every entry reads back with them
       zero, and two loops give each chirp's ``tx_en_o``, 11 chirps without a
       transmitter among them.
   * - ``tx_cascade``
     - Sixteen entries of one profile with ``tx_sel`` 0 to 15 and a 17th that
       selects transmitter 0 again, three loops, three frames, the first with
       zero corrections and the others with random ones. Each chirp enables
       its transmitter alone, each frame enables all 16, and every phase word
       carries its frame's corrections. Two seeds.
   * - ``random_regress``
     - Seed 11, and seed 12 in the closed loop, with ``+RAND_TX``. Word 1 of
       every entry written draws ``tx_sel``, ``tx_sel_en`` and now and then
       reserved bits, and a generator of its own changes ``tx_offset_i`` at
       random clocks, sometimes on every clock for a while. The run fails
       unless it wrote a select, changed the codes and took a sample. Without
       the plusarg a seed draws the same stimulus as before.

APB reads
~~~~~~~~~

``dv/tests/bus.list`` holds reads whose ``pwdata_i`` changes after the setup
clock. A read transfer carries no write data (AMBA APB Protocol
Specification, "Read transfers"), so the read data must not depend on it. A
test puts the words into ``apb_read_pwdata``, and the driver takes one per
clock from the setup clock and keeps the last. The strobes stay low in every
read, as APB4 requires. Each read is compared with the model and with the
value that the register map gives.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it checks
   * - ``read_pwdata``
     - ``ID`` read with 0x12345678 in the setup clock and 0x9ABCDEF0 in the
       access phase, then eight rounds with random words: ``ID``,
       ``CAL_CONV_THR`` after a write with reserved bits set, word 0 of a
       random chirp entry after the whole entry was written, and a word of
       predistortion bank 1, the shadow bank after reset, read back
       sign-extended. The table reads take wait states, through which the
       access word is held. Two seeds.
   * - ``read_pwdata_waits``
     - The same reads with a new word on every clock of the access phase,
       through the wait states of the table reads.

Sync events at frame and reset boundaries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/sync.list`` holds the tests of events at the end of the last
counted frame and of ``sync_i`` held high across the reset release. Every case
of the first three and of ``arm_read_after_last_frame`` starts from a reset
and a commit of one entry of the shortest chirp (136 PFD cycles) with one
loop. A first event in cycle P then gives its first chirp start in cycle P +
12 and ends its last return with cycle P + 147. Besides the scoreboards, each
case of the first three reads ``FRAME_CTR``, ``CTRL`` and ``FLAGS`` and
compares them, the first chirp start and the count of ``frame_start_o``
strobes with values that the test counts itself.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it checks
   * - ``sync_after_last_frame``
     - FRAME_COUNT 1 with the pin source. A second rising edge of ``sync_i``
       first seen at the last clock of cycle P + 147 sets the
       sync-during-frame flag and starts nothing. One first seen at each of
       the three clocks of cycle P + 148 starts no frame and sets no flag.
       ``FRAME_CTR`` reads 1 and ``arm`` reads 0 afterwards.
   * - ``trigger_after_last_frame``
     - FRAME_COUNT 2 with the trigger source, two frames by trigger writes,
       then a ``CTRL`` write that completes at each of the three clocks of
       cycle P + 148 of the second frame. With trigger alone (0xA) nothing
       starts and no flag is set. With ``arm`` and trigger (0xB) the write
       sets ``arm`` and starts a new count of two, so the frame runs in
       cycle P + 160, ``arm`` still reads 1 after it, and it clears after one
       more triggered frame.
   * - ``count_lowered_after_last_frame``
     - FRAME_COUNT 0, then n frames (n = 1, 2, 3) and a commit of FRAME_COUNT
       n written with ``arm`` set in the n-th frame while it runs in the lead
       timeline. That frame is the last. A sync first seen at clock n - 1 of
       cycle P + 148 starts nothing and sets no flag, and ``arm`` reads 0.
   * - ``sync_high_reset_release``
     - ``sync_i`` high during reset and for 20 clocks after the release, with
       the release placed so that the first clock after it is each of the
       three clocks of a PFD cycle. Nothing starts, no flag is set and
       ``FRAME_CTR`` reads 0, and the design's own checks must stay silent.
       The three releases are repeated with a write of ``commit`` and ``arm``
       that completes at the third clock after the release. ``arm`` then
       reads 1 while nothing starts, and a later rising edge starts a frame on
       time. Entry 0 of both chirp and both phase-code tables is written
       before each reset, so that the fetch of that early commit reads known
       words in four-state simulation.
   * - ``arm_read_after_last_frame``
     - FRAME_COUNT 1 and 2, with the trigger and with the pin source. With E
       the first PFD edge after the last output cycle of the last counted
       frame, each frame run takes one read of ``CTRL`` or ``STATUS`` whose
       setup edge s is one of the clocks E - 4 to E + 1, taken from the pins.
       Every read completes at s + 2, ``arm`` reads 1 up to s = E - 2 and 0
       from s = E - 1, and ``STATUS`` reads 0x28 at s = E - 1. Every read is
       also compared with the model, STATUS bits 0 and 3 included. The test
       prints how many reads break the specification's clock and how many the
       model mispredicts.

Commit and sync at the end of a frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/commit.list`` holds the tests of a commit that lowers
``FRAME_COUNT`` and of sync events near the end of the last counted frame. Each
case starts from reset and runs one or two frames of two chirps on random
profiles. In these tests L is the last lead cycle of the last frame, so its
last output cycle is L + 9. The test computes L from the lengths it wrote and
fails if the model ends the frame elsewhere. Besides the scoreboards, each case
checks the pins and registers against values that the test derives from its
own configuration:

* a CTRL read completing at edge 2 of L + 9 shows ``arm`` 1 and ``commit``
  0, and one completing at edge 0 of L + 11 shows ``arm`` 0. With read data
  taken after the setup edge, these show the state after edge 0 of L + 9 and
  after the output end,
* the sync-during-frame flag is set exactly when a sync came in the frame's
  tail,
* FRAME_CTR and the number of ``frame_start_o`` pulses equal the frames run,
  and no ``chirp_start_o`` follows the output end,
* STATUS reads disarmed at the end, and FLAGS equal the model's.

Each test prints every case with what it saw, and the cases that failed.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it checks
   * - ``commit_lowered_sync_tail``
     - ``FRAME_COUNT`` 3 lowered to 1 in the first frame, and 0 lowered to 2
       in the second, by a CTRL write of ``commit`` and ``arm`` 20 cycles
       after the frame's sync. A sync first seen at each of the three edges
       of each cycle from L to L + 9, and once no tail sync, 62 cases. A
       later sync in L + 20 must start nothing.
   * - ``arm_end_sync``
     - ``FRAME_COUNT`` 1 or 2 set before ``arm``, or lowered in the last frame
       as above, and a sync first seen at edge 0, 1 or 2 of L + 10, the first
       output cycle after the frame, 12 cases. The sync must start nothing and
       set no flag.

Arm writes at the end of the last counted frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/arm_end.list`` holds the tests of ``CTRL`` writes that meet the
``arm`` clear after the last counted frame. Every case starts from a reset
and a commit of the one-chirp frame of ``sync.list`` with ``FRAME_COUNT`` 1,
and E is the first PFD edge after the frame's last output cycle. Each case
checks the first chirp start, ``CTRL.arm`` during and after a frame, the
sync-during-frame flag and ``FRAME_CTR`` against the specification, and
prints the model's prediction beside them.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it checks
   * - ``arm_end_trigger_edges``
     - Trigger source. A write of 0xB (``arm`` and ``trigger``) or 0xA
       (``trigger`` alone) completing at E - 1, E, E + 1 or E + 2, 8 cases.
       At E - 1 both meet the busy frame and set the flag. From E on, 0xB
       starts a frame 12 cycles after its cycle as the first of a new count,
       and 0xA starts nothing.
   * - ``arm_end_pin_write``
     - Pin source. A rising edge of ``sync_i`` first seen at E, with a write
       of ``arm`` completing at E, which starts a frame of a new count, or at
       E + 1, which starts nothing and arms a new count that a later edge
       uses.
   * - ``arm_end_commit_apply``
     - Pin source. A write of ``arm`` and ``commit`` (0x5) completing at each
       clock from E - 21 to E - 1, and once in the frame's lead timeline. The
       apply clock is found with one ``CTRL`` read per run, as in
       ``arm_apply`` (161 runs). A write 18 clocks or more before E must apply
       before E - 1. An apply before E leaves ``arm`` 0 after the frame and a
       later sync starts nothing. An apply after E leaves ``arm`` 1, and a
       later sync starts one frame, after which ``arm`` reads 0 and
       ``FRAME_CTR`` 2.

Known issues
------------

No test of ``main.list`` is listed as a known issue. The PD_SWAP latency
became a table-like 12-clock bound in the specification, the timed register
writes were settled as "at or after" the completing edge, and a swap
requested in a chirp-start cycle now waits for the following chirp, so
``apb_random``, ``pd_banks``, ``write_timing`` and ``pd_swap_start`` pass.

No test of ``commit.list``, ``sync.list`` or ``arm_end.list`` is listed as a
known issue.

What the bench does not check
-----------------------------

Calibration status reads within a pass-end window are not compared, and the
``cov_tests.svh`` calibration tests switch the modulus check off. An idle commit applies within 6 PFD cycles
of its write at a clock that the specification leaves open, so outside
``arm_apply`` the model applies it at once and does not compare reads of CTRL,
STATUS, ACTIVE and the tables within 40 clocks of a commit write or within 8
cycles after a frame that ended with a commit pending. The tests send no sync
in that window, so a frame started by a sync during the fetch of an idle
commit is not checked. STATUS bits 1, 2 and 6 and the counters are compared
only between frames, and bit 3 also from the end of a frame in the lead
timeline. After an arm-and-commit write less than 6 PFD cycles before the arm
clear, the model does not know the apply clock and takes the outcome from the
next CTRL read, so ``arm`` is not compared until that read. A sync event
after a late apply and before that read is judged as if the commit had
applied early, and no test places one there.

The specification bounds a commit that waits for the end of a frame only
through ``FRAME_COUNT``. A commit that lowers the count must apply while its
frame is still busy in the output timeline, which ends 9 cycles after the lead
end. ``commit_window`` requires it within 6 PFD cycles of the frame end, like
an idle commit, which is the bench's reading, and
``commit_lowered_sync_tail`` within 8 cycles. ``commit_window`` polls CTRL
every 4 to 5 clocks, so both its bounds are checked only at the clocks of
those reads. A commit that lowers ``FRAME_COUNT`` to or below the frames
already run is stimulated by ``commit_count_lower``,
``count_lowered_after_last_frame``, the tests of ``commit.list`` and the
random regression. A write
that sets ``arm`` and completes at the first edge after the last counted frame
is stimulated only by ``trigger_after_last_frame`` and the tests of
``arm_end.list``.
``arm_apply`` relies on the apply clock of the first commit being the same in
every run after reset, which it measures but does not prove.

No covergroup samples the transmitter select or the phase corrections, so
``make coverage`` has no bins for them.

Random regression
-----------------

``dv/tests/rand.list`` runs ``random_regress`` on eleven seeds. A run mixes the
bus traffic of a working system with long frames of short chirps, and the
scoreboards compare every output on every PFD cycle with the model, as in the
other tests. It brings the design up, runs 128 frames, and resets it three
times in mid-traffic. Each reset cuts off a transfer, the next access starts
in the first clock after release, and a new bring-up follows.

A bring-up writes all eight profiles, all 256 entries of both chirp tables and
both phase-code tables, and both banks of every profile, so every entry a
frame can use is known to the model. The run then draws from:

* frame ranges of 1 to 256 entries with up to 3 loops (at most 400 chirps per
  frame), FRAME_COUNT 0 to 4, and profiles near the minimum lengths, one in
  eight below them, with up-, down- and zero-slope chirps, a random return
  step now and then, predistortion on about half of the profiles and a random
  advance,
* shadow writes of profiles, entries, phase codes and frame registers, and
  commits between frames and during frames, some with ``arm`` in the same
  write,
* sync edges on each clock of the PFD cycle, between frames, during frames and
  while disarmed, and trigger writes that select the trigger source in the
  same write,
* ``arm`` and disarm writes,
* PARK, MASH_SEED and MASH_CTRL writes completing on each clock of the PFD
  cycle,
* bus swap requests of one or two profiles, and bank writes and reads, mostly
  to the shadow bank,
* calibration episodes on a random profile, enabled, frozen and released,
  moved to another profile, and disabled,
* reads over the register map, and accesses that must end with PSLVERR:
  unmapped words, read-only registers, table writes with partial strobes,
  shadow writes while a commit is pending, writes to an active bank and banks
  and swaps of the calibrated profile.

Seeds 1 to 5 keep the engine from writing a table, so that the model is
exact without the modulus to tell when an engine swap applied. An episode
either runs frozen with the beat on, where the monitor and the engine measure
and report every pass, or runs without the beat, where every pass is discarded
and ``freeze`` is toggled at random. The calibrated profile has ``pd_en`` clear
in both copies. Seeds 6 to 10 and 24 run with ``+RAND_CAL_LOOP``, the closed loop: the
engine learns with the beat on, mostly unfrozen, on a profile with ``pd_en``
set, and the model predicts each table it writes and each swap.
``rand_cal_candidate()`` in ``dv/tests/rand_tests.svh`` chooses the profile.
``CAL_MIN_SAMPLES`` stays above 0, where the design updates after an empty pass
(``cal_empty`` of the engine bench). In the closed loop disables, freeze
toggles, profile changes and commits in frames fall at any point of a pass,
its report or its update. Each disable and profile change is followed by a
``CAL_PASSES`` read, which tells the model whether an update that it cut had
reported, and so does the next step after a commit that left that open. An
idle commit waits while a pass result or an engine swap is outstanding. The
run fails if the model saw no engine update, or if the closed loop made no
profile change, no commit in a frame, and no disable, freeze toggle or profile
change while a pass result was outstanding.

Some reads are masked by the model. The test checks them against what the
specification allows:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Read
     - Check
   * - PD_STATUS
     - equal to the model's ``sel`` and ``pend`` at the clock the read
       completes, on every profile without an outstanding engine swap, also
       during frames. After each
       episode the test waits until the engine is quiet and compares every
       profile
   * - STATUS ``arm`` and waiting bits
     - equal to the model except within 40 clocks of a commit write that sets
       ``arm``, which is set when the commit applies, at a clock the
       specification leaves open
   * - FRAME_CTR, CHIRP_CTR
     - equal to the model during frames, when no chirp starts in the output
       timeline within 4 cycles of the read
   * - FLAGS during frames
     - every flag that the model had set 30 or more cycles before the read
       reads 1
   * - ``irq_o``
     - the OR of FLAGS and IRQ_EN between frames, after random W1C writes

The run prints how many of each kind of stimulus and check it made, and fails
if any of these was never exercised: idle and in-frame commits, ``arm`` with
commit, syncs on each of the three edges, syncs during a frame, triggers, idle
and in-frame swaps, bank bursts, PARK writes between and during frames,
the three resets and the accesses after them, calibration episodes with and
without the beat and frozen ones (the closed loop needs only the first),
disables, freeze toggled both ways, PSLVERR of each kind listed above except the swap of the
calibrated profile, and the PD_STATUS, counter, flag and ``irq_o`` checks.

.. list-table::
   :header-rows: 1

   * - Seed
     - Frames
     - Chirps
     - Clocks
     - Engine updates
     - Reports cut
     - Run time
   * - 1
     - 128
     - 10,093
     - 7.8 million
     - 0
     - 2
     - 37 s
   * - 2
     - 128
     - 15,371
     - 11.0 million
     - 0
     - 3
     - 57 s
   * - 3
     - 128
     - 12,527
     - 9.1 million
     - 0
     - 2
     - 41 s
   * - 4
     - 128
     - 18,537
     - 13.0 million
     - 0
     - 3
     - 62 s
   * - 5
     - 128
     - 12,550
     - 9.2 million
     - 0
     - 1
     - 47 s
   * - 6
     - 128
     - 15,978
     - 11.4 million
     - 16
     - 1
     - 44 s
   * - 7
     - 128
     - 13,382
     - 9.9 million
     - 15
     - 0
     - 44 s
   * - 8
     - 128
     - 16,236
     - 11.6 million
     - 10
     - 0
     - 55 s
   * - 9
     - 128
     - 15,629
     - 11.0 million
     - 23
     - 0
     - 54 s
   * - 10
     - 128
     - 12,993
     - 9.4 million
     - 14
     - 0
     - 42 s
   * - 24
     - 128
     - 12,287
     - 9.1 million
     - 14
     - 3
     - 39 s

The figures come from the runner on the regression seeds alone, with two
simulations at a time. A report is cut when a disable, profile change or commit
comes before its clock. Seeds 4, 5 and 24 each left one report open, which a
``CAL_PASSES`` read settled.

Where the model cannot follow the design, or the specification leaves the
outcome open, the stimulus stays away:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Restriction
     - Reason
   * - No sync within 60 clocks of a commit write that finds no frame, and no
       commit while a sync waits for its first lead cycle
     - an idle commit applies at a clock that the specification leaves open,
       and the model applies it at once
   * - Shadow writes, CTRL reads and FLAGS reads and clears wait 48 clocks
       after a commit write, and stay 10 cycles clear of the end of a frame
       with a commit pending
     - the same
   * - Pin syncs only with ``sync_src`` 0
     - the bench hands every rising edge of ``sync_i`` to the model as a sync
       event
   * - On seeds 1 to 5 the engine never writes a table (frozen with the
       beat, or no beat)
     - with ``pd_en`` clear the modulus cannot tell at which chirp an engine
       swap applied, and the model then guesses one of the two
   * - ``CAL_MIN_SAMPLES`` at least 1
     - kept from the time when an empty pass with a minimum of zero updated
       the table. The engine bench now covers that case (``cal_empty``), and
       the restriction has not been lifted here
   * - With calibration on, no idle commit while a pass result or engine
       swap is outstanding
     - an idle commit applies at a clock that the specification leaves open
       within 6 PFD cycles, and the model applies it at once, so it cannot
       place the commit against a report clock

The closed-loop seeds first failed on the modulus after engine updates. The
model had binned a monitor sample after the ramp end event of its own clock, so
a sample whose strobe was sampled at the PFD edge after the last ramp cycle
was left out of the pass that ended there. The specification places that
sample in the last ramp cycle, and the design bins it, so the model was
changed. With the sample in the pass, seed 7 next met a commit after a
divergence, which restarted the design's engine, and seed 6 a disable during
an update, which the design obeys by writing part of the shadow bank and
requesting no swap. Both were kept out of the stimulus until the
specification fixed the outcome of a pass that ends early. Letting them in
then found that the restart of a stopped engine had never been fixed in the
RTL, which it now is. Seed 6 with freeze toggles and seeds 10 and 24 without
them met a modulus one off the model's, 126 against 125 on seed 6. The model
had counted a chirp that started just before an enable or a profile change,
because the chirp start reached the engine model with the monitor's delay of
27 clocks, and so ended the pass a chirp early. The design was right, and
the model now counts by the output-timeline clock of the chirp start.

The regression found four faults, which are now fixed. Each is kept as a
directed test of ``rand.list``, with its case as it was found. The random
traffic now covers the windows of ``sync_arm_window``, ``commit_count_lower``
and ``swap_near_start``:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Case
   * - ``sync_arm_window``
     - A sync while disarmed, then a write of 1 to ``arm`` that completes 2 to
       11 clocks after the clock that first sees the sync, on each edge of the
       PFD cycle. The specification ignores the sync. The design starts a
       frame 12 cycles after the sync when the write completes at or before
       the PFD edge of cycle P + 3, the frame's first lead cycle (21 of 30
       cases). A disarm write in the same window after a sync while armed
       drops the frame, which the specification runs because the frame is
       busy from its sync event (21 of 30 cases).
   * - ``commit_count_lower``
     - FRAME_COUNT 0, four frames, then FRAME_COUNT 1 (and 3) committed during
       the fourth frame with a CTRL write of commit and ``arm`` 1. The
       specification makes the running frame the last, so ``arm`` reads 0
       after it. The design keeps ``arm`` set and starts a fifth frame on the
       next sync.
   * - ``swap_near_start``
     - PD_SWAP requests of profile 0 during a frame, completing from 2 clocks
       before to 9 clocks after the PFD edge of a chirp-start cycle L, alone
       and with an earlier request of the profile pending. The specification
       applies a pending swap at L and makes a request that completes in L
       wait for the following chirp, so every request after the edge of L
       leaves ``pend`` set. In the design a request that completes from the
       edge of L up to 5 clocks later while a swap is pending merges with it,
       and the requested swap is lost (9 of 24 cases). Requests from the edge
       of L + 2 on wait as specified. A bank write of the profile that completed at the
       second clock of L + 2 was refused as if the swap had not applied.
   * - ``cal_cut_sweep``
     - The short profile in closed loop with K 1. ``CAL_CTRL`` enables at each
       clock from 6 before to 6 after an output chirp start of the profile,
       and at 30 before and after, where the model once counted the chirp.
       Freeze and unfreeze writes around the K-th ramp end and from 110 to
       140 clocks after it. Disables and profile changes of a learning, a
       frozen and a discarding engine at 24 clocks from 20 to 1,100 after
       the ramp end, each side of the report clocks 55, 130 and 355. The
       model predicts every outcome, or takes the one that ``CAL_PASSES``
       shows inside the open window of an update, and the modulus, the
       banks and the status are checked after each write. It fails unless
       reports were cut and outcomes left open and settled. A model one
       clock off in the chirp start or the discard report clock fails it

Calibration and monitor
-----------------------

The plant models stand in for the PLL and the delay line. The PLL model is a
discrete-time third-order loop updated once per PFD cycle. The divider counts
the modulus, and a two-pole loop filter with finite DC gain drives a quadratic
VCO from 19.0 to 20.25 GHz whose gain falls 2:1 across the band. The loop gain
is 1 MHz at the band centre, and the finite DC gain makes the ramp lag follow
the VCO gain. The beat model takes the RF phase difference across a 2.5 ns
delay line at half of full scale with 3 LSB of noise, and presents a sample
every 12 clocks after an 8-clock ADC latency. You get the firmware settings
from the beat model's functions.

The PLL model steps its RF at each PFD edge, so the RF is a staircase, and
what a sample reads depends on its sampling phase, the clocks from a PFD
edge to its sampling edge. At phases 0 and 2 the 1.2-clock window of the
delay line lies on one level. At phase 1 it reaches 0.2 clock back across
the step, and the sample reads a sixth of a step, 62.5 kHz on the recipe,
low. ``imf_beat_model.mon_latency_at()`` takes the mean level in the window
and the PFD cycle of the clock in which the sample is presented, and rounds
the delay between them to sixteenths of a PFD cycle. ``cal_start_frame``
starts the beat at phase 2 unless a test sets another, and the bench checks
that every sample reaches the monitor at that phase. Phase 2 is the default
because its result does not depend on whether a sample whose ``mon_valid_i``
is sampled at a PFD edge counts in the cycle before or after that edge. The
design counts it in the cycle before: from the same start, a run at phase 0
gives exactly the figures of a run at phase 2.

.. list-table::
   :header-rows: 1

   * - Setting or figure
     - Value
     - Measured by
   * - MON_LATENCY at sampling phases 0, 1 and 2
     - 3 + 0/16, 4 + 13/16 and 3 + 0/16 (plant delay 3, 3.1667 and 3 PFD
       cycles)
     - ``imf_beat_model.mon_latency_at()``
   * - CAL_SCALE
     - 2560 (10.0 table LSB per phase LSB)
     - ``imf_beat_model.cal_scale()``
   * - CAL_BEAT_NOM for the recipe
     - 16106125 (245.76 phase LSB per PFD cycle)
     - ``imf_beat_model.beat_nom()``
   * - Uncorrected RF error over the ADC window
     - 7956.6 kHz rms, mean -7943.3 kHz
     - ``make test``, ``cal_linearity``
   * - RF error of chirp 31, after three updates
     - 53.5 kHz rms (target below 100 kHz)
     - ``make test``, ``cal_linearity``
   * - RF error per block of 8 chirps after updates 1 to 4
     - 53.4, 53.6, 53.1 and 53.2 kHz rms, mean 2.4, 6.3, 6.0 and 5.6 kHz
     - ``make test``, ``cal_linearity``
   * - Worst block after the third update, 72 chirps
     - 53.9 kHz rms (blocks 3 to 8, limit 100 kHz)
     - ``make test``, ``cal_linearity_hold``
   * - Chirps at which the updates apply
     - 8, 16, 24 and 32
     - ``make test``, ``cal_linearity``
   * - Table after one pass against the prediction from the plant
     - worst 112 LSB of about 50,000 (limit 2 % plus 150 LSB)
     - ``make test``, ``cal_advance``
   * - RF error over ramp cycles 0 to 319 after one update, advance 24 and
       advance 0
     - 656.6 kHz and 2171.4 kHz rms
     - ``make test``, ``cal_advance``
   * - Mean RF error per block of 4 chirps after updates 3 to 6, with a
       +305.2 kHz table
     - 3.5, -0.5, 0.8 and 3.1 kHz (limit 24.5 kHz)
     - ``make test``, ``cal_zero_ref``
   * - CAL_MEAN change for CAL_BEAT_NOM 1/512 high
     - -1.953 LSB, predicted -1.920 LSB
     - ``make test``, ``cal_beat_nom_mismatch``
   * - Learned RF slope error for CAL_BEAT_NOM 1/512 high
     - 732.2 Hz per cycle, predicted 732.4 Hz per cycle
     - ``make test``, ``cal_beat_nom_mismatch``
   * - Mean RF error of chirps 24 to 31, after the third update, at sampling
       phases 0, 1 and 2
     - 6.0, -4.4 and 11.2 kHz, predicted 0, -7.8 and 0 kHz (limits 24.4,
       32.0 and 23.8 kHz)
     - ``make test``, ``cal_latency_phase``
   * - The same at phase 1 with MON_LATENCY 3 + 0/16
     - 66.8 kHz, predicted 62.5 kHz (limit 23.7 kHz), 85.2 kHz rms
     - ``make test``, ``cal_latency_phase``
   * - Monitor slope error against the reference, worst
     - 352, 371 and 407 of 1537 (2^-8 phase LSB)
     - ``make test``, ``mon_cases`` and ``mon_random`` seeds 1 and 2
   * - CORDIC phase error, worst per band 512, 1024, 2048, 8192 and 32768
       and up
     - 0.99, 0.97, 0.95, 1.05 and 0.96 LSB (limit 3)
     - ``make test``, ``cordic``
   * - MASH spectrum slope, f_pfd/2000 to f_pfd/20
     - 60.17 dB/decade, worst deviation 0.86 dB (limit 3 dB)
     - ``make test``, ``periodogram.py`` on the ``imf_mash_tb`` stream

The linearity target is met. The error falls to the plant's floor of about
53 kHz rms with the first update and stays there. ``cal_advance`` and
``cal_zero_ref`` take their expected values from the rules of the
specification applied to the plant's error as the bench measures it, never
from the design.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``imf_mash_tb``
     - bit-exact modulus and range flag on every clock for 300,000 random lead
       cycles, the clamp with narrow and inverted limits, constant N for a zero
       fraction without dither, the exact mean with and without dither over
       2^20 samples, the CW case at N = 119 with the first accumulator at
       0xFFFFFF, 0xFFFFFE and 0xFFFFF0
   * - ``cordic``
     - 100,000 vectors against ``atan2``, magnitude within 1 LSB, every stage
       against the floating-point model within the stated bounds, latency
   * - ``mon_cases``
     - ``imf_mon`` against a reference of the specification: rejection below
       ``min_mag``, a beat through the origin at 8192 phase LSB per cycle with
       four and eight rejections in a row, gaps beyond ``max_gap``, wraps in
       both directions, zero and negative advance, the 12-clock spacing flag,
       eligibility and latency
   * - ``mon_random``
     - 60 chirps with random advance, deviation, gaps, ``max_gap``, latency
       and sample spacing
   * - ``cal_linearity``
     - recipe on the plant with K 8 and mu 4, uncorrected error above 2 MHz
       and chirp 31 below 100 kHz rms, with the figures of each block of
       chirps that ran on one table and the chirp at which each swap applies
   * - ``cal_linearity_hold``
     - the same over 72 chirps, every block after the third update and each
       of its chirps below 100 kHz rms, so that a drifting update is caught
   * - ``cal_bringup``
     - both banks of every profile loaded while disarmed, each swap shown by a
       PD_STATUS read started 4 clocks after the PD_SWAP write
   * - ``cal_apb_swap_update``
     - PSLVERR for bus swaps and shadow-bank writes of the calibrated profile,
       also during each end-of-pass work, one swap per engine update, no
       collision flag
   * - ``cal_diverge``
     - wrong-sign CAL_SCALE, diverged flag, stop, and the table active before
       the last update active again
   * - ``cal_freeze``
     - frozen passes report, do not swap and clear previous-valid. The test
       lets the last learning pass's swap apply before it freezes, since that
       swap follows the CAL_PASSES count by up to 900 clocks and a chirp start
   * - ``cal_freeze_worse``
     - a pass above twice the frozen pass's rms updates without divergence
   * - ``cal_los``
     - passes with every vector below ``min_mag`` are discarded, with
       CAL_RMS, CAL_MEAN, previous-valid and the table unchanged
   * - ``cal_disable_mid``, ``cal_commit_mid``
     - a pass ended by disable or commit gives no result and no swap
   * - ``cal_reset_mid``
     - reset during the end-of-pass work returns every calibration register
       to reset, no assertion fires, and calibration works again
   * - ``cal_retarget``
     - after convergence on profile 0, the first pass of profile 1 updates
       without divergence although its rms is above twice profile 0's, and
       profile 0 is released
   * - ``cal_advance``
     - every node after one pass with K 1 and mu 1 against a prediction from
       the captured plant error with the block-mean reference, the
       interpolation weights and the five-node smoothing, at the sample phase
       that fits best. The ends must differ from binning by the advanced
       position, and the ramp start after one update with advance 24 must be
       below half the error with advance 0
   * - ``cal_zero_ref``
     - a +305.2 kHz table with K 4 and mu 3 is learned away: the mean error
       of every block of 4 chirps after the third update stays within a limit
       built from the idle error, the I/Q noise of the reference, the floors
       of e_s and the ramp's noise floor, stated in the test
   * - ``cal_beat_nom_mismatch``
     - CAL_MEAN change and learned slope for a known CAL_BEAT_NOM error
   * - ``cal_latency_phase``
     - the linearity setup from a zero table at sampling phases 0, 1 and 2
       with the MON_LATENCY of ``mon_latency_at()``: the mean error of the
       block after the third update stays within a limit around zero built
       like ``cal_zero_ref``'s, plus the residual of the fraction's
       sixteenths. Phase 1 again with the fraction 0 and 3 whole cycles must
       show the predicted 62.5 kHz within the limit and lie outside the limit
       around zero

Second PLL plant
----------------

The PLL model has a second loop filter, selected by its ``LoopType``
parameter, by ``+PLL_LOOP_TYPE=2`` or by ``use_loop_type(2)`` followed by a
reset. Type 1, the default, is the loop described above. Type 2 is an
integrating filter: a proportional path and an integrator, with its zero at a
quarter of the loop gain, followed by one pole at four times the loop gain,
for a phase margin of about 60 degrees at the band centre. The loop is still
of third order, with the same 1 MHz loop gain at the band centre and the same
VCO curve, so the loop gain changes 2:1 across the band. The integrator
removes the ramp lag that the type 1 loop shows.

``cal_linearity_type2`` in ``dv/tests/plant.list`` runs ``cal_linearity`` on
it against the same target. It also splits the error of the first 8 chirps,
which run on the loaded table, into the mean over the chirps at each ramp
cycle and the spread around that mean. The mean still holds an eighth of the
spread's power, which the estimate of the repeated part removes.

.. list-table::
   :header-rows: 1

   * - Figure, type 2 loop
     - Value
     - Measured by
   * - Uncorrected RF error over the ADC window (target above 2 MHz)
     - 1957.9 kHz rms, mean -31.0 kHz
     - ``make test``, ``cal_linearity_type2``
   * - RF error of chirp 31, after three updates (target below 100 kHz)
     - 1946.1 kHz rms
     - ``make test``, ``cal_linearity_type2``
   * - RF error per block of 8 chirps after updates 0 to 4
     - 1953.2, 1971.1, 1959.4, 1956.1 and 1957.4 kHz rms (the last block 4
       chirps)
     - ``make test``, ``cal_linearity_type2``
   * - Uncorrected error split, chirps 0 to 7
     - mean by ramp cycle 707.7 kHz rms, spread around it 1820.5 kHz rms,
       repeated part about 165 kHz rms
     - ``make test``, ``cal_linearity_type2``

The type 2 loop misses both limits, and ``cal_linearity_type2`` is listed as a
known issue. Almost all of its error changes from chirp to chirp. It is the
modulator's quantization noise, which the type 2 loop passes to the RF because
its response above the pole falls at only 40 dB per decade, while the
modulator's frequency noise rises at 60 dB per decade. Predistortion cannot
remove it, so the updates leave the error where it was. The repeated part, of
about 165 kHz, is the part a table could correct.

Calibration engine model and unit bench
---------------------------------------

``dv/model/imf_cal_model_pkg.sv`` holds ``imf_cal_model``, a bit-exact model
of the calibration engine written from the rules of the specification. You
give it the settings as a ``imf_cal_model_cfg_t`` with ``set_cfg()``, each
chirp start of the calibrated profile in the output timeline with
``chirp_start()``, each monitor result with the tags of its arrival with
``sample()``, and each ramp end with ``chirp_end()``, which takes the active
table. When that ramp ends a pass, ``chirp_end()`` returns an
``imf_cal_pass_t`` with the result, rms, mean, flags, the swap request, the
count of passes and the 256 words written to the shadow bank. ``pass_end()``
marks the clock at which the engine reports it, from which later chirp starts
count for the next pass. ``swap_applied()``, ``commit()``, ``bus_touch()``
and ``reset()`` take the other events. The model keeps the widths of
``doc/pd_cal.rst``: P and P - R - c wrap at 32 bits, e saturates at
+/-(2^19 - 1), node sums saturate at 32 bits, the square sum and the counts
saturate, and the mean saturates at 32 bits.

``dv/unit/cal/`` is the unit bench of ``imf_cal``, compared with that model.
It plays the monitor and the predistortion side of the table interface, and
checks every table word written, each swap request, the status outputs and
the three flags. ``dv/unit/cal/README.rst`` lists what it drives and checks,
and ``cal.list`` holds its tests, which ``make test`` runs as
``unit/cal/<test>``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test of ``cal.list``
     - Status
   * - ``cal_random`` seeds 1, 2, 3, 5, 6 and 7, ``cal_limits``,
       ``cal_few``, ``cal_empty``, ``cal_diverge``, ``cal_reset``
     - pass. They hold every discarded, frozen and diverged report to its exact
       clock and every update to its window, and ``cal_diverge`` commits and
       changes the profile of each stopped engine. Seeds 3 and 7 and ``cal_empty`` failed on earlier versions of
       the engine (a commit restarting a stopped engine, samples in flight
       binned across a swap, an empty pass updating the table, an update
       started in the clock of a commit), and ``doc/design_review.rst``
       lists each fix
   * - ``cal_random`` seed 4, ``+READ_LATENCY=2``
     - known issue: read data two clocks after the grant is outside the
       table interface, which ``doc/pd_cal.rst`` fixes at one clock, and the
       engine's own assertion ``ReadDataInTime`` fires

Coverage
--------

``make coverage`` builds the top-level bench in Verilator with line, branch
and user coverage, runs every test list in ``dv/tests/``, merges the data and
checks the files below ``rtl/`` against 90 % of lines and branches. Every
cover point of the RTL and every covergroup bin of the test plan must be hit.
Points are sorted by the type the coverage data gives them: line points,
branch points (both arms of an ``if`` or a conditional), user cover points
and covergroup bins. The rows of ``dv/coverage/exclusions.txt`` are applied
first. A test that fails writes no coverage data, so a known issue also hides
what only it reaches. ``dv/tests/cov.list`` holds directed tests for what the
other lists miss.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Result
   * - Lines of the chirp controller's files of ``rtl/``
     - 90 %
     - 99.0 % (1,294 of 1,307)
   * - Branches of the chirp controller's files of ``rtl/``
     - 90 %
     - 99.8 % (659 of 660)
   * - Cover points of ``rtl/``
     - every one
     - 2 of 2
   * - Covergroup bins of the test plan (``dv/tb/imf_tb_cov.svh``)
     - every one
     - 142 of 142

Each exclusion is for code that cannot run once the design is elaborated and
out of reset. A row excludes every point of the lines it matches, so a
reachable point that shares its line with an unreachable one goes with it.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Class
     - Reason
   * - Constant functions of ``imf_regs`` and ``imf_cordic``
     - ``rw_addr``, ``rw_mask``, ``rw_reset``, ``prof_mask``, ``atan_step``
       and ``inverse_gain`` build tables and constants at elaboration and
       never run afterwards
   * - Default arms of state machines
     - the states fill their encoding (bus state, record phase, commit state)
       or the spare encodings are entered by no transition from reset (table
       fetch, engine, read-modify-write). Operation code 3 never reaches
       ``imf_pd`` because the register block drives only read, write and swap
   * - Checks that the integrated design never meets
     - the register block raises ``last`` to ``first`` and takes zero chirps
       as one before the sequencer and the engine see them, the pending commit
       is clear in the clock after it applies, and a pass of at most 255
       chirps of 65,535 cycles cannot fill the 24-bit sample counts

The missed branch is the ``cond_then`` arm at line 529 of ``imf_cal.sv``.
The arm of ``imf_seq.sv`` that keeps a commit waiting through a frame's last
output cycle is hit. By their apply clocks the late writes of
``arm_end_commit_apply`` reach it, which was not confirmed by a coverage run
of that test alone.

Some unreachable lines are left in the figures because their text is the
same as a reachable line's: the default arm's ``bus_done`` in ``imf_pd`` and
the gain loop of ``inverse_gain`` in ``imf_cordic``.

The test plan is measured by the covergroups of ``dv/tb/imf_tb_cov.svh``.
They sample the ports and the model once the bench has handled each edge,
with plain coverpoints and crosses. The simulator's coverage data holds one
point per bin, and ``make coverage`` counts them apart from the RTL and
requires every bin to be hit or excluded by a row of kind ``bin`` in
``dv/coverage/exclusions.txt``. No bin is excluded. Two bins need a signal
that no port shows, so the bench reads it inside the design: the engine's
swap request at the predistortion unit (``u_pd.cal_i.swap_req``) and the
running table update of the engine (``u_cal.upd_busy``).

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Covergroup
     - Sampled
     - Bins
   * - ``cg_modulus``
     - every lead cycle, modulus less the integer part of the corrected FCW
     - offsets -3 to +4, each with dither off and on
   * - ``cg_chirp``
     - every lead chirp start
     - the 8 profiles, up, down and CW ramps, start offset sign crossed
       with zero and nonzero jitter
   * - ``cg_frame``
     - every lead frame start
     - loops of 1 and of 2 or more
   * - ``cg_swap``
     - every bank swap request, from the bus at its completing edge and from
       the engine at its rising request, against the lead chirp starts up to
       2 cycles either side
     - bus and engine, each before, at and after a chirp start
   * - ``cg_sync``
     - every sync edge of ``sync_i`` and every trigger write
     - pin and trigger, each while idle, while armed and waiting, and in a
       frame
   * - ``cg_commit``
     - every write of ``CTRL.commit``
     - idle or in a frame, each alone and with ``arm``
   * - ``cg_error``
     - every PSLVERR, with the cause taken from the model state before the
       access
     - unmapped, read-only, commit lock, table strobes, active bank, pending
       bank, bank owned by the engine, swap of an owned profile
   * - ``cg_flags``
     - every change of a sticky flag in the model
     - each of the 8 flags set and cleared
   * - ``cg_cal_pass``
     - every pass that the engine model ends
     - discarded, frozen, diverged and updated, converged or not
   * - ``cg_update_stop``
     - every write that completes while the engine updates a table
     - disable, freeze, commit, retarget, and a write of the calibrated
       profile
   * - ``cg_mon_run``
     - every run of rejected monitor samples that closes
     - one sample, 2 to ``max_gap`` - 1, exactly ``max_gap`` and longer
       (the chirp's measurement ends)
   * - ``cg_corner``
     - the corner cases of the requirements
     - a swap requested in a chirp-start cycle, a ramp crossing an integer N
       within 2 of ``MOD_MIN`` or ``MOD_MAX``, a sync edge in a frame,
       fraction zero with dither off and the modulus equal to N, and a beat
       sample with I and Q inside +/-1,024
   * - ``cg_reset``
     - every reset, against the model state it finds
     - idle, armed, synced, the idle, ramp and return phases, the end of a
       frame in the output timeline, and a commit waiting at the end of a
       frame

The tests that aim at a scenario also fail if it did not happen
(``cov_arm_commit_apply``, ``cov_cal_limits``, ``cov_beat_origin``,
``cov_engine_swap``). The cover point of ``imf_seq`` for a sync and a commit
that apply in one clock is hit by ``cov_sync_apply``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test of ``cov.list``
     - What it checks
   * - ``cov_trigger``
     - frames started by ``CTRL.trigger`` with ``sync_src`` set, also with
       arm and trigger in one write, on edges 1 and 2 of a PFD cycle, first
       chirp 12 cycles later. A trigger inside a frame sets the
       sync-during-frame flag, and a trigger with the pin selected is
       ignored
   * - ``cov_trigger_pfd_edge``
     - the same for a trigger write that completes on the PFD edge
   * - ``cov_sync_pair``, ``cov_double_sync``
     - two rising edges of ``sync_i`` two clocks apart: across a PFD edge
       they are two events and the second sets the sync-during-frame flag,
       inside one PFD cycle they are one event and set no flag
   * - ``cov_cal_positive_limits``
     - node sums saturated at the positive limit and the updated table at the
       lower limit, every node read back
   * - ``cov_pd_saturate``
     - predistortion of a start word of 0 and of the top word that saturates
       the corrected FCW at both ends, bit-exact, with the range flag
   * - ``cov_arm_commit_apply``
     - ``arm`` and ``commit`` in one write at each clock around the apply of a
       pending idle commit, including its apply clock: ``arm`` is set and the
       commit applied, with no configuration flag
   * - ``cov_sync_apply``
     - a sync at each clock from 0 to 29 after an idle commit: early syncs
       run the old TX mask, later ones the new, with one change between, the
       first chirp 12 cycles after each sync and the commit applied after the
       frame
   * - ``cov_cal_limits``
     - a frozen engine with a slope error far beyond the table range in both
       directions: CAL_MEAN within 2 % of the error, no result, no
       previous-valid, no converged or diverged flag. An empty pass with
       CAL_MIN_SAMPLES 0, a discarded silent pass, a bus swap pending at
       enable, and an update after the frozen passes
   * - ``cov_cal_retarget_update``
     - ``CAL_CTRL.profile`` changed at 12 points of the first update, with a
       bus swap of the new profile pending: the swap applies at the next
       chirp start and no diverged flag is set
   * - ``cov_reset_states``
     - a reset in each state of ``cg_reset``, a sync while disarmed that
       starts no frame, and a frame after the last reset whose first chirp
       starts 12 cycles after its sync
   * - ``cov_beat_origin``
     - an I offset of half full scale moves the beat circle over the origin
       while a frozen engine runs the recipe. ``MON_CFG.min_mag`` of 160, 400
       and 800 gives runs of one, two and four rejected samples, and runs of
       more than ``max_gap`` (4) that end a chirp's measurement. The test fails
       without a run of exactly ``max_gap``, a single rejection and an ended
       chirp, and the monitor and flags are compared with the model
   * - ``cov_update_stops``
     - disable, freeze, commit, retarget and a profile write, each written
       while the engine updates, with no diverged flag after it. Writes to a
       bank and a swap of the calibrated profile, and a write to a shadow bank
       with a swap pending, end with PSLVERR
   * - ``cov_engine_swap``
     - measures the lag from a ramp end to the engine's swap request, then
       sets the return of the calibrated profile so that the next chirp start
       falls 2 and 1 cycles after, at, and 1 and 2 cycles before the request.
       The test fails unless requests before, at and after a chirp start are
       seen

The two tests that first failed found faults that are now fixed: a trigger
write completing on a PFD edge started the frame a cycle early, and the
specification now states that two rising edges of ``sync_i`` in one PFD cycle
are one event. ``cov_cal_positive_limits`` drives a pass of 128 chirps with a
large positive error on a short ramp, which saturates node sums at the
positive limit and the updated table at the lower limit, and checks every
node of the new table against the specification.

Three paths of ``imf_cal`` are not reached: a swap of the calibrated profile
while the engine waits for the end of a pass, which no bus request can cause
once the engine owns the profile, the abort of an update by a swap request of
its profile, which ``cov_cal_retarget_update`` aims at but does not hit, and
the zero mean of a pass that has enough samples but no slope measurement (the
first arm of the ``mean_zero_q`` select).

``dv/tests/mut.list`` holds the tests written for mutants that survived the
first run: ``mut_pd_short_ramp`` (predistortion of a ramp clamped to the
minimum length, at three advances) and ``mut_cal_smooth_wide`` (an update
whose neighbour sums leave the 18-bit range, every node checked against the
smoothing rule).

Interference block
------------------

The interference block has a testbench of its own in ``dv/ifm/``. It drives
``imf_ifm_top`` through its ports only and checks every output set, to the
clock, and every register read against a transaction-level model written from
the part "Interference block" of the interface specification. The model and
the tests were written without reading the block's RTL, so where the two
disagree you decide from the specification which one is fixed.

Reference model
~~~~~~~~~~~~~~~

``dv/ifm/imf_ifm_model_pkg.sv`` holds the class ``imf_ifm_model``. It imports
only ``imf_ifm_pkg`` and knows nothing of the bench, so another bench can
step it too. You call ``step()`` once for every rising edge outside reset with
the sampled APB pins and input pins, and ``reset()`` for every edge in reset.
The model then holds:

* the queue ``expected`` of output sets, each with its edge (the take or drain
  tick plus 24), data, mask, first and last marks and summary bits,
* the response of each bus access in ``bus_done``: PSLVERR, the read data of
  the registers after the setup edge, and a mask of the bits that must match,
* the expected ``irq_o`` of the next edge.

Inputs are judged by the take rules in their order: spacing, framing by
``rx_first_i``, refusal when four windows wait, and dropping of a refused
window. A window samples every setting and a pending ``ref_clear`` at its set
0 take, after a write that completes at that edge. Detection runs per taken
set with the window's settings: the 17-bit difference, the clip test, the
comparison against ``k`` times R truncated to 8 fraction bits, and the update
of the 40-bit reference level with an arithmetic shift. The vote and the
stream flags are kept for every set of the window.

An output set is computed when it is sent: by the take of the set 64 places
later, or by a drain tick. The model hangs each closed window on the drain
chain at the later of its close plus 8 (the framing edge for a framing close)
and the previous window's last tick plus 8. It widens the flags over the
guards, finds the nearest masked set within the taper length, takes the weight
from the raised-cosine table (computed with ``$cos`` in double precision and
rounded half up) and forms y. The counts, the summary and the snapshot follow
the last set, and the snapshot registers, counters and the two window flags
change one edge before its output, so they read new in the clock of
``out_last_o``. A ``cnt_clear`` at that edge leaves the counters at zero.

Some values are not fixed to the clock by the specification, and the model
marks them as don't-care:

* the clip flag from the take plus 2 to the take plus 17, because it must only
  read 1 within 18 edges, and a clear in that span leaves it unknown,
* ``irq_o`` while an enabled flag is unknown,
* ``REF_LEVEL`` for 32 edges after a take with detection on or a
  ``ref_clear``. The scoreboard prints how many reads it left unchecked for
  this reason.

A ``ref_clear`` sets R to zero at set 0 of the window that carries it also
when that window has ``detect_en`` clear, although the specification also
says that such a window does not change R. The model and the detection lanes
read the command as taking precedence, so a request is never used up without
effect.

Testbench
~~~~~~~~~

The bench top is ``dv/ifm/imf_ifm_tb.sv`` with ``imf_ifm_tb_bus.svh`` (APB
driver and access timing check) and ``imf_ifm_tb_io.svh`` (reset, input
driver, monitor and scoreboard). The file list is ``dv/ifm/ifm.f``. All bench
inputs change at falling edges, and edges are counted from time zero.

At every rising edge out of reset the monitor:

* fails on a missing output (the model expected one at an earlier edge), on an
  extra one, and on any difference in data, mask, marks or summary bits,
* checks that the ``out_*`` ports are zero while ``out_valid_o`` is low,
* checks that ``pready_o`` is low one edge after each setup and high at the
  next, and that ``prdata_o`` is zero outside a completing read,
* compares ``irq_o`` with the model,
* then hands the sampled pins to the model.

The model also counts the events that directed tests aim at: takes that meet
a drain tick, framing closes of windows longer than 64 sets, writes that
complete at a set 0 take, ``cnt_clear`` at a snapshot copy, and flag clears
that meet a set at their edge. The bench prints these counts at the end of
each run, and ``i2_framing``, ``settings_timing``, ``cnt_clear`` and
``flags`` fail when their event did not happen.

In reset every output must be low. The APB driver compares PSLVERR and the
read data of each transfer with the model. Between sets the driver puts random
marks and data on the input port, which the block must ignore.

Tests are selected with ``+TEST=<name>``. A run ends with ``TEST <name>
PASSED`` or ``TEST <name> FAILED (<n> errors)``, and a failed run ends with an
error so that the simulator exits nonzero. The cycle watchdog fails a test
after 3,000,000 clocks unless the test sets another bound (``+MAX_CLK=<n>``
overrides it). ``+IFM_TRACE`` prints the model's windows, outputs and every
bus transfer.

For the scene tests and for benches that reuse this one, the bench provides
``apb_write``, ``apb_read``, ``send_set``, ``idle``, ``send_window``,
``wait_drained``, the output log ``out_log`` and ``check``, and it includes
``dv/ifm/ifm_scene_tests.svh``, whose ``scene_test`` is tried after the tests
of ``ifm_tests.svh``.

``make test`` runs the bench through ``--bench ifm=dv/ifm`` of the test
runner. Its tests are labelled ``ifm/<test>``, and a ``random_init`` test
starts the module named on the first line of ``ifm.f`` from random state.

Tests
~~~~~

The list is ``dv/ifm/ifm.list``. Tests marked random_init there start from
random state.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``model_timing``, ``model_refusal``
     - the model alone, against output clocks worked out by hand: windows of
       1, 3 and 70 sets, a framing close, a dropped set, and the refusal of
       60 one-set windows behind a 100-set window
   * - ``model_detect``, ``model_mask``
     - the model alone: the reference level and raw flags of one stream over
       five sets, the vote at J of 4 and 5, guard widening, taper weights,
       y and the summary, all against hand-worked values
   * - ``model_regs``, ``model_flags``, ``model_snapshot``
     - the model alone: reset values, refused writes, strobes, the edge from
       which a flag reads 1, a clear that meets a set, ``ref_clear``
       pending, ``STATUS`` around a framing close, the clip flag window, the
       snapshot edge and ``cnt_clear`` at that edge
   * - ``smoke``
     - one window of 100 sets with a burst on every stream, then every
       register
   * - ``registers``
     - reset values, every byte strobe of every writable register, unmapped
       reads and writes, writes to each read-only register, the range checks
       on ``THRESH`` and ``MASK``, each refused with nothing changed
   * - ``set_detect``, ``set_mask``, ``set_taper``, ``set_modes``
     - every setting at its extremes, one window each: ``floor`` 0 and
       65,535, ``k`` 0 and 255, ``shift`` 1 and 15, ``clip`` 0, 1, 32,767,
       32,768 and 65,535, J 1 and 16, both guards 0 and 31, every taper
       code, ``MAX_MASKED`` 0 and 8,191, and all 16 combinations of the mode
       bits
   * - ``bursts``
     - bursts at a window's first and last sets, and bursts of 100 and 70
       sets in a 300-set window
   * - ``short_windows``
     - windows of 1 to 65 sets at spacings of 8 to 10 clocks with gaps
   * - ``i1_refusal``
     - a 100-set window at one set per 8 clocks, then 70 one-set windows
       every 8 clocks: 60 are refused, and every output edge is also compared
       with edges worked out by hand
   * - ``i2_framing``
     - a 90-set window closed by the next ``rx_first_i`` 8 clocks after its
       last set, a window closed by ``rx_last_i`` followed 8 clocks later by
       the next, and a short window closed by framing
   * - ``i3_sustained_8``, ``i3_sustained_12``
     - 60 windows of 1 to 150 sets back to back at one set per 8 and per 12
       clocks, with reads, and no refusal
   * - ``i4_bootstrap``
     - the reference level from reset at shifts 1, 12 and 15 over four
       windows of rising noise, read from ``REF_LEVEL`` after each
   * - ``thresholds``
     - differences built from the model's R of each stream so that they fall
       on ``floor``, on k times R8 and one above, and samples on the clip
       level and one below, at three settings; the test fails unless some
       differences land exactly on k times R8
   * - ``settings_timing``
     - each of ``MASK``, ``THRESH``, ``CLIP``, ``MAX_MASKED`` and ``CTRL``
       written with a completion from 2 edges before to 2 edges after a set 0
       take
   * - ``ref_clear``
     - ``ref_clear`` completing from 2 edges before to 2 edges after a set 0
       take, with ``CTRL`` read right after, and two requests before one
       window
   * - ``long_window``
     - windows of 8,300 and 8,200 sets with one stream masked on every set,
       so its count saturates at 8,191, with ``MAX_MASKED`` at 8,191
       (repairable) and 8,190 (unrepairable)
   * - ``huge_window``
     - a window of 65,600 sets, whose length saturates at 65,535
   * - ``input_errors``
     - sets 1 to 7 clocks after a take with and without marks, sets outside a
       window, ``rx_first_i`` inside a window, also with ``rx_last_i``, a
       framing close that makes the fourth waiting window and the refusal
       that follows, and a refused window with a ``rx_first_i`` while it is
       dropped
   * - ``snapshot_edge``
     - ``WIN_STATUS``, ``CNT_WINDOWS``, ``FLAGS`` and ``WIN_COUNT`` read with
       the setup two edges before the clock of ``out_last_o`` (old figures)
       and one edge before it (new figures)
   * - ``cnt_clear``
     - ``cnt_clear`` completing from 2 edges before to 2 edges after the
       snapshot edge
   * - ``flags``
     - clears of the window flags around the snapshot edge, the framing
       flag and each interrupt enable
   * - ``random``
     - 40 windows of random length, spacing, marks, noise and bursts, with
       random settings, writes, clears and reads, on four seeds
   * - ``random_dense``
     - 300 windows of mostly 1 to 6 sets at the full rate, so the queue fills
       and windows are refused, with framing, spacing errors and setting
       changes; fails unless some window is refused
   * - ``status_walk``
     - ``STATUS`` and ``FLAGS`` read every 3 clocks, at each of 8 starting
       phases, around a long window and one-set windows, with clip events
       and clears
   * - ``reset``
     - reset in mid-window and in mid-drain, and a set and an access in the
       first clock after reset
   * - ``throughput``
     - 1,000 windows at one set per 8 clocks, in runs of one length from 1 to
       90 sets; prints the sets taken and output, and fails on any loss
   * - ``latency``
     - prints the measured take-to-output delay (32 clocks for a one-set
       window, 536 for sets that leave by the take 64 sets later)

``dv/ifm/bus.list`` holds ``read_pwdata``, reads of ``ID``, ``CLIP`` and
``MAX_MASKED`` whose ``pwdata_i`` changes from the setup clock to the access
phase, in every other read once more at the completing clock, with the
strobes low. The two written registers are written with reserved bits set
first. Each read is compared with the model and with the register map. The
first read of ``ID`` uses 0x12345678 and 0x9ABCDEF0. Seed 2 starts from
random state.

Radar scene and interference figures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures of the interference block are measured on a radar scene that
``dv/ifm/imf_ifm_scene_pkg.sv`` computes in double precision and then rounds
to 16 bits, clipped at the rails. A window of the scene is one chirp's ADC
window of 256 sets at 40 Msps (one set every 12 clocks). The 16 streams are
the elements of a uniform linear array at half-wavelength spacing, so every
plane wave advances its phase by pi x sin(angle) from one stream to the next.

The clean part holds three targets and receiver noise. The interference part
holds one burst of another FMCW radar whose slope differs from ours. Its beat
against our chirp sweeps linearly through the IF band while the two chirps are
within the IF bandwidth of each other, so it is a chirp of tens of sets with
its own angle of arrival. The two parts are kept apart, so you can send every
window with and without the burst. Each window is drawn from the thread
generator seeded with the test seed and the window index, so a window can be
drawn again at any time and gives the same sets.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Value
   * - Targets
     - three, at 0, -3 and -6 dB, together 2,000 LSB rms (-24 dBFS).
       Frequencies drawn once per seed from 0.04 to 0.36 of the set rate,
       at least 0.04 apart. Angles drawn from -60 to 60 degrees. A new
       phase in every window
   * - Receiver noise
     - Gaussian, 400 LSB rms, 14 dB below the beat
   * - IF band
     - edge at 0.45 of the set rate, flat to 0.36, raised-cosine roll-off
       between them
   * - Burst
     - 24 to 48 sets from band edge to band edge, up or down sweep, centre
       drawn in the middle half of the window. Peak 20,000 LSB, 20 dB above
       the beat rms. Own angle and start phase

The noise level is part of the scene's definition. With a quieter receiver the
targets' own leakage through the zeroed gap sets the range-spectrum floor, so
that even a mask of exactly the burst's sets stays more than 3 dB above the
clean window. The tests print that ideal figure as a bound.

How each figure is measured
^^^^^^^^^^^^^^^^^^^^^^^^^^^

``scene_repair`` and ``scene_removal`` send the same windows in three passes,
each starting with ``CTRL`` = 0x10B (detection, repair and joint vote, with a
reference clear): clean, interfered, and interfered with ``repair_en`` clear.
The first 24 windows of each pass train the reference levels and are not
measured, and the next 16 are. The range-spectrum floor of a window is the
median, over the 129 non-negative range bins and the 16 streams, of the
magnitude in dB of a Hann-windowed DFT of the output. Every measured window
must have its floor within 3 dB of the clean window after repair and at least
15 dB above it without repair, and the clean windows must carry no mask.

The burst's energy is the energy of the interfered input minus the clean
input over the sets in which the burst is nonzero. What repair leaves of it is
the energy of the output minus the clean input passed through the weights
that the block applied, which the test computes from ``out_mask_o`` and the
taper of the specification. Every burst must lose at least 20 dB. The test
also prints the energy of the output minus the output of the clean pass. That
difference contains the beat zeroed inside the gap, which is only about 17 dB
below a flat burst, so it cannot reach 20 dB for any repair and is not
judged.

``scene_false_alarms`` sends 1,000 clean windows of 256 sets after one
``CTRL`` write of 0x10B and counts every set bit of ``out_mask_o``, from the
first window on. ``throughput`` in ``dv/ifm/ifm.list`` measures the
throughput figure. Every test compares each output with the model as well.

Results
^^^^^^^

``make test`` runs every test below, at the recommended settings (``THRESH``
= 0x0A102000, the other registers at their reset values, ``CTRL`` = 0x10B).

.. list-table::
   :header-rows: 1
   :widths: 22 22 36 20

   * - Figure
     - Target
     - Measured
     - Test
   * - Repair
     - within 3 dB, unrepaired at least 15 dB above
     - worst 1.88 dB (seed 1) and 1.81 dB (seed 2), unrepaired at least
       19.4 dB and 19.1 dB above
     - ``scene_repair``
   * - Burst removal
     - at least 20 dB
     - worst burst 32.4 dB and 41.7 dB, all bursts 42.0 dB and 48.9 dB
     - ``scene_removal``
   * - False alarms
     - no masked sample in 1,000 windows
     - none
     - ``scene_false_alarms``

A mask of exactly the burst's sets would leave the floor 1.59 dB and 1.77 dB
above the clean window. On seeds 3 to 6 the repair figure is at most 2.14 dB,
every burst loses at least 32.6 dB, and no clean window carries a mask. The
block and the model agreed on every output of every run.

Other settings
^^^^^^^^^^^^^^

The tests take ``+SCENE_THRESH``, ``+SCENE_MASK``, ``+SCENE_CLIP`` and
``+SCENE_MAX_MASKED`` (hexadecimal) to study other settings. A run with any of
them fails on purpose, because its figures are not those of the recommended
settings. The earlier reset value of ``THRESH`` (0x06200040, floor 64,
k = 8.0, shift 6) missed all three figures on this scene.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - ``THRESH`` and ``MASK``
     - Repair, worst
     - Removal, worst
     - False alarms
   * - 0x06200040, seeds 1 to 6
     - 25.2 to 25.8 dB
     - 1.7 to 2.7 dB
     - 35,040 to 55,408, first 9 to 14 windows
   * - 0x06102000 (floor 8,192, k = 4.0, shift 6)
     - 5.0 dB
     - 24.8 dB
     - 0
   * - 0x06102000, ``MASK`` = 0x04060604 (guards of 6)
     - 1.6 dB
     - 44.7 dB
     - 0
   * - 0x06101000, ``MASK`` = 0x04080804 (floor 4,096, guards of 8)
     - 1.6 dB
     - whole bursts masked
     - 1,472, first window
   * - 0x06200040 with the targets drawn from 0.04 to 0.12 of the set rate
     - 1.7 dB
     - 22.0 dB
     - 19,472, first 5 windows

Rows without seeds were run on seed 1. With k = 8.0 the detector flags only
the fast part of each sweep when the targets sit high in the IF band, because
the beat's own differences are then large, and the unflagged middle of the
burst pulls the reference level up. With a floor of 64 the reference levels
start from zero after the clear and train only on differences below the
floor, which takes about 3,300 sets on this scene. The floor that meets the
false-alarm target depends on the signal level at the ADC (the scene's beat
is 2,000 LSB rms), so you may need another floor for another receiver gain.

Joint testbench
^^^^^^^^^^^^^^^

``dv/ifm_joint/imf_ifm_joint_tb.sv`` runs ``imf_top`` and ``imf_ifm_top`` on
one clock. It programs profile 0 of the chirp controller over its own APB port
(idle 64, ramp 1,100, return 16 PFD cycles, ADC window 1,024 cycles from
cycle 40) for a frame of four chirps, commits it and starts it with a trigger
write. The ADC sampler follows ``adc_valid_o``: it samples a scene set every
12 clocks while the window is open and hands each set on one slot later,
when the next slot shows whether the window has closed, so that the last set
carries ``rx_last_i``. Every output of the interference block is compared
with the model, every chirp's window must come out with 256 sets and its first
and last marks, and the frame must show four chirp starts. Seeds 1, 2 and 3
(seed 3 from a random start state of ``imf_ifm_top``) pass, with 169, 160 and
161 masked sets of 1,024.

Coverage of the interference block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` builds this bench in Verilator as a second build, runs
every list of ``dv/ifm/`` on it and merges its data apart from the chirp
controller's. The lines and branches of ``rtl/imf_ifm_*.sv`` are checked
against 90 %, and every covergroup bin of ``dv/ifm/imf_ifm_tb_cov.svh`` must
be hit or excluded. The target fails when either block fails.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Result (``make coverage``)
   * - Lines of ``rtl/imf_ifm_*.sv``
     - 90 %
     - 100.0 % (429 of 429)
   * - Branches of ``rtl/imf_ifm_*.sv``
     - 90 %
     - 100.0 % (244 of 244)
   * - Covergroup bins of ``dv/ifm/imf_ifm_tb_cov.svh``
     - every one
     - 182 of 182, 3 more excluded

Four rows of ``dv/coverage/exclusions.txt`` apply to this block. The arms of
``rw_addr``, ``rw_mask`` and ``rw_reset`` in ``imf_ifm_regs`` run only at
elaboration (19 lines). The saturation of ``CNT_WINDOWS`` would take over
2^32 windows, and its row also drops the reachable arm on the same line. The
three excluded bins are ruled out by the specification: a window with
neither mode set is never interfered, a MAX_MASKED of 0 makes every
interfered window unrepairable, and counts that saturate at 8,191 never
exceed a MAX_MASKED of 8,191. Without any exclusion the figures are 95.8 %
of lines (429 of 448) and 99.6 % of branches (245 of 246).

The covergroups sample the driver's pins, the output sets that the monitor
sees, the completed APB transfers and the model, once the bench has handled
each edge. No group reads a signal inside the design. They use plain
coverpoints and crosses.

.. list-table::
   :header-rows: 1
   :widths: 18 37 45

   * - Covergroup
     - Sampled
     - Bins
   * - ``cg_settings``
     - every window at its set 0, with the settings it keeps
     - ``floor`` and ``k`` at 0, inside and at the top, ``shift`` 1, inside
       and 15, ``clip`` 0, inside, 32,767, 32,768 and above, vote J 1, inside
       and 16, ``MAX_MASKED`` 0, inside and 8,191, detection, repair and a
       carried ``ref_clear`` off and on, and the two guards at 0, inside and
       31 crossed
   * - ``cg_window``
     - every window at its ``out_last_o``, with the length counted from the
       output sets
     - length 1, 2 to 63, exactly 64 and longer, each closed by its last set
       and by framing. Taper codes 0 to 6, the modes (neither, per-stream,
       joint, both) and repair off and on, each crossed with a clean and an
       interfered window. Clean, repairable and unrepairable crossed with
       ``MAX_MASKED`` at 0, inside and 8,191
   * - ``cg_burst``
     - every run of output sets with a nonzero ``out_mask_o``
     - at the window's start, in the middle, at its end, and across sets 63
       and 64
   * - ``cg_vote``
     - every set taken by a joint window with detection on
     - 0, 1, 2 to 15 and 16 raw flags, and the count below, equal to and
       above J
   * - ``cg_spacing``
     - every take after set 0, clocks from the previous take
     - 8, 12 and irregular
   * - ``cg_drain``
     - every drain tick
     - nothing behind the draining window, a closed window waiting, a window
       being taken, and a take at the same edge or not
   * - ``cg_queue``, ``cg_status``
     - every change of the queue depth, and every read of ``STATUS``
     - depths 0 to 4, and the open and dropping bits as read
   * - ``cg_refusal``
     - every refused window
     - with four windows waiting, and with the open window framed as the
       fourth
   * - ``cg_flags``
     - every change of a sticky flag whose value the model knows
     - each of the 5 flags set and cleared
   * - ``cg_error``
     - every PSLVERR, with each cause that applies
     - unmapped read and write, read-only, ``shift`` 0, vote 0, vote above 16,
       taper above 6
   * - ``cg_write``
     - every write
     - no, some and all strobes, each accepted and refused
   * - ``cg_reset``
     - every reset after the first, against the state it finds
     - idle, in a window, in a drain, in a transfer

The tests of ``dv/ifm/ifm.list`` and ``scene.list`` leave two bins, a reset
during a transfer and a clean window with ``MAX_MASKED`` at 8,191.
``dv/ifm/cov.list`` adds directed tests for them and for a few bins that only
the random tests reached. Each test also fails when its stimulus did not
reach the state it aims at.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test of ``cov.list``
     - What it does
   * - ``cov_corners``
     - windows with a burst at each pair of guards from 0, 9 and 31, then a
       clean window at each taper code with ``MAX_MASKED`` at 0 and 8,191.
       Fails unless all 16 windows open and at least 7 come out clean
   * - ``cov_framing``
     - a 64-set and a one-set window closed by framing, then a one-set and a
       64-set window closed by their last sets. Fails unless exactly two
       framing events occur and nothing is refused
   * - ``cov_reset_phases``
     - a reset in idle, in mid-window, in mid-drain and in the middle of a
       write, each checked against the model state, and a window after each
       reset. The cut write must end with an error

Cascade calibration engine
--------------------------

The engine has a testbench of its own in ``dv/cpc/``. It drives
``imf_cpc_top`` through its ports and checks it against a transaction-level
model written from the part "Cascade calibration engine" of the interface
specification and the CORDIC of the linearity monitor's note, section "Phase
and magnitude". The model and tests were written without reading the engine's
RTL bodies.

Reference model
~~~~~~~~~~~~~~~

The model ``imf_cpc_model`` steps once per rising edge with the sampled pins.
It judges every set by the take rules at its edge, keeps the run state, the
armed bit, the frame record and the per-transmitter counts, and accumulates
each measured set with a reference computed from the formulas of the
specification with ``$cos`` and ``$sin``, independent of any generated
table. When a closing window counts, it runs the normalize, the CORDIC of the
monitor model, the three passes, the motion check and the outcome rules, and
it keeps every channel result. At the engine's result edge it applies the
tracking step, the step guard, a waiting clear and the pending bank. It
keeps ``frame_start_i`` in a register of its own, and at the edge after each
frame strobe, where the frame start acts, it records the codes and applies
pending corrections.

The specification gives some timing freedom, and the model keeps it as a
range rather than a fixed edge:

* stream flags, the incomplete flag, the clip flag and the stream counters
  may show up to 24 edges after their event (32 for the clip flag),
* the flags and counters of a solved run and the outcome registers (``FAULT``,
  ``CHIP_FAULT``, ``RESID``, ``MOTION``, ``EST``, ``FILT``, ``ACQUIRED``,
  rejections and pending bit) are not compared from the closing window's
  count to the result edge,
* a table access whose edge s + 1 lies within 2 edges of a change between
  idle and another state may be refused or not, and the model follows the
  engine's answer,
* the result edge is taken from the engine and must lie within 4,096 edges of
  the take of the closing window's last measured set. The bench prints the
  worst latency of each test.

A flag cleared while its setting may still be pending, and a counter cleared
while its count may still be pending, are left unchecked until the next
event.

Testbench
~~~~~~~~~

At every rising edge out of reset the monitor compares ``tx_offset_o``,
``rx_phase_o`` and ``corr_update_o`` with the model's active bank, checks
``irq_o`` where it is certain, checks the wait states, PSLVERR and read data
of each access, and then steps the model. In reset ``pready_o``,
``pslverr_o``, ``prdata_o`` and ``irq_o`` must be low at every edge.

The three outputs that cross to the chirp controller have checks of their
own, in ``dv/cpc/imf_cpc_tb_cross.svh``, which both benches of the engine
include:

* A process wakes on every change of ``tx_offset_o``, ``rx_phase_o`` or
  ``corr_update_o`` and fails the test unless the time equals that of the
  latest rising edge of ``clk_i``. Changes at time 0 and changes from an
  unknown value are power-up settling and are not judged.
* The bench keeps the three values at the moment ``rst_ni`` falls. At the
  first four edges in reset each output must show that value or zero (low),
  and from the fifth edge on it must be zero (low).

Every reset that the benches apply holds ``rst_ni`` low for at least five
edges, and most of them fall at a falling edge of ``clk_i``, in mid-clock.
``frame_strobe()`` returns after the edge at which the frame start acts, so
that the frame's first window still meets the new record.
``frame_at_pending`` holds ``frame_start_i`` high through the solve and drops
it on the clock before the result edge, because only the result probe tells
that edge one clock ahead, and the specification makes every edge of the
hold a frame start of its own.
Between sets the driver puts random marks, tags and data on the stream port.
After each run the tests read every mapped register and both words of all 256
channel results, so that the matrix words, which no port shows, are checked
through phase, clip, valid, magnitude and exponent.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it does
   * - ``smoke``
     - one run over all transmitters with one chirp each
   * - ``chirps``
     - runs with 2, 3, 7 and 16 chirps per transmitter
   * - ``masks``, ``ref_other``
     - partial masks, a transceiver switched off, ``ref_tx`` and ``ref_rx``
       other than 0 and a reference outside ``TX_MASK``
   * - ``cont_overlap``, ``start_busy``
     - continuous runs whose solve overlaps the next frame, and a start
       while collecting and while solving
   * - ``incomplete``
     - a new frame before the closing window, and ``cont`` cleared mid-run
   * - ``ignored_tags``, ``short_framed``
     - tags with no bit, two bits, a disabled transmitter and extra windows,
       short windows, framing closes and sets outside a window
   * - ``overrun_inside``, ``overrun_after``
     - a set refused before the last measured set drops the window, and one
       after it leaves the window counted
   * - ``fastest_rate``
     - one set every 8 clocks for a full run of 17 windows of 1,024 sets
   * - ``limits``, ``win_off``, ``clip_bits``, ``mag_min``
     - ``len`` 64 and 4,096 with ``skip`` 4,095, the window off, clip bits
       and the magnitude test with a dead receiver and transceiver
   * - ``bus_errors``, ``ref_strobes``
     - every refusal rule, strobes, and REF words with partial strobes
   * - ``clear``
     - a clear at once, during a solve and on the frame strobe's clock
   * - ``reset_midrun``, ``reset_frame_gap``
     - a reset in mid-run with an access on the first clock after it, and a
       reset between the frame strobe and the frame's first window
   * - ``frame_at_pending``
     - a frame strobe at the result edge
   * - ``step_guard``, ``tx_applied_0``, ``tx_applied_1``
     - rejections up to ``max_rejects`` and a reload, and applied codes with
       both signs
   * - ``random``, ``random_init``
     - random settings and beats on several seeds, and starts from random
       state
   * - ``reset_offsets_active``
     - a reset at 0.1, 0.6, 1.0, 1.4 and 1.9 ns after a rising edge (a clock
       is 2 ns) while codes are active, in turns with and without pending
       corrections
   * - ``reset_offsets_frame``
     - pending corrections and a strobe at edge f, with the reset at -0.9,
       -0.1, 0.1, 1.2, 1.9, 2.1, 3.2, 3.9 and 5.2 ns from f, so that it falls
       around the edge that samples the strobe and around the apply at
       f + 1, never on a falling edge, where the bench drives its inputs. The values at the fall must be the codes from before for a
       reset before f + 1, and the applied codes with ``corr_update_o``
       high for a reset after it

``dv/cpc/bus.list`` holds ``read_pwdata``, reads of ``ID``, ``FREQ`` and
``REF`` words whose ``pwdata_i`` changes from the setup clock to the access
phase, with the strobes low. Every ``REF`` word is read twice, once with the
access word held through the three wait states and once with a new word on
every clock. ``FREQ`` and the ``REF`` word are written first, the ``REF``
word with reserved bits set. Each read is compared with the model and with
the register map. The first read of ``ID`` uses 0x12345678 and 0x9ABCDEF0.
Seed 2 starts from random state.

Coverage of the cascade calibration engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` builds this bench in Verilator as a third build, runs every
list of ``dv/cpc/`` on it and merges its data apart from the other blocks'.
``make coverage-cpc`` runs this block alone. The lines and branches of
``rtl/imf_cpc_*.sv`` are checked against 90 %, and every covergroup bin of
``dv/cpc/imf_cpc_tb_cov.svh`` must be hit.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Result (``cpc.list`` and ``cov.list``)
   * - Lines of ``rtl/imf_cpc_*.sv``
     - 90 %
     - 99.7 % (628 of 630)
   * - Branches of ``rtl/imf_cpc_*.sv``
     - 90 %
     - 100.0 % (418 of 418)
   * - Covergroup bins of ``dv/cpc/imf_cpc_tb_cov.svh``
     - every one
     - 70 of 70, none excluded

The rows of ``dv/coverage/exclusions.txt`` under "Cascade calibration engine"
apply to this block, and none of them is a bin. The arms of ``rw_addr``,
``rw_mask`` and ``rw_reset`` in ``imf_cpc_regs`` are called only with the
index of an unrolled loop, so the build folds each call to a constant and the
bodies never run. ``field`` in ``imf_cpc_regs``, and ``recip_table`` and
``tree_rows`` in ``imf_cpc_mean``, only compute localparams and a generate
condition at elaboration. Two lines of ``tree_rows`` have the same text as
lines of a function that runs, so no row can tell them apart and they stay
counted as missed. The default arm of the run state in ``imf_cpc_ctrl``
covers the fourth encoding of a two-bit register that holds three states,
which no transition enters. Without any exclusion the figures are 92.8 %
of lines (629 of 678) and 99.5 % of branches (418 of 420).

The figures above come from the merged data of the 40 runs of ``cpc.list``
and ``cov.list`` in the coverage build, which is what ``make coverage`` runs
for the engine. They leave no branch or bin and no reachable line unhit, so
the runs of ``scene.list``, which take about nine minutes each in that build,
could add nothing. The scene tests run in the simulator only, for ``make
test``, where their target figures are measured.

The covergroups sample the pins that the bench drives and sees at each edge,
the APB transfers that complete and the model, after the monitor has stepped
the model. No group reads a signal inside the design. They use plain
coverpoints and one plain cross each where a cross is needed.

.. list-table::
   :header-rows: 1
   :widths: 18 37 45

   * - Covergroup
     - Sampled
     - Bins
   * - ``cg_run``
     - every run, at its result edge or where it ends incomplete
     - accepted, rejected, reloaded, incomplete, reference fault, residual
       fault and motion fault
   * - ``cg_fault``
     - every solved run, for each transceiver with a fault bit
     - transmitter, receiver and transceiver faults crossed with the four
       transceivers
   * - ``cg_window``
     - every window the model counts, ignores or drops
     - counted measured window, ignored by its tags, closed short by its last
       set, closed by framing, dropped by an overrun, and the closing window
   * - ``cg_track``
     - every run that updates the tracking
     - ``tx_sign`` crossed with ``tx_applied``
   * - ``cg_error``
     - every PSLVERR, by its cause
     - unmapped read and write, read-only register, channel result written,
       ``chirps`` 0 and above 16, ``len`` below 64 and above 4,096, and REF
       read, REF written and a result read while the engine is busy
   * - ``cg_meet``
     - every edge at which requests of the table "Concurrent requests" of
       the interface specification meet
     - one bin for each row, and two where a row names two cases: a frame
       strobe at a result, at a clear and at a run start, a clear at the
       result edge and during a solve, a set 0 of a frame while collecting
       with and without a new run, the last measured set as ``cont`` ends the
       run, a one-set window alone and after a framing close, an overrun
       before and after the last measured set, a start while collecting and
       while solving, a setting written during a run, a table access within
       two edges of a run start and of a result edge, a counter clear at a
       counted event, and a flag clear at an event of that flag

``dv/cpc/cov.list`` adds directed tests for the bins and lines that the other
lists leave. Like every test of the bench, each is checked against the model
on every edge. Each also fails when its stimulus did not reach the case it
aims at.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test of ``cov.list``
     - What it does
   * - ``cov_faults``
     - a run with each transceiver dead in turn and both references on the
       next one, a residual fault, a motion fault, and an accepted run with
       ``tx_sign`` set and no applied codes
   * - ``cov_start_edges``
     - a run that starts on the frame strobe's clock, ``CLIP`` written while
       it collects, and a window of one set with no window open
   * - ``cov_cont_end``
     - clears ``cont`` so that the run ends at the edge of a window's last
       measured set, which then must not count
   * - ``cov_table_edges``
     - REF reads back to back through a run start and its result edge
   * - ``cov_clear_result``
     - a clear aimed at the result edge, from the latency of a first run
   * - ``cov_clear_events``
     - counter clears and flag clears back to back while every second set
       overruns
   * - ``cov_long_window``
     - a measured window of 16,400 sets, past the 14-bit count of taken
       sets, followed by the closing window

Reset of one block
~~~~~~~~~~~~~~~~~~

The two ``reset_offsets`` tests of ``dv/cpc/cpc.list`` and the two tests of
the joint bench below reset one block while the other runs. After each reset
of the engine the tests read ``STATUS`` on the first clock after the reset
ends, check that the corrections are zero and that nothing is armed, pending
or recorded, send a window with ``rx_frame_i`` and ``cont`` set and check
that no run starts, and then run once after a frame strobe.

The joint bench in ``dv/cpc_joint/`` gives each block its own ``rst_ni``.
Its phase-code entries are zero, so the chirp controller's ``tx_phase_o`` is
the code C[t] of the frame on every chirp. The bench checks at each frame
start that ``tx_phase_o`` equals the ``tx_offset_o`` that the controller
sampled at that edge, and at every chirp start that it still equals it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test of ``cpc_joint.list``
     - What it does
   * - ``joint_cut_strobe``
     - A clear and one frame leave zero codes shown, the codes before them
       recorded and new codes pending, so that a frame start would change
       both the record and the codes. The chirp controller's reset then
       falls 0.3, 1.1 and 1.7 ns after the edge that raised
       ``frame_start_o``. The engine's ``RECORD``, ``CODES``,
       ``STATUS``, ``FLAGS`` and ``corr_update_o`` pulses must show a record
       and an apply for that frame start together, or neither. The next
       frame after the controller is programmed again must give a result.
   * - ``joint_engine_reset``
     - The engine's reset falls 0.3 and 1.1 ns before the edge at which the
       controller raises ``frame_start_o``, predicted from the latency of
       the frame before. The frame's codes must be those shown before the
       reset or zero, and in the rest of the frame the engine must neither
       record, apply nor start a run. The engine is then programmed again
       and must acquire.

A zero-delay simulation shows neither metastability nor a pulse that two
flops see differently. In these tests a cut ``frame_start_o`` is low at the
engine's next edge, and a mid-clock change of ``tx_offset_o`` is sampled
whole. What they show is the behaviour that keeps the crossing safe: the
crossing outputs change only at rising edges, show old values or zero in
reset, and a frame start records and applies together or not at all.

How CI runs
-----------

``make ci`` runs the stages of the table below side by side, in one make with
as many job slots as the cores that ``nproc`` counts for it. Every
simulation, proof and C++ compile of every stage takes a slot, so the stages
share the cores without overloading them. The tests and proofs that take
minutes start first, so that they do not end the run alone. Each stage
prints its lines with its name in front, keeps its log and times in
``build/ci-stages/``, and the run ends with a table of the stages, their wall
and CPU minutes, and the counts of all stages as ``ci: N passed, N failed``.
A stage that stops without a count, or fails with none failed, counts as one
failure. ``make test`` and the other targets run alone as before, on ``JOBS``
parallel runs.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Stage
     - What it runs
   * - ``coverage-chirp``
     - the Verilator build of the top-level bench and every test of
       ``dv/tests/``, then the coverage check of the chirp controller
   * - ``coverage-ifm``
     - the same for the interference block's bench and ``dv/ifm/``
   * - ``mutants``
     - the named tests once on the unchanged design, then each mutant
   * - ``formal``
     - every proof of ``formal/``
   * - ``test``
     - every unit bench, both top-level benches, the joint bench and the
       header and table checks, in the simulator
   * - ``lint``, ``elab``
     - both tops, both builds

The top-level tests run in both ``test`` and the coverage stages. The
coverage build stands in for the one step that the simulator cannot do, and
its runs also judge each test with the assertions on, but it runs in two
states. The simulator runs in four, so an unknown value on an output fails
the bench's checks there, which Verilator turns into a random 0 or 1. Each
run therefore checks something that the other does not, and both stay.

One coverage run is shorter than its test. ``loops_max`` checks a frame of
65,535 loops, which the simulator runs in ``test`` in under 2 minutes and
the coverage build in over 13. In the coverage build it runs 1,000 loops
(``COV_SHORTER`` in the tools' make include). The points that its runs of
1,000 and of 65,535 loops hit were compared one by one. Every line and
branch of ``rtl/``, both cover points and all 142 covergroup bins are hit
alike, so the coverage figures do not change. Only three branches of the
bench itself differ, which the coverage check does not count: the default of
``+LOOPS``, the progress line every million PFD cycles and the cap of the
queue of chirp starts at 4,096.

The coverage build also leaves out every seed of ``random_regress`` but the
first (``COV_SKIP``), because those runs took 6 to 10 minutes each there and
most of the chirp controller's coverage stage. The points of a whole run's
data were compared one by one. Without any ``random_regress`` seed the other
tests hit every line, branch and cover point of ``rtl/`` and all but two
covergroup bins (profiles 4 and 7 of ``cg_chirp``), and every seed hits
those two. The other seeds add only lines and branches of the bench's own
generator and model, which the check does not count. ``test`` runs every
seed in the simulator. The engine's ``scene.list`` likewise runs only in
``test``, as its coverage section says.
