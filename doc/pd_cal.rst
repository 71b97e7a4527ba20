Predistortion and calibration
=============================

This note describes how ``imf_pd`` and ``imf_cal`` implement the
"Predistortion", "Tables and banks" and "Calibration" sections of the
interface specification. It gives you the slot plan, the arbitration, the
swap logic, the calibration pipeline and the update sequence with its clock
budget.

Clock slots
-----------

Every PFD cycle has three clocks. Slot 0 is the clock that begins at a PFD
edge, slot 1 and slot 2 are the two after it, so ``pfd_stb_i`` is high during
slot 2. A RAM request in a slot is presented during that clock and sampled by
the RAM at its closing edge. The record and FCW of lead cycle L are on the
inputs from the PFD edge that starts PFD cycle L + 1.

.. list-table::
   :header-rows: 1

   * - Clock edge after PFD edge L + 1
     - Step for lead cycle L
   * - end of slot 0
     - window decision, read of T[i], position and fraction registered
   * - end of slot 1
     - read of T[min(i + 1, 255)], T[i] registered, position advanced
   * - end of slot 2
     - difference d registered, FCW of lead cycle L held
   * - end of the next slot 0
     - product d x f registered
   * - end of the next slot 1
     - correction c registered, zero outside the window
   * - next PFD edge (L + 3)
     - sat(F + c x 2^10) on ``fcw_o``, range flag pulse

The window test in slot 0 needs two compares only, because the window end
``max(ramp, 64) - advance`` of every profile and ``-advance`` are registered
from the configuration. The position starts at zero and grows by ``pd_step``
once per window cycle, so no multiplier is needed.

Arbitration
-----------

RAM b holds bank b of every profile at address ``256 p + i``. In each clock
each RAM serves one requester, in this order.

.. list-table::
   :header-rows: 1

   * - Priority
     - Requester
     - Uses
   * - 1
     - predistortion
     - slots 0 and 1 of the RAM holding the active bank, in a window only
   * - 2
     - bus
     - any free slot, one access at a time
   * - 3
     - calibration
     - reads of the active bank and writes of the shadow bank, in the same
       clock when they fall in different RAMs

A bus read answers two clocks after its RAM slot and a write or swap one
clock after it is taken, so a bus access completes within 5 clocks. An error
answer needs no RAM. Calibration writes are granted only while ``pend[p]`` is
clear.

A calibration read or write is granted in the clock of its request, when the
RAM is free in that clock, and a request that is not granted must be held.
A granted write is written at the end of its clock. The data of a granted read
come with ``rd_valid`` in the next clock, one clock after the grant.

Swaps
-----

A swap request from the bus (``PD_SWAP``) or from calibration sets
``pend[p]`` at once. ``pend[p]`` is the OR of the decided swap and of the bus
requests that are still aged toward their decision. Swaps follow the
sequencer's record of the lead cycle (``lead_in_frame_i`` and
``lead_chirp_start_i``), which is one PFD cycle ahead of the ramp's record
that the window reads. Pending swaps apply in slot 0 of a lead record with
``chirp_start``, so ``sel`` toggles at the second clock edge of the chirp's
first lead cycle, and in every clock while the lead record is outside a frame.
A chirp-start apply takes only the decided swap, so a request that is still
undecided there stays pending for the next chirp and raises no collision. Two
requests merge, and pulse the collision flag, when they meet in the decided
swap: a bus request decided inside a frame while a decided swap waits, a
calibration request that meets one, or a decided swap and a new decision that
apply in one clock outside a frame.

The ramp's record in the PFD cycle of a lead chirp start is the last return
cycle of the chirp before, or outside a frame, so no window read of that cycle
straddles the toggle. The reads of the new chirp start at k = -``advance`` and
use the bank that is active then.

A bus swap belongs to the PFD cycle that holds the clock edge at which its
APB write completes. That edge comes two clocks after the unit takes the
request, which is always in the PFD cycle after the one that takes it. So the
unit decides each bus request in the first slot 0 after the strobe that
follows the clock that took it, against the lead record there.

* If that record starts a chirp, the request waits for the next chirp start.
* Outside a lead frame it applies there, from one clock before to one clock
  after the write completes.
* Otherwise it applies at the next chirp start.

A calibration request belongs to the lead cycle whose record is on the inputs
when it is taken, so it applies at the next slot 0 with ``chirp_start`` after
that cycle. ``imf_cal`` presents its request in the clock that decides the
report, and predistortion takes it at the edge that updates the report
registers. A ``CAL_CTRL`` write or a commit that disables the engine or
changes the profile in that clock drops both, so a request always names the
profile it was decided on, while the engine owns it, and never comes without
its report.

A swap still pending when the lead frame ends, such as the engine's request
after the last chirp's ramp, applies in slot 0 of the first lead cycle after
the frame, together with the bus requests of that cycle. It is a second swap
after the one applied at that chirp's start, not a second swap at one
boundary, so the one-swap-per-chirp check counts only swaps inside the frame.

The bus is refused, with nothing changed, for a write to an active bank, a
write while ``pend[p]`` is set, a write to either bank of the profile owned by
calibration and a swap whose mask includes that profile. Reads are always
taken. ``cal_o`` reports ``sel``, ``pend``, a ``swap_done`` pulse per profile
and a ``bus_touch`` pulse per profile for each accepted bus write or swap.

Calibration pipeline
--------------------

``imf_cal_acc`` takes one accepted monitor sample every 12 clocks at most, as
the monitor hands them over, and has twenty register stages. Its front end
``imf_cal_err`` holds stages 0 to 9, from the capture to the saturated error,
and hands the stage 9 sample and the addends of the count and the slope sums
to ``imf_cal_acc``, which holds stages 10 to 19, the sums and the accumulator
RAM. Every multiply is
split into products of digits of at most 10 bits, which later stages sum, and
every add wider than about 26 bits takes two stages (the slope sum three), the
lower part keeping its carry for the next. The synthesis tool trades spare
time for area until its layout estimate just meets the clock, so only such
short carry chains keep their slack before buffering.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - capture, k_m = k - ``MON_LATENCY.cycles``
   * - 1
     - lower half of P, c for k_m >= 0 and zero otherwise, products of the two
       9-bit digits of k_m and the four bytes of ``pd_step``; count, slope
       count and the slope addend
   * - 2
     - upper half of P, lower half of P - R - c, k_m x each byte of the step
   * - 3
     - P - R - c, zero before the window; lower half of the interval sum and
       the count; k_m x each half of the step
   * - 4
     - products of the four bytes of P - R - c and the two bytes of
       ``CAL_SCALE``; upper half of the interval sum; lower half of x
   * - 5
     - (P - R - c) x scale per byte; reference R; x, node i, fraction
       f = x[23:14] and the range test
   * - 6
     - (P - R - c) x scale per half
   * - 7, 8
     - e = floor((P - R - c) x scale / 2^16), lower half, then upper half
   * - 9
     - e saturated to 20 bits, and \|e\|
   * - 10
     - products of the two digits of \|e\| (e^2), and of the two 10-bit
       digits of e and the bytes of the step
   * - 11, 12
     - e x step per byte, then per half; e^2 into the square sum, lower half
       then upper half
   * - 13, 14
     - w = floor(e x step / 2^21), lower part, then upper part
   * - 15
     - products of the four bytes of w and f
   * - 16
     - w x f per half of w
   * - 17, 18
     - v = w x f, lower part, then floor(v / 2^10) and the lower half of the
       other weight
   * - 19
     - the weights of G[i] and G[i+1]
   * - then
     - six clocks of accumulator access for a binned sample: read G[i], read
       G[i+1], add the lower halves, add the upper halves with saturation,
       write G[i], write G[i+1]

The weight of G[i+1] is floor(v / 2^10) with v = w x f, and that of G[i] is
floor(w x (2^10 - f) / 2^10) = w - ceil(v / 2^10), so one product serves both
nodes. Stages 18 and 19 add ~floor(v / 2^10) to w, with a carry in of 1 when
v mod 2^10 is zero. A sample with f = 0 still writes G[i+1], with a weight of
zero. Each node sum is registered from the RAM before its add, and its lower
half is added a clock before its upper half and the saturation. A node whose
valid bit is clear reads as zero.

P is kept in two 16-bit halves, and stage 2 forms P - R - c from the new P as
P + ~R + ~c + 2, with c already zero for k_m < 0. At the first accepted sample
of a chirp P is zero and R counts as zero, so its offset is -c on the ramp and
zero before it. A sample before the window carries e = 0, so it adds nothing
to the square sum should its ``adc`` bit be set.

The sums take registered addends, which are zero in the clocks without a
sample, so no enable reaches their adders. A clear drops every sample in the
stages and the accumulator access, and the sums, the addends and the node
valid bits clear in the clock after it. A sample therefore counts for the pass
only if it was captured while the pass's chirps counted and no clear came
while it was in flight. Only samples that count keep ``busy_o`` high, so the drain at the end of a
pass does not wait for the next chirp's idle samples.

``imf_cal`` forms c = floor(``MON_LATENCY.fraction`` x ``CAL_BEAT_NOM`` /
2^12) from registered copies of both fields: the products of the fraction and
the four bytes of ``CAL_BEAT_NOM``, their sums per half, then the whole,
so c follows a write in four clocks. Bits 36:12 of the 37-bit product are
the 25-bit c.

Reference
~~~~~~~~~

Stage 1 registers whether k_m lies before the window and whether it lies in
the interval -advance - 128 <= k_m < -advance. A sample inside the interval
adds P to a 37-bit sum S and steps a 6-bit count, both cleared by the
chirp's first accepted sample. Every sample with k_m < -advance loads R with
its P, except the one that brings the count to 32, which loads
R = S[36:5], floor(S / 32). The monitor takes one sample per 12 clocks at
most, four PFD cycles, so the 128 cycles of the interval hold 32 samples at
most, and the 32nd is the last sample before the window. An assertion checks
that the count never passes 32. So R is the interval mean when all 32 samples
were accepted, P of the last sample before the window otherwise, and zero for
a chirp with no such sample, since its first accepted sample clears R. R is
loaded five clocks after its sample's capture, and the next sample reads it
in its stages 1 and 2, at least 13 clocks after, so every sample meets the
reference of all the samples before it. After the window opens R holds for
the rest of the chirp.

The monitor hands every sample over exactly 27 clocks after the clock in
which it arrived, with the output record of that clock. ``imf_cal`` delays
the chirp start and ramp end events of the output record by the same 27
clocks, so each event meets the samples of its own clock.

Pass and update sequence
------------------------

``imf_cal`` counts the chirp starts of ``CAL_CTRL.profile`` in the output
record as it arrives. A discarded, frozen or diverged pass ends at the ramp end
of its K-th chirp, so the count for the next pass starts again at that ramp
end, while the engine still evaluates the pass. An update drops those chirps
when it starts and counts again from the clock in which its swap applies, as
do a bus swap, an enable, a profile change and a commit. The chirps counted
early reach the sums and the nodes only from their ramp, after an idle of at
least 64 PFD cycles (192 clocks), and a frozen or diverged pass reports within
130 clocks of its ramp end, so the sums and the nodes are free again by then.
While the engine evaluates a pass, the samples it accepts are marked as not
counted, so the drain does not wait for them. After the ramp of the K-th chirp
has ended and the delayed end event has drained the pipeline, the engine runs
these steps.

#. Discard the pass if the count is zero or below ``CAL_MIN_SAMPLES``. A
   register compares the count with the minimum in every clock, which is
   safe because the count no longer changes during the drain. The report
   waits for clock 55 after the ramp end.
#. Divide the slope sum by the slope count and the square sum by the count
   at the same time, in two restoring dividers (48 clocks), then take the
   square root digit by digit (24 clocks).
#. Set the converged flag, or detect divergence, request the rollback swap and
   stop. A frozen or diverged pass waits for clock 130 after the ramp end,
   and ``freeze`` is the value that a register took at the ramp end.
#. Unless frozen, read T from the active bank and G, form
   U = sat18(T - round(G / 2^mu)) in three stages, smooth U over five nodes
   with the weights 1 2 2 2 1 in three more and write T' = floor((sum + 4) / 8)
   to the shadow bank. A queue of 16 entries decouples the reads from the
   writes, so one node moves per clock when the slots are free.
#. Request the swap and wait for it to apply before the next pass counts
   chirps.

The rounding takes floor(G / 2^mu) and adds bit mu - 1 of G, which equals
floor((G + 2^(mu-1)) / 2^mu), so the rounding half needs no wide add. The
values U stream through a window of five 18-bit registers. Node i leaves
it once U[i + 2] has arrived. At the ends the window repeats U[1] and U[2] for
nodes -1 and -2, and U[254] and U[253] for nodes 256 and 257, so the last two
nodes leave on two shifts without input after U[255]. The rounding half, 4, is
added with the centre tap. A weighted mean of 18-bit values stays in range, so
the sum needs no second saturation. The round trip from a table grant to the
write is about 12 clocks, which the 16 entries of the queue cover.

With the table RAMs free the update takes 256 clocks plus about 13 clocks of
pipeline and window. From the clock in which the ramp of the K-th chirp ends in
the output record to the swap request, the engine then takes 388 clocks: 27 of
event delay, 16 of drain, 49 of division, 25 of root, 1 of decision, 269 of
update and 1 to register the report. The drain is the rest of the last
ramp sample's way through the twenty stages and the accumulator access. In
the recipe the next chirp of the lead timeline starts 456 clocks after that
ramp end, so the swap applies at it.
When another profile's window holds the RAM of the shadow or active bank,
predistortion takes two slots in three, so by count the update takes about
790 clocks, inside the limit of 900. A bus access adds one clock.

Reporting
~~~~~~~~~

The rms, the mean and the converged decision stay in working registers until
the pass ends. ``CAL_PASSES``, ``CAL_RMS``, ``CAL_MEAN``, the result and the
previous-valid bit then change in one clock, the report clock, 55 clocks after
the ramp end for a discarded pass, 130 clocks after it for a diverged or
frozen pass, and in the clock after the update's last write. A timer that the
K-th ramp end starts holds the first two at their clocks, because a
``CAL_CTRL`` write or a commit then ends such a pass or leaves it at a clock
that software and the testbench know. The engine decides such a pass as soon
as the drain, the division and the root allow, which the assertions
``DiscardOnTime`` and ``DecisionOnTime`` check against the report clocks,
clears the sums and goes on counting, and only the report waits in a register.
A ``CAL_CTRL`` write or a commit that ends the pass before the report drops
it, so a diverged engine also leaves its stop, and a stopped engine shows
stopped from its report on. An update stopped by a bus swap reports *none* in
the clock it stops. A pass that a ``CAL_CTRL`` write or a commit ends reports
nothing, even in the clock in which its result was due. The engine drives the
pulses of the pass-done, converged and diverged flags in the report clock, and
the register file sets the flags at the edge that ends it, so ``FLAGS`` shows
them from the next clock, and ``irq_o`` of an enabled flag rises one clock
later. Assertions in ``imf_cal`` check that these fields change only with the
pass-done pulse and that each pulse counts one pass.

You read the four registers one at a time, so a pass that ends between two
of the reads shows some old fields and some new ones. Read ``CAL_PASSES``
first and last, and read again when it changed.

Why the update smooths
~~~~~~~~~~~~~~~~~~~~~~

The loop cannot follow the kink at the start of the ramp, and the part of that
error that a 256-node table can cancel needs large node-to-node steps in the
first dozen nodes. The plain law learns those steps slowly, at about 3 % a pass
near a period of two nodes, and while it does, the table rings at 1 to 2 MHz
into the start of the ADC window. On the recipe the window error then grows
from about 60 kHz after the first update to about 115 kHz after the fifth.
The 1 2 2 2 1 window has zeros at periods of two and four nodes (3.2 and
1.6 MHz at the recipe's node spacing), passes a constant unchanged, and keeps
the pass gain of 1 at low frequencies, so the first update still removes the
uncorrected lag. Mirroring about the end nodes keeps their gain at one for a
constant table.

Widths the specification leaves open
------------------------------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Beyond the range
   * - running error P
     - 32 bits signed
     - wraps
   * - P - R
     - 32 bits signed
     - wraps
   * - interval sum
     - 37 bits signed
     - cannot overflow
   * - interval count
     - 6 bits
     - at most 32
   * - reference R
     - 32 bits signed
     - cannot overflow
   * - e
     - 20 bits signed
     - saturates at +/-(2^19 - 1)
   * - square sum
     - 48 bits
     - saturates
   * - counts
     - 24 bits
     - saturate
   * - slope sum
     - 48 bits signed
     - cannot overflow
   * - rms
     - root of 24 bits
     - saturates to 18 bits
   * - mean
     - 32 bits signed
     - cannot overflow

P counts 2^-26 turn of the beat, so with the 2.5 ns delay line of the recipe
one MHz of RF error is about 168,000 LSB and 32 bits hold +/-12.8 GHz. P
follows the RF error from the chirp's first accepted sample, which a loop in
lock keeps within several MHz, three orders of magnitude inside the range.
R lies between the smallest and largest P before the window, so P - R
needs no more bits than P.

A slope error e_s is a 26-bit value, so its magnitude is at most 2^25. A pass
holds at most 255 chirps of at most 65,535 ramp cycles with one sample every
four cycles, fewer than 2^22 samples, so the slope sum stays within 2^47 and
the mean within 2^25, and the engine takes the mean's lower 32 bits from the
48-bit quotient without a clamp. For the same reason the 24-bit counts never
saturate.

A frozen pass reports the result *none*, because it changes no table. A pass
with a slope count of zero reports a mean of zero. A pass with a count of
zero has no rms and is discarded, also with ``CAL_MIN_SAMPLES`` at zero.
