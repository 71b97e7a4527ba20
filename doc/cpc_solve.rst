Calibration solve design
========================

``imf_cpc_solve`` turns the matrix of complex sums and the closing window into
the run's phases, faults and motion, as the "Cascade calibration engine" part
of :doc:`interface` specifies them. It owns the phase RAM, which holds the
reference table and the channel results, and serves the bus on it while the
engine does not solve. This note describes how the unit is built, in what
order it works through the channels and how long it takes.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Module
     - Job
     - Storage
   * - ``imf_cpc_solve``
     - pass sequencer, matrix and phase RAM reads, reference subtraction,
       channel tests, result words, faults, outcome
     - phase RAM, per-transmitter and per-receiver phases
   * - ``imf_cpc_norm``
     - leading-sign detect and shift of a 48-bit complex sum to 16 bits
     - two stages
   * - ``imf_cordic``
     - angle and magnitude, the released unit with its default parameters
     - 22 stages
   * - ``imf_cpc_list``
     - wrapped differences, pivots and sums of up to 16 lists, the row of
       differences and its residuals
     - 16 pivots, sums and counts, one row
   * - ``imf_cpc_mean``
     - reciprocal table and pivot mean
     - four stages

The phase RAM is one ``imf_ram_sp`` of 256 words of 64 bits, one word per
channel c = 16 t + r, which maps to the ASAP7 256 x 64 macro. The bus writes
only the reference field, and pass 1 writes the rest of the word while it
keeps the reference it read.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - 17:0
     - reference ``REF[t][r]``
   * - 35:18
     - phase phi(t, r)
   * - 52:36
     - CORDIC magnitude
   * - 58:53
     - exponent e
   * - 59
     - valid
   * - 60
     - clip

Passes
------

A pulse on ``start_i`` starts the solve on the run's snapshot ``run_i``. The
unit then steps through the passes below without a pause and ends with a
one-clock pulse on ``result_o.valid``. Each pass waits until the pipelines of
the previous one are empty.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Pass
     - Clocks
     - Work
   * - 1
     - 539
     - Reads matrix word c and phase RAM word c every second clock, for c = 0
       to 255. The closing sums go into the normalizer in the clocks between,
       one receiver a clock over the first 32 clocks. After the CORDIC, the
       unit subtracts the reference, scales the magnitude by 2^e, tests the
       channel and writes the result word back into the free clock between
       two reads. It keeps phi(t, ``ref_rx``), the angles of row ``ref_tx``,
       the closing angles and the per-receiver and per-transmitter valid
       ORs for the later passes.
   * - 2
     - 260
     - Reads the 256 words in order, one a clock, and adds
       phi(t, r) - phi(t, ``ref_rx``) to list r.
   * - receiver means
     - 21
     - Sends the 16 lists through the mean unit and keeps b_r.
   * - motion
     - 25
     - Adds angle_close(r) - angle(``ref_tx``, r) to one list and takes its
       mean.
   * - 3
     - 45 per enabled transmitter, 1 otherwise
     - For each enabled transmitter reads its 16 words, adds
       phi(t, r) - b_r to list t and keeps the row, takes a_t from the mean
       unit, then sweeps the row for the largest residual.
   * - outcome
     - 1
     - Forms A_t, the three faults, the fault bits and the result.

The clock counts are the longest. A pass ends a clock or two earlier when
its last members are not in their lists. With all 16 transmitters enabled a
solve takes 1,568 clocks from ``start_i`` to ``result_o.valid``, and each
disabled transmitter saves 44 clocks. The limit is 3,900 clocks.

Pipeline
--------

Every stage holds at most one add, one 16:1 select in front of an add, or one
partial product, so that each fits the 2.08 ns period at the slow corner.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Clock
     - Pass 1 stage, counted from the read request at k
   * - k
     - matrix and phase RAM read requests
   * - k + 1
     - RAM data, leading-sign detect into the exponent
   * - k + 2
     - arithmetic shift of I and Q by the exponent
   * - k + 3 to k + 24
     - CORDIC, with the channel, reference, clip and exponent in its tag
   * - k + 25
     - angle minus reference, magnitude shifted left by e
   * - k + 26
     - magnitude test against ``MAG_MIN`` x 2^16, result word
   * - k + 27
     - phase RAM write

The list unit forms the difference in one clock, the wrapped difference to
the list's pivot in the next, and adds it to the list's 22-bit sum in the
third. Each list has its own bank of pivot, sum and count, and each stage
reads only the registers it writes itself. The mean unit looks up
round(2^24 / k) in a constant table, reduces the 25 partial products of the
sum and the reciprocal to a sum and a carry word in a tree of full adders in
the next clock, adds the two words with the rounding bit in the third, and
adds the pivot in the last. It forms the product modulo 2^42, which holds
every bit the mean uses.
The table is a constant function evaluated at elaboration. There is no
divider.

Bus access
----------

While the unit does not solve, a table request from the register unit goes
to the phase RAM in the same clock, and ``tab_rdata_o`` shows the whole word
in the next clock. A write reads the word first and writes it back in the
next clock with the strobed bytes of the reference replaced, bits 7:0 with
strobe 0, 15:8 with strobe 1 and 17:16 with strobe 2. The register unit
refuses table accesses outside the idle state, and the unit asserts that no
request comes during a solve.

Result
------

``result_o`` changes only in the clock in which ``valid`` is high and holds
its fields until the next solve ends. Phases of transmitters and receivers
without an estimate, and the motion when its list is empty, read zero.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ``ref_fault``
     - ``ref_rx`` or ``ref_tx`` has no estimate
   * - ``resid_fault``, ``motion_fault``
     - judged only without a reference fault
   * - ``tx_has``, ``tx_phase``
     - A_t, all clear when ``ref_tx`` has no a_t
   * - ``rx_has``, ``rx_phase``
     - b_r
   * - ``tx_fault``, ``rx_fault``
     - enabled in the mask and without ``tx_has`` or ``rx_has``
   * - ``chip_fault``
     - some receiver of the transceiver is enabled and none has a valid
       channel, or some transmitter is enabled and none has one
   * - ``max_resid``
     - the largest residual of pass 3, zero without one
   * - ``motion_has``, ``motion``
     - the motion list is not empty, wrap(mean)

Assertions
----------

The unit asserts that the matrix is read only in pass 1, that no bus request
comes during a solve, that pass 1 writes never meet a read, that the result
fields change only with ``valid``, that the CORDIC returns the matrix words
and the closing sums each in issue order, that a solve ends within 3,900
clocks and that the result is known when it is valid.
