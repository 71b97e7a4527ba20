Formal properties
=================

``make formal`` runs every ``.sby`` file in ``formal/`` with SymbiYosys and
prints, for each proof, whether it is bounded or unbounded and its depth. A
proof that fails, times out or ends undecided fails the target.

Each proof has a harness (``*_fv.sv``) that instantiates one unit with free
inputs and starts it in reset. The properties sit in a module of their own
(``*_props.sv``). ``formal/imf_props_bind.sv`` and the bind files it
includes attach the property modules to their units, so the formal tools read
the same text as the simulator. Each proof reads the bind file of its own unit
only. ``formal/props.f`` compiles the property modules and the binds into the
top-level bench, and every simulation runs them as concurrent assertions.
There the assumptions run as assertions too, and check that the rest of the
design keeps the protocol that the proofs take for granted.

The proofs read the RTL with ``SYNTHESIS`` defined, so the assertions inside
the units stay out of them.

``make formal`` runs the proofs side by side, one job per core, and starts
``imf_mash_inv``, ``imf_ifm_order_q4`` and ``imf_regs_apb`` first because
they take longest. Under ``make ci`` the proofs share the run's job slots
with the other stages. On an
otherwise idle machine of 8 cores it took about 6 minutes, set by
``imf_mash_inv`` (354 s). ``imf_regs_apb`` took 50 s and the other five 6 to
15 s each. With the four interference proofs added, a run on the same kind of
machine under a load of about 13 from other work took 7 minutes, again set by
``imf_mash_inv`` (415 s).

.. list-table::
   :header-rows: 1
   :widths: 16 13 17 28 26

   * - Proof
     - Unit
     - Method and depth
     - Properties
     - Assumptions
   * - ``imf_regs_apb``
     - ``imf_regs``
     - bounded, 16 clocks
     - APB slave: wait state, register accesses in two clocks, error only
       with ready, read data zero outside a read, quiet in reset
     - APB requester rules, table answer only with a request
   * - ``imf_regs_commit``
     - ``imf_regs``
     - k-induction of depth 3, unbounded
     - active profiles, frame settings and table roles change only at the
       apply edge, all of them there, shadow copy frozen while pending
     - APB requester rules, apply only while pending
   * - ``imf_regs_fetch``
     - ``imf_regs_tab``
     - k-induction of depth 8, unbounded
     - every fetch answered once, four clocks after it is first seen, with
       the entry and phase code of the side asked for
     - the sequencer's request rules
   * - ``imf_pd_banks``
     - ``imf_pd``
     - k-induction of depth 12, unbounded
     - bank RAM ownership, bank select and pending swaps, swap deadline,
       bus answer
     - strobe, record and bus request rules
   * - ``imf_pd_swaps``
     - ``imf_pd``
     - k-induction of depth 12, unbounded
     - every accepted swap request applied exactly once, in the clock the
       specification names, ``pend`` equal to the swaps owed, merged requests
       flagged
     - strobe, bus request rules
   * - ``imf_cal_progress``
     - ``imf_cal``
     - k-induction of depth 4, unbounded
     - after the K-th ramp end, the waiting for the delayed end, the two
       divisions, the root and the decision each end within their clocks
     - none
   * - ``imf_mash_inv``
     - ``imf_mash``
     - k-induction of depth 8, unbounded
     - stage sums and carries, noise term, invariant of unclamped moduli
     - strobe
   * - ``imf_ifm_order``
     - ``imf_ifm_ctrl``
     - k-induction of depth 10, unbounded
     - takes, output requests at their edge with their marks, every taken
       set out exactly once in order, RAM word written only after its read,
       at 4 slots, a queue of 2 and a set period of 4
     - none
   * - ``imf_ifm_order_q4``
     - ``imf_ifm_ctrl``
     - k-induction of depth 10, unbounded
     - the same at 8 slots, a queue of 4 and a set period of 8
     - none
   * - ``imf_ifm_lanes``
     - ``imf_ifm_ctrl``
     - k-induction of depth 10, unbounded
     - the 16 streams of every taken set issued once, beats 0 to 7 on two
       lanes, before the next take
     - none
   * - ``imf_ifm_apb``
     - ``imf_ifm_regs``
     - k-induction of depth 4, unbounded
     - APB slave: one wait state, ready only in an access, error only with
       ready, read data zero outside a read, nothing changed by an error
     - APB requester rules

Commit
------

Properties of ``imf_regs``, after the *Configuration and commit* section of
the interface specification and the *Commit* section of the register file
note. The harness drives every input of the unit, constrained only by the
assumptions below. The active copies
are the ``ACTIVE`` profile words, ``frame_cfg_o`` (which holds the frame
settings and ``CAL_ADVANCE``) and the role bit of the chirp and phase-code RAM
pairs, read from ``imf_regs_tab``. Each property compares a clock with the one
before it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``CommitActiveHeld_A``
     - without ``commit_apply_i`` in the previous clock, no active profile
       word, frame setting or table role changes
   * - ``CommitAllCopied_A``
     - after an apply, every active profile word equals its shadow word,
       ``frame_cfg_o`` equals the shadow frame settings as they run (a
       ``last`` below ``first`` replaced by ``first``, zero loops by 1), and
       the table roles have swapped, all at that one edge
   * - ``CommitShadowFrozen_A``
     - while a commit is pending, no shadow profile word or frame setting
       changes
   * - ``CommitTablesFrozen_A``
     - while a commit is pending, no chirp or phase-code RAM is written
   * - ``CommitActiveTableKept_A``
     - the RAM that holds an active table is never written
   * - ``CommitTabReqLemma_A`` to ``CommitTabWriteLemma_A``
     - lemmas on the bus state machine and the table request, so that the
       induction closes

Together these say that the configuration that runs after an apply is the
one that was written before the commit, and that it arrives in one clock.

Assumed: the APB requester keeps ``penable_i`` only with ``psel_i``, holds
address, direction and strobes from the setup clock until ``pready_o``, holds
the data too in a write, and drops ``penable_i`` after ``pready_o``. The
sequencer raises ``commit_apply_i`` only while the commit is pending
(``ApplyWhilePending_A`` in the unit checks that in simulation). The fetch
port is free. A read leaves ``pwdata_i`` free on every clock, because a read
transfer carries no write data (AMBA APB Protocol Specification, "Read
transfers"). Its strobes stay in the held set, since a read drives them low
(AMBA APB Protocol Specification, "Write strobes"). ``imf_regs_apb`` makes
the same assumption.

Table fetch
-----------

Properties of ``imf_regs_tab``, after the *Table RAMs and the fetch* section
of the register file note. The harness drives the fetch port, the commit
apply and the bus port of the unit with free inputs. The property module
keeps its own copy of the table roles, toggled by every ``commit_apply_i``,
and follows one request from the clock in which it is first seen.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``FetchAckOnce_A``, ``FetchAgeInRange_A``
     - ``ack`` is high exactly in the fourth clock after the clock that first
       sees a request, and in no other clock
   * - ``FetchEntryRead_A``
     - in that first clock the RAM of the side asked for (``fetch_shadow_i``
       against the roles) is read at ``fetch_idx_i``, with no write
   * - ``FetchPcodeRead_A``
     - two clocks later the phase-code RAM of the same pair is read at the
       entry's ``pcode``, with no write
   * - ``FetchAnswerData_A``
     - the answer carries the entry and the phase code that those two reads
       returned
   * - ``FetchRoleTracked_A``
     - the unit's role bit equals the copy kept from the commits

Assumed, as the sequencer guarantees: the request stays high and
``fetch_idx_i`` and ``fetch_shadow_i`` stay unchanged until ``ack``, and the
request is low in the clock after ``ack``. The commit apply and every bus
input are free, so a commit during a fetch and bus requests in every clock are
covered. The RAMs stay in the model, and the data properties compare the
answer with the words that the RAM ports returned, so they rest on the
one-clock read latency of ``imf_ram_sp``.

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

Not proved here: that the read data of a table reaches the FCW, the window
limits, and the ``swap_done`` and ``bus_touch`` pulses. The deferral of a swap
requested in a chirp-start cycle and the collision flag are proved by
``imf_pd_swaps``. ``OneSwapPerChirp_A`` follows
from ``SwapAtChirpStart_A``, because a lead record holds ``chirp_start`` for
one slot 0 only; it stays as a check of its own. The deadline holds only while no
lead frame runs; inside a frame no bound is proved.

Swap requests
-------------

Properties of ``imf_pd``, after the *Tables and banks* and *Concurrent
requests* sections of the interface specification and the *Swaps* section of
the predistortion note. They look at the unit from its ports only. A swap is
applied when ``cal_o.sel[p]`` toggles. The property module keeps, per
profile, the swap owed (accepted and not yet applied) and the bus request in
flight (taken by the unit and not yet landed in the slot 0 of its cycle).

A request is accepted where the specification places it:

* a calibration request in the clock in which the engine raises
  ``cal_i.swap_req``,
* a bus request at the edge at which its APB write completes. That edge comes
  two clocks after the unit takes the request, which is the clock before an
  answer without error, so it always lies in the PFD cycle after the one of
  the take. The request belongs to that cycle and lands in its slot 0, where
  the swaps of the cycle are decided.

In the slot 0 clock of a lead record inside a frame with ``chirp_start``, the
owed swap is due and a request that lands there stays owed for the next
chirp. In any clock whose lead record is outside a frame, the owed swap and a
request landing there are both due. A calibration request joins the owed swap
after the clock that took it. Every check looks one clock back, at the
requests and swaps of the previous clock.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``SwapOnlyWhenDue_A``
     - ``sel[p]`` toggles only in a clock in which a swap of p is due, so no
       request is applied twice or early, and no swap happens without a
       request
   * - ``SwapDueApplied_A``
     - a due swap is applied in that clock, so no request is lost or late
   * - ``SwapPendIsOwed_A``
     - ``pend[p]`` is set exactly while a swap of p is owed or a bus request
       of p is in flight
   * - ``SwapMergeFlagged_A``
     - ``flag_coll_o`` pulses exactly when two requests of one profile are
       bound to be applied by one toggle. That is a request landing on, or a
       calibration request meeting, an owed swap that is not applied in that
       clock, a landing request and a calibration request that both wait, and
       outside a frame an owed swap and a landing request applied together
   * - ``SwapReadyLemma_A`` to ``SwapFreshLemma_A``
     - lemmas that tie the ready and aging bits of the unit to the owed swap
       and the request in flight, so that the induction closes

The two first properties together say that ``sel[p]`` toggles in exactly the
clocks the specification names, so every accepted request is applied exactly
once. The proof is a k-induction of depth 12 and is unbounded. The broken
copies for these properties were run bounded to 24 clocks.

Assumed: the strobe is high one clock in three, and a bus request stays
unchanged until its answer and drops in the clock after it. Lead records,
profiles and every calibration input are free, so lead records may change in
any clock. The model relies on the specification for the two clocks from the
take to the completing edge, which ``imf_regs`` keeps and does not check here.

Three readings of the specification are built into the model, and you should
know them when you read a result:

* A bus request whose write completes at the second or third edge of a cycle
  outside a frame is applied at the second edge, one clock before or at its
  completion. The specification places the request in that cycle and applies
  the cycle's requests together, and a ``PD_STATUS`` read can start only
  after the write has completed.
* ``pend[p]`` rises in the clock after the take, two clocks before the
  request is accepted. Only the calibration engine can see it then, because
  the bus is still busy with the swap write.
* A calibration request taken in the slot 0 clock of the first cycle after a
  frame meets the frame-end swap at its apply edge. It does not merge with it
  and applies one clock later as a swap of its own, as at a chirp start.

Earlier versions of these properties counted a bus request as accepted in the
clock that took it and kept one owed bit per profile. A request taken one or
two clocks before a chirp-start apply then merged with the swap applied
there, so ``SwapPendIsOwed_A`` expected ``pend`` to clear and
``SwapMergeFlagged_A`` expected a collision. The specification instead keeps
such a request, whose write completes in cycle L or later, pending for the
next chirp without a collision. The properties were restated at the
specification's acceptance point. The request in flight is now counted apart
from the owed swap, ``SwapOnlyWhenOwed_A`` became ``SwapOnlyWhenDue_A``,
which also forbids an early toggle, and the lemmas follow the new model. No
assumption was added, and the design was not changed for the proof.

Calibration pass end
--------------------

Properties of ``imf_cal``, after the *Pass* section of the interface
specification and the *Pass and update sequence* section of the predistortion
note. Once the engine has taken the end of the K-th ramp of a pass, it runs
through these states, and each must end within a fixed number of clocks. The
property module counts the clocks spent in the current state, from 0 in its
first clock.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``CalWaitEndBound_A``, ``CalWaitEndLine_A``
     - the wait for the delayed ramp end lasts at most 27 clocks
       (``MonPipeLat``), and the end event sits in the event line at the
       place that the wait has reached
   * - ``CalDivideBound_A``, ``CalDivideSteps_A``, ``CalDivideRange_A``
     - the divisions end after at most 48 clocks in the division state, and
       a divider still running from an ended pass finishes sooner
   * - ``CalRootBound_A``, ``CalRootSteps_A``
     - the root ends after 24 clocks in the root state, with its done pulse
       in the last one
   * - ``CalDecideOnce_A``
     - the decision takes one clock

The harness drives every input of the engine freely, the monitor output and
the predistortion answers included. The accumulator RAM of ``imf_cal_acc``
stays in the model. No assumption is needed, because each bound holds
whatever the inputs do. A pass that a ``CAL_CTRL`` write, a commit or a swap
ends leaves these states, and the bounds still hold.

Not proved: the drain of the accumulator pipeline before the division and
the update itself. The drain waits until no counted sample is in the
pipeline, which depends on the monitor handing over no counted sample after
the end of the K-th ramp. The update is bounded by 900 clocks in the
specification, plus one clock for every bus access to a bank RAM during it.
A separate check of ``imf_cal_upd`` alone, with grants refused only in the
two predistortion slots of each PFD cycle and no bus access, gave no answer:
a bounded run to 905 clocks was stopped after 7 minutes at clock 901, and a
PDR run was stopped after 15 minutes. The update bound is therefore neither
proved nor part of ``make formal``.
From the note, the sum of the proved bounds, the drain and the update gives
the time from the K-th ramp end to the result: 27 + 16 + 49 + 25 + 1 clocks
to the decision, where a discarded, diverged or frozen pass reports, with the
16 clocks of the drain taken from the note and not proved, and the update on
top of that before an updated pass reports.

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
   * - fetch side taken again in the phase-code clock instead of latched
     - ``FetchPcodeRead_A``
   * - fetch answer one clock late
     - ``FetchAckOnce_A``
   * - fetch reads the other side of the one asked for
     - ``FetchEntryRead_A``
   * - answer phase code taken from the other RAM pair
     - ``FetchAnswerData_A``
   * - a chirp-start apply also takes the request that lands there
     - ``SwapOnlyWhenDue_A``
   * - ``ready`` kept after an apply, collisions unchanged
     - ``SwapOnlyWhenDue_A``, with the lemmas and ``SwapPendIsOwed_A`` taken
       out
   * - an apply does not clear ``ready``
     - ``SwapReadyLemma_A``, ``SwapPendIsOwed_A``, and ``SwapMergeFlagged_A``
       without them
   * - a landing request and a calibration request that both wait not flagged
     - ``SwapMergeFlagged_A``
   * - a calibration request does not set ``ready``
     - ``SwapReadyLemma_A``, ``SwapPendIsOwed_A``, and ``SwapDueApplied_A``
       without them
   * - a request landing outside a frame also set ``ready``
     - ``SwapReadyLemma_A``, ``SwapPendIsOwed_A``, and ``SwapMergeFlagged_A``
       without them
   * - a request in flight not cleared at its slot 0
     - ``SwapFlightLemma_A``, ``SwapRecentLemma_A``, and ``SwapPendIsOwed_A``
       without the lemmas
   * - table roles kept when the apply meets a running fetch
     - ``CommitAllCopied_A``
   * - frame settings copied in every pending clock
     - ``CommitActiveHeld_A``
   * - profile writes taken while a commit is pending
     - ``CommitShadowFrozen_A``
   * - chirp table writes not counted as shadow writes
     - ``CommitTabWriteLemma_A``
   * - bus table write granted to the active RAM
     - ``CommitActiveTableKept_A``
   * - event line of the engine one entry longer
     - ``CalWaitEndBound_A``
   * - divider runs one step more
     - ``CalDivideRange_A``
   * - square root runs one step more
     - ``CalRootSteps_A``

Interference block
------------------

Four proofs cover the controller and the register file of ``imf_ifm_top``,
after the *Interference block* part of the interface specification and the
internal timeline in :doc:`ifm`. ``formal/ifm_props.f`` compiles their
property modules and ``formal/imf_ifm_props_bind.sv`` into the bench of
``dv/ifm``, so every test of that bench runs them at the full size (64 slots,
a queue of 4, a set period of 8). In simulation each module also restates a few
of its properties as SVA sequences (the labels that end in ``_S``), which the
proofs cannot read.

The controller proofs shrink ``imf_ifm_ctrl`` through its parameters
``DelaySets``, ``QueueDepth`` and ``SetPeriod``, which default to the package
values. The harness ``imf_ifm_ctrl_fv`` drives every input freely (valid,
marks, data and settings) and starts the unit in reset. No other assumption is
made.

.. list-table::
   :header-rows: 1
   :widths: 18 14 22 22 12

   * - Proof
     - Unit
     - Size
     - Method
     - Run time
   * - ``imf_ifm_order``
     - ``imf_ifm_ctrl``
     - 4 slots, queue of 2, set period 4
     - k-induction of depth 10, unbounded
     - 5 s
   * - ``imf_ifm_order_q4``
     - ``imf_ifm_ctrl``
     - 8 slots, queue of 4, set period 8
     - k-induction of depth 10, unbounded
     - 61 s
   * - ``imf_ifm_lanes``
     - ``imf_ifm_ctrl``
     - 4 slots, queue of 2, set period 8
     - k-induction of depth 10, unbounded
     - 18 s
   * - ``imf_ifm_apb``
     - ``imf_ifm_regs``
     - full
     - k-induction of depth 4, unbounded
     - 2 s

The run times are from ``scripts/run_formal.py`` running these four proofs
with two jobs on a machine of 8 cores shared with other work. In a full
``make formal`` on the same machine, under a load of about 13, they took
37 s, 143 s, 95 s and 14 s.

Take order and delay line
~~~~~~~~~~~~~~~~~~~~~~~~~

``imf_ifm_order_props`` holds a model of the input rules written from the
specification: the spacing of takes, the open and refused window, the window
length up to one set past the line, and the list of waiting windows, oldest
first, each with its ticks still owed, whether its set 0 is still in the line
and its wait after an ``rx_last_i`` close. A window closed by framing joins the
list in the clock of its close, so it can take a tick there. The drain chain
ticks the oldest ready window once 8 edges (the set period) have passed since
the last tick.

The module also follows one taken set, picked freely by the proof and in
simulation the next set taken while none is followed. It counts the sets
taken before it that have not yet left and expects the set on ``op_o`` at
the output that brings that count to zero.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``OrderTake_A``
     - a set is taken exactly when the rules take it
   * - ``OrderOverrun_A``, ``OrderFraming_A``
     - the overrun and framing pulses follow their events by one edge
   * - ``OrderStatus_A``
     - ``status_o`` shows the open and refused window and the number of
       waiting windows
   * - ``OrderOutput_A``
     - ``op_o`` is valid one edge after the take of set n + 64 (the line
       length) or a drain tick and at no other edge, with the next read slot
       and with the first and last marks of the set that leaves
   * - ``OrderTagSlot_A``, ``OrderTagFirst_A``, ``OrderTagLast_A``
     - the followed set leaves after the sets taken before it, from its own
       slot, with ``first`` exactly for set 0 and ``last`` exactly for the
       last set of a closed window
   * - ``OrderTagByTake_A``
     - the followed set leaves at the take of the set one line length after
       it in the same window
   * - ``OrderTagAhead_A``, ``OrderLineFill_A``
     - the line never holds more sets than it has slots
   * - ``LineWriteAfterRead_A``
     - no RAM word is written while its set is still unread
   * - ``LineReadWritten_A``
     - every RAM read finds a word written since reset and not yet read
   * - ``LineReadAtOutput_A``
     - the RAM is read exactly in the clock of each valid ``op_o``, at its slot
   * - ``OrderOpenLemma_A`` to ``LineShadowLemma_A``
     - lemmas that tie the controller's registers, queue entries and RAM
       pointers to the model, so that the induction closes

The RAM shadow keeps one unread bit per slot, set by a write and cleared by a
read at the controller's RAM port. Together the properties say that every
taken set goes out exactly once, in take order, with its marks, at the edge
that the specification names, and that its word is still in the line when it
is read. The summary of a window, the ``ahead`` and ``length`` fields of
``op_o`` and the settings that travel with a window are not checked.

The controller needs a set period of 3 or more. At a period of 2 a take can
reload the input register while the write of the set before it is still
held back by a read, and ``LineShadowLemma_A`` fails at once in a bounded
run. The specification's period is 8.

Lane schedule
~~~~~~~~~~~~~

``imf_ifm_lanes_props`` keeps the data, the ``first`` mark and the slot of
the last two takes with their age in edges. It needs the full set period of
8, because the eight beats of a set fill the whole period.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``LanesBeatDue_A``, ``LanesBeatNumber_A``
     - ``beat_o`` is valid from 2 to 9 edges after a take and at no other
       edge, with beat 0 to 7 in turn
   * - ``LanesBeatSamples_A``
     - beat i carries stream i of that set on lane 0 and stream i + 8 on lane
       1, so each of the 16 streams goes out exactly once
   * - ``LanesBeatSet_A``
     - every beat carries the ``first`` mark and the slot of its set
   * - ``LanesOneSetAtOnce_A``
     - the beats of a set end before those of the next take begin
   * - ``LanesRegisterLemma_A``, ``LanesSpacingLemma_A``
     - lemmas on the input register, the write pointer and the take spacing

The index, the settings and the reference clear on a beat are not checked.

APB slave
~~~~~~~~~

``imf_ifm_apb_props`` checks ``imf_ifm_regs`` as ``imf_apb_props`` checks the
register file of the chirp controller. The register and flag state is read
from ``rw_q`` and ``flags_q`` of the unit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``IfmFirstClockWaits_A``, ``IfmReadyAtSecond_A``
     - ``pready_o`` is low in the first access clock and high in the second,
       so every access has exactly one wait state
   * - ``IfmReadyInAccess_A``
     - ``pready_o`` only in an access clock
   * - ``IfmErrorWithReady_A``
     - ``pslverr_o`` only with ``pready_o``
   * - ``IfmDataOnRead_A``
     - ``prdata_o`` is zero outside a read that completes without error
   * - ``IfmErrorKeepsRegisters_A``, ``IfmErrorKeepsFlags_A``,
       ``IfmErrorKeepsRefClear_A``, ``IfmErrorNoCountClear_A``
     - after a failed access no register changes, no flag is cleared, no
       ``ref_clear`` request is raised and no counter clear is sent
   * - ``IfmQuietInReset_A``
     - no ready or error while reset is held

Assumed, as in the chirp controller's proof: the requester raises
``penable_i`` only with ``psel_i``, holds the transfer from the setup clock
to ``pready_o``, with ``pwdata_i`` held in writes only, and drops
``penable_i`` after it. The status, flag events,
figures and reference levels are free.

Broken copies of the interference block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are deliberate test bugs. Each was applied to a copy of the RTL and
run bounded to 20 clocks at the size of its proof, and each was seen to fail.
The properties on the followed set agree with ``OrderOutput_A`` in every
clock, so for the rows marked (a) that property was taken out of the copy,
and for the rows marked (b) also the delay line properties and the lemmas on
the line, the pointers and the tag, which otherwise fail first.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Change
     - Fails
   * - a window closed by ``rx_last_i`` ticks before its wait has passed
     - ``OrderOutput_A``, ``LineReadWritten_A`` and lemmas
   * - a pending write goes to the RAM in the clock of a read
     - ``LineWriteAfterRead_A``, ``LineReadAtOutput_A``
   * - a new window refused with one waiting window fewer
     - ``OrderTake_A``
   * - ``first`` set on the take one set before the line is full
     - ``OrderOutput_A``
   * - the last tick of a window recognised one tick late
     - ``OrderOutput_A``, ``OrderStatus_A``, ``OrderQueueLemma_A``
   * - ``first`` set on the take one set before the line is full (a)
     - ``OrderTagFirst_A``
   * - ``last`` never set (a)
     - ``OrderTagLast_A``
   * - the output request of a take names the slot after the oldest (b)
     - ``OrderTagSlot_A``
   * - set n leaves only at the take of set n + 5 (b)
     - ``OrderTagByTake_A``
   * - framing pulse only for a framing close, not for a set outside a
       window
     - ``OrderFraming_A``
   * - controller built with a set period of 2
     - ``LineShadowLemma_A``
   * - each beat after the first carries the samples of the beat before
     - ``LanesBeatSamples_A``
   * - beats stop after beat 6
     - ``LanesBeatDue_A``
   * - error raised outside a completing access
     - ``IfmErrorWithReady_A``
   * - a failed write still applied
     - ``IfmErrorKeepsRegisters_A``
   * - read data also returned on a write
     - ``IfmDataOnRead_A``
   * - ready raised in the first access clock
     - ``IfmFirstClockWaits_A``, ``IfmReadyAtSecond_A``

No broken copy was run for ``OrderOverrun_A``, ``OrderTagAhead_A``,
``OrderLineFill_A``, ``LanesBeatNumber_A``, ``LanesBeatSet_A``,
``LanesOneSetAtOnce_A``, ``IfmReadyInAccess_A``, ``IfmErrorKeepsFlags_A``,
``IfmErrorKeepsRefClear_A``, ``IfmErrorNoCountClear_A`` and
``IfmQuietInReset_A``, so these were not seen to fail.

Cascade calibration engine
--------------------------

Four proofs cover the controller, the correlator's matrix port, the tracking
outputs and the register file of ``imf_cpc_top``, after the *Cascade
calibration engine* part of the interface specification and :doc:`cpc`.
``formal/cpc_props.f`` compiles their property modules and
``formal/imf_cpc_props_bind.sv`` into the bench of ``dv/cpc``, so every test
of that bench runs them at the full size, with the assumptions checked as
assertions against the rest of the engine. Labels that end in ``_S`` restate
a few properties as SVA sequences for the simulator only.

None of the units has a parameter for the number of transmitters, the window
length or the chirps, so every proof runs at the full size. Each harness
drives the unit's inputs freely, apart from the assumptions listed below, and
starts it in reset.

.. list-table::
   :header-rows: 1
   :widths: 18 14 22 22 12

   * - Proof
     - Unit
     - Size
     - Method
     - Run time
   * - ``imf_cpc_count``
     - ``imf_cpc_ctrl``
     - full (16 transmitters, up to 16 chirps)
     - k-induction of depth 4, unbounded
     - 4 s
   * - ``imf_cpc_flush``
     - ``imf_cpc_corr``
     - full (256 matrix words)
     - k-induction of depth 4, unbounded
     - 1 s
   * - ``imf_cpc_track``
     - ``imf_cpc_track``
     - full
     - k-induction of depth 4, unbounded
     - 5 s
   * - ``imf_cpc_apb``
     - ``imf_cpc_regs``
     - full
     - k-induction of depth 6, unbounded
     - 30 s

The run times are from ``sby`` running each proof alone on a machine of 8
cores shared with other work. ``imf_cpc_track`` was timed alone after its
change to depth 4, the others before it. In a full ``make formal`` on the same machine,
beside the engine's simulations, they took 42 s, 10 s, 34 s and 309 s.

The proof front end does not read ``$onehot``, so the single tag bit test in
``imf_cpc_ctrl`` is written as a nonzero tag with no second bit set. The two
forms agree on all 65,536 tag values.

Window counts and the closing window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``imf_cpc_count_props`` tallies, per transmitter, the last measured sets of
counted windows on ``meas_o`` and the closing last sets, and starts the
tallies again when a run starts. A run that reaches the solve is one whose
closing window is counted.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``CountBound_A``
     - no transmitter is counted more than ``chirps`` times in a run, and a
       masked transmitter never
   * - ``CountExactAtClose_A``, ``CountExactAtSolve_A``
     - at the closing window's last set and at ``solve_start_o`` every
       enabled transmitter has been counted exactly ``chirps`` times
   * - ``CountOneClosing_A``, ``CountClosingAtSolve_A``
     - a run counts at most one closing window, and exactly one by its solve
       start
   * - ``CountOneSolve_A``
     - ``solve_start_o`` pulses once per run
   * - ``CountTallyLemma_A`` to ``CountWaitLemma_A``
     - lemmas that tie the window counts, the window role and the solve wait
       to the tallies, so that the induction closes

Assumed: ``chirps`` is 1 to 16 and ``len`` is 64 to 4,096, which
``CpcChirpsInRange_A`` and ``CpcLenInRange_A`` prove of the register file,
and ``run_done_i`` comes only in the solve state after ``solve_start_o``,
which the tracking unit's done after the solve result gives. The window
placement, the skip, drops and the events are not checked.

Flush and solve on the matrix RAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``imf_cpc_flush_props`` counts the clocks since the last set on ``meas_i``
and since the last measured set, and notes whether that set closed the run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``FlushNoSolveRead_A``
     - the solve never requests the matrix in a clock in which the flush
       reads, adds or writes a word, so the two never meet on one word
   * - ``FlushSolveServed_A``
     - every solve request reaches the RAM as a read of its address
   * - ``FlushAfterMeasured_A``
     - the flush runs only after the last set of a measured window, never
       after a closing one, and ends within 47 clocks of it
   * - ``FlushBeatLemma_A`` to ``FlushClosingLemma_A``
     - lemmas that place the last set in the lane beats, the multiply and add
       stages, the bank and the flush steps

Assumed, as the controller and the solve give: sets on ``meas_i`` are at
least 8 clocks apart, last sets at least 64 clocks apart, and the solve
requests the matrix only after a closing last set and more than
``CpcFlushLat`` (16) clocks after it. The controller's own last sets are at
least 512 clocks apart, since ``len`` is 64 or more, but that spacing is
proved by no proof here, and neither is the solve's wait for its start. Both
are checked in every simulation of the bench. The sums, the reference and
the read data are not checked.

Correction timing
~~~~~~~~~~~~~~~~~

The tracking unit takes the frame start from the controller's register as
``frame_i``, so a frame start acts at an edge with ``frame_i`` high.
``imf_cpc_track_props`` keeps the corrections and ``frame_i`` of the previous
clock and ``rst_ni`` of the last three clocks, in flops without reset. The
properties therefore hold while ``rst_ni`` is low too. They are checked from
the fourth clock on, once the history is filled, which the property module
tracks with bits that start at zero.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``TrackCodesAtFrame_A``, ``TrackPhasesAtFrame_A``
     - ``tx_offset_o`` and ``rx_phase_o`` change only on the clock after an
       edge with ``frame_i`` high and ``rst_ni`` high, or to zero three
       clocks after ``rst_ni`` was low
   * - ``TrackUpdateAtFrame_A``
     - ``corr_update_o`` is high only on the clock after an edge with
       ``frame_i`` high and ``rst_ni`` high
   * - ``TrackClearedAfterReset_A``
     - three clocks after an edge with ``rst_ni`` low, ``tx_offset_o`` and
       ``rx_phase_o`` are zero and ``corr_update_o`` is low

The harness starts the unit in reset and constrains no other input, and no
assumption on the length of a reset is needed. The output registers and the
reset synchronizer have no reset and start from any value. The proof models
a reset that falls at an edge, so it does not cover a reset that falls
inside the setup window of an edge. Which values the corrections take is not
checked, and neither is the registered frame start in the controller, which
the controller's unit bench compares with ``frame_start_i``.

APB slave of the engine
~~~~~~~~~~~~~~~~~~~~~~~

``imf_cpc_apb_props`` checks ``imf_cpc_regs`` in the way of the other APB
proofs. A register access has one wait state and a table access (from
``0x400``) three.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``CpcFirstClockWaits_A``, ``CpcReadyAtLastWait_A``,
       ``CpcWaitBound_A``
     - ``pready_o`` is low in the first access clock and high exactly after
       one wait state for a register and three for a table
   * - ``CpcReadyInAccess_A``
     - ``pready_o`` only in an access clock
   * - ``CpcErrorWithReady_A``
     - ``pslverr_o`` only with ``pready_o``
   * - ``CpcDataOnRead_A``
     - ``prdata_o`` is zero outside a read that completes without error
   * - ``CpcErrorKeepsRegisters_A``, ``CpcErrorKeepsFlags_A``,
       ``CpcErrorNoCommand_A``
     - after a failed access no register changes, no flag is cleared and no
       command pulse is sent
   * - ``CpcTableRequestInAccess_A``
     - a phase RAM request goes out only in the second clock of a table
       access
   * - ``CpcChirpsInRange_A``, ``CpcLenInRange_A``
     - ``chirps`` stays 1 to 16 and ``len`` 64 to 4,096
   * - ``CpcQuietInReset_A``
     - no ready or error while reset is held

Assumed: the requester raises ``penable_i`` only with ``psel_i``, holds the
transfer from the setup clock to ``pready_o``, with ``pwdata_i`` held in
writes only as in the chirp controller's proof, and drops ``penable_i`` after
it. Status, events, results and the phase RAM data are free.

Broken copies of the engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are deliberate test bugs, each applied to a copy of the RTL. The proofs
of the register file, the correlator and the tracking unit ran bounded at
the full size, to the depth given. A window count of the controller takes
more than 512 clocks, far past any bound, so its copy ran in the simulator
with the properties bound.

.. list-table::
   :header-rows: 1
   :widths: 45 15 40

   * - Change
     - Run
     - Fails
   * - corrections applied at any clock with a pending bank
     - 12 clocks
     - ``TrackUpdateAtFrame_A``
   * - corrections reset asynchronously by ``rst_ni``, as before the
       synchronized clear
     - 12 clocks
     - ``TrackClearedAfterReset_A``
   * - the synchronized clear left out
     - 12 clocks
     - ``TrackClearedAfterReset_A``
   * - a reset synchronizer of three stages
     - 12 clocks
     - ``TrackClearedAfterReset_A``
   * - a failed write still applied
     - 12 clocks
     - ``CpcErrorKeepsRegisters_A``, ``CpcChirpsInRange_A``
   * - read data also returned on a write
     - 12 clocks
     - ``CpcDataOnRead_A``
   * - table request one clock late
     - 12 clocks
     - ``CpcTableRequestInAccess_A``
   * - ``chirps`` of 17 accepted
     - 12 clocks
     - ``CpcChirpsInRange_A``
   * - the closing window also flushed
     - 40 clocks
     - ``FlushAfterMeasured_A``
   * - flush two steps longer
     - 60 clocks
     - ``FlushStepLemma_A``
   * - a transmitter counted once more than ``chirps``
     - test ``smoke``
     - ``CountBound_A``, ``CountRangeLemma_A``, ``CountMeasuredLemma_A``

Three copies were not seen to fail. The corrections written at the bank write
need a longer run than 20 clocks to reach a bank write. For the same reason
the copy with the asynchronous reset fails only through ``corr_update_o``,
after an apply in the two clocks after a release, and
``TrackCodesAtFrame_A`` was not seen to fail on it, since the corrections
are still zero within the bound. The unit test ``cpc_track_reset`` fails on
that copy, because the corrections change when ``rst_ni`` falls. A closing window
judged without every transmitter counted did not occur in the tests
``chirps`` and ``random``, whose closing window comes after the last counted
one. Giving the solve the matrix port during a flush breaks no property,
since the assumptions keep the solve off the port then. No broken copy was
run for the other properties, so they were not seen to fail.
