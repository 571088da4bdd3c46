.. ============================================================================
.. backout.rst : equalizer, demapper, stream port and register file notes
.. ============================================================================

=====================================================
Pecan-RX equalizer, demapper, stream port and CSRs
=====================================================

1 Design
========

The back end takes one equalizer request per used subcarrier from the
channel estimator and turns the data subcarriers into 6-bit LLRs on the
AXI4-Stream port. The equalizer (``pcn_mrc``) combines the antennas of the
burst mask on one complex multiplier, divides by the CSI through a shared
reciprocal unit (``pcn_recip``) and forms the CSI weight. Pilots leave to
the tracking loop. The demapper (``pcn_demap``) forms the LLRs of each data
subcarrier and packs them into beats, and the stream port (``pcn_llr_out``)
buffers one 256QAM symbol of beats in SRAM. The register file (``pcn_csr``)
sits on the ungated clock.

The modules and their storage are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Module
     - Function
     - Storage
   * - ``pcn_mrc``
     - Combining, equalized value, weight, data and pilot split
     - 8-entry result and attribute queues (flops)
   * - ``pcn_recip``
     - Reciprocal mantissa and exponent, 7 stages
     - 256 x 12 seed constants
   * - ``pcn_demap``
     - Bit metrics, LLRs, beat packing
     - registers
   * - ``pcn_llr_out``
     - Skid buffer, AXI4-Stream port, job completion
     - 825 x 64 SRAM, 2 + 4 beat queues
   * - ``pcn_csr``
     - APB4 registers, snapshot, counters, interrupt
     - registers

2 Equalizer
===========

2.1 Combining schedule
----------------------

A request is taken into a hold register, and the four antennas pass the
multiplier on the next four cycles, one per cycle. ``eq_ready_o`` is high
when the hold register is idle or holds its fourth antenna, so one request
is taken every four cycles at most. An antenna outside
``desc.ctx.ant_mask`` is multiplied with a zero estimate, so the schedule
does not depend on the mask.

The pipeline behind the hold register is given below. Cycle 0 is the cycle
in which the request is taken.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Step
   * - 1 to 4
     - Antenna ``a``: four 16 x 16 products ``Hr Yr``, ``Hi Yi``, ``Hr Yi``,
       ``Hi Yr``, registered
   * - 2 to 5
     - ``Re = Hr Yr + Hi Yi`` and ``Im = Hr Yi - Hi Yr`` (33 bits)
   * - 3 to 6
     - Accumulation over the antennas, ``z`` in 35 bits
   * - 7 to 13
     - Reciprocal of ``csi`` (section 2.2), and the weight division
       (section 2.4) in parallel
   * - 14
     - Scaled reciprocal ``s = floor(r x K_m / 2^16)`` (18 x 16 product)
   * - 15
     - Pre-shift of ``z`` to 22 bits with saturation
   * - 16
     - Final products ``z' x s`` (22 x 19)
   * - 17
     - Rounding and saturation to 16 bits, result queued in cycle 18

2.2 Reciprocal
--------------

``pcn_recip`` normalizes ``x = csi`` to ``x = 2^p m`` with ``m`` in [1, 2)
by a leading-one search and a shift. The top eight fraction bits of ``m``
select a seed ``r0 = round(2^21 / (513 + 2i))``, which is ``2^12`` over the
midpoint of the interval. The mantissa is kept with 20 fraction bits. One
Newton step ``r1 = r0 (2 - m r0)`` follows, with ``2 - m r0`` truncated to
24 fraction bits. The output ``r = round(r1 x 2^18)`` lies in
[2^17, 2^18), so ``1 / x = r x 2^-(18 + p)``. A zero input is flagged, and
the equalizer then sends a zero value.

The seed error is at most 2^-8.8, so the Newton result is low by at most
2^-17.6 in relative terms. A bit-true sweep of the same arithmetic over
200,000 random inputs and every power of two gave a worst relative error of
5.5 x 10^-6 (2^-17.5) after rounding.
The unit has a fixed latency of seven cycles, takes one input per cycle and
carries a side-band word (type parameter ``user_t``) alongside.

2.3 Equalized value
-------------------

Because ``csi`` is ``(sum_a |H_a|^2) >> 2``, the transmitted value is
``x = z / (4 csi)``. Data subcarriers are sent in PAM units,
``value = x K_m`` with ``K_m = sqrt(2(M - 1)/3)``, and pilots in transmitted
units (``K = 1``), both with 8 fraction bits. Each ``K`` is held as a
16-bit mantissa and an exponent as listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Scale
     - ``K``
     - Mantissa
     - Exponent
   * - QPSK, pilots
     - 1
     - 32768
     - 15
   * - 16QAM
     - sqrt(10)
     - 51811
     - 14
   * - 64QAM
     - sqrt(42)
     - 53090
     - 13
   * - 256QAM
     - sqrt(170)
     - 53405
     - 12

With ``e`` the exponent, ``value = z x s x 2^(4 - p - e)``. The pre-shift
takes ``z`` by ``p + e - 24`` places (a negative count shifts left) with
two extra fraction bits, saturated to 22 bits, and the final product is
shifted right by 20 places with rounding half up. The result saturates to
-32768..32767. A saturated pre-shift only occurs when the result saturates
as well.

Against the exact ``z x K x 256 / (4 csi)``, saturated to 16 bits, the error
is at most ``0.75 + 3.6 x 10^-5 |value|`` LSB. The relative part collects
the reciprocal, the truncation of ``s`` and the rounding of the mantissas
(2^-17.5, 2^-16 and 2^-16). The absolute part is the pre-shift truncation
(below 0.25 LSB) and the final rounding. The unit test accepts
``0.76 + 4 x 10^-5 |value|`` and measured at most 0.68 LSB.

2.4 Weight
----------

The weight is exact: ``weight = min(floor(16 csi / csi_ref), 255)``. It is
formed by a restoring division of ``16 csi`` by ``csi_ref`` in nine stages,
one saturation check (``16 csi >= 256 csi_ref``, true for a zero
reference) and one stage per quotient bit with a 41-bit subtraction. Two
further stages align it with the value.

2.5 Framing and flow control
----------------------------

The equalizer counts the data subcarriers and the pilots of each symbol
from the request's ``first``. A data response carries ``first`` on the
first data subcarrier and ``final_bin`` on the 825th. A pilot carries them
on the first and the 55th pilot. An assertion checks that every symbol
ends with exactly 825 data subcarriers and 55 pilots.

A request's attributes enter an 8-entry queue when it is taken, and its
value and weight enter a second queue 18 cycles later. The head of both
leaves together. A pilot leaves at once and is never held. A data
subcarrier waits for ``data_ready_i``. New requests are refused while eight
are in flight, which leaves the full rate of one per four cycles when the
demapper is ready. A lost symbol passes with its attributes. Its values are
whatever the estimator sent.

3 Demapper
==========

3.1 LLR arithmetic
------------------

With ``y`` the value in 2^-8 PAM units, ``m`` bits per axis, ``W`` the
weight and ``S`` the LLR scale, the metrics and LLRs are

.. code-block:: text

   m0 = y
   mj = |m(j-1)| - 2^(m-j+8)                 j = 1 .. m-1
   P  = mj x W x S                            exact, 34 bits
   L  = sign(P) x min(floor((|P| + 2^16) / 2^17), 31)

which is ``sat6(round(mj x (W/16) x S / 32))`` with ``round`` taking halves
away from zero (2.5 to 3, -2.5 to -3). A lost symbol loads zero metrics and
a zero factor, so every LLR is zero.

3.2 Schedule
------------

A subcarrier takes ``m`` cycles, one I and one Q metric per cycle, on two
17 x 17 multipliers. The factor ``W x S`` is formed when the subcarrier is
taken. The LLRs of a subcarrier are collected in an 8-lane group, I bits in
lanes ``0..m-1`` and Q bits in lanes ``m..2m-1``. Since a subcarrier brings
``2m`` LLRs in ``m`` cycles, at most one beat leaves per four cycles for
every modulation. The demapper stalls as a whole while its output register
is full.

3.3 Packing
-----------

A packer keeps up to seven pending LLRs and appends each group behind them.
When eight or more are present a full beat leaves and the rest stays
pending. The symbol's last group closes the beat it fills, with ``keep``
marking the lanes in use and zero in the others, and clears the pending
count, so every symbol starts on a new beat. Because 824 subcarriers fill
whole beats for every modulation, the last group always fits its beat
(asserted), which gives 207, 413, 619 and 825 beats per symbol.

The beat attributes are formed as listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Set on
   * - ``sym_first``
     - The first beat that holds an LLR of the symbol's first data
       subcarrier
   * - ``job_first``
     - ``sym_first`` of data symbol index 1
   * - ``job_last``
     - The symbol's last beat when ``desc.last`` is set
   * - ``order``, ``lost``, ``tag``
     - Taken from the subcarrier's attributes

4 Stream port
=============

4.1 Skid buffer
---------------

The skid buffer is an 825 x 64 single-port RAM (``pcn_ram_sp``) between a
2-beat input queue and a 4-beat output queue, all in order. One RAM access
is made per cycle, chosen as follows:

* A beat at the head of the input queue goes straight to the output queue
  when the RAM is empty, no read is in flight and the output queue has
  room. No RAM access is made.
* Otherwise the head of the input queue is written while the RAM has room.
* Otherwise a read is issued when the RAM holds a beat and the output
  queue has room for it and any read in flight.

Writes come first, so the input queue only fills while the RAM is full and
``in_ready_o`` only drops then (asserted). Beats arrive at one per four
cycles at most, so reads keep three cycles in four. Read data are taken in
the cycle after the read, which a write in that cycle does not disturb.
While ``sleep_i`` is high no access is made and the RAM keeps its
contents. In normal flow with ``m_axis_tready_i`` high the RAM is not used.

4.2 Stream and completion
-------------------------

The port is driven from the head of the output queue. ``TDATA`` lane ``i``
is LLR ``i`` sign-extended to 8 bits, ``TLAST`` is ``job_last`` and
``TUSER`` is ``{lost, order, sym_first, job_first, tag}``. ``TVALID`` is
low during reset because the queue counts reset to zero.

``job_done_valid_o`` is high in the cycle of the ``TLAST`` transfer and is
formed from it, not registered, so that no pulse is left standing when the
sequencer gates the back-end clock right after the job. ``job_done_o.lost``
is the OR of ``lost`` over the job's beats from its ``job_first`` beat.
``empty_o`` is high when no beat is held anywhere.

5 Register file
===============

5.1 Access timing
-----------------

Every transfer completes in its access phase. ``pready_o`` comes from a
flop that is cleared by reset and set by the first clock edge after the
reset is released, so a transfer may start in the first cycle after
release. ``prdata_o`` is the addressed register during a read access
phase and zero otherwise, and ``pslverr_o`` is raised in the access phase
of an access to an unmapped offset or of a write to a RO register. Neither
changes any state. Writes update the register at the end of the access
phase, byte by byte under ``pstrb_i``. The RO, RW and W1C registers and
their fields are those of the interface specification (section 4), and
``sw/pcn_rx_regs.h`` gives them to software.

A write to ``RX_JOB`` raises ``job_push_o`` for one cycle after the access
phase, with ``job_o`` taken from ``JOB_START`` and the merged ``RX_JOB``
value and a zero tag. ``CNT_CLEAR`` acts in the write's access phase and
wins over an increment in that cycle. ``irq_o`` is
``|(IRQ_STATUS & IRQ_ENABLE)`` of the registers, without a further stage.

5.2 Sync status
---------------

``status_valid_i`` loads the published status and sets ``SYNC_PENDING``. A
read of ``SYNC_TIMING`` returns the published timing, copies the published
status into the snapshot and clears ``SYNC_PENDING``. The other ``SYNC_*``
registers read the snapshot. The cases in which the two meet resolve as
listed below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Outcome
   * - Status arrives while pending, no ``SYNC_TIMING`` read
     - Replaces the pending one, ``STATUS_OVERWRITTEN`` and ``ERROR``
   * - Status arrives in the cycle of a ``SYNC_TIMING`` read
     - The read returns and snapshots the older status, the new one stays
       pending, no overwrite is reported
   * - Status arrives between ``SYNC_TIMING`` and the other reads
     - The other reads return the snapshot, the new status waits

5.3 Events and counters
-----------------------

``events_i`` sets ``IRQ_STATUS`` and ``ERR_STATUS`` bits and increments the
six counters in the cycle after the pulse. ``ERROR`` is set whenever an
event sets an ``ERR_STATUS`` bit, also if that bit was set already. An
event and a write-one-to-clear of the same bit in one cycle leave the bit
set. Counters saturate at 0xFFFF_FFFF.

``QUEUE_STATUS.NEXT_TAG`` has no field in ``pcn_live_status_t``, so the
register file keeps its own 3-bit count. It advances in the cycle of
``job_push_o`` when ``WINDOW_LEN`` and ``NSYM`` are non-zero and
``live_i.queue_count`` is below eight, the same rule by which the
sequencer accepts a push.

6 Verification
==============

Both unit tests run in the simulator and in Verilator and close with
``N passed, M failed``. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Checks
   * - ``dv/unit/demap``
     - ``gen.py`` builds eight jobs (every modulation, odd and even symbol
       counts, both orders, masks of one to four antennas, lost symbols, a
       job with every symbol lost, zero-channel bins, a zero and a tiny
       ``csi_ref``, SNR from -10 to 35 dB). The testbench checks every
       equalized value (tolerance of section 2.3), every weight (exact),
       attributes, first and final flags and pilots, then computes the LLRs
       from the equalizer's own output and checks every beat (lanes,
       ``TKEEP``, ``TLAST``, ``TUSER``), beats per symbol, job completions,
       the request spacing and that nothing is lost or duplicated. Requests
       arrive with random gaps, and the sink applies random backpressure at
       changing rates and three stalls of 7,000 cycles that fill the skid
       buffer. A reset in the middle of a job follows (stream idle during
       it), and the job then runs again from its start
   * - ``dv/unit/csr``
     - A register model runs beside the register file and every output is
       compared in every cycle. Directed parts cover reset values, access
       types with random byte strobes, ``PSLVERR`` cases, W1C with a
       same-cycle event, the interrupt per enable bit, the sync status
       cases of section 5.2, counter clear and saturation, job pushes,
       reset during an access and an access right after reset. Random
       traffic with events, status and live values follows
