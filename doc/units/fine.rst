.. ============================================================================
.. fine.rst : fine timing engine and CORDIC design notes
.. ============================================================================

=========================================
Pecan-RX fine timing engine and CORDIC
=========================================

1 Fine timing engine
====================

1.1 Structure
-------------

``pcn_fine_sync`` evaluates the timing metric M(d) of the architecture
specification (section 5.5) over the search window, picks the winner, and
forms the fractional offset, the metric peak, the antenna energies, the clip
counts and the antenna masks of the winner. It is built from the modules
below, all in ``rtl/acq``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Content
   * - ``pcn_fine_sync``
     - Request, pass and step sequencing, P2 sequencing, response
   * - ``pcn_fine_ports``
     - Port request registers, per-port tag queues, response routing
   * - ``pcn_fine_seq``
     - Pair addresses of one ascending or descending sample sequence
   * - ``pcn_fine_stream``
     - 16-pair queue of one read direction, filled out of order by slot,
       drained one sample at a time in sequence order
   * - ``pcn_fine_lanes``
     - Forward and backward windows, 32 MAC lanes, sliding energy
   * - ``pcn_fine_argmax``
     - Squares, numerator and denominator, arg max by cross-multiplication
   * - ``pcn_fine_clip``
     - Clip counts of every candidate span
   * - ``pcn_fine_angle``
     - sum of conj(P1_a) P2_a, normalization, CORDIC angle
   * - ``pcn_fine_result``
     - Metric peak division, power, dead mask, ``fft_exp``
   * - ``pcn_fine_mult``
     - Wide multiplier split into registered partial products

1.2 Reads
---------

Every read returns a pair of samples of all four antennas. The engine reads
three kinds of sequence. The forward sequence of a pass holds samples
``base + 1 .. base + 414`` in rising order and the backward sequence samples
``base + 798 .. base + 385`` in falling order, where ``base`` is the first
candidate of the pass. After the winner d is known the same two sequences
carry ``d + 769 .. d + 895`` and ``d + 1023 .. d + 897`` for P2. The clip
sequence holds ``d0 + 1 .. d0 + SEARCH_WIN + 1022`` once, where d0 is the
first candidate.

Port 0 reads the forward sequence and port 1 the backward one. Ports 2 and
3 help them while their queue has at least three free entries, which covers
the window loads and P2, and otherwise read the clip sequence. A request
is committed to a port register when its pair has been written
(``written_count_i > index + 1``), its queue has a free entry and the port
register is empty, and it then waits for the port slot with a stable
payload. Each port keeps a four-entry queue of tags (destination and queue
entry) for its requests in flight, so the responses of a port may come at
any fixed latency up to about 30 cycles. Two ports of one direction must
not answer in the same cycle, which holds while all four ports have the
same latency.

1.3 Passes
----------

A pass evaluates up to 32 candidates ``base .. base + 31``. Its first 32
forward and backward samples are shifted into the windows at up to one per
cycle. Then 383 steps follow. A step takes four cycles, one per antenna,
and in every cycle each lane l multiplies forward element l by backward
element l of that antenna without conjugate and adds the product to its P1
accumulator of that antenna. The four accumulators of a lane form a ring
that turns once per cycle, so the adder always finds the current antenna at
the head and needs no select. Between steps both windows shift by one
sample. After the last step the lane pipeline drains (6 cycles) and the
lanes are unloaded towards lane 0, one candidate per cycle, into the arg
max. The windows of the next pass load during the drain and the unload.

R is not accumulated per lane. The energy of lane 0's forward sample gives
``R(base)``, and the energies that pass lane 0 in steps 1 to 31 (heads) and
lane 31 in steps 353 to 383 (tails) give
``R(base + l) = R(base) + sum k = 1..l (tail_k - head_k)`` for every lane
with one pair of squarers per engine.

1.4 Arg max
-----------

The arg max forms ``num = sum_a |P1_a|^2`` and ``den = sum_a R_a^2`` over
the antennas of ``ant_mask`` for one candidate per cycle and compares
``num_c x den_b`` with ``num_b x den_c`` exactly. The comparison takes five
cycles from reading a best to writing it back (a register stage after the
read, three multiplier stages and the compare), so five bests are kept and
candidates go to them in turn. After the last candidate the bests 1 to 4
are folded into best 0. On equal M the lower candidate index wins, which
gives the same winner as a scan in candidate order. A candidate with
``den = 0`` (every masked sample zero) is taken as 0 / 1.

1.5 Results
-----------

The response fields are formed as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Forming
   * - ``timing_index``
     - First candidate plus the winner index, modulo 2^32
   * - ``pass``
     - ``metric_peak >= fine_thresh``, which equals ``M >= fine_thresh``
       in 2^-16 units
   * - ``metric_peak``
     - ``min(0xFFFF, floor(num x 2^16 / den))`` by 16 steps of restoring
       division. ``num >= den`` saturates at once
   * - ``eps_frac``
     - Angle of ``sum_a conj(P1_a) P2_a`` in 2^-16 turns. The sum is shifted
       right until its larger part fits in 22 bits and then vectored by a
       24-bit CORDIC with 20 iterations
   * - ``power``
     - ``min(R_a >> 20, 0xFFFF)`` of the winner, 0 outside the mask
   * - ``clip_count``
     - Clipped samples among ``d + 1 .. d + 1023``, 0 outside the mask
   * - ``dead_mask``
     - ``R_a x 2^DEAD_SHIFT < max R`` over the mask, antennas of the mask
       only
   * - ``sat_mask``
     - ``clip_count > SAT_LIMIT``, antennas of the mask only
   * - ``fft_exp``
     - From the top bit b of ``max R``: 0 for ``b <= 22`` or ``max R = 0``,
       else ``min(10, (b - 21) >> 1)``

Clip counts come from a base count over the span of the first candidate and
two 64-bit maps per antenna, the clipped samples of the first
``SEARCH_WIN - 1`` samples of that span (head) and of the
``SEARCH_WIN - 1`` samples after it (tail). The count of candidate k is
the base count less the heads below k plus the tails below k.

1.6 Word widths
---------------

Conditioned samples are 16-bit, so a product of two samples has a magnitude
of at most 2^31. The widths below hold the worst case of 383 such products
and cannot overflow.

.. list-table::
   :header-rows: 1
   :widths: 36 14 50

   * - Quantity
     - Bits
     - Bound
   * - Lane product, real or imaginary part
     - 33 signed
     - 2^31
   * - P1 and P2 accumulators
     - 41 signed
     - 383 x 2^31 < 2^40
   * - R, ``R(base)``
     - 40 unsigned
     - 383 x 2^31 < 2^40
   * - Head and tail energy sums
     - 37 unsigned
     - 31 x 2^31 < 2^36
   * - R difference per lane
     - 38 signed
     - 2^36
   * - ``num``
     - 83 unsigned
     - 8 x 2^79.2 < 2^82.2
   * - ``den``
     - 82 unsigned
     - 4 x 2^79.2 < 2^81.2
   * - Cross products
     - 168 unsigned
     - 84 x 84 bits
   * - ``sum conj(P1) P2``
     - 85 signed
     - 8 x 2^78 < 2^81

Multiplies wider than 16 x 16 go through ``pcn_fine_mult``, which splits
each operand into two (41 bits) or four (84 bits) chunks of at most 21 bits,
registers the partial products, then the row sums, then the total
(latency 3).

1.7 Cycle budget
----------------

The table gives the phases of a search with ``SEARCH_WIN = 64`` when every
sample is already written, as measured in the unit test with a response
latency of 7 cycles (2 in the capture buffer and 5 in conditioning). Cycles
count from the accepted request.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Phase
     - Ends at cycle
     - Length
   * - First window load (16 pairs per direction on two ports each)
     - 81
     - 81
   * - Pass 1, 383 steps of 4 cycles
     - 1,613
     - 1,532
   * - Drain, unload, second window load
     - 1,651
     - 38
   * - Pass 2
     - 3,183
     - 1,532
   * - Drain, unload, arg max pipeline and fold
     - 3,253
     - 70
   * - P2 reads and sums (128 pairs on four ports)
     - 3,522
     - 269
   * - Products, normalization, CORDIC, response
     - 3,559
     - 37

The worst figure over every test case is 3,561 cycles, against the limit of
3,650. With ``SEARCH_WIN <= 32`` one pass is left out and the search takes
about 2,540 cycles. The response latency adds to the first window load and
to P2 only. The test gives 3,551 cycles at a latency of 1 and 3,612 at 27.

1.8 Abort and idle
------------------

``abort_i`` returns the engine to idle in the next cycle, drops the request
registers and turns every tag in flight into a drop. No response follows.
``req_ready_o`` stays low and ``busy_o`` high until the responses already
accepted by the capture buffer have returned, so the engine clock must run
while ``busy_o`` is high. Between searches every control register holds
its reset value or a value that the next request overwrites.

1.9 Implementation
------------------

Synthesis of ``pcn_fine_sync`` alone for the ASAP7 RVT cells at the slow
corner, with a 2,778 ps clock and no port constraints, gave the figures
below. Timing is the estimate of the synthesis run, not of a layout.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Item
     - Value
   * - Cells
     - 296,179
   * - Registers
     - 64,072
   * - Area
     - 43,438 um^2
   * - Worst setup slack
     - +54 ps (lane accumulator add)

The registers are mostly the windows (8,192 bits), the lane accumulators
(10,496 bits), the two stream queues (8,192 bits, kept in flops because
they are written and read in the same cycle) and the arg max pipeline.

2 CORDIC
========

``pcn_cordic`` is a pipelined CORDIC with parameters ``Width``,
``Iterations`` and ``Vectoring``. Input and output registers and one stage
per iteration give ``Latency = Iterations + 3`` (a localparam), with one
input per cycle. A quadrant fold before the first iteration turns a
rotation angle into the range -1/8 .. 1/8 turn, or a vector of the left
half-plane by a quarter turn. The gain 1/K is applied by a split constant
multiply and the outputs are rounded and saturated to ``Width`` bits. The
arctangent table and the gain are constants of the elaboration.
Internally x and y carry ``log2(Iterations) + 2`` fraction bits, and six
more when vectoring, and the angle carries ``log2(Iterations) + 2`` bits
below the 16-bit output. The pipeline registers load only behind a valid
input.

The accuracy below was measured over 2,000 vectors per configuration
against NumPy, including full-scale corners. The test checks the bounds in
the last column.

.. list-table::
   :header-rows: 1
   :widths: 30 14 16 40

   * - Configuration
     - Output
     - Worst error
     - Bound checked
   * - Rotation, 16 bits, 16 iterations
     - x, y
     - 1.27 LSB
     - ``0.6 + |v| x 2^(1 - Iterations)`` plus truncation
   * - Rotation, 18 bits, 18 iterations
     - x, y
     - 1.33 LSB
     - as above
   * - Vectoring, 16 bits, 16 iterations
     - angle
     - 0.85 LSB
     - 1 LSB for ``|v| >= 2^(Width / 2)``
   * - Vectoring, 24 bits, 20 iterations
     - angle
     - 0.52 LSB
     - 1 LSB for ``|v| >= 2^(Width / 2)``
   * - Vectoring, either
     - magnitude
     - 0.56 LSB
     - ``1 + Iterations x 2^-guard``

Rotation error is dominated by the residual angle ``2^(1 - Iterations)``
radian times the vector length, so a rotation of full-scale ``Width``-bit
data within one LSB needs about ``Width + 2`` iterations. The vectoring
magnitude saturates at ``2^(Width - 1) - 1``.

3 Verification
==============

Two unit tests run in the simulator and in Verilator. ``gen.py`` of each
writes the vectors and the expected values into the output folder given to
it, and the testbench reads them through ``+outdir``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Content
   * - ``dv/unit/fine``
     - 33 searches built from the training symbol of the architecture
       specification (section 3.1) through four antennas: flat channel
       h = (1, j, -1, -j), Rayleigh gains with multipath, eps = 0.7, 5.7
       and random, 10 dB to 30 dB SNR, a dead and a clipped antenna,
       partial masks, windows across a multiple of 4,096 and across 2^32,
       ``SEARCH_WIN`` of 2 to 64, ``written_count`` rising one sample per
       four cycles, noise only, full-scale data, equal metrics, threshold
       and clip-limit boundaries, and aborts in the first pass and in P2.
       Expected values are exact integer sums. Every field is checked
       exactly but ``eps_frac``, which must lie within 1 LSB of the angle
       of the exact sum (worst seen 0.47 LSB). The capture model checks that
       no request reaches an unwritten sample, and the search time with
       ``SEARCH_WIN = 64`` is checked against 3,650 cycles
   * - ``dv/unit/cordic``
     - Rotation and vectoring at the widths of the table in section 2, with
       the bounds given there and the fixed latency
