Formal properties
=================

``make formal`` runs every ``.sby`` file in ``formal/`` with SymbiYosys and
prints, for each proof, whether it is bounded or unbounded and its depth. A
proof that fails, times out or ends undecided fails the target.

Each proof has a harness (``*_fv.sv``) that instantiates one unit with free
inputs and starts it in reset. The properties sit in a module of their own
(``*_props.sv``). The bind file attaches the modules of the predistortion unit
and the modulator to their units, so the formal tools read the same text as
the simulator: ``formal/props.f`` compiles the property modules and the bind
file into the top-level bench, and every simulation runs them as concurrent
assertions. There the assumptions run as assertions too, and check that the
rest of the design keeps the protocol that the proofs take for granted.

The proofs read the RTL with ``SYNTHESIS`` defined, so the assertions inside
the units stay out of them.

.. list-table::
   :header-rows: 1
   :widths: 22 18 20 40

   * - Proof
     - Unit
     - Kind
     - Properties
   * - ``imf_regs_apb``
     - ``imf_regs``
     - bounded, 16 clocks
     - APB slave: wait state, register accesses in two clocks, error only
       with ready, read data zero outside a read, quiet in reset
   * - ``imf_pd_banks``
     - ``imf_pd``
     - k-induction of depth 12, unbounded
     - bank RAM ownership, bank select and pending swaps, swap deadline,
       bus answer
   * - ``imf_mash_inv``
     - ``imf_mash``
     - k-induction of depth 8, unbounded
     - stage sums and carries, noise term, invariant of unclamped moduli

Table banks
-----------

Properties of ``imf_pd``, after the *Tables and banks* section of the
interface specification and the predistortion note. ``sel`` and ``pend`` are
read from ``cal_o``, the RAM requests from the two RAM ports, and a
predistortion read from the unit's own read request.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``PdReadServed_A``
     - a predistortion read of a RAM goes to that RAM unchanged, never
       displaced by a write or another address
   * - ``PdReadsActive_A``
     - it reads the active bank of its profile
   * - ``NoWriteToActive_A``
     - no write, from the bus or calibration, reaches an active bank
   * - ``NoWriteToPending_A``
     - no write reaches the bank of a profile with a pending swap
   * - ``SelTogglesFromPending_A``
     - ``sel[p]`` toggles only when ``pend[p]`` was set
   * - ``ApplyClearsPending_A``
     - a toggle clears ``pend[p]``, unless a request for p was taken in that
       clock or in the 2 clocks before it, which can still be undecided
   * - ``PendingNotLost_A``
     - ``pend[p]`` clears only with a toggle
   * - ``PendingOnRequest_A``
     - ``pend[p]`` rises only with a bus or calibration request for p
   * - ``SwapAtChirpStart_A``
     - inside a lead frame ``sel`` toggles only at the edge that ends slot 0
       of a lead record with ``chirp_start``
   * - ``OneSwapPerChirp_A``
     - at most one swap per profile between two lead chirp starts of a frame
   * - ``SwapOutsideFrameInBound_A``
     - ``sel`` toggles within 3 clocks of the clock that takes a bus request
       (1 after the bus write completes) and 1 clock after a calibration
       request, while the lead record stays outside a frame
   * - ``BusAckWithReq_A``
     - an answer comes only with a request
   * - ``BusAckInBound_A``
     - every bus access is answered within 5 clocks

Assumed: the strobe is high one clock in three; the ramp's record and the
lead record change only at PFD edges; a lead record with ``chirp_start`` is in
a frame; no predistortion read is made in slot 0 of a lead cycle that starts a
chirp or lies outside a frame, because the ramp's record then is the last
return cycle of a chirp or outside a frame; a bus request stays unchanged
until its answer and drops in the clock after it. Profiles, advance,
calibration requests and all data are free. No property reads RAM contents,
so the RAM arrays drop out of the model and no data path is checked.

Not proved: that the read data of a table reaches the FCW, the window limits,
the deferral of a swap requested in a chirp-start cycle, the collision flag
and the ``swap_done`` and ``bus_touch`` pulses. ``OneSwapPerChirp_A`` follows
from ``SwapAtChirpStart_A``, because a lead record holds ``chirp_start`` for
one slot 0 only; it stays as a check of its own. The deadline holds only while no
lead frame runs; inside a frame no bound is proved.

Modulator
---------

Properties of ``imf_mash``, after the *Modulator* section of the interface
specification and the alignment in the MASH modulator note. The module keeps
its own history of u, taken from ``fcw_i`` from lead edge 4 on and the reset
input before it, and of d, a1, a2, a3 and the carries, shifted at each PFD
edge.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``InputTaken_A``, ``FillCount_A``
     - the input register holds u of the sample that the alignment names
   * - ``Stage1Exact_A`` to ``Stage3Exact_A``
     - after each PFD edge each stage holds the 25-bit sum of its operands
       exactly, as residue and a carry of 0 or 1
   * - ``Stage1Held_A`` to ``Stage3Held_A``, ``CarryLines_A``,
       ``IntPartLine_A``
     - the same sums for the three samples before, the carry and integer
       lines equal to the history
   * - ``NoiseRange_A``, ``NoiseIsCarrySum_A``
     - the noise term equals c1[L] + c2[L] - c2[L-1] + c3[L] - 2 c3[L-1] +
       c3[L-2] and lies in -3 .. 4
   * - ``TelescopeStage1_A`` to ``TelescopeStage3_A``, ``Telescope_A``
     - the stage sums telescope: u + d[L] - d[L-1] - (third difference of
       a3) equals 2^24 times the noise term plus 2^24 N
   * - ``Invariant_A``
     - 2^24 x m[L] = u[L] + d[L] - d[L-1] - (a3[L] - 3 a3[L-1] + 3 a3[L-2] -
       a3[L-3]) for every modulus without the range flag, in the last clock of
       PFD cycle L+8, while ``div_mod_o`` shows m[L]

The held, line and telescope properties are lemmas that make the proof
inductive. Each is true of the design, so the simulator checks them too. The
telescope steps are checked from the second clock after each PFD edge and the
invariant in the third, so that each step of the induction adds one stage.

Assumed: the strobe is high one clock in three. ``fcw_i``, the settings, the
seed load and resets after the first are free.

Not proved: the LFSR sequence and the seed load, the clamp values and the
exact range flag timing, and the limit delay line.

Broken copies
-------------

Each property was seen to fail on a copy of the RTL with one line changed, in
a bounded run. A lemma that a stronger property implies was seen to fail with
that property taken out of the copy.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Change
     - Fails
   * - bus access ignores a predistortion read of its RAM
     - ``PdReadServed_A``
   * - window read from the inactive bank
     - ``PdReadsActive_A``
   * - bus write to an active bank not refused
     - ``NoWriteToActive_A``
   * - calibration write granted while a swap is pending
     - ``NoWriteToPending_A``
   * - a bus swap toggles ``sel`` at once
     - ``SelTogglesFromPending_A``
   * - an applied swap leaves ``pend`` set
     - ``ApplyClearsPending_A``
   * - a calibration read clears ``pend``
     - ``PendingNotLost_A``
   * - a calibration read with a write sets every ``pend``
     - ``PendingOnRequest_A``
   * - chirp-start apply in every slot
     - ``SwapAtChirpStart_A``, and ``OneSwapPerChirp_A`` without it
   * - undecided swaps wait for the next clock outside a frame
     - ``SwapOutsideFrameInBound_A``
   * - bus access also waits for calibration reads
     - ``BusAckInBound_A``
   * - answer held after the request
     - ``BusAckWithReq_A``
   * - first-stage carry from the wrong bit
     - ``Stage1Exact_A``, and ``Stage1Held_A``, ``TelescopeStage1_A``
       without the stronger ones
   * - dither carry-in dropped
     - ``Stage2Exact_A``, and ``Stage2Held_A``, ``TelescopeStage2_A``
       without the stronger ones
   * - third stage adds the first accumulator
     - ``Stage3Exact_A``, and ``Stage3Held_A``, ``TelescopeStage3_A``,
       ``Telescope_A`` without the stronger ones
   * - second carry line skips a place
     - ``CarryLines_A``
   * - integer part taken one bit low
     - ``IntPartLine_A``
   * - input register takes the FCW one bit low
     - ``InputTaken_A``
   * - fill counter steps by two
     - ``FillCount_A``
   * - noise term with c3[L-1] counted once
     - ``NoiseIsCarrySum_A``
   * - noise term with c3[L-2] counted twice
     - ``NoiseRange_A``
   * - integer part of the next sample in the sum
     - ``Invariant_A``
