MASH modulator
==============

``imf_mash`` turns the corrected FCW into the divider modulus. It implements
the recurrence of the *Modulator* section of the interface specification
bit-exactly, with a latency of ``MashLat`` = 5 PFD cycles.

Pipeline
--------

Every stage register updates only at PFD edges, so each stage has one PFD
cycle per sample. Each 24-bit accumulator add sits alone between two
registers and gets the full clock: a free-running sum register
(``add1_q`` to ``add3_q``) takes the add of the stage registers on every
clock, and the PFD strobe only loads that sum into the stage. The operands
change only at PFD edges, so the sum is ready one clock after an edge and
holds until the next one, and the strobe, which arrives late in the clock,
drives nothing but the load enables. The combine and the clamp run in the two
clocks that follow the third stage's edge, in free-running registers whose
inputs change only at PFD edges.

The table follows lead sample L through the unit. Edge L+k is the k-th PFD
edge after lead edge L.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Edge
     - Register
     - Contents after the edge
   * - L
     - ``lfsr_q``, ``dither_q[0]``, ``limits_q[0]``
     - s_(L+1), d[L], and ``MOD_MIN`` and ``MOD_MAX`` of lead cycle L
   * - L+4
     - ``in_q``
     - u[L], bits 38:8 of ``fcw_i``
   * - L+5
     - ``acc1_q``, ``carry1_q[0]``
     - a1[L] and c1[L]
   * - L+6
     - ``acc2_q``, ``carry2_q[0]``
     - a2[L] and c2[L], with d[L] from ``dither_q[5]`` as carry-in
   * - L+7
     - ``acc3_q``, ``carry3_q[0]``
     - a3[L] and c3[L]
   * - L+7, one clock later
     - ``raw_q``
     - N[L] + y[L], 9 bits signed
   * - L+7, two clocks later
     - ``mod_q``, ``clamp_q``
     - m[L] and whether N[L] + y[L] lies outside the limits
   * - L+8
     - ``div_mod_o``, ``flag_range_o``
     - m[L], and a one-clock pulse of the range flag if m[L] was clamped

``fcw_i`` carries the corrected FCW of lead cycle L during PFD cycle L+3, so
the input register takes it at edge L+4, and m[L] is on ``div_mod_o`` during
PFD cycle L+8, as the lead timeline requires.

Alignment of the carries
------------------------

Stage k+1 adds the residue that stage k produced one PFD cycle earlier, so
sample L reaches stage k at edge L+4+k. Each stage shifts its carry into a
three-bit delay line. After edge L+7 the lines hold

* ``carry1_q[2]`` = c1[L],
* ``carry2_q[1]`` = c2[L] and ``carry2_q[2]`` = c2[L-1],
* ``carry3_q[0]``, ``[1]`` and ``[2]`` = c3[L], c3[L-1] and c3[L-2],

which are the six terms of y[L]. The integer part N[L] travels beside them in
``int_part_q``. ``int_part_q[2]`` holds it after edge L+7.

Dither and settings
-------------------

The LFSR runs in the lead timeline. At lead edge L it takes s_L, which is the
written seed if ``seed_load_i`` has pulsed since the previous PFD edge and
otherwise the step of s_(L-1). It stores the step of s_L for the next edge.
The dither bit d[L] is s_L[0] AND ``dither_en`` as sampled at edge L. It then
moves through a six-stage delay line and enters the second accumulator as
carry-in together with a1[L], at edge L+6.

``MOD_MIN`` and ``MOD_MAX`` are also sampled at lead edge L and move through
an eight-stage delay line to the clamp of sample L. So a ``MASH_CTRL``,
``MASH_SEED`` or ``MOD_LIMITS`` write applies from the first lead cycle whose
PFD edge samples the new value on ``cfg_i``. The unit expects the register
file to drive ``cfg_i`` and ``seed_load_i`` from registers that change at the
edge where the write completes, so that this lead cycle is the first one that
starts after the write completes. A seed of zero is replaced by 1 before it
reaches ``cfg_i.seed``.

The clamp computes min(max(N + y, ``MOD_MIN``), ``MOD_MAX``) and raises the
range flag when N + y lies below ``MOD_MIN`` or above ``MOD_MAX``. With
``MOD_MIN`` above ``MOD_MAX`` every modulus is therefore ``MOD_MAX`` and
flagged.

Invariant
---------

For every modulus that was not clamped the unit checks, in simulation,

  2^24 x m[L] = u[L] + d[L] - d[L-1] - (a3[L] - 3 a3[L-1] + 3 a3[L-2] - a3[L-3])

at PFD edge L+8, just before m[L] is presented. At that moment ``mod_q`` holds
m[L] and ``acc3_q`` holds a3[L]. Delay lines that exist only in simulation
hold u[L], d[L], d[L-1] and a3[L-1] to a3[L-3]. Further assertions check that
every carry is known, that y stays within -3 to 4, that the PFD strobe is
never closer than three clocks, that the sum registers hold the sums of the
stage registers at every strobe, and that a loaded seed and the LFSR are never
zero.

After reset
-----------

While ``rst_ni`` is low, ``div_mod_o`` is 118, the integer part of the
``PARK`` reset value, and ``flag_range_o`` is low. The accumulators, carries,
sum registers and dither line are zero, the LFSR holds the ``MASH_SEED`` reset
value, and the input register holds 118 x 2^24 with a zero fraction. Zero is
the sum of these reset values, so a strobe in the first clock after reset
already loads the right sums.

The first PFD edge after reset is lead edge 0. You can model what follows
like this.

* PFD edges 0 to 3 leave the input register as it is, because ``fcw_i`` does
  not yet carry a lead cycle. Edge 4 takes the FCW of lead cycle 0.
* Lead cycles -8 to -1 are inputs of 118 x 2^24 with zero dither and the
  reset values of ``MOD_MIN`` and ``MOD_MAX``. They leave every accumulator
  at zero, so ``div_mod_o`` stays 118 after PFD edges 0 to 7 and the range
  flag stays low.
* From PFD edge 8 on, ``div_mod_o`` shows m[L] after edge L+8, where m is the
  specified recurrence started at lead cycle 0 with a1, a2, a3, c2[-1],
  c3[-1], c3[-2] and d[-1] all zero.
* s_0 is the ``MASH_SEED`` reset value, unless a seed write completed before
  lead edge 0. Settings written before lead edge 0 apply from lead cycle 0.

The zero fraction of the reset input differs from the ``PARK`` reset value on
purpose. The fraction would be added four times before lead cycle 0 arrives,
and the accumulators would no longer start from zero.
