Interface specification
=======================

Imphal-FMCW turns chirp profiles and a chirp table into a modulus stream for
the multi-modulus divider of a 19.0 to 20.25 GHz PLL, places every transmit
and receive event on its PFD cycle, and learns a per-profile predistortion
table from a delay-line beat signal. This document specifies everything that
is visible at the ports and registers. It is complete enough to write a
reference model from, and the testbench's model is written from it alone.
The second block, the interference detection and repair block, and the third,
the cascade calibration engine, are specified in their own parts at the end,
`Interference block`_ and `Cascade calibration engine`_.

Clocking and reset
------------------

The block has one clock, ``clk_i`` at 480 MHz, and one reset, ``rst_ni``.
The reset is asserted asynchronously and must be released synchronously to
``clk_i`` by the integrator's reset synchronizer. There is one clock domain,
so a reset always resets the whole block.

``pfd_stb_i`` is high for exactly one clock in three. It is aligned to the
divider's reference edge. A *PFD edge* is a rising edge of ``clk_i`` at which
``pfd_stb_i`` is sampled high. *PFD cycle n* is the interval from PFD edge n
to PFD edge n+1, so it contains three rising edges: PFD edge n and the two
edges after it. Every PFD-rate output (``div_mod_o``, ``chirp_start_o``,
``tx_en_o``, ``adc_valid_o``, ``tx_phase_o``) is registered and changes only
at PFD edges. ``frame_start_o`` is a registered one-clock strobe: it rises at a
PFD edge and falls at the next rising edge of ``clk_i``.

While ``rst_ni`` is low:

* ``pready_o`` and ``pslverr_o`` are low and no transfer is accepted,
* ``chirp_start_o``, ``frame_start_o``, ``tx_en_o``, ``adc_valid_o``,
  ``tx_phase_o`` and ``irq_o`` are low,
* the held phase corrections are zero (see `Phase corrections`_),
* ``div_mod_o`` is 118, the integer part of the ``PARK`` reset value,
* no monitor sample is taken.

The first PFD edge after the reset is released is PFD edge 0 of the lead
timeline (see `Timelines`_). Table RAM contents are undefined after reset.
Every register returns to its reset value.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - 480 MHz clock, three times the PFD rate
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset, released synchronously
   * - ``pfd_stb_i``
     - in
     - 1
     - PFD strobe, high one clock in three
   * - ``sync_i``
     - in
     - 1
     - frame sync from the reference domain, meets setup and hold at the pin
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 16
     - APB4 byte address, bits 1:0 ignored
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, accepted and not decoded
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data, zero outside a completing read
   * - ``pready_o``
     - out
     - 1
     - APB4 ready
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error, valid with ``pready_o``
   * - ``mon_valid_i``
     - in
     - 1
     - monitor ADC sample strobe, at most once every 12 clocks
   * - ``mon_i_i``, ``mon_q_i``
     - in
     - 16
     - beat sample, two's complement
   * - ``tx_offset_i``
     - in
     - 128
     - phase corrections, 16 codes of 8 bits, transmitter t in bits 8t+7:8t,
       sampled once per frame
   * - ``div_mod_o``
     - out
     - 8
     - divider modulus, presented one PFD cycle ahead
   * - ``chirp_start_o``
     - out
     - 1
     - high for the first PFD cycle of every chirp
   * - ``frame_start_o``
     - out
     - 1
     - high for the first clock of the first PFD cycle of every frame
   * - ``tx_en_o``
     - out
     - 16
     - transmitter enables, the profile's TX mask during the ramp, or one
       transmitter of it
   * - ``adc_valid_o``
     - out
     - 1
     - receive ADC window
   * - ``tx_phase_o``
     - out
     - 128
     - 16 phase words of 8 bits, transmitter t in bits 8t+7:8t, each the
       phase code plus the frame's correction
   * - ``irq_o``
     - out
     - 1
     - OR of the sticky flags enabled in ``IRQ_EN``, registered

Timelines
---------

The output timeline is the divider's. Output PFD cycle n is the cycle in which
the divider counts with modulus n. Every event output is asserted during the
output cycle it belongs to. The modulus for cycle n is driven on ``div_mod_o``
during cycle n-1.

Inside, the sequencer, ramp, predistortion and modulator work in a lead
timeline that runs exactly D = 9 PFD cycles ahead. The frequency control word
(FCW) of lead cycle L sets the modulus of output cycle L + 9, which appears on
``div_mod_o`` during PFD cycle L + 8. In the rest of this document a cycle
index belongs to the output timeline unless it says *lead*.

Chirps and frames
-----------------

A frame runs the active chirp table's entries ``first`` to ``last`` in order,
``loops`` times. Each entry names a profile. A chirp is an idle phase, a ramp
and a return:

.. list-table::
   :header-rows: 1

   * - Phase
     - Length in PFD cycles
   * - idle
     - ``max(idle + jitter, 64)``
   * - ramp
     - ``max(ramp, 64)``
   * - return
     - ``max(return, 8)``

A length below its minimum is raised to it and sets the configuration flag,
once per chirp that needed it. The next chirp's idle follows the return
directly. A frame ends with the last return of its last loop.

Each cycle of a chirp has a ramp-relative index k: idle cycles count
``-idle_len`` to ``-1``, ramp cycles 0 to ``ramp_len - 1`` and return cycles
``ramp_len`` to ``ramp_len + return_len - 1``.

Event outputs
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Output
     - High during
   * - ``chirp_start_o``
     - the first idle cycle of every chirp
   * - ``frame_start_o``
     - the first clock of the first idle cycle of a frame's first chirp, that
       is one clock from the PFD edge at which ``chirp_start_o`` rises for that
       chirp
   * - ``tx_en_o``
     - ramp cycles (k from 0 to ``ramp_len - 1``), equal to the profile's
       ``tx_mask``, or with the entry's ``tx_sel_en`` set to ``tx_mask`` AND
       the one-hot of ``tx_sel``, zero elsewhere
   * - ``adc_valid_o``
     - ramp cycles with ``adc_start <= k < adc_start + adc_len`` and
       ``k < ramp_len``
   * - ``tx_phase_o``
     - changes at each chirp start to the chirp's phase-code entry plus the
       frame's phase corrections, and holds between chirps and after a frame

``frame_start_o`` is high in no other clock. A frame has exactly one, also a
frame of one chirp, and ``frame_start_o`` is never high without
``chirp_start_o``.

Single-transmitter chirps
~~~~~~~~~~~~~~~~~~~~~~~~~

A chirp entry can narrow the profile's TX mask to one transmitter. With the
entry's ``tx_sel_en`` set, ``tx_en_o`` during the ramp of that chirp is the
profile's ``tx_mask`` AND the one-hot of ``tx_sel`` (bit ``tx_sel`` alone). It
is therefore zero for the whole chirp when the profile's mask bit ``tx_sel`` is
clear. With ``tx_sel_en`` clear, ``tx_en_o`` is the profile's ``tx_mask``. So
16 entries of one profile, with ``tx_sel`` 0 to 15, give a time-division MIMO
frame over all 16 transmitters.

Phase corrections
~~~~~~~~~~~~~~~~~

``tx_offset_i`` carries one 8-bit correction code C[t] per transmitter, in the
layout of ``tx_phase_o``, for example from a phase calibration engine. The
controller samples it once per frame, at the rising edge of ``clk_i`` at which
``frame_start_o`` becomes 1. That edge captures the value you drive on
``tx_offset_i`` in the clock just before it, so present the codes of a frame
no later than the clock before its first chirp start. The rest of the time
``tx_offset_i`` is ignored.

For every chirp of the frame, the first included, transmitter t's phase word
is

  ``tx_phase_o``\ [8t+7:8t] = (P[t] + C[t]) mod 256

where P[t] is transmitter t's word in the chirp's phase-code entry and C[t] the
sampled code. The addition wraps per transmitter and carries nothing into the
next one. The first chirp's phase words appear at the same PFD edge as the
sample is taken, so one frame always uses one set of codes. The sample is held
until the next frame's first chirp start, also after the frame ends, so
``tx_phase_o`` keeps the corrected word of the last chirp between frames. Each
frame uses its own sample, taken at its own first chirp start.

Reset clears the held codes to zero. With ``tx_offset_i`` at zero,
``tx_phase_o`` equals the chirp's phase-code entry.

Sync and arming
~~~~~~~~~~~~~~~

Setting ``CTRL.arm`` lets the sequencer wait for a sync event. With
``sync_src`` = 0 the event is a rising edge on ``sync_i``. With ``sync_src`` = 1
it is a write of 1 to ``CTRL.trigger``.

If ``sync_i`` is first seen high at any of the three rising edges of output
cycle P (the edge before it having seen it low), ``chirp_start_o`` of the
frame's first chirp is high during output cycle P + 12. For a trigger write,
P is the cycle that contains the edge at which the write completes. The
latency is the same for every frame and on every chip that shares the strobe.

``FRAME_COUNT.count`` frames run, each started by its own sync event, counted
from the write that sets ``arm``. ``CTRL.arm`` clears at the edge that
starts the last clock of the last of them in the output timeline, so a read
whose setup edge is that edge or later shows it clear. An event seen at the
first edge of the next output cycle or later finds it clear, unless a write
that completes at or before the event's edge sets it again. A count of zero
runs frames until ``arm`` is cleared by software. Clearing ``arm`` lets a
running frame finish and then stops. Writing 1 to ``arm`` while it is set
changes nothing.

A commit can lower the count to the number of frames started since ``arm``
was set, the running frame included, or below it. The frame that is busy when
the commit is applied is then the last, and ``arm`` clears with it as above.
When no frame is busy, the next frame is the last. A commit
written less than 6 PFD cycles before a frame ends in the output timeline may
make that frame or the next one the last.

At most one sync event is taken per PFD cycle. A second rising edge of
``sync_i`` in the same cycle is part of the same event (it cannot come from
the reference clock, whose edges are 6 clocks apart).

A sync event while a frame is busy is ignored and sets the sync-during-frame
flag, also when ``arm`` was cleared during that frame. A frame is busy from the
event that started it to the end of its last return in the output timeline. A
sync event while not armed and not busy is ignored without a flag.

An event is judged by ``arm`` as it stands after every write that completes
at or before the edge that sees the event. For ``sync_i`` that is the first
edge that samples it high. For a trigger it is the edge at which the trigger
write completes, so a write that sets ``arm`` and ``trigger`` together starts
a frame. An arm or disarm write that completes after that edge does not change
the outcome. An event that found ``arm`` clear starts nothing, and an event
that found it set starts its frame 12 cycles later even if ``arm`` is cleared
in between. Such a frame does not count toward ``FRAME_COUNT`` of a later arm.

Frequency control word
----------------------

The FCW is unsigned with 39 bits: 7 integer bits, 24 fraction bits and 8 bits
below the fraction, so N = FCW / 2^32. The profile's ``start`` register holds
FCW bits 38:8. A chirp's start word is

  S = sat(start x 2^8 + offset x 2^16)

where ``offset`` is the chirp entry's signed offset and sat() clamps to
0 .. 2^39 - 1. The FCW of each lead cycle of a chirp is

.. list-table::
   :header-rows: 1

   * - Cycle
     - FCW
   * - idle
     - F = S
   * - ramp cycle k
     - F_0 = S and F_k = sat(F_(k-1) + slope) for k > 0, so F_k = S + k x
       slope while in range
   * - return cycle 0
     - E = sat(F_(ramp_len-1) + slope), the exact end value S + ramp_len x slope
   * - return cycle r > 0
     - R_r = R_(r-1) moved toward S_next by ``ret_step``, and equal to S_next
       once the distance is at most ``ret_step``

``slope`` is signed in units of FCW LSB (2^-32 of N) per PFD cycle, so
negative slopes give down-chirps and zero gives CW. S_next is the start word
of the next chirp of the frame. For the frame's last chirp it is the start
word of the frame's first chirp. A return that does not reach S_next leaves a
step at the next idle.

Outside frames the FCW holds its last value. After reset it is
``PARK`` x 2^8. A write to ``PARK`` sets the held value for the first lead
cycle whose PFD edge is at or after the edge at which the write completes,
when no frame runs in the lead timeline in that cycle. A write whose first
such cycle falls inside a lead frame leaves the held value alone.

Every saturation in this section sets the modulus range flag.

Predistortion
-------------

Each profile p has a table T_p of 256 signed 18-bit entries in units of
2^-22 of N (38.1 Hz at the VCO, 153 Hz at RF) and an index step
``pd_step`` = 255 x 2^24 / ramp, in 8.24 format, computed by firmware.

The window of a chirp with ``pd_en`` set covers lead cycles with
``-advance <= k < ramp_len - advance``, where ``advance`` is
``CAL_ADVANCE``. At window cycle w = k + advance, the position is
x = w x ``pd_step`` (32 bits, no overflow for a correct step), i = x[31:24],
f = x[23:14] and

  d = T[min(i + 1, 255)] - T[i]  (19 bits signed)

  c = T[i] + floor(d x f / 2^10)

Outside the window, or with ``pd_en`` clear, c = 0. The corrected FCW is
sat(F + c x 2^10), and its saturation sets the modulus range flag. The
table of the profile's active bank is used.

``advance`` has 6 bits and the minimum idle is 64 cycles, so the window never
crosses a chirp boundary.

Tables and banks
~~~~~~~~~~~~~~~~

Each profile has two banks. ``PD_STATUS.sel[p]`` names the active bank, which
predistortion reads. Software and the calibration engine write only the other,
shadow, bank. A swap request (a write of 1 to ``PD_SWAP`` bit p, or the
calibration engine) sets ``pend[p]``. A bus request belongs to the cycle that
contains the edge at which its write completes. A pending swap is applied,
toggling ``sel[p]`` and clearing ``pend[p]``:

* inside a lead frame, at the first cycle L of the next chirp (its first idle
  cycle). The swap applies with the requests of the cycles before L. A request
  of cycle L or later waits for the following chirp,
* after the last chirp of a lead frame, in the first cycle after the frame,
  together with the requests of that cycle. Every request from the last chirp
  start on thus becomes one swap,
* otherwise outside a lead frame, at most 4 clocks after the bus write or the
  engine's request completes, so a ``PD_STATUS`` read that starts after that
  shows it.

A request for p merges with a pending swap of p, and sets the bank-swap
collision flag, when both are applied at the same point. A request of cycle L
does not merge with a swap that is applied at L. That swap is applied first,
and ``pend[p]`` stays set after L for the request, which is served at the
next chirp.

While ``pend[p]`` is set, a bus write to p's shadow bank ends with PSLVERR. A
bus write to a bank that is active ends with PSLVERR. While calibration is
enabled for profile p (``CAL_CTRL.en`` = 1 and ``CAL_CTRL.profile`` = p), bus
writes to either bank of p and bus swap requests
for p end with PSLVERR and change nothing. Reads of either bank are always
allowed.

Modulator
---------

The modulator is a MASH 1-1-1 with 24-bit accumulators. Its input for lead
cycle L is u = N x 2^24 + F, the corrected FCW's bits 38:8 (N the integer
part, F the 24-bit fraction). With d[L] the dither bit and all registers zero
after reset:

  a1[L] = (a1[L-1] + F[L]) mod 2^24, c1[L] its carry

  a2[L] = (a2[L-1] + a1[L] + d[L]) mod 2^24, c2[L] its carry

  a3[L] = (a3[L-1] + a2[L]) mod 2^24, c3[L] its carry

  y[L] = c1[L] + c2[L] - c2[L-1] + c3[L] - 2 c3[L-1] + c3[L-2]

  m[L] = min(max(N[L] + y[L], MOD_MIN), MOD_MAX)

and m[L] is the modulus of output cycle L + 9. y is in -3 .. 4. Adding the
dither bit at the second accumulator gives the same shaped dither as adding
d[L] - d[L-1] to the first stage, while every carry stays 0 or 1. Unclamped
moduli obey, bit-exact,

  2^24 x m[L] = u[L] + d[L] - d[L-1] - (a3[L] - 3 a3[L-1] + 3 a3[L-2] - a3[L-3])

A clamped modulus sets the modulus range flag. With dither off and F = 0, the
modulus is N on every cycle once the three accumulators are zero, as they
are after reset. Residues left by an earlier fraction still give a pattern
around N whose running sum of (m - N) stays within -3 .. 3.

The dither bit is d[L] = s_L[0] when ``MASH_CTRL.dither_en`` is set and 0
otherwise. s is a 23-bit LFSR, s_(L+1) = {s_L[21:0], s_L[22] ^ s_L[17]}. It
steps once every lead cycle whether dither is on or not. s_0 is the reset
value of ``MASH_SEED``. A write to ``MASH_SEED`` sets s to the written value
(zero is replaced by 1) for the first lead cycle whose PFD edge is at or after
the edge at which the write completes. ``MASH_CTRL`` and ``MOD_LIMITS``
likewise take effect from that lead cycle.

After reset ``div_mod_o`` holds 118 until it presents m[0] during PFD cycle 8.

Linearity monitor
-----------------

The monitor takes 16-bit I/Q samples of the delay-line beat. A sample is
*eligible* when calibration is enabled and the output-timeline cycle in which
it arrives belongs to a chirp of ``CAL_CTRL.profile`` in its idle or ramp.
Other samples are ignored. A sample less than 12 clocks after the previous
``mon_valid_i`` sets the monitor flag and is dropped.

For each eligible sample the monitor computes the phase, an 18-bit unsigned
angle where 2^18 is a full turn, with an error of at most 3 LSB against
double-precision ``atan2(Q, I)`` for every vector whose magnitude is above
1/64 of full scale (512), and the magnitude in input LSB with an error below
1 LSB. A magnitude below ``MON_CFG.min_mag`` rejects the sample, so a vector
within 1 LSB of the threshold may go either way.

A sample arrives in the output cycle whose record holds in the clock in which
``mon_valid_i`` is high. A strobe sampled at PFD edge n therefore arrives in
cycle n - 1, like a strobe sampled at the two edges before it.

Let k be the sample's ramp-relative index at arrival and
k_m = k - ``MON_LATENCY.cycles`` the index of the RF it measured. For an accepted
sample that is not the first accepted sample of its chirp, the slope error is
a signed value with 8 fraction bits (units of 2^-8 phase LSB):

  e_s = floor(v / 2^8), v = ((phase - last) x 2^16 - n x ``CAL_BEAT_NOM``)
  taken modulo 2^34 as a signed 34-bit value

  n = max(k_m, 0) - max(k_last, 0)

where ``last`` and k_last are the phase and k_m of the previous accepted
sample of the chirp. n counts the ramp cycles between the two RF instants, so
the expected advance is zero in idle, grows with the gap when samples are
rejected, and covers only the ramp part of the interval in which the ramp
starts. Subtracting it before the wrap keeps a gap of several samples correct
while the true deviation stays under half a turn. The first accepted sample of
a chirp has e_s = 0.

Clearing and setting ``CAL_CTRL.en`` inside a chirp does not restart the
chirp's measurement. More than ``MON_CFG.max_gap`` rejected samples in a row
end the measurement of that chirp: no further sample of the chirp is used and the monitor flag is
set.

Calibration
-----------

The calibration engine works on profile ``CAL_CTRL.profile``. It accumulates
per chirp and updates the shadow bank once every K = ``CAL_CTRL.chirps``
chirps.

Running error
~~~~~~~~~~~~~

Per chirp the engine keeps a running phase error P. It is zero at the chirp's
first accepted sample, and every later accepted sample adds its slope error,
P = P + e_s. Its zero is the reference R, taken from the accepted samples in
the last 128 PFD cycles before the predistortion window opens
(-advance - 128 <= k_m < -advance), when the loop has settled after the
return. At one sample every 12 clocks that interval holds 32 samples. When
all 32 are accepted, R = floor(S / 32), where S is the sum of their P. Otherwise
R is P at the last accepted sample before the window, and with none, R is
zero. Averaging over the interval keeps the noise of a single sample out of
the reference, which a pass would otherwise learn as a frequency offset, and
the interval ends at the window, so a short idle does not move it into the
settling after the return. `Idle and return for a valid reference`_ gives the
shortest idle for a given return.

The delay from the RF to the monitor is in general not a whole number of PFD
cycles. A sample then measures the RF d = ``MON_LATENCY.fraction`` / 16 of a
PFD cycle later than ramp cycle k_m. In idle, where R is taken, that makes no
difference, but on the ramp the sample sees the frequency higher by d times
the slope, which a pass would learn as a constant offset. Ramp samples
(k_m >= 0) therefore subtract

  c = floor(``MON_LATENCY.fraction`` x ``CAL_BEAT_NOM`` / 2^12)

from P, and c = 0 for k_m < 0. Every accepted sample with k_m >= -advance has
the frequency error in table LSB

  e = floor((P - R - c) x ``CAL_SCALE`` / 2^16)

Binning
~~~~~~~

A sample with k_m >= 0 has table position x = k_m x ``pd_step`` (8.24).
Samples with x >= 255 x 2^24 are not binned, but they still count for the
square sum, the count and the slope sums below. With i = x[31:24],
f = x[23:14] and

  w = floor(e x ``pd_step`` / 2^21)

the engine adds floor(w x (2^10 - f) / 2^10) to accumulator G[i] and
floor(w x f / 2^10) to G[i+1]. Each sample is thus spread over its two nodes
with the weights of the linear interpolation that predistortion applies, so
every node collects the same total weight whatever the sample phase. With
equal weights a node would sum 12, 13 or 14 samples of the recipe, and that
pattern would leave a ripple at the node rate. Summed over a chirp, a node
collects about 2e, so the gain of a pass is 2 x mu x K. The smoothing in the
update keeps that gain for slow errors and removes table patterns with a
period of two or four nodes, which the loop cannot follow and which the
transient at the ramp start would otherwise build up. Every G starts each
pass at zero. Accepted samples with ``adc`` set also add e^2 to a square sum and
one to a count, and every accepted sample with k_m >= 0 adds e_s to a slope
sum and one to a slope count.

Pass
~~~~

A pass is K chirps of the calibrated profile. Every point in time below is a
clock of the output timeline. A chirp starts in the clock in which
``chirp_start_o`` is asserted, and its ramp ends in the first clock after its
last ramp cycle. A chirp counts for a pass when it starts in a later clock than
each of the following:

* the clock in which ``CAL_CTRL.en`` is set, ``CAL_CTRL.profile`` changes or a
  commit is applied,
* the clock in which the last swap of the profile applies,
* the end of the previous pass.

A pass that is discarded, frozen or diverged ends in the clock in which the ramp
of its K-th chirp ends. A pass that updates the table ends when its swap
applies. The next pass can therefore count chirps while the engine still
evaluates the previous one, and the rule does not depend on how long the
evaluation takes. After a diverged pass the engine stops and counts no chirp.
A chirp is counted at its output-timeline start, and K is compared with the
count there. A ``CAL_CTRL`` write that changes K therefore applies to the pass
in progress from its next counted chirp, and the pass ends with the first
chirp that brings its count to the new K or past it.
When the K-th chirp's ramp has ended and its samples have been binned:

#. If the count is zero or below ``CAL_MIN_SAMPLES``, the pass is discarded.
   A pass without an accepted ``adc`` sample has no rms, so it is discarded
   whatever ``CAL_MIN_SAMPLES`` holds. The table, the previous rms and the
   previous-valid bit are not changed. The result is *discarded*.
#. Otherwise rms = floor(sqrt(floor(square sum / count))) and the mean slope
   error is floor(slope sum / slope count), with 8 fraction bits, reported in ``CAL_RMS`` and
   ``CAL_MEAN``. If rms < ``CAL_CONV_THR``, the converged flag is set.
#. If the previous-valid bit is set and rms > 2 x the previous rms, the
   diverged flag is set, a swap of the profile is requested, which restores
   the table that was active before the last update, and the engine stops
   until ``CAL_CTRL.en`` is cleared and set again. The result is *diverged*.
#. Otherwise, unless ``CAL_CTRL.freeze`` was set in the clock in which the
   ramp of the K-th chirp ended, every node is written to the
   shadow bank as

     U[i] = sat18(T[i] - round(G[i] / 2^mu))

     T'[i] = floor((U[i-2] + 2 U[i-1] + 2 U[i] + 2 U[i+1] + U[i+2] + 4) / 8)

   where round(v / 2^mu) = floor((v + 2^(mu-1)) / 2^mu) for mu > 0, T is the
   active bank, and U is mirrored about the end nodes: U[-1] = U[1],
   U[-2] = U[2], U[256] = U[254] and U[257] = U[253]. A swap is requested.
   The result is *updated*.
#. The previous rms is set to rms. The previous-valid bit is set by an update
   and cleared by every other result that reaches step 2.

The learned slope is only as accurate as ``CAL_BEAT_NOM``, and ``CAL_MEAN``
reports the residual so that software can trim it.

Reporting
~~~~~~~~~

Every pass that reaches step 2 or is discarded is reported in one clock. In
that clock ``CAL_PASSES`` is incremented and ``CAL_RMS``, ``CAL_MEAN`` and
the result and the previous-valid bit in ``CAL_STATUS`` take their new
values. The swap request of a diverged pass or of an update is taken by
predistortion at the clock edge that starts that clock, so ``pend[p]`` is set
in it too. The pass-done, converged and diverged flags are set in the clock
after that clock. Fields that a result does not change hold their value.

.. list-table::
   :header-rows: 1

   * - Result
     - ``CAL_RMS``, ``CAL_MEAN``, converged flag
     - Result field
     - Previous valid
     - Swap request
   * - discarded
     - hold
     - discarded
     - hold
     - none
   * - frozen
     - new
     - none
     - cleared
     - none
   * - diverged
     - new
     - diverged, stopped bit set
     - cleared
     - rollback swap
   * - updated
     - new
     - updated
     - set
     - update swap
   * - update stopped by a bus swap
     - new
     - none
     - cleared
     - none

An update that a bus swap of the profile stops before its swap request is
reported with the result *none* and counts in ``CAL_PASSES``. The report
shows at these clocks, counted from the clock in which the K-th chirp's ramp
ends to the first clock that shows it:

.. list-table::
   :header-rows: 1

   * - Result
     - Report
   * - discarded
     - exactly 55 clocks
   * - frozen or diverged
     - exactly 130 clocks
   * - updated, with its swap request
     - 355 to 1,030 clocks, plus one clock for every bus access to a bank RAM
       during the update

An update, from the decision to the swap request, takes at most 900 clocks
plus one clock for every bus access to a bank RAM during it.

``CAL_CTRL`` writes act as follows. Setting ``en`` clears ``CAL_PASSES`` and
the previous-valid bit and starts counting chirps. Clearing ``en`` clears the
busy and stopped bits and ends a pass in progress without a result or swap.
Changing ``profile`` or applying a commit while the engine is enabled ends a
pass in progress in the same way and starts a new count. A profile change or a
commit clears the previous-valid bit also while the engine is disabled, as does
any bus write or bus swap request that touches the calibrated profile's table.
None of these changes ``CAL_RMS``, ``CAL_MEAN`` or the result, and only
setting ``en`` changes ``CAL_PASSES``. A stopped engine stays stopped until
``en`` is cleared, and clearing it is enough to clear the stopped bit. Busy
takes its new value in the clock in which a ``CAL_CTRL`` write completes, and
the stopped bit, the previous-valid bit and ``CAL_PASSES`` take theirs in the
next clock, so a read that follows the write always shows them.

Passes ended early
~~~~~~~~~~~~~~~~~~

A pass in progress runs until its report. A disable, a profile change or a
commit ends it when it takes effect before the clock that shows the report:
a ``CAL_CTRL`` write in the clock in which it completes, a commit in the
clock in which it is applied. A pass that is ended reports
nothing and requests no swap, and the next count starts as described above.
One that is not ended keeps its report and its swap, which applies at the
next lead chirp start, or outside a lead frame within 4 clocks, also when the
engine no longer owns the profile. The outcome of each request that can meet
a pass is:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Request
     - Outcome
   * - disable, profile change or commit up to the clock of the K-th ramp
       end
     - the pass ends without a result
   * - the same after the ramp end of a discarded, frozen or diverged pass
     - exact: the pass ends without a result when the request takes effect
       before clock 55 (discarded) or 130 (frozen, diverged) after the ramp
       end, and is reported with its rollback swap otherwise. A commit
       applied at the end of a frame is given only to its PFD cycle (see
       `Configuration and commit`_), so within 12 clocks of those report
       clocks the order is free
   * - the same before clock 355 after the ramp end of an updating pass
     - exact: the update ends without a result or swap
   * - the same from clock 355 to the update's latest report
     - the order is free: the update may have reported, with its swap, or
       may end without a result or swap
   * - the same after the update's latest report
     - exact: the update is reported and its swap applies
   * - change of ``freeze``
     - exact: a pass takes ``freeze`` as it stands in the clock of its K-th
       ramp end, and a change at any other clock ends nothing
   * - bus write or swap request of the calibrated profile's tables
     - refused with PSLVERR while the engine owns the profile, the pass goes
       on
   * - write of the calibrated profile's shadow registers
     - no effect until a commit applies it, which then ends the pass as a
       commit

An update that ends without a result has written part of the shadow bank, so
each of its entries holds either its old or its new value. Write the shadow
bank again before you swap it in by the bus. The engine's next update
rewrites every entry. Where the order is free, ``CAL_PASSES`` tells the two
outcomes apart: read right after the request that ended the pass, it shows
the count with the update's report or the count without it. The testbench's
model accepts both and follows the one that the design shows.

Idle and return for a valid reference
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

R stands for the frequency that the loop holds in idle, so the loop must have
settled from the previous chirp's return before the reference interval
begins. RF cycle k_m of the idle lies idle + k_m PFD cycles after the
return's last cycle, and the interval begins at k_m = -advance - 128, so
firmware chooses

  idle >= advance + 128 + T_s

where T_s is the number of PFD cycles after the return within which the RF
error of the loop falls below 20 kHz and stays there. The error then decays
through the interval, so its mean over the interval, which R takes and a pass
learns as a constant offset, stays below 9 kHz, under a tenth of the recipe's
100 kHz rms target.

T_s depends on the loop and on the return's RF step per PFD cycle,
s = 4 x 160 MHz x ``ret_step`` / 2^32, for a return that reaches its target.
For the loop of the reference design, 1 MHz at the band centre and 1.33 MHz
at 19.0 GHz, third order with both filter poles at twice the loop frequency,
the error after a return rings at about 1.2 MHz with an envelope that falls by
a factor e every 67 PFD cycles (0.42 us), from a first peak of about 10 x s,
at most the return's span. So T_s is about 50 + 67 x ln(10 x s / 20 kHz). The
worst case over the band, from stepping the bench's plant equations
(``dv/plant/imf_pll_model.sv``) with the ideal fractional modulus, is:

.. list-table::
   :header-rows: 1

   * - s, RF per PFD cycle
     - T_s, PFD cycles
   * - up to 1 MHz
     - 460
   * - up to 4 MHz
     - 540
   * - up to 8 MHz
     - 600
   * - up to 16 MHz
     - 660
   * - up to 32 MHz
     - 720
   * - up to 64 MHz
     - 780
   * - any, up to 5 GHz in 8 cycles
     - 820

The recipe's return of 2.4 GHz in 160 cycles from 76.0 GHz, s = 15.1 MHz, has
T_s = 646 by the same model, against 660 for the worst case of its range, so
with an advance of 24 its idle must be at least 798 cycles, or 812 by the
table. The recipe's 800 meets the first bound with 2 cycles to spare, and the
bench measures its idle error over the interval at up to 3 kHz (``make test``,
``cal_linearity``). A longer return lowers s and T_s, a shorter one raises
them, so idle and return trade against each other: for the recipe's span, idle
plus return comes to 907 to 993 cycles for any return of 16 to 200 cycles. The
short chirp of 200 idle and 32 return cycles over 192 MHz (s = 6.2 MHz) needs
an idle of 748, and with 200 its reference lies in the ringing. A loop of
another bandwidth or damping needs its own T_s, since the envelope's time
constant scales with the inverse of the loop frequency.

Configuration and commit
------------------------

Profiles, the chirp table, the phase-code table, ``FRAME_RANGE``,
``FRAME_LOOPS``, ``FRAME_COUNT`` and ``CAL_ADVANCE`` are double-buffered.
Software writes the shadow copy and then writes 1 to ``CTRL.commit``. From then
until the commit is applied, ``CTRL.commit`` reads 1 and every write to the
shadow configuration ends with PSLVERR and changes nothing.

A commit is applied between frames:

* when no frame is busy in the lead timeline, within 6 PFD cycles of the
  commit write, but no earlier than 4 PFD cycles after the last lead frame
  ended, so that its last words have left the ramp and predistortion,
* otherwise 4 to 8 PFD cycles after the running frame ends in the lead
  timeline, so before it ends in the output timeline.

Before it applies a commit, the sequencer fetches the next frame's first
entry and phase code from the shadow tables. It then copies every shadow
register to its active copy and swaps the roles of the two chirp tables and of
the two phase-code tables, in one clock. After a commit the shadow tables hold
the previous active tables, so software rewrites every entry it uses. A sync
event that starts a frame while that fetch is in progress starts the frame on
the old configuration, and the commit waits for the end of that frame.

After reset no configuration is valid. A write that sets ``CTRL.arm`` before
the first commit has been applied is refused: ``arm`` stays clear and the
configuration flag is set. A write that sets ``arm`` and ``commit`` together
applies the commit first and sets ``arm`` when it is applied.

APB behaviour
-------------

Every access takes at least one wait state: ``pready_o`` is low in the first
clock of the access phase. Register accesses complete in the second clock.
With the setup edge s of an access (the edge that samples ``psel_i`` high and
``penable_i`` low), a register access completes at edge s + 2. A read returns
the registers as they stand after edge s, and a write changes them at edge
s + 1.
Table reads and writes, and writes to ``PD_SWAP``, complete within 12 clocks.

An access ends with PSLVERR and changes nothing when it:

* addresses an unmapped word,
* writes a table word with ``pstrb_i`` other than 4'b1111,
* writes a read-only register (``ID``, ``STATUS``, counters, calibration
  status, active profiles),
* writes the shadow configuration while a commit is pending,
* writes a predistortion bank that is active, or shadow and pending, or owned
  by the calibration engine, or requests a swap of a profile owned by it.

Register writes honour ``pstrb_i`` byte by byte. A write with ``pstrb_i`` = 0
to a writable register changes nothing and succeeds. This holds for ``PARK``
and ``MASH_SEED`` too, so such a write loads neither the held FCW nor the
LFSR. Reserved bits read 0.

Concurrent requests
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests that meet
     - Outcome
   * - sequencer fetch and bus access to a chirp or phase-code RAM
     - the fetch goes first, the bus access waits
   * - predistortion reads and calibration or bus access to a bank RAM
     - predistortion goes first, then the bus, then calibration
   * - swap request in the chirp-start cycle
     - waits for the next chirp start
   * - bus access and a swap applied at the start of lead cycle L
     - ``sel[p]`` toggles and ``pend[p]`` clears at the second clock edge of
       lead cycle L. A ``PD_STATUS`` read that completes at PFD edge L + 1 or
       later, and a bank write that completes at the edge after it or later,
       see the new roles, and earlier ones see the old roles.
   * - two swap requests for one profile
     - merged, collision flag set
   * - sync event and commit apply in one clock
     - the frame starts on the old configuration, the commit waits for its end
   * - ``arm`` and ``commit`` in one write
     - commit applied first, then armed
   * - a unit setting a flag and a bus write clearing it in one clock
     - the flag stays set
   * - the ``arm`` clear after the last counted frame, and a write that sets
       ``arm`` without ``commit`` and completes at the first edge of the next
       output cycle
     - ``arm`` stays set, and ``FRAME_COUNT`` counts again from that write
   * - ``arm`` and ``commit`` written together while the last counted frame
       runs
     - a commit applied before the frame ends in the output timeline leaves
       ``arm`` set, and it clears with the frame. A commit applied after
       that end sets ``arm`` again, and ``FRAME_COUNT`` counts again from
       the apply. A write less than 6 PFD cycles before the frame ends may
       take either outcome.
   * - ``arm`` cleared while a frame runs
     - the frame finishes, no further frame starts
   * - ``CTRL.commit`` written while a commit is pending
     - merged with the pending commit, no error
   * - ``CTRL.arm`` written alone in the clock in which the first commit is
       applied
     - refused, configuration flag set
   * - one ``CTRL`` write changing ``sync_src`` and setting ``trigger``
     - the trigger is taken with the new ``sync_src``
   * - a staging word written while a commit is pending
     - PSLVERR, like every shadow write
   * - partial entry (words written without the last word)
     - staged only, the RAM is unchanged; reads return the RAM

Register map
------------

All registers are 32 bits. Fields are listed from bit 0. RW fields reset to
the value given, others to zero.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 68

   * - Offset
     - Name
     - Type
     - Fields
   * - 0x000
     - ID
     - RO
     - 31:0 0x494D4601
   * - 0x004
     - CTRL
     - RW
     - 0 ``arm``; 1 ``sync_src`` (0 pin, 1 trigger); 2 ``commit`` (write 1,
       reads 1 while pending); 3 ``trigger`` (write 1, reads 0)
   * - 0x008
     - STATUS
     - RO
     - 0 armed; 1 waiting for sync; 2 frame busy in the lead timeline;
       3 frame busy in the output timeline; 4 commit pending;
       5 configuration valid; 6 calibration busy. Bit 2 is set from a frame's
       first to its last lead cycle, and bit 3 from the frame's first lead
       cycle to the end of its last return in the output timeline. Bit 1 is
       ``arm`` set with bits 2 and 3 clear, so it still reads 1 in the 3 PFD
       cycles between an accepted sync event and the frame's first lead
       cycle.
   * - 0x00C
     - FLAGS
     - W1C
     - 0 modulus range; 1 bank-swap collision; 2 sync during frame;
       3 configuration; 4 calibration diverged; 5 calibration converged;
       6 monitor; 7 calibration pass done. A flag whose clock this document
       does not give reads 1 within 27 clocks of the lead cycle, event,
       request or sample that sets it.
   * - 0x010
     - IRQ_EN
     - RW
     - 7:0 enable per flag
   * - 0x014
     - FRAME_RANGE
     - shadow
     - 7:0 ``first``; 15:8 ``last`` (``last`` below ``first`` runs ``first``
       alone and sets the configuration flag at commit)
   * - 0x018
     - FRAME_LOOPS
     - shadow
     - 15:0 ``loops``, 1 to 65,535 (0 is taken as 1 and sets the
       configuration flag at commit); reset 1
   * - 0x01C
     - FRAME_COUNT
     - shadow
     - 15:0 frames per arm, 0 for until disarmed; reset 1
   * - 0x020
     - FRAME_CTR
     - RO
     - frames started since reset, output timeline, wraps
   * - 0x024
     - CHIRP_CTR
     - RO
     - chirps started in the current or last frame, output timeline, cleared
       at each frame's first chirp start and then counting it
   * - 0x028
     - PARK
     - RW
     - 30:0 parking FCW bits 38:8; reset 118 x 2^24 + 0xC00000
   * - 0x02C
     - MASH_CTRL
     - RW
     - 0 ``dither_en``; reset 0
   * - 0x030
     - MASH_SEED
     - RW
     - 22:0 LFSR seed; reset 0x01ACE5
   * - 0x034
     - MOD_LIMITS
     - RW
     - 7:0 ``MOD_MIN``, reset 115; 15:8 ``MOD_MAX``, reset 131
   * - 0x040
     - CAL_CTRL
     - RW
     - 0 ``en``; 1 ``freeze``; 6:4 ``profile``; 11:8 ``mu`` (mu = 2^-mu);
       23:16 ``chirps`` K (0 is taken as 1); reset mu 4, chirps 8
   * - 0x044
     - CAL_ADVANCE
     - shadow
     - 5:0 predistortion advance in PFD cycles
   * - 0x048
     - CAL_SCALE
     - RW
     - 15:0 signed, 8 fraction bits, table LSB per phase LSB
   * - 0x04C
     - CAL_BEAT_NOM
     - RW
     - 31:0 signed, 16 fraction bits, expected phase advance in phase LSB
       per PFD cycle of the ramp
   * - 0x050
     - CAL_CONV_THR
     - RW
     - 17:0 convergence threshold in table LSB
   * - 0x054
     - CAL_MIN_SAMPLES
     - RW
     - 15:0 fewest ADC-window samples for a valid pass; reset 64
   * - 0x058
     - CAL_STATUS
     - RO
     - 0 busy (enabled and not stopped); 1 previous valid; 2 stopped after
       divergence;
       5:4 last result (0 none, 1 updated, 2 discarded, 3 diverged)
   * - 0x05C
     - CAL_RMS
     - RO
     - 17:0 rms of the last valid pass in table LSB
   * - 0x060
     - CAL_MEAN
     - RO
     - 31:0 signed mean slope error of the last valid pass, 8 fraction bits
   * - 0x064
     - CAL_PASSES
     - RO
     - 15:0 passes completed since enable
   * - 0x070
     - MON_CFG
     - RW
     - 15:0 ``min_mag``; 23:16 ``max_gap``; reset 512 and 8
   * - 0x074
     - MON_LATENCY
     - RW
     - 7:0 ``cycles``, 11:8 ``fraction``: delay from RF to the monitor's
       input (delay line and ADC) in PFD cycles and sixteenths of a PFD cycle
   * - 0x080
     - PD_SWAP
     - WO
     - 7:0 write 1 to request a swap of profile p; reads 0
   * - 0x084
     - PD_STATUS
     - RO
     - 7:0 ``sel``; 15:8 ``pend``
   * - 0x100
     - PROFILE[p]
     - shadow
     - 8 words at 0x100 + 32p, see below
   * - 0x200
     - ACTIVE[p]
     - RO
     - the active copy of PROFILE[p], same layout
   * - 0x1000
     - CHIRP[j]
     - shadow
     - 2 words at 0x1000 + 8j, see below
   * - 0x2000
     - PCODE[j]
     - shadow
     - 4 words at 0x2000 + 16j, see below
   * - 0x4000
     - PDTAB
     - table
     - word at 0x4000 + 4 x (2048 b + 256 p + i): bank b, profile p, entry i,
       17:0 signed, read sign-extended

Profile words
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - START
     - 30:0 FCW bits 38:8 (N x 2^24 + fraction)
   * - 0x04
     - SLOPE
     - 31:0 signed, FCW LSB per PFD cycle
   * - 0x08
     - TIMING
     - 15:0 ``idle``; 31:16 ``ramp``
   * - 0x0C
     - RETURN
     - 15:0 ``return`` length
   * - 0x10
     - RET_STEP
     - 31:0 return step, FCW LSB per PFD cycle
   * - 0x14
     - ADC
     - 15:0 ``adc_start``; 31:16 ``adc_len``
   * - 0x18
     - TX
     - 15:0 ``tx_mask``; 16 ``pd_en``
   * - 0x1C
     - PD_STEP
     - 31:0 index step, 8.24

Chirp and phase-code entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A chirp entry has two words.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Word
     - Bits
     - Field
   * - 0
     - 15:0
     - ``offset``, signed, in units of 2^16 FCW LSB
   * - 0
     - 23:16
     - ``jitter``, idle cycles added
   * - 0
     - 31:24
     - ``pcode``, phase-code index
   * - 1
     - 2:0
     - ``profile``
   * - 1
     - 7:4
     - ``tx_sel``, transmitter index 0 to 15
   * - 1
     - 8
     - ``tx_sel_en``, 1 to enable transmitter ``tx_sel`` alone (see
       `Single-transmitter chirps`_)

The other bits of word 1 (3 and 31:9) are reserved. Writes ignore them and
reads return 0.

A phase-code entry has four words. Word w holds the phase words of
transmitters 4w to 4w+3, transmitter 4w+b in bits 8b+7:8b.

Because the RAMs have no write mask, an entry is written through a staging
register. A write of any word but the last stores that word in the staging
register of its table and leaves the RAM unchanged. A write of the last word
(word 1 of a chirp entry, word 3 of a phase code) writes the whole entry, with
the earlier words taken from the staging register, whatever entry they were
written for. The staging register keeps its value, so rewriting the last word
alone updates an entry with the staged words. Reads return the RAM of the
shadow table, never the staging register. The staging registers reset to zero.

Interference block
------------------

``imf_ifm_top`` is the second top level of the repository. It takes the 16
receive ADC streams of the radar, finds the samples that another radar's chirp
has corrupted, and replaces them with zero behind a raised-cosine taper
before the range FFT sees them. It has its own APB4 port and register map,
shares the clock of the chirp controller, and is independent of it in every
other way. The register header is ``sw/imf_ifm_regs.h``.

Clock, reset and timing words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block runs on ``clk_i`` (480 MHz) with one asynchronous active-low reset
``rst_ni``, released synchronously. In this part, *edge t* is a rising edge
of ``clk_i``, and a signal *at edge t* is the value that a flop clocked by
that edge captures. A register that changes at edge t therefore shows its new
value at edge t + 1.

While ``rst_ni`` is low, ``pready_o``, ``pslverr_o``, every ``out_*`` port and
``irq_o`` are low and no set is taken. After the reset every register holds
its reset value, no window is open, the window queue is empty and every
reference level is zero. A reset in mid-window loses that window and every
window still waiting for its drain, with no ``out_last_o``. The delay line's
RAM is not cleared, and no output ever reads a word that was not written
after the reset. The block can be used from the first edge after the reset is
released.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - clock and asynchronous active-low reset
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address, bits 1:0 ignored
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, accepted and not decoded
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data, zero outside a completing read
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB4 ready and error, ``pslverr_o`` valid with ``pready_o``
   * - ``rx_valid_i``
     - in
     - 1
     - an input set is present
   * - ``rx_first_i``, ``rx_last_i``
     - in
     - 1
     - first and last set of an ADC window, valid with ``rx_valid_i``
   * - ``rx_data_i``
     - in
     - 256
     - 16 samples, two's complement, stream s in bits 16s+15:16s
   * - ``out_valid_o``
     - out
     - 1
     - an output set is present, high for one clock per set
   * - ``out_first_o``, ``out_last_o``
     - out
     - 1
     - first and last set of a window
   * - ``out_data_o``
     - out
     - 256
     - 16 repaired samples, stream s in bits 16s+15:16s
   * - ``out_mask_o``
     - out
     - 16
     - the widened mask M of each stream for this set
   * - ``out_interfered_o``, ``out_unrepairable_o``
     - out
     - 1
     - the window's summary, valid with ``out_last_o``
   * - ``irq_o``
     - out
     - 1
     - OR of the sticky flags enabled in ``IRQ_EN``, registered

Every output is registered. The ``out_*`` ports other than ``out_valid_o``
are zero while ``out_valid_o`` is low, and the summary bits are zero on every
set but the last of a window. Neither stream has backpressure.

Windows and takes
~~~~~~~~~~~~~~~~~

An ADC window is a run of input sets that starts with ``rx_first_i`` and ends
with ``rx_last_i``. A set is *taken* when the block accepts it into the
current window. Sets are numbered n = 0, 1, 2 and so on within their window.
A set with ``rx_valid_i`` high at edge t is judged in this order:

#. When fewer than 8 edges have passed since the last taken set (t is less
   than the last take plus 8), the set is not taken, its ``rx_first_i`` and
   ``rx_last_i`` are ignored, and the overrun flag is set.
#. When ``rx_first_i`` is high, a window that is open is closed by framing:
   its last taken set is its last set, and the framing flag is set. Then, if
   four closed windows are waiting for their drain, the new window is refused
   whole: none of its sets is taken, the overrun flag is set, and the block
   drops every further set without a flag until a set with ``rx_last_i``
   (which ends the refused window) or a set with ``rx_first_i`` (which is
   judged afresh by these rules). A refused set that carries ``rx_last_i``
   too is a refused window of one set, so nothing is dropped after it. Otherwise the set is taken as set 0 of a new
   window, and the window closes at once when ``rx_last_i`` is high too.
#. When ``rx_first_i`` is low and a window is open, the set is taken, and the
   window closes when ``rx_last_i`` is high.
#. When ``rx_first_i`` is low and no window is open, the set is not taken. It
   sets the framing flag, unless a refused window is being dropped.

A window *waits* from its close until its last drain tick (see below). The
count of waiting windows for the refusal in rule 2 includes a window closed by
framing at edge t and excludes a window whose last drain tick is at edge t.
``STATUS.queue`` reads that count. ``STATUS`` shows the state left by the
edge before the read's value is taken, so a set 0 taken at edge t reads as an
open window in every read whose setup edge is t or later.

A window of 64 sets or more waits alone, because its drain ends before the
next window's set 64 can be taken, so windows of that length at one set every
8 clocks are never refused. Short windows that follow a long window closely
wait behind its drain and can reach the refusal of rule 2.

Sets that are not taken leave every other state alone. ``rx_first_i`` and
``rx_last_i`` are ignored while ``rx_valid_i`` is low.

Delay and output timing
~~~~~~~~~~~~~~~~~~~~~~~

The block delays each window by exactly 64 sets, plus a fixed pipeline
latency of P = 24 clocks. Output sets leave in the order the sets were taken,
window after window, each exactly once. Two events send a set out:

* the take of set n + 64 at edge t sends set n of the same window out, and
  ``out_valid_o`` is high at edge t + 24,
* a drain tick at edge u sends out the oldest set of the oldest waiting
  window, and ``out_valid_o`` is high at edge u + 24.

Drain ticks form one chain for all windows, never less than 8 edges apart. A
waiting window receives one tick for each of its sets that has not gone out,
which is min(length, 64). Its first tick is at the later of

* its close plus 8, for a window closed by the take of its ``rx_last_i`` set,
  or the edge of the ``rx_first_i`` set that closed it by framing,
* the last tick of the window before it plus 8,

and its further ticks follow every 8 edges. A take and a tick can fall on one
edge. Every setting and every latency above is the same in every mode, so a
window's output clocks follow from its take clocks alone.

``out_first_o`` marks the output of set 0 and ``out_last_o`` the output of the
window's last set. A window of one set gives one output with both marks.

Detection
~~~~~~~~~

Every stream s is judged alone. For set n of a window, with x[n] the sample,
the difference is d = x[n] - x[n-1] and its magnitude a = abs(d) (17 bits). The
raw flag is

    r = clip or (n >= 1 and a > ``floor`` and a x 2^10 > k x R8)

where clip is abs(x[n]) >= ``clip`` (with abs(-32768) = 32768), k is
``THRESH.k`` with two fraction bits, and R8 = floor(R / 2^15) is the
stream's reference level truncated to 8 fraction bits.

The reference level R is unsigned with 17 integer and 23 fraction bits (40
bits). It follows the mean of a over the stream's clean sets: after set n with
n >= 1 and r = 0,

    R = R + floor((a x 2^23 - R) / 2^shift)

with ``shift`` from 1 to 15. R is not changed by set 0 or by a flagged set.
It lives across windows. It is zero after reset, and a ``ref_clear`` command
sets the R of every stream to zero at set 0 of the window that carries it, so
set 1 of that window is judged against R = 0.

With ``detect_en`` clear no raw flag is raised, the clip flag is not set by
that window and no set updates R. A ``ref_clear`` that the window carries
still sets R to zero at its set 0, so a request is never used up without
effect.

Mask and weight
~~~~~~~~~~~~~~~

The flag of stream s for set n is

    m = (``per_stream_en`` and r) or (``joint_en`` and c >= J)

where c is the number of the set's 16 raw flags that are set. The widened mask
M of set n is 1 when any set j of the same window with n - ``guard_post`` <=
j <= n + ``guard_pre`` has m = 1. Both guards run from 0 to 31.

The weight w is zero where M = 1. Elsewhere, with dist the distance in sets to
the nearest set of the same window, before or after, that has M = 1,

* w = C[dist x 32 / L] when dist < L,
* w = 2^15 otherwise, or when no set of the window has M = 1.

L is taken from ``MASK.taper``, codes 0 to 6 giving L = 0, 1, 2, 4, 8, 16 and
32 (codes 0 and 1 are plain zeroing), and C is the raised cosine

    C[i] = round(2^15 x (1 - cos(pi x i / 32)) / 2), i = 0 to 32,

with halves rounded up. With ``repair_en`` set the output sample is
y = floor((x x w + 2^14) / 2^15), so y = x wherever w = 2^15. With
``repair_en`` clear y = x, while ``out_mask_o``, the counts and the summary
are produced as usual. ``out_mask_o`` bit s is M of stream s.

Window statistics and status
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each window and stream the block counts the sets with M = 1, in 13 bits
that saturate at 8,191. A window is *interfered* when any count is nonzero and
*unrepairable* when any count exceeds ``MAX_MASKED``. Both bits go out with
``out_last_o``. Because the counts saturate first, a ``MAX_MASKED`` of 8,191
never makes a window unrepairable.

In the clock in which ``out_last_o`` is high, and not before, the registers
below already hold the window's figures:

* ``WIN_COUNT`` holds the 16 counts and ``WIN_STATUS`` the window length (in
  16 bits that saturate at 65,535) and the two bits,
* ``WIN_STATUS.seq`` has advanced by one (modulo 256),
* ``CNT_WINDOWS`` has advanced, and ``CNT_INTERFERED`` and
  ``CNT_UNREPAIRABLE`` have advanced when the bit is set, each saturating at
  2^32 - 1,
* the window-done flag, and for an unrepairable window the unrepairable flag,
  are set.

Software that reads several snapshot registers reads ``WIN_STATUS.seq``
before and after them to detect a snapshot in between.

Settings per window
~~~~~~~~~~~~~~~~~~~

Every setting (``CTRL`` bits 3:0, ``THRESH``, ``CLIP``, ``MASK`` and
``MAX_MASKED``) and a pending ``ref_clear`` are sampled for a window when its
set 0 is taken, and that window uses them to its last output, even while the
next window is being taken. A write that completes at the edge of the set 0
take or earlier applies to that window, and a later write applies to the next
window. A ``ref_clear`` request is pending from the completion of its write
until the window that carries it is opened. A write of 1 that completes one
edge after that set 0 take, or later, leaves a new request pending for the
next window.

Sticky flags and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Flag
     - Set when
   * - 0
     - overrun
     - a set is not taken because it came fewer than 8 edges after the last
       taken set, or a window is refused
   * - 1
     - framing
     - a set comes while no window is open and no refused window is being
       dropped, or ``rx_first_i`` comes while a window is open
   * - 2
     - clip
     - a sample of a taken set meets the clip test, with ``detect_en`` set
   * - 3
     - unrepairable
     - a window ends unrepairable
   * - 4
     - window done
     - a window's figures have been copied to the status registers

A flag reads 1 from edge t + 2 for an input event (overrun or framing) at
edge t, within 18 edges of the take for the clip flag, and in the clock of
``out_last_o`` for the last two. Writing 1 to a bit of ``FLAGS`` clears it at
the write's completion. When a unit sets a flag at the edge at which a write
clears it, the flag stays set. ``irq_o`` is high from one edge after a flag
and its ``IRQ_EN`` bit are both set until one edge after either is cleared.

Bus
~~~

Every access takes exactly one wait state. With the setup phase at edge s
(``psel_i`` high and ``penable_i`` low), ``pready_o`` is low at edge s + 1 and
high at edge s + 2, where the access completes. A read returns the register
values at edge s + 1. A write changes the registers at edge s + 2, so they
show the new value from edge s + 3. ``pslverr_o`` is high with ``pready_o``
when the access fails, and then nothing changes. An access fails when it:

* addresses an unmapped word,
* writes a read-only register (``ID``, ``STATUS``, ``WIN_*``, ``CNT_*`` and
  ``REF_LEVEL``),
* writes ``THRESH`` with ``shift`` = 0, or ``MASK`` with a vote J of 0 or
  above 16, or a taper code above 6.

An access phase whose setup phase came before a reset is not answered, and
the requester starts the access again after the reset.

Writes honour ``pstrb_i`` byte by byte, and the range check applies to the
register value that the write would leave. A write with ``pstrb_i`` = 0 to a
writable register changes nothing and succeeds. Reserved bits read 0 and are
ignored on writes.

Concurrent requests
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests that meet
     - Outcome
   * - a take and a drain tick at one edge
     - both happen. The set of the tick goes out at the tick plus 24, and the
       taken set is stored behind it
   * - a setting written while a window is being taken or drained
     - that window keeps its settings, the next window uses the new value
   * - a write that completes at the edge of a set 0 take
     - applies to the window of that set 0
   * - ``ref_clear`` written during a window
     - pending, carried by the next window's set 0
   * - ``rx_first_i`` and ``rx_last_i`` on one set
     - a window of one set, closed at its take (after a framing close of an
       open window, if one is open)
   * - ``rx_first_i`` while a window is open and four windows wait
     - the open window closes by framing and counts as waiting, then the new
       window is refused (framing and overrun flags)
   * - a refused window
     - none of its sets is taken or flagged, the overrun flag is set once
   * - a set fewer than 8 edges after the last take, with ``rx_first_i`` or
       ``rx_last_i``
     - dropped with its marks, overrun flag, the window state is unchanged
   * - ``CTRL.cnt_clear`` in the clock in which a window's figures are copied
     - the counters read zero afterwards, the snapshot is taken
   * - a unit setting a flag and a bus write clearing it at one edge
     - the flag stays set
   * - a read of ``WIN_*`` or ``CNT_*`` at the snapshot clock
     - the read sees the register values at edge s + 1, old or new as the
       snapshot clock falls

Register map
~~~~~~~~~~~~

All registers are 32 bits. Fields are listed from bit 0. RW fields reset to
the value given, others to zero.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 68

   * - Offset
     - Name
     - Type
     - Fields
   * - 0x000
     - ID
     - RO
     - 31:0 0x49464D01
   * - 0x004
     - CTRL
     - RW
     - 0 ``detect_en``; 1 ``repair_en``; 2 ``per_stream_en``; 3 ``joint_en``;
       8 ``ref_clear`` (write 1, reads 1 while pending); 9 ``cnt_clear``
       (write 1 clears the three window counters, reads 0)
   * - 0x008
     - STATUS
     - RO
     - 0 a window is open; 1 a refused window is being dropped; 4:2
       ``queue``, the number of waiting windows (0 to 4)
   * - 0x00C
     - FLAGS
     - W1C
     - 0 overrun; 1 framing; 2 clip; 3 unrepairable; 4 window done
   * - 0x010
     - IRQ_EN
     - RW
     - 4:0, one enable per flag
   * - 0x014
     - THRESH
     - RW
     - 15:0 ``floor`` (reset 8,192); 23:16 ``k``, two fraction bits (reset
       16, k = 4.0); 27:24 ``shift``, 1 to 15 (reset 10)
   * - 0x018
     - CLIP
     - RW
     - 15:0 ``clip`` (reset 32,767)
   * - 0x01C
     - MASK
     - RW
     - 4:0 vote J, 1 to 16 (reset 4); 12:8 ``guard_pre`` (reset 4); 20:16
       ``guard_post`` (reset 4); 26:24 ``taper``, 0 to 6 (reset 4, L = 8)
   * - 0x020
     - MAX_MASKED
     - RW
     - 12:0 (reset 64)
   * - 0x030
     - WIN_STATUS
     - RO
     - 15:0 window length; 16 interfered; 17 unrepairable; 31:24 ``seq``
   * - 0x034
     - CNT_WINDOWS
     - RO
     - 31:0 windows completed
   * - 0x038
     - CNT_INTERFERED
     - RO
     - 31:0 interfered windows
   * - 0x03C
     - CNT_UNREPAIRABLE
     - RO
     - 31:0 unrepairable windows
   * - 0x040 + 4i
     - WIN_COUNT i (i = 0 to 7)
     - RO
     - 12:0 count of stream 2i; 28:16 count of stream 2i + 1
   * - 0x080 + 4s
     - REF_LEVEL s (s = 0 to 15)
     - RO
     - 31:0 R bits 39:8 of stream s (17 integer, 15 fraction bits)

``REF_LEVEL`` is for bring-up. While a window is taken, a read with its setup
edge at s may show its value before or after the update of any set taken in
the 32 edges before edge s + 1.

Recommended settings
~~~~~~~~~~~~~~~~~~~~

The reset values of ``THRESH``, ``CLIP``, ``MASK`` and ``MAX_MASKED`` are the
recommended settings. Detection and repair are off after reset. For normal
use write ``CTRL`` = 0x10B (``detect_en``, ``repair_en`` and ``joint_en``,
with a ``ref_clear`` for the first window), so that a set is masked when at
least four streams flag it together.

Cascade calibration engine
--------------------------

``imf_cpc_top`` is the third top level of the repository. A radar built from
four transceivers has 16 transmitters, 16 receivers and 256 virtual channels,
and each transmitter and receiver adds its own phase through the LO
distribution, the package and the antenna. The engine measures the phase of
every transmitter and receiver pair on a known reflection, splits it into one
phase per transmitter and one per receiver, filters these over runs and puts
out two corrections: an 8-bit code per transmitter, which the chirp
controller adds to its phase words through ``tx_offset_i``, and an 18-bit
phase per receiver, which the range processing downstream adds to its
samples. Transmitter t and receiver r belong to transceiver floor(t / 4) and
floor(r / 4), and channel (t, r) has the number c = 16 t + r. The engine has
its own APB4 port and register map and shares the chirp controller's clock.
The register header is ``sw/imf_cpc_regs.h``.

Clock, reset and timing words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine runs on ``clk_i`` (480 MHz) with one asynchronous active-low reset
``rst_ni``, released synchronously. As for the interference block, a signal
*at edge t* is the value that a flop clocked by rising edge t captures, and a
register that changes at edge t shows its new value at edge t + 1.

While ``rst_ni`` is low, ``pready_o``, ``pslverr_o``, ``prdata_o`` and
``irq_o`` are low and no set is taken. ``tx_offset_o``, ``rx_phase_o`` and
``corr_update_o`` cross to the chirp controller, whose reset is its own, so
they change only at rising edges of ``clk_i``, also when ``rst_ni`` falls.
The engine clears them through a synchronizer of its reset: from the fifth
edge after ``rst_ni`` falls at the latest, and until new corrections become
active after the reset, ``tx_offset_o`` and ``rx_phase_o`` are zero and
``corr_update_o`` is low. Before that edge they show either their values from
before the reset or these, except when ``rst_ni`` falls within the setup and
hold window of an edge at which a frame start acts with corrections pending:
from that edge until they are zero they may show any value. The chirp
controller samples ``tx_offset_i`` two edges before such an edge and next at
its following frame start, so it never takes such a value. The clock must run
while ``rst_ni`` is low, and ``rst_ni`` must stay low for at least five edges. After the reset every register holds its reset
value, the engine is idle with no window open, no run armed and the frame
record not valid, every filtered phase and acquired bit is zero and no result
is pending. A reset in mid-run loses the run. The reset does not clear the
RAMs: the reference table keeps what was written before it, and its content
after power-up is undefined, so you write the whole table before the first
run. The channel results hold the last finished solve, and are undefined
after power-up and after a reset during a solve until the next solve
finishes. The engine can be used from the first edge after the reset is
released.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - clock and asynchronous active-low reset
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address, bits 1:0 ignored
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - APB4 write data, byte strobes and protection (not decoded)
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data, zero outside a completing read
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB4 ready and error, ``pslverr_o`` valid with ``pready_o``
   * - ``rx_valid_i``
     - in
     - 1
     - an input set is present
   * - ``rx_first_i``, ``rx_last_i``
     - in
     - 1
     - first and last set of an ADC window, valid with ``rx_valid_i``
   * - ``rx_data_i``
     - in
     - 256
     - 16 samples, two's complement, receiver r in bits 16r+15:16r
   * - ``rx_tx_i``
     - in
     - 16
     - the window's transmitter-enable vector, valid with ``rx_first_i``
   * - ``rx_frame_i``
     - in
     - 1
     - set on the first window of a frame, valid with ``rx_first_i``
   * - ``frame_start_i``
     - in
     - 1
     - one-clock strobe from the chirp controller's ``frame_start_o``
   * - ``tx_offset_o``
     - out
     - 128
     - active transmitter codes, transmitter t in bits 8t+7:8t
   * - ``rx_phase_o``
     - out
     - 288
     - active receiver corrections, receiver r in bits 18r+17:18r, 2^18 to
       the turn
   * - ``corr_update_o``
     - out
     - 1
     - high for one clock when new corrections become active
   * - ``irq_o``
     - out
     - 1
     - OR of the sticky flags enabled in ``IRQ_EN``, registered

Every output is registered. The stream has no backpressure.

The integrator carries ``rx_tx_i`` and ``rx_frame_i`` through the capture
path beside the samples, so that they arrive with the window's first set. The
chirp controller's ``tx_en_o`` for the window's chirp gives ``rx_tx_i``, and
its frame start gives ``rx_frame_i``.

Windows and takes
~~~~~~~~~~~~~~~~~

An ADC window starts with ``rx_first_i`` and ends with ``rx_last_i``, and its
sets are numbered n = 0, 1, 2 and so on. A set with ``rx_valid_i`` high at
edge t is judged in this order:

#. When t is less than the last taken set plus 8, the set is not taken, its
   marks and tags are ignored, and the overrun flag is set. When a window is
   open and fewer than ``skip`` + ``len`` of its sets have been taken, the
   window is *dropped*: it stays open, but adds nothing to any run.
#. When ``rx_first_i`` is high, a window that is open is closed by framing
   and the framing flag is set. The set is taken as set 0 of a new window with
   the tags ``rx_tx_i`` and ``rx_frame_i``, and the window closes at once
   when ``rx_last_i`` is high too.
#. When ``rx_first_i`` is low and a window is open, the set is taken, and the
   window closes when ``rx_last_i`` is high.
#. When ``rx_first_i`` is low and no window is open, the set is not taken and
   the framing flag is set.

``rx_first_i``, ``rx_last_i`` and the tags are ignored while ``rx_valid_i``
is low. Sets that are not taken leave every other state alone.

Runs
~~~~

A run measures one frame. You arm a single run by writing 1 to
``CTRL.start``, or set ``CTRL.cont`` for runs that repeat. The engine is in
one of three states, idle, collect and solve, which ``STATUS.state`` shows.

A run starts at the take of a set 0 with ``rx_frame_i`` high when the engine
is idle, a run is armed or ``cont`` is set, and the frame record is valid (see
"Corrections and frames"). At that edge the engine takes a snapshot of every
setting and of the recorded codes, clears the armed bit and enters collect.
The run uses its snapshot to the end. A write that completes at edge t - 1
or earlier applies to a run that starts at edge t, and a later write applies
to the next run.

While the engine collects, every window is judged by its tags when its set 0
is taken:

* When ``rx_tx_i`` has exactly one bit set, for transmitter t, and t is
  enabled in ``TX_MASK`` with fewer than ``chirps`` windows counted, the
  window is a *measured window* of t.
* When every enabled transmitter has ``chirps`` windows counted and
  ``rx_tx_i`` has exactly the bit of ``ref_tx`` set, the window is the
  *closing window*.
* Any other window is *ignored* and counted in ``CNT_WINDOWS.ignored``.

A measured or closing window *counts* at the take of its set ``skip`` +
``len`` - 1, its last measured set, unless it has been dropped before. A
window that closes before that set, by ``rx_last_i`` or by framing, or that
is dropped, adds nothing and is counted in ``CNT_DROPS.windows``. A counted
measured window adds one to its transmitter's count. When the closing window
counts, the engine enters solve. Later sets of a counted window, and a
refused set after its last measured set, change nothing. A window that is
still open when its run ends by ``CTRL.cont`` counts nowhere. A set 0 with
``rx_frame_i`` first closes the open window by framing, so an uncounted
measured window closed that way is counted as dropped before its run ends.

A run that is collecting ends without a result, sets the incomplete flag and
counts in ``CNT_FAILS.incomplete`` when

* a set 0 with ``rx_frame_i`` is taken. The engine becomes idle at that edge,
  and the same set then starts the next run when one is due,
* a write clears ``CTRL.cont`` while it is set. The run ends at the edge after
  the write completes.

A solve always finishes, and windows taken during it are not judged. In
continuous mode a run therefore uses every second frame when its solve
overlaps the next frame's first window. The *result edge* of a run is the edge
at which its solve and tracking step end: every flag, counter, result
register and the tracking state show the run's outcome from the edge after
it. The state register changes at the result edge, so a set 0 taken at
that edge is judged as during the solve and cannot start a run, and the
engine is idle from the edge after it. The result edge comes at
most 4,096 edges after the take of the closing window's last measured set.

Measurement
~~~~~~~~~~~

Measured set m = n - ``skip`` (0 to ``len`` - 1) of a window is correlated
with a reference that restarts in every window. The NCO phase is
P = m x ``freq`` modulo 2^32, and its top 10 bits p = floor(P / 2^22) address
the cosine tables

    C[p] = round(32767 x cos(2 pi p / 1024)), S[p] = round(32767 x sin(2 pi p / 1024))

rounded to the nearest integer (no value lies halfway). With ``win_en`` set,
the Hann window uses W = m x ``win_step`` modulo 2^32, its top 10 bits
i = floor(W / 2^22) and the table

    H[i] = min(65535, round(32768 x (1 - cos(2 pi i / 1024))))

so that H[512] = 65535. The reference of the set is then

    c = floor(C[p] x H[i] / 2^16), s = floor(S[p] x H[i] / 2^16)

and without the window c = C[p] and s = S[p]. You set ``win_step`` to
round(2^32 / ``len``), so that the window spans the measured sets once.

Each receiver r has a complex sum (I, Q) of two 48-bit two's complement
words for the window. With x the sample of receiver r in the measured set,

    I = I + x c, Q = Q - x s

starting from zero at m = 0, which is the sum of x (c - j s), the range FFT's
convention. A beat x = A cos(omega m + phi) at the NCO frequency therefore
gives a sum of angle phi. A sample of a measured set with abs(x) >= ``clip``
(with abs(-32768) = 32768) sets receiver r's clip bit for the window.

When a measured window of transmitter t counts, its 16 sums and clip bits go
to the *matrix*. For t's first counted window of the run the matrix word of
channel (t, r) is set to the window's (I, Q, clip), and for later ones the
sums are added modulo 2^48 and the clip bits ORed. Matrix words of
transmitters that have no counted window in the run are not used. When the
closing window counts, its sums and clip bits are kept apart for the motion
check. The clip flag is set when a counted window has a clip bit set.

The sums cannot overflow. A product is below 2^30 in magnitude, so 16
windows of 4,096 sets stay below 2^46.

Phase of a complex sum
~~~~~~~~~~~~~~~~~~~~~~

The solve turns each complex sum into an angle and a magnitude. The sum is
first normalized: e is the smallest shift from 0 to 32 for which
floor(I / 2^e) and floor(Q / 2^e) both lie in -32,768 to 32,767, and the
16-bit words I' = floor(I / 2^e) and Q' = floor(Q / 2^e) go through the
released CORDIC with its default parameters. Its arithmetic is given stage by
stage in the linearity monitor's note, section "Phase and magnitude", and is
restated here:

#. Fold: for I' >= 0, (x, y, z) = (I', Q', 0); for I' < 0 and Q' >= 0,
   (Q', -I', 2^21); for I' < 0 and Q' < 0, (-Q', I', 3 x 2^21).
#. Normalize: L is the smaller of the two counts of redundant sign bits of I'
   and Q' (the leading bits equal to bit 15, less one), at most 6, and
   x = x x 2^(5 + L), y = y x 2^(5 + L).
#. Iterate for i = 0 to 17: for y >= 0, x' = x + floor(y / 2^i),
   y' = y - floor(x / 2^i), z' = z + A_i, otherwise x' = x - floor(y / 2^i),
   y' = y + floor(x / 2^i), z' = z - A_i, with z modulo 2^23 and
   A_i = round(atan(2^-i) x 2^23 / (2 pi)).
#. Round: the angle is floor((z + 16) / 32) modulo 2^18, and the magnitude is
   floor((floor(floor(x / 4) x 159,188 / 2^14) + 2^(6 + L)) / 2^(7 + L)).

The channel's magnitude is M = magnitude x 2^e, and it passes the magnitude
test when M >= ``MAG_MIN`` x 2^16.

Solve
~~~~~

Wrapped differences use wrap(v), the value of v modulo 2^18 taken into
-2^17 to 2^17 - 1, and phases are unsigned modulo 2^18.

The *pivot mean* of a list of phases v_1 to v_k (k from 1 to 16, in the order
given) is

    p + floor((S x R_k + 2^23) / 2^24) modulo 2^18

where p = v_1, S is the sum of wrap(v_j - p) over the list and
R_k = round(2^24 / k). It averages wrapped phases near the first without a
divider.

Pass 1 takes every channel. For a transmitter enabled in the run's
``TX_MASK`` it computes the angle and magnitude of the matrix word, the
phase phi(t, r) = angle - ``REF[t][r]`` modulo 2^18, and the valid bit: the
receiver is enabled in ``RX_MASK``, the clip bit is clear and the magnitude
test passes. It writes phase, magnitude, exponent e, clip bit and valid bit to
the channel's result. For a transmitter that is not enabled the result is all
zero and not valid.

Pass 2 finds the receiver phases. For receiver r the list holds
d_t = phi(t, r) - phi(t, ``ref_rx``) modulo 2^18 over the transmitters t, in
ascending order, for which both channels are valid. When the list is empty
the receiver has no estimate. Otherwise b_r is its pivot mean, and
b_(``ref_rx``) is zero whenever it exists.

Pass 3 goes through the enabled transmitters in ascending order. The list of
transmitter t holds e_r = phi(t, r) - b_r modulo 2^18 over the receivers r,
in ascending order, whose channel is valid and which have an estimate. When
the list is empty, t has no estimate. Otherwise a_t is its pivot mean, and
every channel in the list has the residual abs(wrap(e_r - a_t)) (with
abs(-2^17) = 2^17). The run's largest residual is the largest over all
lists, or zero. Transmitter t's estimate is then
A_t = a_t - a_(``ref_tx``) modulo 2^18, and no transmitter has an estimate
when ``ref_tx`` has none.

Motion uses the closing window. Its 16 sums go through the same normalize and
CORDIC steps, and receiver r is valid in it under the same three tests. Over
the receivers, in ascending order, that are valid in the closing window and in
channel (``ref_tx``, r), the list holds
angle_close(r) - angle(``ref_tx``, r) modulo 2^18, where both are the CORDIC
angles before the reference table is subtracted. The motion is its pivot
mean, taken as wrap(mean).

The run's outcome follows in this order:

#. A *reference fault* fails the run when ``ref_rx`` or ``ref_tx`` has no
   estimate. Residual and motion are not judged.
#. Otherwise a *residual fault* fails the run when the largest residual
   exceeds ``resid_max``, and a *motion fault* fails it when the list of the
   motion is empty or abs(motion) exceeds ``motion_max``. Both are judged,
   and each sets its flag.

A failed run changes no filtered phase, acquired bit, rejection count or
correction. In every solved run, failed or not, the fault bits are written:
a transmitter enabled in ``TX_MASK`` without an estimate, a receiver enabled
in ``RX_MASK`` without an estimate, and a transceiver none of whose enabled
receivers has a valid channel in pass 1 or none of whose enabled transmitters
has one. A transceiver with nothing enabled is never faulted. The fault count
does not depend on the references, so a dead transceiver that holds
``ref_rx`` is still the only one named. The channel fault flag is set when a
fault bit is set.

Tracking and corrections
~~~~~~~~~~~~~~~~~~~~~~~~

The engine keeps a filtered phase X and an acquired bit for each transmitter
and receiver. X has 26 bits, 18 integer bits in units of 2^-18 turn and 8
fraction bits, and is kept modulo 2^26. The sign s of the run is +1 with
``tx_sign`` clear and -1 with it set.

The estimates of a solved run are

* for a transmitter with A_t, E_t = A_t - s x 2^10 x code_t modulo 2^18 when
  ``tx_applied`` was set at the run's start, and E_t = A_t otherwise, with
  code_t the transmitter's code in the run's frame record,
* for a receiver with b_r, E_r = b_r.

For each estimate whose acquired bit is set, D = wrap26(2^8 x E - X), the
difference taken modulo 2^26 into -2^25 to 2^25 - 1. The *step guard* trips
when any such abs(D) exceeds 2^8 x ``max_step``. Then:

* When the guard trips and fewer than ``max_rejects`` runs in a row have been
  rejected before this one, the run is rejected. Nothing changes but the
  count of rejections in a row, which goes up by one, the step-rejected flag
  and ``CNT_RUNS.rejected``.
* When the guard trips otherwise, the run *reloads*: every estimate is loaded
  as X = 2^8 x E with its acquired bit set, and the count of rejections in a
  row becomes zero. The step-rejected flag is set too.
* When the guard does not trip, every estimate whose acquired bit is clear is
  loaded as X = 2^8 x E and its bit set, every other estimate moves X to
  X + round(D / 2^``mu``) modulo 2^26, with round(v / 2^k) =
  floor((v + 2^(k-1)) / 2^k) for k >= 1 and v for k = 0, and the count of
  rejections in a row becomes zero.

A transmitter or receiver without an estimate keeps X and its acquired bit.
A run that is accepted or reloads counts in ``CNT_RUNS.accepted`` and writes
the *pending* corrections from every X:

* the code of transmitter t is floor((V + 2^17) / 2^18) modulo 256, with
  V = -X modulo 2^26 for s = +1 and V = X for s = -1,
* the phase of receiver r is floor((V + 2^7) / 2^8) modulo 2^18 with
  V = -X modulo 2^26.

Writing 1 to ``CTRL.clear`` sets every X, acquired bit and the count of
rejections in a row to zero and the pending corrections to zero, at the edge
after the write completes. A clear that would act during a solve waits for
the result edge and acts there after the run's outcome: the run's flags and
counters are reported, and its tracking update is replaced by the clear.

Corrections and frames
~~~~~~~~~~~~~~~~~~~~~~

The engine takes ``frame_start_i`` into one register and acts on it one edge
later: when ``frame_start_i`` is high at edge f, the frame start *acts* at
edge f + 1. In this part and in
`Concurrent requests <cpc-concurrent-requests_>`__, ``frame_start_i`` at an
edge means a frame start that acts at that edge. Outside reset,
``tx_offset_o``, ``rx_phase_o`` and ``corr_update_o`` change only at an edge
at which a frame start acts. At such an edge a, the engine

* records the codes that ``tx_offset_o`` shows at edge a as the codes of the
  frame, and sets the record-valid bit,
* when corrections became pending at edge a - 1 or earlier, makes them
  active: ``tx_offset_o`` and ``rx_phase_o`` show them, and
  ``corr_update_o`` is high, from edge a + 1, and the applied flag is set.

Corrections that become pending at edge a wait for the next frame start.
Pending corrections written twice before a frame start are applied once, with
the later values. The chirp controller samples ``tx_offset_i`` at the edge on
which it raises ``frame_start_o``, two edges before the outputs can change, so
a change of the output never meets the sample.

The record and the apply both follow the one register of ``frame_start_i``.
A reset of the chirp controller that cuts its ``frame_start_o`` short
therefore gives either a frame start with its record and its apply, or
neither.

The record-valid bit is cleared by reset only. Because a capture path is
shorter than a frame, the window that carries ``rx_frame_i`` belongs to the
frame recorded last. After a reset in mid-frame no run starts until the next
``frame_start_i``, because the frame in flight used codes that the engine no
longer knows.

Sticky flags and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Flag
     - Set when
   * - 0
     - overrun
     - a set is not taken because it came fewer than 8 edges after the last
       taken set
   * - 1
     - framing
     - a set comes while no window is open, or ``rx_first_i`` comes while a
       window is open
   * - 2
     - clip
     - a counted window has a clip bit set
   * - 3
     - incomplete
     - a run ends without a result
   * - 4
     - reference fault
     - a run fails for a reference without an estimate
   * - 5
     - channel fault
     - a solved run writes a fault bit
   * - 6
     - residual
     - a run fails for its largest residual
   * - 7
     - motion
     - a run fails for its motion
   * - 8
     - step rejected
     - the step guard trips (a rejected or reloaded run)
   * - 9
     - run done
     - a run reaches its result edge, whatever its outcome
   * - 10
     - applied
     - pending corrections become active

The stream flags and the incomplete flag read 1 from at most 24 edges after
the edge of their event. The flags of a solved run are set after the closing
window counts and read 1 from the edge after the result edge at the latest. Writing 1 to a bit of ``FLAGS`` clears it at the write's
completion. When an event sets a flag at the edge at which a write clears
it, the flag stays set. ``irq_o`` is high from one edge after a flag and its
``IRQ_EN`` bit are both set until one edge after either is cleared.

Counters count each event once, saturate at 65,535 and are cleared by reset
and by ``CTRL.cnt_clear``. A counter counts a stream or window event within 24
edges of it and a run's outcome at its result edge or the edge before it, and
a count that falls on the edge of a clear is lost.

Bus
~~~

A register access takes exactly one wait state. With the setup phase at edge
s, ``pready_o`` is low at edge s + 1 and high at edge s + 2, where the access
completes. A read returns the register values at edge s + 1. A write changes
the registers at edge s + 2, so they show the new value from edge s + 3, and
a command bit acts at edge s + 3. An access to the reference table or the
channel results takes three wait states and completes at edge s + 4.

``pslverr_o`` is high with ``pready_o`` when the access fails, and then
nothing changes. An access fails when it

* addresses an unmapped word,
* writes a read-only register or a channel result,
* writes ``RUN`` with ``chirps`` of 0 or above 16, or ``MEAS`` with ``len``
  below 64 or above 4,096,
* addresses the reference table or the channel results while the engine
  collects or solves.

For the last rule the state at edge s + 1 decides. An access within 2 edges
of a change between idle and another state may see either state, and an
access that is let through completes normally, because a run that starts
does not use either RAM for at least 64 sets.

Writes honour ``pstrb_i`` byte by byte, and the range check applies to the
register value that the write would leave. A write with ``pstrb_i`` = 0 to a
writable register changes nothing and succeeds. Reserved bits read 0 and are
ignored on writes. An access phase whose setup phase came before a reset is
not answered.

.. _cpc-concurrent-requests:

Concurrent requests
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests that meet
     - Outcome
   * - ``frame_start_i`` at the edge at which a result becomes pending
     - the result waits for the next ``frame_start_i``; the record takes the
       codes shown before
   * - ``frame_start_i`` at the edge at which a clear acts
     - pending corrections from before are applied, the record takes the
       codes shown before, and the zero corrections of the clear wait for the
       next ``frame_start_i``
   * - a clear and a result edge at one edge, or a clear during a solve
     - the run's outcome is reported, then the clear replaces its update
   * - ``frame_start_i`` and a run start at one edge
     - the run takes the record from before that edge
   * - a set 0 with ``rx_frame_i`` while collecting
     - the run ends incomplete, then the set may start the next run
   * - a window whose last measured set counts at the edge a run ends by
       ``CTRL.cont``
     - the run ends first, the window adds nothing
   * - ``rx_first_i`` and ``rx_last_i`` on one set
     - a window of one set (after a framing close of an open window)
   * - a set fewer than 8 edges after the last take, before a window's last
       measured set
     - not taken, overrun flag, the window is dropped
   * - the same after the last measured set
     - not taken, overrun flag, the window still counts
   * - ``CTRL.start`` while a run collects or solves
     - arms one more run, which starts at the first frame that finds the
       engine idle
   * - a setting written during a run
     - the run keeps its snapshot, the next run uses the new value
   * - a table access on the edges around a run start or a result edge
     - taken or refused as the state at edge s + 1 gives, with 2 edges of
       freedom
   * - ``CTRL.cnt_clear`` at an event's edge
     - the counter reads zero afterwards
   * - an event setting a flag and a write clearing it at one edge
     - the flag stays set

Register map
~~~~~~~~~~~~

All registers are 32 bits. Fields are listed from bit 0. RW fields reset to
the value given, others to zero. Phases are in units of 2^-18 turn
(728.2 per degree).

.. list-table::
   :header-rows: 1
   :widths: 12 16 8 64

   * - Offset
     - Name
     - Type
     - Fields
   * - 0x000
     - ID
     - RO
     - 31:0 0x43504301
   * - 0x004
     - CTRL
     - RW
     - 0 ``start`` (write 1 arms a run, reads 1 while armed); 1 ``cont``; 2
       ``tx_applied``; 8 ``clear`` (write 1, reads 0); 9 ``cnt_clear`` (write
       1, reads 0)
   * - 0x008
     - STATUS
     - RO
     - 1:0 ``state`` (0 idle, 1 collect, 2 solve); 2 a run is armed; 3 the
       frame record is valid; 4 corrections are pending; 5 a window is open;
       11:8 rejections in a row
   * - 0x00C
     - FLAGS
     - W1C
     - 10:0, one bit per flag
   * - 0x010
     - IRQ_EN
     - RW
     - 10:0, one enable per flag
   * - 0x014
     - MASK
     - RW
     - 15:0 ``TX_MASK`` (reset 0xFFFF); 31:16 ``RX_MASK`` (reset 0xFFFF)
   * - 0x018
     - RUN
     - RW
     - 3:0 ``ref_tx``; 7:4 ``ref_rx``; 12:8 ``chirps``, 1 to 16 (reset 1);
       18:16 ``mu``, 0 to 7 (reset 1); 20 ``tx_sign``; 21 ``win_en`` (reset 1)
   * - 0x01C
     - MEAS
     - RW
     - 11:0 ``skip`` (reset 0); 28:16 ``len``, 64 to 4,096 (reset 1,024)
   * - 0x020
     - FREQ
     - RW
     - 31:0 ``freq``, 2^32 to the set rate
   * - 0x024
     - WIN_STEP
     - RW
     - 31:0 ``win_step`` (reset 0x00400000)
   * - 0x028
     - CLIP
     - RW
     - 15:0 ``clip`` (reset 32,767)
   * - 0x02C
     - MAG_MIN
     - RW
     - 31:0 ``MAG_MIN`` (reset 0)
   * - 0x030
     - RESID_MAX
     - RW
     - 16:0 ``resid_max`` (reset 2,185, 3.0 degrees)
   * - 0x034
     - MOTION_MAX
     - RW
     - 16:0 ``motion_max`` (reset 1,456, 2.0 degrees)
   * - 0x038
     - STEP
     - RW
     - 16:0 ``max_step`` (reset 21,845, 30 degrees); 27:24 ``max_rejects``
       (reset 3)
   * - 0x040
     - FAULT
     - RO
     - 15:0 transmitter faults; 31:16 receiver faults, of the last solve
   * - 0x044
     - CHIP_FAULT
     - RO
     - 3:0 transceiver faults of the last solve
   * - 0x048
     - ACQUIRED
     - RO
     - 15:0 transmitters; 31:16 receivers
   * - 0x04C
     - RESID
     - RO
     - 17:0 largest residual of the last solve
   * - 0x050
     - MOTION
     - RO
     - 17:0 motion of the last solve, two's complement; 31 the motion list was
       not empty
   * - 0x060
     - CNT_RUNS
     - RO
     - 15:0 ``accepted`` (with reloads); 31:16 ``rejected``
   * - 0x064
     - CNT_FAILS
     - RO
     - 15:0 ``failed`` (reference, residual or motion); 31:16 ``incomplete``
   * - 0x068
     - CNT_WINDOWS
     - RO
     - 15:0 ``counted`` (measured and closing); 31:16 ``ignored``
   * - 0x06C
     - CNT_DROPS
     - RO
     - 15:0 ``windows`` short, framed or dropped; 31:16 ``overrun`` sets
   * - 0x070 + 4w
     - CODES w (w = 0 to 3)
     - RO
     - the active codes of transmitters 4w to 4w + 3, transmitter 4w + b in
       bits 8b+7:8b
   * - 0x080 + 4w
     - RECORD w (w = 0 to 3)
     - RO
     - the recorded codes of the last frame, as ``CODES``
   * - 0x100 + 4t
     - FILT_TX t
     - RO
     - 25:0 X of transmitter t
   * - 0x140 + 4r
     - FILT_RX r
     - RO
     - 25:0 X of receiver r
   * - 0x180 + 4t
     - EST_TX t
     - RO
     - 17:0 E_t of the last solve, zero when it does not exist; 31 E_t exists
   * - 0x1C0 + 4r
     - EST_RX r
     - RO
     - 17:0 E_r of the last solve, zero when it does not exist; 31 E_r exists
   * - 0x400 + 4c
     - REF c (c = 16 t + r)
     - RW, idle only
     - 17:0 ``REF[t][r]``
   * - 0x800 + 8c
     - RESULT c, word 0
     - RO, idle only
     - 17:0 phi(t, r); 30 clip; 31 valid
   * - 0x804 + 8c
     - RESULT c, word 1
     - RO, idle only
     - 16:0 CORDIC magnitude; 29:24 exponent e

``EST_TX`` and ``EST_RX`` hold the estimates of every solved run, failed runs
included, with the bit 31 clear where the solve found none. Only a run that
did not fail uses them for tracking.

Recommended settings
~~~~~~~~~~~~~~~~~~~~

The reset values of ``RUN``, ``RESID_MAX``, ``MOTION_MAX`` and ``STEP`` are
the recommended settings: one chirp per transmitter, ``mu`` = 1 and a step
guard of 30 degrees with three rejections before a reload. For a frame of
ADC windows of N sets with the reflector's beat at f_b and the set rate f_s,
set ``skip`` and ``len`` so that the measured sets lie inside the window,
``freq`` = round(2^32 f_b / f_s) and ``win_step`` = round(2^32 / ``len``),
and set ``MAG_MIN`` to a quarter of the magnitude that the calibration
target gives, so that a dead receiver fails the magnitude test.
