.. ============================================================================
.. rxfront.rst : symbol reader, NCO and integer-offset search
.. ============================================================================

=================================================
Pecan-RX symbol reader, NCO and IFO search
=================================================

1 Symbol reader
===============

1.1 Operation
-------------

``pcn_reader`` takes one burst descriptor when it is idle and reads the
training window (m = 0) and the data windows m = 1..NSYM of that burst from
the capture buffer. Window m starts at sample

.. code-block:: text

   start_m = timing_index - BACKOFF + 1280 m        (modulo 2^32)

The first start is formed when the burst is taken. Every later start, and
the end ``start_m + 1024`` of the window, is advanced by 1,280 with one add
each. A window is read only when ``written_count_i - (start_m + 1024)`` is
not negative as a 32-bit signed value, that is when its last sample has been
written. Within the window, position p = 0..1023 reads sample
``start_m + bitrev(p)`` and the four antennas of that sample leave as four
consecutive transfers with ``offset = bitrev(p)``.

``cond_o`` holds the conditioning coefficients of the burst from the cycle
after it is taken until the next burst is taken. ``busy_o`` is high from
the cycle after the burst is taken until the last transfer of the last
window or of the flush block, and ``burst_ready_o`` is its complement.

1.2 Request pacing and FIFO sizing
----------------------------------

The capture buffer grants the reader slots 4 and 5 of every 8-cycle frame,
which is one sample per four cycles and therefore one output transfer per
cycle. Responses cannot be refused, so every request reserves an entry of
the response FIFO when it is raised and releases it when the fourth
transfer of its sample leaves. A request is raised only while fewer than
``FifoDepth`` entries are reserved. When ``out_ready_i`` stays low the FIFO
fills, the reservations run out and the reads stop.

The FIFO parameters are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Value
   * - Entry
     - Four conditioned samples and the lost flag, 129 bits
   * - ``FifoDepth``
     - 8 entries, in flops
   * - Full slot rate kept
     - Response latency up to 22 cycles, measured as 1,023 request
       intervals in 4,092 cycles. Above that the reads slow down

1.3 Descriptors and lost symbols
--------------------------------

Every transfer carries the symbol descriptor. Its fields are set as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Field
     - Window m
     - Flush block
   * - ``ctx``
     - ``burst.ctx``
     - ``burst.ctx`` of the finished burst
   * - ``index``
     - m
     - 0
   * - ``kind``
     - ``SYM_TRAINING`` for m = 0, else ``SYM_DATA``
     - ``SYM_FLUSH``
   * - ``last``
     - m = NSYM
     - 0
   * - ``lost``
     - Any lost response of the window up to and including this sample
     - 0

A window is lost when any of its reads returns ``lost``. The flag cannot be
known before the last read of the window, so it is cumulative. It is exact
on the transfer with ``final_sample`` set, and units downstream must take
the lost state of a symbol from that transfer. The samples of a lost window
are still sent, so the transfer count stays exact. ``lost_event_o`` pulses
once, in the cycle after the final transfer of a lost window.

1.4 Flush rule
--------------

When the final transfer of window NSYM is accepted, ``detect_pending_i`` is
sampled. If it is low, a flush block follows at once. It has the offset and
antenna pattern of a window, 4,096 zero transfers and no capture reads, and
``flushing_o`` is high while it runs. A flush block that has started always
completes, whatever ``detect_pending_i`` does. If ``detect_pending_i`` is
high the flush is skipped, because the training symbol of the next burst
will push the last symbol out of the FFT.

2 NCO
=====

2.1 Phase arithmetic
--------------------

Phase is kept in turns as a 32-bit two's complement word (2^-32 turns per
LSB). For every window m the NCO holds the window phase Phi_m and the rate
w_m. They are formed as

.. code-block:: text

   w_off    = -eps_frac x 2^6                     (eps_frac in 2^-16 subcarriers)
   Phi_0    = 0,   f_loop = 0,   w_0 = w_off      at every training window
   Phi_m+1  = Phi_m + 1280 w_m + upd.phase        upd.phase = 0 without update
   w_m+1    = w_off + f_loop                      f_loop = upd.freq with update
   phase    = Phi_m + w_m x u                     sample offset u of window m

All sums wrap modulo 2^32. The product ``w_m x u`` (32 x 10 bits, low 32
bits kept) is formed by its own register stage from the sample's offset, so
the phase depends on the time index alone and not on the read order. The
product 1280 w is formed as ``(w << 10) + (w << 8)``.

The next window's Phi and w are computed during the current window, four
cycles after it starts, and as soon as its loop update is present. A window
switch therefore costs no cycle unless the NCO waits for an update.

2.2 Loop updates
----------------

An update with ``apply_index`` k sets ``f_loop`` to ``upd.freq`` and adds
``upd.phase`` once at the start of window k. Updates are kept in a
four-entry queue. An update is stored only when its tag equals the tag of
the burst in progress, its ``apply_index`` is at most NSYM of that burst
and above the index of the current window. Late updates of a finished burst
are dropped that way. The queue is cleared at every training window.
Updates arrive in window order, so while a window waits for its own update
a queued update for any other window is left over from an earlier burst
with the same tag, and it is dropped. A data
window with index 4 or more is not accepted at the input until its update
has been applied. Windows 1 to 3 take an update only when one with their
index is already queued.

2.3 Rotation and flow control
-----------------------------

The phase is rounded to 16 bits and rotates the sample through
``pcn_cordic`` (rotation mode, width 16, 16 iterations, latency 19).
Flush blocks are sent through with angle 0, so their zero samples stay zero.
The CORDIC cannot stall. Every accepted sample therefore holds a credit of
the 32-entry output FIFO until it leaves, and ``in_ready_o`` is low while
all credits are taken. The descriptor is kept in two registers, one per
window in flight, and the FIFO entries carry only the sample, antenna,
offset, flags and the register index (48 bits).

The accuracy of the rotation is given below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Item
     - Value
   * - Angle quantization at the CORDIC input
     - 2^-16 turns, error at most 4.8e-5 rad
   * - Test tolerance, inputs with magnitude 2,900 to 26,100
     - 1e-3 rad in angle, 1e-3 in relative magnitude
   * - Worst error measured in the unit test
     - 2.8e-4 rad, 2.4e-4 in magnitude
   * - Latency, input to output
     - 23 cycles (three stages, the CORDIC and the FIFO)
   * - Throughput
     - One transfer per cycle

3 Integer-offset search
=======================

3.1 Log energy
--------------

``pcn_ifo`` watches the FFT output and processes blocks of kind
``SYM_TRAINING`` only. The four antennas of a bin must arrive in order and
the bins in natural order. For each bin the energy over the antennas of
``ctx.ant_mask`` is formed as a 34-bit integer, and its logarithm is stored
in the format below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Word
     - 12 bits unsigned, 6 integer and 6 fraction bits
   * - Value
     - ``L = 64 e + T[i]``, with e the position of the leading one of the
       energy (0..33) and i the six bits below it
   * - Table
     - ``T[i] = round(64 log2(1 + i/64))``, i = 0..63, in
       ``pcn_log2_table`` (written by ``scripts/gen_log2_table.py``)
   * - Zero energy
     - L = 0, the same as an energy of 1
   * - Lambda
     - 24 bits signed, at most 369 x 2,175 in magnitude

3.2 Shift schedule
------------------

While the block arrives, each L is packed into a word of four bins and
written to two copies of the store, and the first sum Lambda(-R), with
R = min(IFO_RANGE, 512), is accumulated from the bins as they pass. Each
copy is split at bin 512 into two 128 x 48 memories. The edge pairs
(72, 584) and (441, 953) lie exactly 512 bins apart, so copy 0 serves the
first pair and copy 1 the second with one read per memory and cycle.

After the last word is written the search reads one word per edge and
cycle, keeps the previous word, and picks four consecutive L values per
edge at the fixed alignment of the start shift. Each cycle then advances
four shifts:

.. code-block:: text

   d(s)          = L[s+953] - L[s+584] - L[s+441] + L[s+72]      (mod 1024)
   Lambda(s+i+1) = Lambda(s) + d(s) + .. + d(s+i)                i = 0..3

The candidates s = -R .. min(R, 511) compete in a two-level tree and a
running maximum. The larger Lambda wins, on equal Lambda the smaller
magnitude of s, and of two with equal magnitude the negative one.
``rsp_o`` returns the winner as ``eps_int``, its Lambda as
``peak_metric``, the tag of the block and ``valid`` clear when any
transfer of the block was marked lost.

3.3 Cycle counts
----------------

The response comes ``16 + ceil((min(R, 511) + R) / 4)`` cycles after the
last bin transfer of the training block. The counts measured in the unit
test are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - IFO_RANGE
     - Shifts
     - Cycles after the last bin
   * - 16
     - 33
     - 24
   * - 512
     - 1,024
     - 272

4 Verification
==============

Both units are tested in the unit tests ``reader`` and ``ifo``
(``make unit-reader``, ``make unit-ifo``), which pass in the simulator
and in Verilator. The test checks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - ``reader``
     - Six bursts against a capture-port model (slots 4 and 5, response
       latency 6, one sample written per four cycles, lost for overwritten
       samples). Every request address and order, no read of an unwritten
       sample or window, every output transfer with its value, antenna,
       offset, flags and descriptor, the cumulative lost flag and
       ``lost_event_o``, flush present or skipped by ``detect_pending_i``
       and completed when it rises during the flush, ``busy_o``,
       ``flushing_o`` and ``cond_o``. At the NCO output the rotation of
       every sample against the phase model of section 2.1, updates applied
       at their window, late updates and updates of another tag ignored,
       and waits for two late updates
   * - ``ifo``
     - Nineteen blocks from training spectra with integer offsets 0, +-1,
       +-16, -512, 511, 300, 40 (beyond the range) and random ones, a random
       multipath channel per antenna at 10 dB SNR, random antenna masks, a
       lost block, a data block that must be ignored, and three constructed
       tie cases. ``eps_int`` and ``peak_metric`` must equal the fixed-point
       model, ``valid`` follow the lost flag, and the response come within
       300 cycles
