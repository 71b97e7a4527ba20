Interference block design
=========================

``imf_ifm_top`` connects six units around one delay line. What is visible at
its ports and registers is specified in the "Interference block" part of
:doc:`interface`. This document describes how the block is built.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 56 28

   * - Unit
     - Job
     - Storage
   * - ``imf_ifm_regs``
     - APB4 slave, settings, sticky flags, interrupt, read mux of the status
       and reference levels
     - flops
   * - ``imf_ifm_ctrl``
     - window tracking, overrun and framing checks, takes and drain ticks,
       window queue, RAM slots, per-window settings, lane schedule
     - window queue of 4 entries, input register
   * - ``imf_ifm_detect``
     - two lanes of eight streams: difference, magnitude, clip, threshold,
       reference levels
     - 16 reference levels, 16 previous samples
   * - ``imf_ifm_mask``
     - vote, per-stream and joint select, guard widening, flag history,
       distance to the mask
     - 64 x 16 flag history
   * - ``imf_ifm_stat``
     - per-window counts, summary, snapshot, window counters
     - flops
   * - ``imf_ifm_repair``
     - weight table, two lanes of multiply and round, output register
     - the held delay-line word

The delay line is one ``imf_ram_sp`` of 64 words of 256 bits, one word per
set, which maps to the ASAP7 64 x 256 macro. It is a circular buffer over
every window: the set taken k-th after reset is in slot k mod 64, and sets
leave it in the same order.

Internal timeline
-----------------

Every unit keeps a fixed place in one timeline, counted in clocks from the
edge u at which a set is taken or a drain tick is issued. The package
``imf_ifm_pkg`` holds each offset by name. A signal *at edge e* is the value
that a flop clocked by edge e captures.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Edge
     - Event
   * - u
     - a set is taken into the input register, or a drain tick is decided
   * - u + 1
     - ``op_o`` of an output (take of set n + 64, or tick), one-clock pulse.
       ``overrun_o``, ``framing_o`` and ``ref_clear_taken_o`` pulses of the
       take. The controller samples ``cfg_i`` for a set 0 taken at u. The
       RAM samples the read of the oldest slot for an output at u
   * - u + 2
     - the RAM samples the write of a set taken at u, or at u + 3 when a
       read falls on u + 2. The word of an output at u is on ``ram_rdata``
       from u + 2 to u + 9 (``WordFirst``, ``WordLast``)
   * - u + 2 + i
     - lane beat i (0 to 7) of a set taken at u on ``beat_o``
       (``BeatStart``)
   * - u + 6 + i
     - raw flags of beat i on ``flag_o`` (``DetectLat`` = 4). A stream's
       reference level is read at its beat and written within 4 clocks, so
       the stream's next beat, 8 clocks later, sees it
   * - u + 16
     - the widened mask of a set taken at u, with its widening of older
       slots, is complete in the flag history (``HistoryDone``)
   * - u + 8
     - the mask reads its history for an output at u
   * - u + 9
     - the mask encodes the distances (``MaskEdge``) and the repair unit
       captures the word
   * - u + 10
     - ``dist_o`` of the output, one-clock pulse
   * - u + 12
     - ``summary_o`` of the output (``SummaryEdge``)
   * - u + 24
     - ``out_valid_o`` high. The snapshot registers, counters and the
       window-done and unrepairable flags hold their new values
       (``Latency``)

A window closed by ``rx_last_i`` has its first tick 8 clocks after its last
take or later, and one closed by framing on an ``rx_first_i`` at least 8
clocks after its last take. The mask therefore reads the history for any
tick at least 16 clocks after the last take of its window, which is where
``HistoryDone`` puts the last write. The mask checks this margin at
elaboration. For a take at u that sends out set n, the history of sets
up to n + 62 is complete, because set n + 62 was taken 16 clocks or more
before u.

Controller
----------

``imf_ifm_ctrl`` judges every input set, keeps the open window and the
window queue, issues the drain ticks, drives the delay-line RAM and feeds the
detection lanes. All of its decisions for an input set are made at the edge u
that samples the set, from the registered state and the set's marks, and
every output leaves a register written at u.

Take and drain decision
~~~~~~~~~~~~~~~~~~~~~~~

Two 3-bit counters count down from 7 after a take and after a tick, so a set
may be taken, and a tick issued, when its counter is zero. A tick is issued
when a window waits, the tick counter is zero and the head window is ready.
A window closed by ``rx_last_i`` is ready when the take counter runs out,
because its close is the last take. Only the youngest waiting window can be
in that state, so this test applies only while it is the only waiting window.
A window closed by framing is ready at once, and with no other window waiting
it is the head at the edge of its own close, so the head fields are taken
from the entry being pushed. The refusal count is the registered queue count,
plus the framing close, minus a last tick at the same edge.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Storage
     - Contents
   * - window queue, 4 entries
     - output settings, length (16 bits, saturating), ticks left (0 to 64),
       with head, tail and count registers
   * - open window
     - length, detection, mask and output settings sampled at t + 1
   * - input register, 256 bits
     - the set taken last, held until the next take, with its first mark,
       index and slot
   * - pointers
     - write slot (one per take) and read slot (one per output), both 6 bits

The input register and the RAM contents are not reset. Every other register
is.

RAM port
~~~~~~~~

The port is driven from registers. An output decided at u is in the output
request register from u, so the RAM samples its read at u + 1. A take at t
raises a write request at t + 1, which the RAM samples at t + 2, or at t + 3
when the output request of a tick at t + 1 holds the port. Outputs are at least
8 edges apart, so a write waits one clock at most and is done long before the
input register changes at the next take.

Hazards
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Hazard
     - How it is avoided
   * - a window of one set closes at the take of its set 0, before its
       settings are sampled at t + 1
     - its queue entry is written at the take and its output settings are
       written again from ``cfg_i`` at t + 1. Its first tick is 8 edges later
   * - a framing close and a one-set window push two entries at one edge
     - the queue takes two pushes and one pop per edge. The refusal leaves at
       most 4 entries, and a push into the slot of a popped head overrides
       the head's tick count
   * - the write of set n + 64 and the read of set n share a slot
     - the read of an output is always sampled before the write of the take
       that caused it
   * - settings of the next window while a window drains
     - each queue entry keeps its own output settings, and each lane beat
       carries the settings of its window

Assertions
~~~~~~~~~~

The controller asserts that every read finds the oldest unread set, counted
by write order in a bench-only shadow of the RAM, that no slot is written
while it holds an unread set, and that the line never holds more than 64
sets. It also asserts one output per edge and at least 8 edges between
outputs, a write done before the next take, beats 0 to 7 on the 8 edges after
each take and in order, a queue count of 0 to 4 with no overflow or
underflow, and known values on every output after reset.

Reading of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ref_clear_taken_o`` pulses at t + 1 for every set 0 taken at t, whether or
not a request is pending, because the request that the window carries is only
known at t + 1. A refused set that carries ``rx_last_i`` as well counts as a
refused window of one set, so ``STATUS.refused`` is not raised and the next
set without ``rx_first_i`` sets the framing flag. ``op_o.length`` is zero
except with ``last``.

Detection lanes
---------------

``imf_ifm_detect`` judges the 16 streams in two lanes of eight, one stream
per lane and clock, in the lane order of the controller's beats. Each lane
is a four-stage pipeline from ``beat_i`` to ``flag_o``, so the raw flags of
beat i leave ``DetectLat`` = 4 clocks after the beat, with the beat's tags.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - registers the beat with the stream's previous sample and reference
       level R, both read by the beat number. The beat's sample replaces the
       previous sample at once.
   * - 2
     - forms d and a = \|d\|, the clip test, the eight rows of k x R8
       reduced to a sum and a carry word, R >> shift, and whether any bit of
       R is shifted out
   * - 3
     - adds the two product words, compares a with ``floor``, and reduces
       the three terms of the new level to a sum and a carry word
   * - 4
     - compares a x 2^10 with k x R8, forms the raw flags, registers
       ``flag_o``, and adds the low 20 bits of the new level
   * - write
     - adds the high 20 bits on the way into the level register, four
       clocks after the beat

``clip_o`` is registered after stage 2, so it pulses at most 10 clocks
after the take of the set.

The update uses R + floor((a x 2^23 - R) / 2^shift) = R + floor(-R /
2^shift) + a x 2^(23 - shift), which is exact because a x 2^23 is a
multiple of 2^shift for every shift up to 23. floor(-R / 2^shift) is the
complement of R >> shift, plus one when no bit of R is shifted out. No
clock holds more than one carry chain of 33 bits, and the unit alone
synthesizes with 408 ps of setup slack at the ASAP7 slow corner before
repair (``make synth-unit UNIT=imf_ifm_detect``).

Storage and hazards
~~~~~~~~~~~~~~~~~~~

The unit holds 16 previous samples and 16 levels of 40 bits in flops. The
levels are reset to zero. The previous samples are not reset, because set 0
of every window ignores its difference. A stream's level is read at its beat
and written back four clocks later, so the next beat of the same stream, at
least 8 clocks later, reads the new value. There is no bypass.

R changes only for a clean set n >= 1, and is written to zero on the beats
of a set 0 that carries ``ref_clear``. With ``detect_en`` clear nothing is
flagged, no clip pulse is given and no clean set updates R, but a
``ref_clear`` carried by the window still empties every level, so that a
clear requested by software is never lost.

Assertions
~~~~~~~~~~

The unit asserts that the beats come in lane order 0 to 7 on consecutive
clocks with the same set fields, that no stream is read while its own
earlier beat is still in the pipeline, that ``flag_o`` follows every beat
after exactly ``DetectLat`` clocks with its tags and is zero otherwise, that
no flag is raised with ``detect_en`` clear, that every R stays at or below
65,535 x 2^23, and that the outputs are known.

Mask and distance
-----------------

``imf_ifm_mask`` has an input side, which turns the raw flags of each taken
set into its widened mask M and stores it in a flag history, and an output
side, which reads the history for every output request and gives the mask
and the distance to the nearest masked set of every stream.

The history holds 64 rows of 16 bits in flops, one row per delay-line slot,
indexed by the ``slot`` field of the flags and of the request. It is not
reset.

Input side
~~~~~~~~~~

The raw flags of a set arrive over eight beats. The clock after beat 7 the
unit has all 16 and forms the vote and m, and the widened mask of the new
set, m or (sets since the last m = 1 of the window <= ``guard_post``). The
count since the last m = 1 is kept per stream, saturates at 32 and is
restarted by ``first``. The next clock writes the history:

* the row of the new set is written whole with its M,
* where m = 1, the rows of the min(``guard_pre``, ``index``) sets before it
  in the same window gain the flag (a bitwise OR).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Edge after the take t
     - Input side
   * - t + 6 to t + 13
     - raw flags of beats 0 to 7 are collected
   * - t + 14
     - vote, m, M of the new set and the rows to widen are registered
   * - t + 15
     - the history is written, one clock before ``HistoryDone``

Output side
~~~~~~~~~~~

An output request at edge u is held from u + 1. At u + 8 the unit reads the
row of the output set and the rows of the next min(31, ``ahead``) sets by
rotating each stream's 64-bit column by the slot. Each stream gives a
31-bit candidate word, whose bit k - 1 is set when the set k places later
has M = 1 or when the last masked output of the window was k sets ago. The
count back to the last masked output is kept per stream, saturates at 32
and is restarted by ``first``. At u + 9 a prefix OR isolates the lowest
candidate and its position is the distance, so ``dist_o`` is registered at
u + 9 and seen at u + 10. The unit alone synthesizes with 266 ps of setup
slack at the ASAP7 slow corner before repair (``make synth-unit
UNIT=imf_ifm_mask``). A stream with M = 1 has distance 0. A stream with
no masked set within 31 sets in its window has distance 32 (``DistNone``).

Reading at u + 8 instead of ``MaskEdge`` gives the encoder a clock of its
own. It sees the same history, because every write lands at t + 15: the
last set of a window is taken at least 8 clocks before its first tick, and
for an output sent by a take the sets it needs were taken 16 clocks or more
before.

Hazards
~~~~~~~

No output reads a stale bit, for three reasons. A new set writes its whole
row, not an OR, so nothing of the slot's earlier set survives. The widening
only reaches rows of earlier sets of the same window, which were written
whole before. An output reads only its own row and the rows of later sets of
its window, limited by ``ahead``, and all of them have been written after
their take. Rows that were never written since the reset are never read.

The row of the output set is rewritten by a newer set from t + 15 of that
set's take. The controller takes that set at u or later, so the write lands
at u + 15 or later, after the read at u + 8.

Assertions
~~~~~~~~~~

The unit asserts that the flag beats come in lane order with the same set
fields, that output requests are at least 8 clocks apart, and that every
request gives exactly one ``dist_o`` 9 clocks later. A model of the history
in the simulation build marks each row live from its write until its read
and records its window. With it the unit asserts that a new set never
writes a live row, that widened rows are live rows of the same window, and
that every row an output reads is live and in the output's window. It also
asserts that a masked stream has distance 0 and an unmasked one a distance
from 1 to 32, and that the output is known and zero between requests.

Repair lanes
------------

``imf_ifm_repair`` turns the mask and distance of an output set into 16
weights, multiplies the delay-line samples by them and drives the output
register. It uses the two-lane schedule of the detection lanes: lane 0 takes
streams 0 to 7 and lane 1 streams 8 to 15, one stream a clock, so a set
occupies each lane stage for 8 clocks and two sets can be in the lanes at
once.

For an output at edge u the unit works on these edges:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Edge
     - Step
   * - u + 9
     - last load of the held word from the RAM port
   * - u + 10 + i
     - beat i picks streams i and i + 8 from the held word (``dist_i`` at
       u + 10 starts beat 0 and stores the set's mask, distances and
       settings)
   * - u + 11 + i
     - weight of both lanes
   * - u + 12 + i, u + 13 + i
     - two partial products (sample times each weight byte), then their sum
   * - u + 14 + i
     - rounding, floor((x w + 2^14) / 2^15)
   * - u + 15 + i
     - the two results are written into the assembly register
   * - u + 18
     - marks, mask and summary of the set move to the tail register
   * - u + 23
     - the output register loads, so ``out_valid_o`` is high at u + 24

The weight is zero for M = 1, C[dist << (6 - code)] for dist < L, and 2^15
otherwise. With ``repair_en`` clear the weight is forced to 2^15, which gives
y = x through the same stages, so the latency does not change. The 33
entries of C are a constant table generated by ``scripts/gen_ifm_taper.py``.
Run ``scripts/gen_ifm_taper.py --check rtl/imf_ifm_repair.sv`` to compare the
table in the RTL with the generator.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - Register
     - Bits
     - Held
   * - ``word_q``
     - 256
     - the set's word, one 32-bit pair per beat
   * - set fields
     - 120
     - mask, distances, marks, settings and summary bits, until u + 18
   * - lane stages
     - 314
     - sample, weight, partial products, product and result of two lanes
   * - ``assembly_q``
     - 256
     - results, from u + 15 to u + 23
   * - tail and output
     - 297
     - marks, mask and summary bits, then the output ports

Hazards
~~~~~~~

The next output's word can be on the RAM port from u + 10, while beat 7 of
this set reads its pair at u + 17. Each pair of ``word_q`` therefore loads on
every clock and holds only from the ``dist_i`` pulse until its own beat, so
one 256-bit register serves two overlapping sets. The next set's fields
arrive at u + 18 and its summary at u + 20, both before this set leaves at
u + 23, so they move to the tail register at u + 18. The assembly register is
written from u + 15 to u + 22 and read at u + 23, and the next set writes it
from u + 23 on. This holds only at exactly these offsets, so the stage count
must not change without moving the assembly write.

Assertions
~~~~~~~~~~

* ``dist_i`` pulses are 8 or more clocks apart, and the taper code is 6 or
  less.
* ``summary_i`` is valid exactly 2 clocks after each ``dist_i`` pulse, and
  ``out_valid_o`` exactly 14 clocks after it, and at no other time.
* Every ``out_*`` port is zero while ``out_valid_o`` is low, the summary bits
  are zero without ``out_last_o``, and every output is known after reset.

Window statistics
-----------------

``imf_ifm_stat`` counts the masked sets of each stream and window, forms the
window summary for the output register, and keeps the snapshot and the
window counters that the registers show. It sees every output set once,
through the ``dist_i`` pulse at u + 10.

For an output at edge u the unit works on these edges:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Edge
     - Step
   * - u + 10
     - the set's mask, first mark, length and ``max_masked`` are held
   * - u + 11
     - the counts with this set (restarted by the first mark, saturating at
       8,191) give the two summary bits, so ``summary_o`` is valid at u + 12
   * - u + 16
     - the 16 counts are written, and for a last set the length and the two
       bits are kept
   * - u + 22
     - ``win_done_o`` and ``unrepairable_o`` pulse, so the registers set the
       flags at u + 23
   * - u + 23
     - the snapshot and the counters change, and show their new values in
       the clock of ``out_last_o``

The counts are written at u + 16 rather than at u + 10. This keeps them
valid until the snapshot at u + 23 even when the next set is the first of
another window 8 clocks later, while the next set's summary at u + 19 still
sees them. No second copy of the counts is needed. The counts before the
write are combined with the held set on the fly.

The counters saturate at 2^32 - 1. A ``cnt_clear_i`` pulse zeroes all three
at its edge and wins over an advance at the same edge. The snapshot is still
taken, and its ``seq`` field advances by one modulo 256.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - Register
     - Bits
     - Held
   * - counts
     - 208
     - 16 counts of 13 bits, the current window up to the last written set
   * - held set
     - 46
     - mask, first mark, length and ``max_masked``, from u + 10 to u + 18
   * - window figures
     - 18
     - length and the two bits of the last set, from u + 16
   * - snapshot
     - 234
     - ``seq``, the two bits, the length and the 16 counts
   * - counters
     - 96
     - windows, interfered and unrepairable windows
   * - set pulses
     - 24
     - valid and last marks of the sets in flight, from u + 11 to u + 22

Assertions
~~~~~~~~~~

* ``dist_i`` pulses are 8 or more clocks apart.
* ``summary_o`` is valid exactly 2 clocks after each ``dist_i`` pulse and at
  no other time, and ``win_done_o`` is high exactly 13 clocks after the pulse
  of a last set and at no other time. ``unrepairable_o`` comes only with
  ``win_done_o``.
* The snapshot changes only in the clock after ``win_done_o``, when ``seq``
  advances by one. The counters hold without ``win_done_o`` or
  ``cnt_clear_i`` and read zero after ``cnt_clear_i``.
* Every output is known after reset.

Register file
-------------

``imf_ifm_regs`` is the APB4 slave of the block. It holds the settings, the
sticky flags, the interrupt and the pending ``ref_clear`` request, and it reads
the status, snapshot, counters and reference levels of the other units through
one registered read mux. Every access takes exactly one wait state.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Edge
     - Action
   * - s
     - ``setup_q`` captures the setup phase and ``addr_q`` holds the word
       address
   * - s + 1
     - the first access clock. The address is decoded from ``addr_q``, the read
       data, ``pready_o`` and ``pslverr_o`` are registered, and a write that
       passes its checks is registered as a one-hot target with its data and
       strobes. The ``cnt_clear_o`` pulse is registered here
   * - s + 2
     - ``pready_o`` is high and the access completes. The registered write
       changes its register, clears the written flags and sets a
       ``ref_clear`` request, and ``cnt_clear_o`` is high
   * - s + 3
     - the new value is visible on ``cfg_o`` and to a read

A transfer is accepted only when the previous edge captured a setup phase, so
an access phase left over from before a reset is never answered. The range
check of ``THRESH.shift`` and of ``MASK`` vote and taper is done at s + 1 on
the value that the write would leave, byte by byte under ``pstrb_i``. The data
is registered at s + 1 and written from that register at s + 2, so the value
checked is the value written even if ``pwdata_i`` changes after s + 1.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Register
     - Bits
     - Contents
   * - ``rw_q``
     - 6 x 32
     - ``CTRL`` bits 3:0, ``IRQ_EN``, ``THRESH``, ``CLIP``, ``MASK``,
       ``MAX_MASKED``. Bits without a field stay zero and are removed by
       synthesis
   * - ``flags_q``, ``irq_q``
     - 5 + 1
     - sticky flags and the registered interrupt
   * - ``ref_clear_q``
     - 1
     - the pending ``ref_clear`` request, driven on ``cfg_o.det.ref_clear``
   * - ``setup_q``, ``addr_q``
     - 1 + 12
     - setup phase and held address
   * - ``pready_q``, ``pslverr_q``, ``prdata_q``
     - 34
     - bus answer
   * - ``rw_write_q``, ``flags_write_q``, ``wdata_q``, ``wstrb_q``,
       ``cnt_clear_q``
     - 44
     - write and command pulse on their way to the completion edge

Hazards
~~~~~~~

* The address is decoded from ``addr_q``, never from ``paddr_i``, so the input
  delay of ``paddr_i`` is not in series with the 37-word read mux, the error
  check or the write enables.
* A flag event and a clearing write at the same edge leave the flag set,
  because the event is ORed in after the clear.
* A ``ref_clear`` written at the edge at which ``ref_clear_taken_i`` is high
  stays pending, because the set is applied after the clear. The controller
  sampled the old request at that edge, so the new one belongs to the next
  window.
* ``CTRL.ref_clear`` reads ``ref_clear_q`` masked by ``ref_clear_taken_i``.
  The request is pending until its window opens at the set 0 take u, but the
  controller samples it at u + 1, so ``ref_clear_q`` must stay set until then.
  A read whose s + 1 is u + 1 therefore shows the request as gone.
* A read returns the figures present at s + 1. A snapshot that lands at that
  edge is seen by the next read, which is why software compares
  ``WIN_STATUS.seq`` before and after a group of reads.

Assertions
~~~~~~~~~~

Every check is a single Boolean expression in ``IMF_ASSERT``, so that a
proof harness can carry it in one clocked ``assert property``. The handshake
checks use ``first_q``, a flop set one clock after the first access clock,
which exists only outside synthesis.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Assertion
     - Checks
   * - ``ApbEnableWithSel_A``, ``ApbAddrHeld_A``
     - the requester, with ``penable_i`` only with ``psel_i`` and the address
       held from setup into access
   * - ``ApbFirstClockWaits_A``, ``ApbReadyAtSecond_A``
     - ``pready_o`` low in the first access clock and high exactly in the
       second, never outside a transfer
   * - ``ApbErrWithReady_A``, ``ApbReadDataZero_A``, ``ApbErrDataZero_A``
     - ``pslverr_o`` only with ``pready_o``, ``prdata_o`` zero outside a
       read completion and on a failed read
   * - ``WriteAtCompletion_A``, ``CntClearAtCompletion_A``
     - a register write and ``cnt_clear_o`` only at a successful write
       completion
   * - ``ShiftNonZero_A``, ``VoteInRange_A``, ``TaperInRange_A``,
       ``ReservedZero_A``
     - shift never 0, vote from 1 to 16, taper code at most 6, and no
       reserved bit set in a register
   * - ``ReadyKnown_A``, ``ReadDataKnown_A``, ``CfgKnown_A``,
       ``PulseKnown_A``
     - every output known out of reset

The unit bench ``dv/unit/ifm_regs`` compares every output with a register
model in every clock. Its tests are listed in the bench's README.

Synthesized alone at the ASAP7 slow corner with the block's constraints
(``make synth-unit UNIT=imf_ifm_regs``), the unit has 1,067 cells, 176 of them registers, and a
worst setup slack of 640 ps on the 2,083 ps clock before repair. The worst
path runs from ``pstrb_i`` through the range check to the write data enable.
