Linearity monitor
=================

The linearity monitor (``imf_mon``) turns each I/Q sample of the delay-line
beat into a phase, a magnitude and a slope error for the calibration engine.
A sample is registered at arrival together with the tags of the output-timeline
record, passes a pipelined circular vectoring CORDIC (``imf_cordic``) and then
a four-stage unwrap that compares its phase with the last accepted phase of
the same chirp. The rules that are visible at the ports are in the
interface specification, section *Linearity monitor*.

Pipeline
--------

A sample that passes the arrival checks reaches ``valid_o`` exactly 27 clocks
after the ``valid_i`` that carried it. The pipeline takes one sample per clock,
so it never stalls, although samples come at most once every 12 clocks.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Part
     - Clocks
     - Work
   * - arrival
     - 1
     - spacing check, eligibility, chirp boundary, capture of I, Q and tags
   * - ``imf_cordic``
     - 22
     - 2 pre-rotation stages, 18 iterations, angle rounding and gain
       correction, magnitude rounding
   * - unwrap stage 1
     - 1
     - magnitude test, chirp state, phase difference, ramp cycle count n,
       copy of ``CAL_BEAT_NOM``
   * - unwrap stage 2
     - 1
     - n times ``CAL_BEAT_NOM`` as a sum and a carry word, and the low half
       of their sum
   * - unwrap stage 3
     - 1
     - the high half of the sum, which completes the expected advance
   * - unwrap stage 4
     - 1
     - subtraction modulo 2^34 and output register

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 14 60

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset
   * - ``valid_i``
     - in
     - 1
     - sample strobe (``mon_valid_i``)
   * - ``i_i``, ``q_i``
     - in
     - 16
     - beat sample, two's complement
   * - ``rec_i``
     - in
     - ``imf_rec_t``
     - output-timeline record of the current PFD cycle
   * - ``cal_cfg_i``
     - in
     - ``imf_cal_cfg_t``
     - ``en``, ``profile`` and ``beat_nom`` are used
   * - ``mon_cfg_i``
     - in
     - ``imf_mon_cfg_t``
     - ``min_mag``, ``max_gap`` and ``latency``
   * - ``valid_o``
     - out
     - 1
     - one-clock pulse per eligible sample, accepted or rejected
   * - ``out_o``
     - out
     - ``imf_mon_out_t``
     - result and tags of that sample, held until the next pulse
   * - ``flag_o``
     - out
     - 1
     - one-clock pulse that sets the monitor flag

Arrival
-------

Every ``valid_i`` restarts a counter of clocks. A ``valid_i`` that comes less
than 12 clocks after the previous one, whether that one was used or not,
pulses ``flag_o`` in the next clock and is dropped. The check runs whenever
the reset is released, independent of calibration. The first ``valid_i``
after reset always passes.

A sample that passes is taken when it is eligible in the clock of its
``valid_i``: ``cal_cfg_i.en`` is set, ``rec_i.profile`` equals
``cal_cfg_i.profile`` and ``rec_i.phase`` is idle or ramp. The same clock
forms k_m = ``rec_i.k`` - ``mon_cfg_i.latency``, clamps it to the ramp
position max(k_m, 0), a 17-bit unsigned number, and captures ``profile``,
``k``, ``adc`` and ``chirp`` from ``rec_i``. Dropped and ineligible samples
leave no trace in the unwrap.

A taken sample starts a new chirp when any of these holds:

* ``rec_i.chirp_start`` rose since the previous taken sample, or rises in
  this clock (the monitor watches the record in every clock, so a chirp
  start is seen even when no sample lands in its PFD cycle),
* ``rec_i.chirp`` differs from the chirp number of the previous taken sample,
* no sample has been taken since reset.

Phase and magnitude
-------------------

``imf_cordic`` has the parameters below. ``imf_mon`` uses the defaults and a
tag word of 56 bits (the chirp-start bit and the ramp position plus the four
record tags).

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Parameter
     - Default
     - Meaning
   * - ``TagW``
     - 1
     - width of the tag carried beside each sample
   * - ``Iterations``
     - 18
     - N, the number of circular iterations
   * - ``Guard``
     - 5
     - guard bits of X and Y below the input LSB
   * - ``AngleGuard``
     - 5
     - guard bits of Z below the 18-bit phase LSB

With M = 2 pre-rotation stages the CORDIC has M + N = 20 stage registers,
named ``x_q[s]``, ``y_q[s]``, ``z_q[s]``, ``shift_q[s]``, ``tag_q[s]`` and
``valid_q[s]`` for s = 0 to 19. Two output stages follow (``round_*_q`` and
``out_*_q``). Data registers load only when the valid bit of the stage before
is set, and only the valid bits are reset.

Stage formats
~~~~~~~~~~~~~

``x_q`` and ``y_q`` are 23-bit two's complement numbers with 5 fraction bits in
input LSB, so the real value is ``x_q / 32`` (relative to full scale 2^15 this
is a sign bit, 2 integer bits and 20 fraction bits). ``z_q`` is a 23-bit
unsigned angle, 2^23 to the full turn (the 18-bit phase LSB with 5 guard bits),
and holds the angle already taken out of the vector, modulo a turn. ``shift_q``
is the normalization shift L, 0 to 6.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Content
   * - 0
     - Fold. With I and Q the signed inputs: for I >= 0, (x, y, z) = (I, Q, 0);
       for I < 0 and Q >= 0, (Q, -I, 2^21); for I < 0 and Q < 0,
       (-Q, I, 3 x 2^21). ``x_q[0]`` = 32 x x and ``y_q[0]`` = 32 x y exactly,
       so x >= 0 and the remaining angle lies in -pi/2 to pi/2. L is the
       smaller of the two counts of redundant sign bits of I and Q (the
       leading bits equal to bit 15, less one), capped at 6.
   * - 1
     - Normalize. ``x_q[1]`` = ``x_q[0]`` x 2^L, ``y_q[1]`` = ``y_q[0]`` x 2^L,
       exactly. ``z_q`` and L are copied.
   * - 2 + i
     - Iteration i, i = 0 to 17. With x, y, z taken from stage 1 + i: if
       y >= 0, x' = x + (y >>> i), y' = y - (x >>> i), z' = z + A_i;
       otherwise x' = x - (y >>> i), y' = y + (x >>> i), z' = z - A_i.
       ``>>>`` is an arithmetic shift, that is floor(v / 2^i), and z wraps
       modulo 2^23.

The shift in stage 1 is exact because L never pushes a magnitude past the
16-bit range. A vector with magnitude above 512 has a component of at least
363, so after normalization its larger component has a magnitude of at least
16,384 and the magnitude r' = 2^L x r is at least 16,384 input LSB. This is
what keeps small vectors as precise as large ones. After the fold the largest
value of x or y is 1.647 x sqrt(2) x 32,768 input LSB, below 2.33 times full
scale, which the two integer bits hold.

The angle constants are A_i = round(atan(2^-i) x 2^23 / (2 pi)). The RTL
computes them at elaboration from ``$atan`` and the table below lists them
for the model.

Floating-point model and per-stage bounds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A bench checks every stage against a floating-point model as follows. Stages
0 and 1 must equal the formulas above exactly. From stage 1 on, the model
keeps real values X, Y and an angle Zr in turns. It starts from
X = ``x_q[1]``, Y = ``y_q[1]`` and Zr = ``z_q[1]`` / 2^23, and in iteration i
it applies the same direction as the hardware (taken from the sign of
``y_q[1+i]``) with exact arithmetic: X' = X + d 2^-i Y, Y' = Y - d 2^-i X,
Zr' = Zr + d atan(2^-i) / (2 pi), with d = +1 for y >= 0 and -1 otherwise.
The model must follow the hardware's directions, because near y = 0 an
independent model may turn the other way and its intermediate values then
differ by far more than the rounding error while still converging to the
same angle.

After iteration i (stage 2 + i) the differences obey

* abs(``x_q`` - X) <= E_i and abs(``y_q`` - Y) <= E_i, in ``x_q`` LSB,
  with E_(-1) = 0 and E_i = E_(i-1) (1 + 2^-i) + (1 - 2^-i),
* abs(``z_q`` - 2^23 Zr), taken modulo 2^23 into -2^22 to 2^22, <= Z_i, the
  sum of abs(A_j - 2^23 atan(2^-j) / (2 pi)) for j = 0 to i.

E_i follows because each shift discards less than one LSB and each
iteration adds 2^-i of the other word's earlier error. The table gives the
bounds rounded up. ``x_q`` is never negative from stage 0 on, and an
assertion checks this.

.. list-table::
   :header-rows: 1
   :widths: 12 12 22 27 27

   * - Stage
     - i
     - A_i
     - E_i (x_q, y_q LSB)
     - Z_i (z_q LSB)
   * - 2
     - 0
     - 1048576
     - 0.00
     - 0.00
   * - 3
     - 1
     - 619011
     - 0.50
     - 0.45
   * - 4
     - 2
     - 327068
     - 1.38
     - 0.63
   * - 5
     - 3
     - 166025
     - 2.43
     - 0.71
   * - 6
     - 4
     - 83335
     - 3.52
     - 1.08
   * - 7
     - 5
     - 41708
     - 4.59
     - 1.14
   * - 8
     - 6
     - 20859
     - 5.65
     - 1.20
   * - 9
     - 7
     - 10430
     - 6.69
     - 1.37
   * - 10
     - 8
     - 5215
     - 7.71
     - 1.53
   * - 11
     - 9
     - 2608
     - 8.72
     - 1.94
   * - 12
     - 10
     - 1304
     - 9.73
     - 2.14
   * - 13
     - 11
     - 652
     - 10.73
     - 2.24
   * - 14
     - 12
     - 326
     - 11.74
     - 2.29
   * - 15
     - 13
     - 163
     - 12.74
     - 2.32
   * - 16
     - 14
     - 81
     - 13.74
     - 2.80
   * - 17
     - 15
     - 41
     - 14.74
     - 3.06
   * - 18
     - 16
     - 20
     - 15.74
     - 3.43
   * - 19
     - 17
     - 10
     - 16.74
     - 3.62

Output stages
~~~~~~~~~~~~~

The round stage forms the phase and scales the magnitude by the inverse gain.
The output stage undoes the normalization with rounding:

* ``phase_o`` = floor((``z_q[19]`` + 16) / 32) modulo 2^18,
* P = floor(floor(``x_q[19]`` / 4) x 159,188 / 2^14), a 24-bit magnitude with
  7 fraction bits in normalized input LSB,
* ``mag_o`` = floor((P + 2^(6+L)) / 2^(7+L)).

159,188 is round(2^18 / K) for the gain K = 1.646760 of 18 iterations, which
the RTL also computes at elaboration. ``mag_o`` is therefore in input LSB
with the gain removed, and the rejection test compares it directly with
``MON_CFG.min_mag``.

The RTL never forms P itself. With X = floor(``x_q[19]`` / 4), ``mag_o``
equals floor((X x 159,188 + 2^(20+L)) / 2^(21+L)). The round stage reduces
the shifted copies of X to a sum word and a carry word with three-to-two
adders (``round_sum_q``, ``round_carry_q``), adds their bits below 2^20 and
keeps only the carry out of them (``round_carry_in_q``). The output stage adds
the upper 18 bits of both words, that carry and 2^L, and shifts the result
right by 1 + L.

Accuracy
--------

Phase
~~~~~

Let theta be the exact ``atan2(Q, I)`` and let the model vector after
iteration i make the angle b_i with the x axis. The model turns by exactly
the angles the hardware chose, so theta minus the model's total turn is
b_18. The hardware vector differs from the model vector by at most
sqrt(2) E_17 = 23.7 ``x_q`` LSB, and the model vector is at least
32 x 16,384 = 2^19 ``x_q`` LSB long, so the two directions differ by at most
delta = asin(23.7 / 2^19) = 4.5e-5 rad. The hardware can therefore take a
wrong direction only while abs(b_i) <= delta. The usual convergence argument
then still holds with delta added: while abs(b_i) is within the sum of the
remaining angles plus atan(2^-17) plus delta, it stays so, and in the end
abs(b_18) <= atan(2^-17) + delta. The fold leaves at most pi/2, inside the
1.7433 rad that 18 iterations reach.

In phase LSB (2 pi / 2^18 rad) the error of ``phase_o`` is bounded by:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Source
     - Bound (LSB)
   * - remaining angle, atan(2^-17)
     - 0.32
   * - word rounding, delta
     - 1.88
   * - angle constants, Z_17 / 32
     - 0.12
   * - output rounding
     - 0.50
   * - total
     - 2.82

This holds for every input whose magnitude is above 512, against the limit
of 3 LSB. The sizes follow from it. With 17 iterations the remaining angle
grows to 0.64 LSB and the total reaches 3.0. With 4 guard bits delta doubles
to 3.8 LSB. 5 angle guard bits keep the constants' share small. Without the
normalization the model vector of a magnitude-512 input is only 1.6 x 10^4
``x_q`` LSB long and delta alone would be about 60 LSB.

Magnitude
~~~~~~~~~

Before the final rounding, the error in normalized input LSB is at most
0.32 from the words (E_17 / 32 x 0.6073), 0.08 from dropping two bits of
``x_q``, 0.09 from the rounded inverse gain and 0.01 from the 7 fraction bits
of P. The shift back divides this by 2^L and the rounding adds at most 0.5,
so abs(``mag_o`` - sqrt(I^2 + Q^2)) < 1 for every input. Because ``mag_o``
is an integer, a sample whose magnitude is at least ``min_mag`` is never
rejected, a sample whose magnitude is below ``min_mag`` - 1 is always
rejected, and one in between may go either way. A model of the rejection
test must allow that band of one LSB.

Unwrap
------

The unwrap keeps five state registers for the current chirp: whether it has
an accepted phase, the last accepted phase ``last``, the ramp position
max(k_last, 0) of that sample, the run of rejections since then and whether
the chirp's measurement has ended. A sample that starts a new chirp sees them
cleared. In the first unwrap stage:

* the sample is rejected when ``mag`` < ``min_mag``,
* an ended chirp uses no sample. Its output has ``accepted`` = 0 and
  ``ended`` = 1,
* otherwise a rejected sample adds one to the run. When the run then exceeds
  ``max_gap``, the measurement of the chirp ends. That sample's output has
  ``ended`` = 1 and ``flag_o`` pulses,
* otherwise the sample is accepted. It is ``first`` when the chirp has no
  accepted phase yet. Otherwise n = max(k_m, 0) - max(k_last, 0), the
  difference of the two ramp positions, as an 18-bit signed number. The run
  clears, ``last`` takes the phase and the stored position takes the
  sample's.

The stage also copies ``CAL_BEAT_NOM`` into the pipeline. The next three
stages form, for an accepted sample that is not first,

  v = ((phase - last) x 2^16 - n x b) modulo 2^34, e_s = floor(v / 2^8)

with v read as a signed 34-bit number and b = ``CAL_BEAT_NOM``, the expected
advance per ramp cycle. n is zero while both samples lie before the ramp, and
across the ramp start it counts only the ramp cycles, so the idle part of the
interval expects no advance. A rejection gap needs no special count, because
n spans it.

Only the low 34 bits of n x b reach v. Stage 2 forms n x b modulo 2^34 as
a sum word and a carry word. Each bit of n adds one shifted row of b, and the
sign bit of n, which weighs -2^17, adds the complement of b and a one at
bit 17. The rows pass through three-to-two adders, and only the low 17 bits
of the two words are added, keeping their carry. Stage 3 adds the upper
17 bits of both words with that carry. Every other output (first, rejected or
ended) has n = 0 and a phase difference of 0, so e_s = 0. ``out_o`` carries the
phase and magnitude of every output, so rejected samples show their
magnitude too.

Timing of the inputs
~~~~~~~~~~~~~~~~~~~~

Eligibility, k_m and the tags use ``rec_i``, ``cal_cfg_i.en``,
``cal_cfg_i.profile`` and ``mon_cfg_i.latency`` at the edge that samples
``valid_i``. ``min_mag``, ``max_gap`` and ``CAL_BEAT_NOM`` are used at the
23rd edge after it. ``valid_o`` is high at the 27th edge. A
spacing violation pulses ``flag_o`` at the next edge. The end of a chirp's
measurement pulses it at the 24th edge.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Checks
   * - ``TagFollowsSample`` (CORDIC)
     - the tag at the output is the tag that entered 22 clocks before
   * - ``SampleReachesOutput`` (both)
     - every sample that enters leaves after the fixed latency
   * - ``XStaysPositive`` (CORDIC)
     - x is never negative in the iteration stages
   * - ``TagsFollowSample``
     - ``profile``, ``k``, ``adc`` and ``chirp`` at the output are the record
       of the arrival clock 27 clocks before
   * - ``CordicSpacing``, ``OutputSpacing``
     - samples into the CORDIC and pulses of ``valid_o`` are at least
       12 clocks apart
   * - ``CyclesNotBackward``
     - n is never negative, because k_m only grows within a chirp
   * - ``ExpectIsProduct``
     - the joined products equal the low 34 bits of n x ``CAL_BEAT_NOM``
       computed as one product
   * - ``FirstHasNoError``, ``RejectedHasNoError``
     - e_s is zero on first, rejected and ended outputs
   * - ``FirstIsAccepted``, ``AcceptedNotEnded``
     - the output flags are consistent
   * - ``ValidKnown``, ``FlagKnown``, ``OutputKnown``
     - no unknown bits on the strobes, nor on the outputs while valid

Timing and area notes
---------------------

Each iteration stage computes both candidates of every word, x +/- (y >>> i),
y +/- (x >>> i) and z +/- A_i. The sign of the previous stage's y then chooses
one candidate of each word after the carry chains, so no select tree sits in
front of an adder. Besides the sign bit of ``y_q``, the sign is registered in
three copies indexed by the iteration that reads them: ``y_positive_q`` (the
complement) chooses x, ``y_negative_q`` chooses y and ``angle_negative_q``
chooses z. The end of the y carry chain therefore drives only four
flip-flops. The copies and the six candidate sums carry the ``keep``
attribute, because synthesis otherwise joins equal registers and folds each
pair of sums back into one add whose operand the sign chooses. The iteration
stages hold twice the adders that a single add or subtract would need.

Stage 0 holds a 17-bit negation and a 6-bit leading-zero count, stage 1 a
3-level shifter.
The round stage holds the three-to-two adders of the gain multiply, a 20-bit
add for their low carry and the 23-bit angle rounding. The output stage holds
an 18-bit add of three words and a 3-level shifter. In the unwrap, stage 1
holds two 18-bit subtractions side by side, stage 2 the three-to-two adders
of n x b and a 17-bit add, stage 3 a 17-bit add and stage 4 a 34-bit
subtraction. Synthesis builds every add and the last add of every multiply as
a ripple carry, which takes about 55 ps a bit at the slow corner, so no stage
carries a sum of more than about 24 bits through a multiply or of more than
34 bits alone. Stage 2 multiplies the copy of ``CAL_BEAT_NOM`` taken in
stage 1 rather than the port, because a product that starts at the port
misses the clock by the input budget.

References
----------

The pipelined circular vectoring form and the fixed-point rules come from
the following works. Their word sizes, FPGA results and the hyperbolic and
linear modes are not used.

* V. S. Lypai, *Блок обчислення функцій арктангенса і модуля вектора*
  (a unit computing the arctangent and the vector magnitude), bachelor's
  thesis, Igor Sikorsky Kyiv Polytechnic Institute, 2021. Section 1.1 for the
  rotation and vectoring modes and the limit of plus or minus pi/2 without a
  pre-rotation, section 2 for the pipelined architecture.
* The engineering thesis of the Pontificia Universidad Católica del Perú on
  a circular, hyperbolic and linear CORDIC in serial, iterative and pipelined
  forms (the copy at hand has no title page). Sections 1.2.1.2 for circular
  vectoring, 2.1.1 for the convergence limit of about 1.74 rad, and the
  introduction of chapter 3 for log2(n) guard bits at the LSB and the
  comparison of every result with a floating-point model.
* *A Fixed-Point Implementation of the Natural Logarithm Based on an Expanded
  Hyperbolic CORDIC Algorithm*, sections 2.2 on the basic range of
  convergence and 4 on choosing integer and fraction bits for each word.
