Sequencer, ramp and event timeline
==================================

The sequencer (``imf_seq``) emits one event record per lead PFD cycle. The
ramp (``imf_ramp``) turns each record into a frequency control word, and the
event unit (``imf_evt``) delays the record into the output timeline and drives
the event pins from it. The preparation pipeline (``imf_seq_prep``) sits inside
the sequencer and turns a prefetched chirp entry into the numbers a chirp
needs.

Record timing
-------------

Every PFD-rate register in these units is enabled by ``pfd_stb_i``, so it
changes only at PFD edges. The record *for lead cycle L* is the value of the
sequencer's ``rec_o`` register that is loaded at PFD edge L and holds through
lead PFD cycle L. The other units keep to this definition:

.. list-table::
   :header-rows: 1

   * - Output
     - Describes
     - Loaded at PFD edge
   * - ``imf_seq.rec_o``, ``ctx_o``
     - lead cycle L
     - L
   * - ``imf_ramp.rec_o``, ``fcw_o``
     - lead cycle L
     - L + 1 (``RampLat``)
   * - ``imf_evt.out_rec_o`` and the event pins
     - output cycle n = L + ``LeadD``
     - n

The event unit holds a shift register of ``LeadD`` records. The pins are
registered from the second-to-last stage at the same edge that loads the last
stage, so ``out_rec_o``, ``chirp_start_o``, ``tx_en_o``, ``adc_valid_o`` and
``tx_phase_o`` all change at PFD edge n and describe output cycle n.
``frame_start_o`` rises at the same edge when the record starts a frame, and
falls at the next clock edge.

Phase corrections
-----------------

At the PFD edge that loads a frame's first chirp start into the pins, the
event unit captures ``tx_offset_i`` into its correction register, and at every
chirp start it loads ``tx_phase_o`` with the sum of the phase-code holding
register and the corrections, byte by byte modulo 256. The first chirp of a
frame takes the corrections straight from ``tx_offset_i``, later chirps from
the correction register. Both sums are 8-bit adds beside each other, chosen by
the record's ``frame_start`` bit, so the pin register keeps its PFD-edge timing
and the path from ``tx_offset_i`` is one 8-bit add and two selects. The
correction register resets to zero and changes only at a frame's first chirp
start. Assertions check that ``frame_start_o`` comes only with a rising
``chirp_start_o`` and that the correction register is stable in between.

Chirp and frame state
---------------------

A record carries the phase (off, idle, ramp, return) and the ramp-relative
index k. Inside a frame, k steps by one every PFD cycle. The phase moves from
idle to ramp when k passes -1, from ramp to return after ``ramp_len - 1``, and
the chirp ends after ``ramp_len + return_len - 1``. The next chirp then starts
in the following cycle, or the record drops to off after the frame's last
chirp. The ends of the phases are compared with equality against indices that
were computed when the chirp started, so the record logic needs one 18-bit
increment per cycle. ``frame_end`` marks the last return cycle of the last
chirp, and ``adc`` opens and closes on equal indices as well.

Each chirp start loads the chirp context (``ctx_o``), the phase-code holding
register and the TX mask holding register. The TX mask held is already
narrowed by the entry's ``tx_sel_en`` and ``tx_sel``. The shortest chirp (64 + 64 + 8
cycles) is far longer than ``LeadD``, so the event unit always copies the
holding registers before the next chirp start overwrites them. Assertions in
both units check this spacing.

``flag_config_o`` pulses at the start of every chirp whose idle, ramp or
return length was raised to its minimum.

Preparation and prefetch
------------------------

One clock after a chirp starts, the sequencer works out the next entry index
and loop, and requests that entry from the register file. For a frame's last
chirp the next entry is the frame's first entry, which serves both as the
return target of that chirp and as the first chirp of the next frame.

The sequencer holds no entry after reset. The first commit brings the first
entry from the shadow tables (see `Commit sequence`_), and ``arm_i`` cannot
be set before that commit is applied, so no frame can start without an entry.
From then on the entry is only given up at a chirp start, and the fetch that
follows returns within a few clocks, long before the shortest chirp ends. The
entry is therefore always valid when a frame is accepted, which an assertion
checks.

The preparation pipeline takes four clocks from a new entry or a new profile
set:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - select the entry's profile
   * - 2
     - add idle and jitter, add start and offset, clamp ramp and return, add
       ``adc_start`` and ``adc_len``, AND the TX mask with the one-hot of
       ``tx_sel`` when ``tx_sel_en`` is set
   * - 3
     - clamp idle, saturate S, place the ends of ramp and return, bound the ADC
       window by the ramp
   * - 4
     - negate the idle length into the first k

The next chirp's start word is copied into ``ctx_o.next_start`` at a PFD edge
once the pipeline is ready, always before that chirp's return. An assertion
checks it.

Sync path
---------

``sync_i`` passes through ``imf_sync`` with two stages and a rising-edge
detector. A trigger write reaches the sequencer as a one-clock pulse in the
clock after the write completes, so its latency is one clock. Both latencies
are constants, so the slot (0, 1 or 2) of the clock edge that sampled the
event follows from the slot of the edge that detects it. The sequencer derives
the slot from ``pfd_stb_i`` and its one-clock delay.

The detected event is entered into a three-bit age register at the bit that
counts the PFD edges since its sampling cycle P. The register shifts at every
PFD edge. Its top bit therefore reaches the frame-start decision at PFD edge
P + 3 for every slot and both sources, and the first record of the frame is
loaded there. The first chirp start leaves the event unit at output cycle
P + 3 + ``LeadD`` = P + 12.

The delayed strobe resets to 0, so every clock edge before the first PFD edge
after a reset counts as the last edge of a cycle. A pin edge sampled there
belongs to the cycle before lead cycle 0 and reaches the decision at the third
PFD edge after the reset. A simulation check follows every event to the
decision. It numbers the PFD edges from each reset, places the sampling clock
in the cycle of the latest edge at or before it, or in the cycle before the
first edge, and stops the run when three edges later the decision does not
see the event, or sees one it does not expect.

Beside each event the age register keeps ``arm_i`` as it stood when the event
was sampled. For the pin that is ``arm_i`` delayed by the two sync stages, for
a trigger it is ``arm_i`` in the clock of the pulse, which already carries a
write that sets ``arm`` and ``trigger`` together. A third bit per event records
whether the frame counts toward ``FRAME_COUNT``, and a low ``arm_i`` while the
event is in flight clears it.

The decision takes the frame when its event found ``arm_i`` set, the
sequencer is not in a lead frame, and no frame is busy. Busy runs from the accepted event to the
output-timeline end of its frame, which the sequencer sees as
``out_rec_i.frame_end``. The copy of busy that the decision reads is cleared
two PFD cycles late, so that each event is judged by busy as it stood in its
own cycle P. A sync while busy pulses ``flag_sync_o``, also when ``arm_i`` has
been cleared during the frame.

``FRAME_COUNT`` is counted from the moment ``arm_i`` is set. In the clock after
a commit is applied, the sequencer compares the new count with the frames
started under the current arm. If the count is reached while a frame is busy
in the output timeline, that frame becomes the last.

The last frame's clear is sent early, so that every event seen from the first
edge of the next output cycle on finds ``arm_i`` clear until a write sets it
again. With E the PFD edge that follows the frame's last output cycle, the
clear runs as follows:

.. list-table::
   :header-rows: 1

   * - Edge
     - Action
   * - E - 2, the second edge of the last output cycle
     - ``arm_clear_o`` is registered from ``out_rec_i.frame_end`` and the
       one-clock delay of the strobe, so no path starts at ``pfd_stb_i``
   * - E - 1
     - ``imf_regs_ctrl`` clears ``arm``, and the sequencer restarts its count.
       A ``CTRL`` or ``STATUS`` read whose setup edge is E - 1 or later shows
       it clear
   * - E
     - a pin edge sampled at E or a trigger seen at E finds ``arm_i``
       clear, unless a ``CTRL`` write that completes at E sets ``arm``

``imf_regs_ctrl`` takes a ``CTRL`` write at the edge before the one at which
it completes. A write that completes at E therefore meets the clear at E - 1
and wins, so a write that sets ``arm`` without ``commit`` keeps it set and
starts a new count. The sequencer restarts the count at every clear, because
after such a write ``arm_i`` never reads low. Such a write that also sets
``commit`` lets the clear through and sets ``arm`` again at the apply, which
never falls in the clock of the clear because the apply waits out
``out_rec_i.frame_end``. A write of ``arm`` without ``commit`` that
completes at E - 1 or earlier finds ``arm`` still set, changes nothing, and
is followed by the clear.

Commit sequence
---------------

A commit is applied only while no frame runs in the lead timeline, at
least ``RampLat + PdLat + 1`` PFD cycles after the last lead frame ended, and
while no sync event is on its way to start a frame. The delay lets the last
records of the frame leave the ramp and predistortion units before the
profiles change under them. The sequence is:

#. Fetch entry ``shadow_first_i`` and its phase code from the shadow tables
   into a commit buffer. The prefetched first entry of the old configuration
   stays in place.
#. Raise ``commit_apply_o`` for one clock. In the same clock the commit buffer
   replaces the prefetched entry, and the preparation pipeline restarts. From
   the next clock, ``prof_i`` and ``frame_cfg_i`` carry the new configuration.

The apply also waits while ``out_rec_i.frame_end`` is set, which delays it by at
most three clocks. A commit that lowers the count is compared one clock after
its apply, and the arm clear is decided at edge E - 2, so an apply at E - 2
or E - 1 would come too late to make the running frame the last. Held past
the end, the commit counts as applied between frames, and the next frame is
the last.

A sync that will start a frame withholds the apply when it is detected while
the shadow fetch runs, or in the clock in which the apply would be raised.
The frame starts on the old entry and profiles, the commit buffer is dropped,
and the commit starts again from step 1 after the frame. An event counts from
the clock that detects it, which is two clocks after the pin edge or the clock
of the trigger pulse, until its frame starts. The same events keep the commit
from starting its shadow fetch.

An event that found ``arm_i`` clear does not withhold the commit, and neither
does an event that the busy test will refuse. A frame's tail, from its lead
end to its output end, is where such events meet a pending commit. The
sequencer derives the refusal early from busy in the event's own cycle. For
an event in the age register, busy in that cycle is ``out_busy_q`` for bit 0,
``out_busy_q`` or the first stage of the output-end delay for bit 1, and the
delayed copy of busy for bit 2, which is the value the due edge reads. For an
event in the clock that detects it, the cycle is the current one, except for a
pin edge sampled at the last edge of the previous cycle and for a trigger
that comes at a PFD edge, which belongs to the cycle that edge opens. The
sequencer tells these clocks apart from registers only. A register that
predicts the next PFD edge from the two clocks without a strobe keeps
``pfd_stb_i`` off the apply path, which relies on the strobe being high
exactly one clock in three. A simulation assertion records the judgement of
the clock that saw each event and checks that the age register keeps it up to
the due edge, unless a frame started by an earlier event comes in between.

Frequency control word
----------------------

The ramp computes the word of lead cycle L during PFD cycle L, spread over
its three clocks so that each clock holds at most one wide add:

.. list-table::
   :header-rows: 1

   * - Clock of the PFD cycle
     - Work
   * - 0
     - previous word plus slope (41 bits), distance to ``next_start`` in two
       halves: the lower 20 bits with their borrow, the upper 21 bits both
       without and with a borrow
   * - 1
     - saturate the sum, join the halves of the distance by the borrow,
       compare the distance with ``ret_step``, previous word plus and minus
       ``ret_step``
   * - 2
     - select by phase, loaded at the next PFD edge

The adders read a copy of the slope, the return step and ``next_start`` that
is one clock late, so that each add starts from a register. The sequencer
changes these values only at a chirp start or outside the return, one PFD cycle
or more before the ramp uses them, and assertions check that.

Idle cycles and ramp cycle 0 carry S, every further ramp cycle adds the slope,
and return cycle 0 adds it once more, so ramp cycle k carries S + k x slope
and return cycle 0 carries S + ``ramp_len`` x slope while nothing saturates. A
simulation check compares every ramp word with that product. A return cycle
moves toward ``next_start`` by ``ret_step`` and takes ``next_start`` once the
distance is at most ``ret_step``. ``flag_range_o`` pulses for every saturated
add and at the start of every chirp whose S saturated.

Outside frames the word holds. A ``park_load_i`` pulse is captured and takes
effect at the next PFD edge: if the record of that lead cycle is outside a
frame, its word is ``park_i`` x 2^8. A pulse that meets a lead frame is
dropped and the word is not changed.

Counters
--------

``frame_ctr_o`` counts frame starts in the output timeline since reset.
``chirp_ctr_o`` is set to 1 at a frame's first chirp start and counts each
later chirp start. Both change at the PFD edge of the chirp start, together
with ``chirp_start_o``. Each counter's increment is registered on every clock,
and the chirp start at the PFD strobe only loads it, so the late strobe drives
no carry chain.
