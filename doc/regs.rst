Register file
=============

``imf_regs`` is the APB4 slave. It holds every register of the register map,
the shadow and active configuration, the commit lock and the two pairs of table
RAMs. This note tells you how the unit is built, when a write reaches the
other units, how the table RAMs are shared with the sequencer and what happens
at a commit. The interface specification remains the reference for the
register map and the bus rules.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``imf_regs``
     - address decode, the bus state machine, the plain registers, the shadow
       and active profiles, the shadow frame settings, the load pulses and the
       forwarding of table and predistortion accesses
   * - ``imf_regs_ctrl``
     - ``CTRL``, the commit lock, arm and its deferral to the apply, the
       active frame settings, the sticky flags and the interrupt
   * - ``imf_regs_tab``
     - the two chirp RAMs (256 x 40), the two phase-code RAMs (256 x 128),
       their staging registers, the role bit and the sequencer's fetch port
   * - ``imf_ram_sp``
     - the single-port RAM wrapper, used here and by the predistortion and
       calibration units
   * - ``imf_sync``
     - the synchronizer, a chain of ``Stages`` flops reset to zero

Profiles and plain registers are flops. Each profile is kept as its eight bus
words, and ``prof_o`` is unpacked from the active words by wiring alone. A
read of the ``ACTIVE`` window returns the active words.

Every shadow profile word passes through the constant mask of its defined
fields in every clock, whether it is written or not. The reserved bits of
``START`` (bit 31), ``RETURN`` (bits 31:16) and ``TX`` (bits 31:17) are
therefore zero at their flop inputs, as are the active bits copied from them,
and synthesis removes both. The plain registers are written under a constant
mask of their own. Note that a mask selected by the decoded word number hides
these constants from synthesis, which then keeps 298 of the reserved bits as
flops.

Bus timing
----------

The decode runs in the first clock of the access phase, and every register
write takes effect at the edge that ends that clock. A register read takes its
data at the same edge, from the registers as they stand in the decode clock.
``pready_o`` rises in the following clock, so a register access completes in
the second clock of its access phase. The one-clock pulses ``trigger_o``,
``park_load_o`` and ``seed_load_o`` are high in the completing clock. A unit
that samples them therefore sees the pulse at the edge at which the write
completes, together with the new register value.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Access
     - Clocks in the access phase, without a fetch in the way
   * - register read or write, any PSLVERR case
     - 2
   * - chirp or phase-code word that only fills the staging register
     - 3
   * - chirp or phase-code read, or a write of an entry's last word
     - 3 for a write, 4 for a read
   * - predistortion word or ``PD_SWAP``
     - up to the clock after ``pd_rsp_i.ack``, at least 3

A table access that meets a fetch waits for it, which adds at most five
clocks. ``prdata_o`` and ``pslverr_o`` are registered and are zero outside the
completing clock. PPROT and address bits 1:0 are not decoded.

Errors are decided in the decode clock from the address, the direction, the
strobes and the commit lock, before anything changes. A table write with
``pstrb_i`` other than 4'b1111 ends with PSLVERR and is not forwarded, which
covers the staging words as well. A predistortion access ends with the error
that ``pd_rsp_i`` returns. A write to ``PD_SWAP`` whose byte 0 is not strobed,
or whose mask is zero, completes without a request.

The write enables of the plain registers and the profiles, and the start of a
table, predistortion or swap request, come from the full decode and its error
check. The decode runs from the address held at the setup clock, so the path
fits in the clock.

Table RAMs and the fetch
------------------------

Each table has two RAMs, and one role bit names the active RAM of both pairs.
Bus reads and writes always use the shadow RAM. A write of an entry's last
word writes the entry with the earlier words taken from the staging register.

The fetch port takes a level request and answers with a fixed latency. You
see ``fetch_rsp_o.ack`` four clocks after the clock in which the request was
first seen.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Clock
     - Step
   * - 0
     - read the chirp entry from the RAM of the requested side
   * - 1
     - capture the entry
   * - 2
     - read the phase code that the entry names, from the same RAM pair
   * - 3
     - capture the phase code
   * - 4
     - ``ack`` high for one clock, with the entry and the phase code

The side is latched in clock 0, so a commit applied during a fetch does not
split the two reads between the pairs. The sequencer must drop the request in
the clock after ``ack``. A request still high then starts a new fetch.

The fetch has priority on both RAM pairs. A bus access to a chirp or
phase-code RAM is granted only in a clock in which no fetch runs and no new
request is raised, so no RAM is ever written while a fetch reads it. Fetches
come once per chirp, so the bus waits at most one fetch.

Commit
------

A write of 1 to ``CTRL.commit`` sets the pending bit, which you read as
``CTRL.commit`` and ``STATUS`` bit 4 and which leaves on
``commit_pending_o``. While it is set, every write to a profile, a chirp or
phase-code word, ``FRAME_RANGE``, ``FRAME_LOOPS``, ``FRAME_COUNT`` or
``CAL_ADVANCE`` ends with PSLVERR. A second commit written while one is
pending merges with it, so that a single apply never becomes two that would
swap the table RAMs back.

The sequencer raises ``commit_apply_i`` for one clock. At that edge the unit

#. copies every shadow profile and the shadow frame settings to the active
   copies,
#. toggles the role bit of the chirp and phase-code RAM pairs,
#. clears the pending bit and sets the configuration-valid bit,
#. sets ``arm`` if it was written together with the commit, and
#. pulses ``flag_config_o`` if ``FRAME_RANGE.last`` is below ``first`` or
   ``FRAME_LOOPS`` is zero.

``frame_cfg_o`` carries the frame settings as they will run. A ``last`` below
``first`` is replaced by ``first``, and a zero ``loops`` by 1. The registers
themselves read back as written. ``shadow_first_o`` is the shadow
``FRAME_RANGE.first``, for the fetch that precedes the apply.

Control register
----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Write to ``CTRL`` byte 0
     - Outcome
   * - ``arm`` = 0
     - ``arm`` clears, and an arm waiting for a commit is dropped
   * - ``arm`` = 1 without ``commit``, configuration valid
     - ``arm`` sets
   * - ``arm`` = 1 without ``commit``, no commit applied yet
     - ``arm`` stays clear and ``flag_config_o`` pulses
   * - ``arm`` = 1 with ``commit``
     - ``arm`` sets at the apply, or at once if the apply happens in the
       same clock
   * - ``trigger`` = 1
     - ``trigger_o`` pulses for one clock, whatever ``sync_src`` is

``arm_clear_i`` clears ``arm``. When it meets a write or an apply that sets
``arm`` in the same clock, the set wins. To keep frames running while you
commit, write ``arm`` and ``commit`` together.

Flags and interrupt
-------------------

``FLAGS`` is set by ``flag_set_i`` and cleared by writing 1 to a bit. A bit
set and cleared in the same clock stays set. ``flag_config_o`` reaches
``FLAGS`` through ``flag_set_i`` like any other source. ``irq_o`` is the
registered OR of the flags enabled in ``IRQ_EN``, one clock after the flag.

Values passed on
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Rule
   * - ``mash_cfg_o.seed``
     - ``MASH_SEED``, with a zero replaced by 1 here. The register reads back
       the zero.
   * - ``cal_cfg_o.chirps``
     - ``CAL_CTRL.chirps``, with a zero replaced by 1 here
   * - ``mon_cfg_o.latency``, ``mon_cfg_o.latency_frac``
     - ``MON_LATENCY.cycles`` and ``MON_LATENCY.fraction``
   * - ``park_o``
     - ``PARK`` bits 30:0
   * - ``pd_req_o``
     - held from the decode until ``pd_rsp_i.ack``, with bank, profile and
       index from address bits 13, 12:10 and 9:2

``CAL_STATUS`` bit 2, stopped after divergence, is the stopped state that the
calibration engine reports in its status.

RAM wrapper
-----------

``imf_ram_sp`` performs one access per clock and has a read latency of one
clock. ``rdata_o`` shows the word of the last read and holds it through writes
and idle clocks. There is no write mask and no reset of the contents.

By default the wrapper is a behavioural array. With ``IMF_ASAP7_MACROS``
defined, for synthesis only, it maps to a macro of the platform.

.. list-table::
   :header-rows: 1

   * - Depth x Width
     - Macro
     - Unused bits
   * - 256 x 40
     - ``fakeram_256x64``
     - 24, written as zero
   * - 256 x 128
     - ``fakeram_256x128``
     - none
   * - 2048 x 18
     - ``fakeram7_2048x39``
     - 21, written as zero
   * - 256 x 32
     - ``fakeram7_256x32``
     - none

Any other shape stops elaboration with a fatal message. The macro output is
not held after a write or an idle clock, so the macro branch keeps a copy of
the last read word and a flag that selects it. That costs ``Width`` flops per
RAM. The flag is control state and is cleared by ``rst_ni``, so after a reset
``rdata_o`` shows the copy until the first read. The copy itself is not reset,
and like the RAM contents it is undefined until a word has been read.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Properties
   * - APB
     - ``penable_i`` only with ``psel_i``, ``pready_o`` only in the access
       phase and never in its first clock, address, direction, data and
       strobes stable until ``pready_o``, ``pslverr_o`` only with
       ``pready_o``, ``prdata_o`` zero outside a completing read
   * - fetch
     - request held and stable until ``ack``, ``ack`` only with a request
       and for one clock, ``ack`` four clocks after the first read
   * - RAM ownership
     - no bus RAM access while a fetch runs or starts, no write to a RAM in
       a clock in which the fetch reads it, no write to an active RAM
   * - commit
     - apply only while pending, no shadow write while pending, ``arm`` only
       with a valid configuration, an arm deferred to the apply only while a
       commit is pending
   * - predistortion
     - request held and stable until ``ack``, ``ack`` only with a request
   * - RAM wrapper
     - address and write enable known, address in range, when ``req_i`` is
       high and ``rst_ni`` is released
