.. ============================================================================
.. interface.rst : ports, registers and stream of pcn_rx_top
.. ============================================================================

=========================================
Pecan-RX interface specification
=========================================

1 Overview
==========

Pecan-RX (``pcn_rx_top``) is a four-antenna OFDM inner receiver. It listens
for scheduled bursts in windows that firmware queues as jobs, acquires timing
and carrier offset from the burst's training symbol, demodulates the data
symbols and sends 6-bit log-likelihood ratios (LLRs) on a 64-bit AXI4-Stream
port. An APB4 port holds the register file and an interrupt reports events.

The block has one clock (``clk_i``, 360 MHz) and one active-low asynchronous
reset (``rst_ni``). Every antenna delivers one 12-bit complex sample every
fourth cycle. A sample period is therefore 4 cycles and a symbol period
(1,280 samples) is 5,120 cycles. The numerology, the training symbol, the
pilots and the internal structure are given in the architecture
specification.

2 Ports
=======

The top level has the following ports. All inputs are sampled and all outputs
are driven on the rising edge of ``clk_i``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Core clock, 360 MHz
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low; released inside through a two-stage
       synchronizer
   * - ``test_mode_i``
     - in
     - 1
     - Scan mode: clock gates open, reset synchronizer bypassed. Tie low in
       functional use
   * - ``rf_valid_i``
     - in
     - 1
     - Sample strobe. Asserted for one cycle in every four while the RFIC
       runs; never asserted on two consecutive cycles
   * - ``rf_i_i``
     - in
     - 4 x 12
     - In-phase samples, ``rf_i_i[a]`` for antenna ``a``, two's complement
   * - ``rf_q_i``
     - in
     - 4 x 12
     - Quadrature samples, as ``rf_i_i``
   * - ``rf_gain_o``
     - out
     - 7
     - RFIC gain word, 1 dB per step (section 7)
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address, bits 1:0 ignored
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 byte strobes. Bytes with a low strobe are not written
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``pready_o``
     - out
     - 1
     - Always high outside reset. Transfers complete without wait states
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data, zero when no read completes
   * - ``pslverr_o``
     - out
     - 1
     - Error response (section 4.4)
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - LLR stream valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - LLR stream ready, may be held low for any time
   * - ``m_axis_tdata_o``
     - out
     - 64
     - Eight LLRs, one per byte lane (section 5)
   * - ``m_axis_tkeep_o``
     - out
     - 8
     - Byte lanes that carry an LLR
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last beat of a job
   * - ``m_axis_tuser_o``
     - out
     - 16
     - Beat attributes (section 5.3)
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, the OR of the enabled ``IRQ_STATUS`` bits

The RFIC and its clock crossing are outside the block. The gain word takes
effect at the antenna after a latency that firmware programs in
``AGC_LIMITS.LATENCY`` (section 7).

3 Operation
===========

3.1 Firmware sequence
---------------------

Firmware configures the receiver, queues jobs and arms the block::

   RX_CFG     = {ANT_MASK=0xF, LISTEN_ANT=0, SEARCH_WIN=64, IFO_RANGE=16}
   JOB_START  = window_start            (sample count)
   RX_JOB     = {WINDOW_LEN=2048, MCS=3, NSYM=24}   pushes the job
   RX_CTRL    = {ARM=1}

The block raises ``SYNC_DONE`` when a burst has been acquired and its
``SYNC_*`` registers are published, and ``JOB_DONE`` when the last LLR of a
job has left the stream port. A window that passes without an accepted
burst raises ``JOB_TIMEOUT`` and the block listens for the next job.

3.2 Sample count and windows
----------------------------

``SAMPLE_COUNT`` counts ``rf_valid_i`` strobes since reset. The first strobe
after reset is sample 0, and the count wraps at 2^32. A sample's index is the
count before its own strobe. Every time in this section is a sample index.
The strobe is registered before it is counted, so a read of
``SAMPLE_COUNT`` includes a strobe only when its access phase lies two or
more cycles after the strobe's cycle.

Because the count wraps, two indices are compared by their difference. In
this specification ``a >= b`` for sample indices means that ``(a - b) mod
2^32`` is below 2^31, and the block compares every pair of indices, window
bounds, step indices and estimate times included, in this way. A window is
therefore judged correctly only while its start and its end
(``window_start + window_len``) both lie less than 2^31 samples (about
23.9 s) ahead of ``SAMPLE_COUNT`` when the job is taken. A job whose end
lies more than 2^31 samples ahead reads as a window already over and is
retired at once with ``JOB_TIMEOUT``, even when its start lies within the
bound. Firmware must push jobs no further ahead than that, and must not
leave a job in the queue for more than 2^31 samples after its window has
ended, because such a window reads as a future one and the job then waits
in IDLE.

A job names a window ``[window_start, window_start + window_len)``. The
block detects a burst by the cyclic-prefix correlation peak of its training
symbol, which lies on the last sample of the training symbol. This sample is
called T0. A burst is accepted only when its T0 lies inside the job's
window. Its training symbol therefore starts (after its cyclic prefix) at
sample T0 - 1023, which the block reports as ``timing_index``.

3.3 Job life cycle
------------------

Jobs wait in an eight-entry queue in push order. Each accepted push gets the
next value of a 3-bit tag counter (reset 0). While ``RX_CTRL.ARM`` is set and
the acquisition side is idle, the head job is taken from the queue and runs
through these states.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Behaviour
   * - IDLE (waiting)
     - The job is taken. If ``SAMPLE_COUNT >= window_start + window_len`` the
       window is already over and the job is retired at once with
       ``JOB_TIMEOUT``. Otherwise the job waits until
       ``SAMPLE_COUNT >= window_start - 1344``
   * - PREROLL
     - The configuration registers are copied into the job's shadow copy.
       A job whose shadow copy fails a check of section 4.3 is retired with
       ``BAD_JOB`` instead. Capture, the listen detector, all four front-end lanes and the AGC
       start. The listen detector's history is cleared. PREROLL lasts until
       sample ``window_start``
   * - LISTEN
     - Detections with T0 in the window start a search. The job times out
       when ``SAMPLE_COUNT >= window_start + window_len + HOLDOFF`` and no
       detection is pending
   * - SEARCH
     - The fine timing engine evaluates the candidates. A result whose metric
       passes ``FINE_THRESH``, whose peak stands out from the window by
       ``ACQ_TUNE.CONTRAST`` (section 3.6) and whose burst antenna mask is
       not empty is accepted. Otherwise the detection was a false alarm and
       the job returns to LISTEN
   * - HANDOVER
     - The accepted burst is handed to the receive side as soon as that side
       can take it. The acquisition side is then free for the next job,
       while the receive side still demodulates this one

A job that starts late (its PREROLL begins after ``window_start - 1344``)
runs a shortened PREROLL. A detection whose T0 lies in the window is honoured
even if its hold-off and search end after the window has closed.

Capture starts at PREROLL unless the receive side has kept it running, and
the listen detector pairs every sample with the one 1,024 samples before
it. A delayed sample that was not written since capture last started
enters the detector as zero after its DC estimate is removed, so its pair
adds the energy of the current sample to Phi and nothing to Gamma
(architecture specification, section 9.4.2). No sample within 1,024
samples of the start of capture is therefore detected, and a burst is
detected only when capture started at least about 1,130 samples before its
T0. With capture started ``L`` samples before T0 and ``L`` below 1,279,
the 256-sample window of T0 still holds ``1279 - L`` such pairs. They
lower the metric at T0, and each sample after T0 sheds one of them, so the
listen peak can lie up to ``1279 - L`` samples after T0. The search's
candidates reach T0 - 1023 only while the peak lies at most
``SEARCH_WIN / 2`` samples after T0, and a later peak ends the search as a
false alarm, after which the job can time out. Only a start of capture at
least ``1279 - SEARCH_WIN / 2`` samples (1,247 at ``SEARCH_WIN = 64``)
before T0 therefore keeps a late job's burst among the candidates. The
burst also needs a DC estimate that ends before its cyclic prefix. When the
block keeps no earlier estimate, as for the first job after reset, a
PREROLL beginning by T0 - 1287 with no gain step after it gives one
(section 7.6.1). A burst
whose PREROLL began 1,100 samples or less before T0, with capture stopped
until then, was lost with ``JOB_TIMEOUT``
(``limit_late_job``). A capture read of a sample that was not written
since capture last started is flagged lost like an overwritten one, so a
search that reaches back before the start of capture ends as a false alarm
(section 4.5).

A PREROLL cut to a few samples leaves the DC estimate of the listen
antenna (section 7.6) the mean of those samples, and the estimators do not
run again in LISTEN until a gain step. The error ``e`` of that estimate is
common to both samples of every pair, so on noise of power ``sigma^2``
alone the listen metric settles near ``|e|^2 / (sigma^2 + |e|^2)`` once the
detector's sums hold 256 written pairs. After a PREROLL of one sample
``|e|^2`` is about ``sigma^2``, and noise crossed the reset ``THRESH`` in
four of eight noise-only jobs with a one-cycle PREROLL (``make
case-limit_late_job_history``). Each crossing starts a search that ends as
a false alarm, until the window times out or a gain step restarts the
estimator.

An accepted burst waits in HANDOVER while the receive side is held by LLR
backpressure, and the next job is taken only after the hand-over. A job
whose window has passed by then times out, and its burst is lost whole
(``limit_stall_next_job``).

While a search runs the listen detector keeps detecting. A new detection
with T0 in the window and a higher listen metric than the one being searched
aborts the search and restarts it on the new peak. The aborted detection is
discarded, and a kept detection stays kept. A detection whose T0 lies 1,024
or more samples after the searched T0 (``(T0_new - T0_searched - 1024) mod
2^32 < 2^31``) never aborts the search, because it can be the burst's own
first data symbol, whose cyclic prefix peaks 1,280 samples after T0 (case
``limit_kept_data_symbol``). It is handled as a weaker one. A weaker one is
kept (one entry, replaced by a stronger one) and searched if the running
search fails. It is dropped when the search passes. Only one detection is
kept. A detection that arrives while a stronger one is kept is dropped, and
its burst is lost unless a later detection of the same burst passes (case
``limit_kept_drop``).

A search restarted on a stronger peak keeps the DC estimate that was
chosen when the search began in LISTEN (section 7.6, with the T0 of that
first detection), and with it the DC of every gain period. Only the test
of the gain log (section 7.1) and ``LOG_FULL`` (section 7.3) are applied
again, for the new T0, and the restarted request does not wait for the log
again.

In every LISTEN cycle a detection with T0 in the window is served first,
then a kept detection whose search mask (section 3.6) is not empty, and the
timeout applies only in a cycle with neither. A kept detection is searched
in the first LISTEN cycle after the search it was kept behind has failed.
When its search mask is empty then, it waits in LISTEN while the AGC runs,
and a gain step ends the wait (section 7.3). The timeout ends the wait as
well. The job then ends with ``JOB_TIMEOUT`` and the kept detection is
dropped without an event of its own, and its DC estimates are discarded as
for a failed search (section 7.6.2). Take a window ``[W, W + 2048)``, a
false alarm with T0 at W + 1990 whose search fails at W + 2939, after the
timeout time, and a kept detection with T0 at W + 2030. With a search mask
that is not empty in the first LISTEN cycle after the failure, the kept
detection is searched and its burst can be received. With an empty mask
and no detection pending, the job times out in that cycle and the burst is
lost. When a gain step makes the mask non-empty in the very cycle in which
the timeout would fire, the search is started and the job does not time
out.

Clearing ``ARM`` stops jobs from being taken from the queue. The job in
acquisition and every burst on the receive side complete normally.

3.4 Receive side
----------------

The receive side reads the training symbol and ``NSYM`` data symbols of the
burst from the capture buffer, estimates the integer carrier offset and the
channel, and sends ``NSYM x 825 x B`` LLRs, where ``B`` is 2, 4, 6 or 8 for
QPSK, 16QAM, 64QAM or 256QAM. The count is exact in every case, including
lost symbols (section 6).

The ``SYNC_*`` registers of a burst are published together, in one cycle,
when its integer-offset search is complete, and ``SYNC_DONE`` is set then.
The first LLR of a burst leaves the block no later than 15,360 cycles
(three symbol periods) after the cycle of T0's strobe, for every integer
offset in -512..511, provided that ``m_axis_tready_i`` is held high and
the bursts before it leave the receive side free in time, as set out
below. A burst read alone gives its first LLR 13,035 cycles after T0 at
``IFO_RANGE = 512`` and 12,787 at ``IFO_RANGE = 16``, with ``HOLDOFF =
32`` and ``SEARCH_WIN = 64`` (``latency_p511``, ``second_burst_n1``). Each
sample of hold-off adds 4 cycles, and so does each sample of the search's
wait for its DC. With ``AGC_CFG.DC_SCALED`` set, the search of a burst
waits ``W`` cycles for its DC estimate to be scaled (section 7.6) and for
the DC of its gain periods (architecture specification, section 9.17.3).
With ``K`` steps in its gain log (its ``SYNC_GAIN.STEPS``), ``W`` is ``K +
2`` when the estimate is taken as it is and ``K + 3`` when it is scaled,
and with an empty log 0 and 2 respectively. ``W`` is therefore at most 24,
and it is 0 with the bit clear. The wait is ``w = ceil(W / 4)`` samples.

The receive side starts reading a burst 3,753 + 4 (H + w - 32) cycles
after its T0 when it is free by then, where ``H`` is the ``HOLDOFF`` of the
burst's own job. The last data symbol of a burst needs one more block of
4,096 cycles behind it in the FFT before its LLRs can leave, and for a
one-symbol burst this holds for the first LLR as well. That block is the
next burst's training symbol or a flush block. After the last data symbol
of a burst has been read, the receive side takes in every cycle the first
of the steps below whose condition holds.

.. list-table::
   :header-rows: 1
   :widths: 62 38

   * - Condition
     - Next block
   * - The next burst has been acquired
     - Its training symbol, at once
   * - The burst has two or more data symbols, and a search is running
     - None, wait
   * - The burst has one data symbol, a search is running, and the
       searched T0 lies no more than ``2,639 - H - w`` samples after the T0
       of this burst, with ``H`` and ``w`` of the searched detection
     - None, wait
   * - Otherwise
     - Flush block

The receive side waits for any running search, because it cannot tell a
burst from a false alarm. When the search fails, or restarts on a stronger
peak that the wait no longer covers, the flush block is sent in that cycle.
The time from the end of the last data symbol to the start of the flush
block is called ``F``. It is 0 when no search runs then, at most 4,096
cycles after a burst of two or more data symbols, and ends by sample T0 +
3,557 of a one-symbol burst. A search answers within its bound of 3,650
cycles, so ``F`` is also at most 3,650 cycles from the start of the search
that was waited for. The receive side is free 4,116 cycles after the flush
block starts, and a burst acquired meanwhile is read then.

A one-symbol burst that waits gets its own first LLR within the bound,
because the wait ends by sample T0 + 3,557 of that burst, and the next
burst is read as if it were alone. With ``HOLDOFF = 32`` and no wait for
the DC, a one-symbol burst waits for a burst whose cyclic prefix starts up
to 47 samples after its end. For a pair right after each other the two
first LLRs come 14,828 and 12,787 cycles after their T0 at ``IFO_RANGE =
16`` (``pair_n1_r16``) and 15,076 and 13,035 cycles at ``IFO_RANGE = 512``
(``pair_n1_r512``, ``second_burst_n1_worst``).

The delay ``D`` of a burst is the time by which its reading starts later
than it would alone, and its first LLR is later by the same time. It is
set by the burst before it, whose own delay is ``D'``, whose hold-off is
``H'`` and whose DC wait is ``w'``, with ``g`` the samples between the end
of that burst and the start of this burst's cyclic prefix. Every term uses
the ``HOLDOFF`` of its own burst's job. The table below gives ``D`` in
cycles.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Burst before
     - ``D``
   * - Two or more data symbols, followed by this burst's training symbol
     - At most 64 when the burst before meets the bound
   * - Two or more data symbols, followed by a flush block
     - Below ``4,078 - S``, about 510 at ``SEARCH_WIN = 64``
   * - One data symbol, followed by this burst's training symbol
     - ``max(0, D' - 2,048 - 4 g + 4 (H' + w' - H - w))``
   * - One data symbol, followed by a flush block
     - ``max(0, D' + 2,068 - 4 g + 4 (H' + w' - H - w) + F)``

``S`` is the time from this burst's search request to its result (3,572
cycles at ``SEARCH_WIN = 64``). A flush block is sent only while the next
burst has not been handed over, and behind a burst of two or more data
symbols only when no search runs, so this burst's search starts no earlier
than the flush block. For the same reason ``D`` stays below 4,116 cycles in
every row, whatever ``F`` and ``D'`` are.

The bound holds for a burst when

.. code-block:: text

   13,035 + 4 (H + w - 32) + D  <=  15,360

at ``IFO_RANGE = 512``, and with 12,787 in place of 13,035 at
``IFO_RANGE = 16``. The phase of the capture buffer's read slots moves
each of these figures by up to about 8 cycles per burst.

A burst therefore meets the bound when the burst before it meets it and
has two or more data symbols, or has one data symbol and either waited for
it or ended so early that the flush row gives 0 (517 samples or more
before its cyclic prefix at equal ``H + w`` and ``F = 0``). Behind a
one-symbol burst that sent a flush block and was not late itself it meets
the bound at ``IFO_RANGE = 512`` when

.. code-block:: text

   H' + w' + F / 4  <=  96 + g

which for ``g = 0`` gives 15,359 cycles at ``HOLDOFF = 96``, 15,363 at 97
and 15,487 at 128, a value accepted only with ``BACKOFF = 0``
(``limit_pair_n1_holdoff``, ``eps = 511.2``). In probes
outside the make targets on the RTL of release 1.1, whose wait was ``K +
2`` for a scaled estimate as well (``pair_n1_holdoff96`` with ``DC_SCALED``
set and
the AGC stepping in the first burst's cyclic prefix), logs of 1 and 2 steps
gave 15,363 cycles and logs of 3 and 4 steps 15,367, and a step in the
second burst's log as well left 15,363.

The delays add over one-symbol bursts in a row that each send a flush block.
Behind two of them, with gaps ``g1`` and ``g2`` each too long for a wait and
below 517 samples, the bound is missed when ``g1 + g2 < 421 + H1 + w1 +
(F1 + F2) / 4`` at ``IFO_RANGE = 512``, with ``H1`` and ``w1`` the
hold-off and DC wait of the first and ``F1`` and ``F2`` the waits before
the two flush blocks, and with 359 in place of 421 at ``IFO_RANGE = 16``.
A one-symbol burst, a second one a cyclic prefix later and a burst right
behind the second meet
the bound (12,781, 14,835 and 12,778 cycles in ``latency_chain_gap256``,
``IFO_RANGE = 16``). Three one-symbol bursts a cyclic prefix apart leave the
fourth burst about 3,130 cycles late, and its first LLR comes 15,916 cycles
after its T0 (``latency_chain_four``). No order of whole FFT blocks meets
the bound for such a run, because a one-symbol burst that waits for a burst
256 samples behind it gets its own first LLR about 15,860 cycles after its
T0 at ``IFO_RANGE = 16`` by the schedule above. A run of one-symbol bursts
right after each other at ``HOLDOFF`` above 79 alternates between flush
blocks and bursts already acquired, and its delay grows by about 20 cycles
per pair of bursts until the bound is missed.

In probes outside the make targets on the current RTL (``HOLDOFF = 32``,
``IFO_RANGE = 512`` and ``eps = 511.2`` unless given), a one-symbol burst
waited for a cyclic prefix 47 samples after its end and sent a flush block
at 48, with first LLRs of 15,268 and 14,911 cycles for the burst that
waited and the burst behind the flush block. Gaps of 100 and 100 samples
gave the third burst 16,363 cycles, and the fourth of four one-symbol
bursts right after each other took 15,360 cycles at ``HOLDOFF = 90``.

A burst whose detection is kept behind a stronger false alarm (section
3.3) is searched only after that search fails, and its reading and first
LLR are late by the same time. At ``HOLDOFF = 32`` the false alarm is
searched from its T0 + 36 and the kept T0 lies at least 33 samples after
it, so the burst is read up to 3,428 cycles late, and its first LLR comes up
to about 16,460 cycles after T0 at ``IFO_RANGE = 512`` and 16,215 at
``IFO_RANGE = 16``. When that false alarm was itself searched after an
earlier one, the burst still waits at most one search from its own
detection, 890 samples or 3,560 cycles, and its first LLR comes by about
16,600 cycles (1,019 cycles past the bound in ``limit_kept_chain``).

The training symbol must be read before the capture buffer overwrites it,
which requires its reading to start by ``8,448 - 4 BACKOFF`` cycles after
T0 (architecture specification, section 4.2). By the search bound, with
``D`` below 4,116 cycles, ``w`` up to 6 and 8 cycles of slot phase, the
reading starts by ``7,827 + 4 (H + w)`` cycles. A job whose shadow copy has
``HOLDOFF + BACKOFF`` above 128 is therefore retired at PREROLL with
``BAD_JOB`` (section 4.3), and every accepted job keeps at least 85 cycles
of margin. A burst searched late behind a false alarm is the exception. Its
reading starts later by the time it waited, and when the burst before it
has one data symbol, was itself read about 2,600 cycles or more late and
sends its flush block while this burst is searched, its training symbol can
be overwritten before it is read. It is then lost (section 6). This
follows from the schedule and has no case.

The FFT windows of a burst are placed at ``timing_index + 1280 m -
BACKOFF`` for data symbol ``m`` and are not moved during the burst. With a
sampling clock fast by ``delta`` against the transmitter's, symbol ``m``
starts ``1280 m delta`` samples early, and once this passes ``BACKOFF`` the
window takes in the next cyclic prefix. Bursts longer than ``BACKOFF / (1280
delta)`` symbols are therefore decoded worse towards their end. At +40 ppm a
QPSK burst of 200 symbols fell from about -28 dB to -21.0 dB of EVM over its
last ten symbols, while one of 100 symbols ended at -28.1 dB
(``limit_sampling_drift``).

The channel estimate follows a path that arrives ``d`` samples after the
acquired timing (``d`` negative for a path before it) only within a limited
reach. The smoothing of the outer bins passes the path with a gain of
``(1 + cos(2 pi (BACKOFF + d) / 1024)) / 2``, and the inner region (``|f|
< 72``) is interpolated for ``d`` from -4 to 20 (architecture
specification, sections 9.12.5 and 9.12.6). The EVM figures of section 3.5
hold while every strong path lies within that range of ``d`` and has
``BACKOFF + d`` of at most 24. The four-antenna multipath model, whose path
power falls by a factor of e every 4 samples, and flat channels meet this
at the reset ``BACKOFF`` of 8. On a flat channel at 30 dB SNR a 256QAM burst
was within 0.3 dB of the float model at ``BACKOFF`` 24, and decoded at
-31.81 dB against -32.37 dB for the float model at 32 and at -16.02 dB
against -32.38 dB at 128 (``make case-backoff_24_flat``,
``case-limit_backoff_32`` and ``case-limit_backoff_128``). A strong path
outside the reach leaves an error in the estimate of the bins it misses,
and a path more than ``BACKOFF`` samples before the acquired timing or more
than ``256 - BACKOFF`` after it also brings a neighbouring symbol into the
window. The timing metric of a channel with several strong paths peaks
between them, so ``BACKOFF`` must cover the lag of that peak behind the
first path, and the inner region follows the first path only while that
lag is at most 4 samples.

3.5 Acquisition limits
----------------------

The block acquires carrier offsets ``eps = eps_int + eps_applied`` with
``eps_int`` in ``-IFO_RANGE..min(IFO_RANGE, 511)`` subcarrier spacings. The
fractional estimate ``eps_frac`` of the training symbol lies in [-0.5, 0.5),
and a fractional part just past 0.5 is reported as its negative complement
plus an integer step (``eps = 0.7`` gives ``eps_frac = -0.3`` and ``eps_int
= 1``). Offsets of +512 and -512 are the same cyclic shift and are reported
as -512.

``eps_applied`` is ``eps_frac`` refined by the cyclic prefix of the
training symbol. The listen detector keeps, with every detection, its
correlation Gamma of the listen antenna at T0, the sum of ``y[t]
conj(y[t - 1024])`` over the 256 samples ending at T0. Here ``y`` is the
raw sample of the listen antenna in use with its DC estimate removed and
the antenna's ``IQ_CORRa`` correction applied as in section 7.2 (``im1``),
and ``y[t - 1024]`` is brought to the gain of ``y[t]`` by the gain steps
between them. The architecture specification (section 9.4.2) gives the
arithmetic. A cyclic prefix and its copy pass the same channel, so the
angle of Gamma is free of the multipath bias of ``eps_frac``, and the
correction keeps the image of an I/Q imbalance out of that angle. With
``theta_cp`` that angle in 2^-16 turns (0 for a zero Gamma), formed by the
CORDIC of ``eps_frac`` (architecture specification, section 9.5.11), and
every value in 2^-16 spacings, the fine engine forms:

.. code-block:: text

   d           = (theta_cp - eps_frac) mod 2^16, signed 16 bits
   eps_applied = eps_frac + ((d x CP_WEIGHT + 8) >> 4)   (arithmetic shift)

The NCO derotates the training symbol and every data symbol by
``eps_applied``, and the integer-offset search works on the spectrum so
derotated, so ``EPS_INT`` completes ``EPS_APPLIED``. ``EPS_APPLIED`` is not
wrapped into [-0.5, 0.5). It can reach about 0.75 spacings in magnitude,
and ``EPS_INT + EPS_APPLIED`` is then still the offset, where a wrapped
field would disagree with ``EPS_INT`` by one. ``EPS_INT + EPS_FRAC``
differs from that total by the refinement alone, at most ``CP_LIMIT``
x 2^-10 spacings. ``EPS_FRAC`` keeps the estimate of the training symbol,
on which the acquisition targets are measured.

The cyclic-prefix estimate is not used, and ``EPS_APPLIED`` equals
``EPS_FRAC`` with ``CP_USED`` clear, in each of these cases:

* ``CP_WEIGHT`` is 0.
* The listen antenna in use is not in the burst mask (dead, saturated or
  outside ``ANT_MASK``).
* A raw part of the listen antenna was at -2048 or +2047 in a current or
  delayed sample of the 256 pairs in Gamma. A current sample so close to
  full scale that it saturates the detector's 16-bit input once its DC
  estimate is removed counts as clipped as well.
* Gamma is zero.
* ``|d|`` exceeds ``CP_LIMIT x 64``, where ``d = -32768`` counts as 32,768.

The integer offset maximizes, over the shifts ``s`` of the search range,

.. code-block:: text

   Q(s) = 8 Lambda(s) - W Z(s)
   Lambda(s) = sum k = 72..440 of L[(k + s + 512) mod 1024] - L[(k + s) mod 1024]
   Z(s)      = sum f in {-71..-1, +1..+71} of Lz[(f + s) mod 1024]
   Lz[0]     = min(L[1], L[1023]),  Lz[b] = L[b] for b = 1..1023

where ``L[b]`` is the log energy of FFT bin ``b`` of the training symbol
over the burst's antennas (architecture specification, section 9.11) and
``W`` is ``ACQ_TUNE.IFO_CHARGE``. ``Z`` charges each shift for energy on
the subcarriers that the training symbol leaves empty inside the used band,
so a shift that is one bin off pays for the strong training bin it moves
onto an empty place. The receiver's own DC bin (FFT bin 0) enters ``Z``
only through the smaller of its two neighbours, because residual DC would
otherwise favour ``s = 0``. Every shift keeps 142 terms, since ``Z`` is an
absolute sum and a shift with one term fewer would gain ``W`` times the
noise level. ``Lambda`` uses ``L`` unchanged. On equal ``Q``
the shift of smaller magnitude wins, and of two with equal magnitude the
negative one. ``W = 0`` gives the ratio metric of the training-sequence
reference exactly.

``EPS_FRAC`` comes from the training symbol alone, and in the
four-antenna multipath model at 30 dB SNR it errs by about 0.014
subcarrier spacings rms, because the channel breaks the symmetry it relies
on. ``EPS_APPLIED`` takes the cyclic-prefix estimate, which the channel
does not bias, and the estimator's running phase and the loop remove what
is left (architecture specification, sections 9.12 and 9.13). Over 20
bursts of 256QAM at 30 dB in that model with sampling offsets up to
20 ppm, the median EVM is -31.7 dB at six data symbols and at 24, within
1 dB of the genie chain (``make test``, ``test-evm-stats``). Flat channels
reach -32.3 dB (``make case-evm_256qam_30db``).

These figures hold at the reset ``TRACK_CFG`` (``CP_WEIGHT`` 16,
``CP_LIMIT`` 80, ``RUN_LEAK`` 2, ``PRED_WEIGHT`` 0) and within the reach
of the channel estimate (section 3.4). A lower ``CP_WEIGHT`` leaves part of
the multipath bias of ``EPS_FRAC`` to the running phase and the loop, and
``RUN_LEAK`` 0 turns the running phase off. The table below gives their
cost for one 256QAM burst of six data symbols in the multipath model at
30 dB SNR and a sampling offset of 13 ppm, where the design was within
0.1 dB of the float model in every setting.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - ``TRACK_CFG``
     - EVM (dB)
     - Make target
   * - Reset value
     - -31.89
     - ``make case-track_mp13_reset``
   * - ``CP_WEIGHT`` 0
     - -29.73
     - ``make case-track_mp13_w0``
   * - ``RUN_LEAK`` 0
     - -23.53
     - ``make case-track_mp13_run_leak0``
   * - ``CP_WEIGHT`` 0 and ``RUN_LEAK`` 0
     - -17.68
     - ``make case-track_mp13_w0_run_leak0``

In flat channels ``RUN_LEAK`` 0 gained 0.24 dB on average over four bursts
(``make case-dc_carry_over`` and ``case-track_run_leak0_flat``). The
verification specification (section 5.13) gives the float model's EVM for
other settings of the loop, the prediction weight and ``CP_LIMIT``.

3.6 Acceptance and antenna exclusion
------------------------------------

For every candidate ``d`` the fine engine forms ``num(d) = sum_a
|P1_a(d)|^2`` and ``den(d) = sum_a R_a(d)^2`` over the search mask, so
``M(d) = num(d) / den(d)``. The search mask is ``ANT_MASK`` less every
antenna whose last front-end block power at the current gain word was at
least 176 (2^-3 units of log2) when the search began. A block counts when
all of its samples were taken after the last gain step had reached the
antenna and settled (section 7). Only the listen antenna's lane measures
during LISTEN, but after every gain step each other antenna of
``ANT_MASK`` measures one block, from the first sample after the settle
blanking. The block judged is therefore the last one of PREROLL when the
gain has not changed since, and otherwise the block after the last step.
An antenna with no block at the current gain stays in the search mask.
This is the case when the search begins less than ``LATENCY + SETTLE +
64`` samples after the gain word changed, and after every step in
LISTEN when ``SETTLE`` is above 176, because such a block would outlast
the 256 samples in which the DC estimators run. An antenna stuck at full
scale reads at least 176 at any gain and is left out of the search, except
in these two cases, where only the saturation tests below remove it from
the burst. The winner ``d^`` passes when ``M(d^) >=
FINE_CFG.THRESH`` and when its metric stands out from the window:

.. code-block:: text

   4 num(d^) x sum_d den(d)  >=  CONTRAST x den(d^) x sum_d num(d)

with both sums over the ``SEARCH_WIN`` candidates. A tone or any other
stationary signal gives nearly the same ``M`` at every candidate, so both
sides are nearly equal and the default of 2.0 rejects it. ``CONTRAST = 0``
turns the test off. Because the sums include the winner, the ratio that
the test compares with ``CONTRAST / 4`` is at most ``sum_d den(d) /
den(d^)``, which is close to ``SEARCH_WIN`` when ``den`` varies little over
the window, as it does for a burst. A setting with ``CONTRAST / 4`` at or
above ``SEARCH_WIN`` would therefore reject nearly every burst and pass
only a winner whose ``den`` lies well below the window's mean (with
``SEARCH_WIN = 2`` and ``CONTRAST = 8``, ``num`` of 1,000 and 2 and
``den`` of 100 and 103 pass, 812,000 against 801,600). No useful setting
lies there, so a job whose shadow copy has ``CONTRAST >= 4 SEARCH_WIN`` is
refused at PREROLL (section 4.3) rather than run with a test that decides
on the spread of ``den``. A small window passes only bursts whose other
candidates are weak, so firmware should set ``CONTRAST = 0`` for
``SEARCH_WIN`` below 8. The architecture specification (section 9.5) gives
the precision of the comparison.

The burst's antenna mask is decided at the winner, from the clips among
the samples ``d^ - BACKOFF .. d^ + 1023`` of the training symbol's FFT
window and span (``d^ + 1 .. d^ + 1023``), and from the correlations at the
winner. A sample is
clipped when its real or its imaginary raw part is at -2048 or +2047, and
it counts once when both are. The samples of the span taken at the gain the
burst is received with are those at or after the first sample at the new
gain of the burst's last gain step (section 7), and all 1,023 when the
burst has no gain step. The others were taken in earlier gain periods
(section 7.2). An antenna of the search mask is saturated when any of
three tests holds. The first is a rate test on the samples at the final gain.
With ``n`` the number of these samples and ``clips`` the number of them
that clipped, it holds when

.. code-block:: text

   clips x 1023  >  FINE_CFG.SAT_LIMIT x max(n, 128)

``SAT_LIMIT`` is therefore a limit on clips per 1,023 samples at the final
gain, and with no step in the span the test is ``clips > SAT_LIMIT``. An
antenna that clips only while the burst is present is caught. A step late
in the training symbol leaves few samples, and an antenna that clips often
among them is still excluded, while the floor of 128 keeps two or fewer
clips (at ``SAT_LIMIT = 16``) from excluding it. A step after ``d^ + 1023``
leaves no sample, and the rate test then never holds.

The second test holds when more than 48 samples among ``d^ - BACKOFF ..
d^ + 1023`` that were taken before the first sample at the final gain
clipped, with ``BACKOFF`` the field of ``RX_TUNE`` in the shadow copy of the
job. The samples ``d^ - BACKOFF .. d^`` are those that the FFT window of the
training symbol takes in ahead of the span (section 3.4), and each of them
is placed before or at the final gain by the same rule as a sample of the
span. There are no early samples when the burst has no step or its last
step falls at or before ``d^ - BACKOFF``, and all of them are early when
the step falls after ``d^ + 1023``. The limit is fixed, with no register
field and no floor.

The third test holds when more than 8 samples among ``d^ - BACKOFF .. d^ +
1023`` that lie before the overdrive boundary clipped. The boundary is the
index ``i_j`` of the newest step of the burst's gain log (section 7.2) whose preceding period lay more
than ``H`` dB above the final gain, that is the newest ``j`` with
``D_(j-1) < -H``, where

.. code-block:: text

   H  =  floor((3 x (176 - TARGET) + 4) / 8)          dB

and ``TARGET`` is the field of ``AGC_CFG`` in the shadow copy of the job.
``H`` is the distance from ``TARGET`` to a block power of 176 in whole dB,
12 dB at the reset value of 144. A sample ``t`` lies before the
boundary when ``(t - i_j) mod 2^32 >= 2^31``. Every clip before the
boundary counts, those of milder periods before it included. A burst whose
log has no such step has no boundary, and the test never holds. Because
``D`` lies in -32..31, no step qualifies when ``TARGET`` is 92 or lower.
For a ``TARGET`` of 178 or more ``H`` is negative, so that periods less
than ``-H`` dB below the final gain also qualify. The limit of 8 is
fixed, with no register field.

Clipped samples in the training symbol keep little of their energy, and a
training symbol so weakened can mislead the integer-offset search
(architecture specification, section 9.5.5). Samples taken at more than
``H`` dB above the final gain clip on most of their peaks, and a few of
them already bend the symbol's 4:1 amplitude structure, while clips of a
period nearer the final gain do little harm until they are many. A burst
far above the listening level clips on nearly every sample until its
attack step, so every antenna that clipped is saturated when that step
reaches the antennas more than ``8 - BACKOFF`` samples after ``d^``, which
at the reset ``BACKOFF`` of 8 is any step after ``d^``. When every antenna of the
search mask clipped, the burst mask is then empty, which raises
``ALL_EXCLUDED`` and ``ERROR`` (section 4.5), and the detection is a false
alarm (section 3.3). Clips before ``d^ - BACKOFF`` count in none of the
tests, so an antenna whose cyclic prefix clipped before its FFT window
stays in the burst mask.

An antenna is dead when ``R_a x 2^DEAD_SHIFT`` is below the largest ``R``
of the search-mask antennas that are not saturated. The burst mask is the
search mask less the dead and saturated antennas. Two further tests apply
when at least one antenna of the search mask is saturated, and the first of
them also when an antenna of ``ANT_MASK`` is not in the search mask. Each
empties the burst mask, so the burst raises ``ALL_EXCLUDED`` (section 4.5):

* The burst mask holds exactly one antenna.
* The metric of the winner over the burst mask alone falls below 3/4, that
  is

  .. code-block:: text

     4 x sum_b |P1_a(d^)|^2  <  3 x sum_b R_a(d^)^2

  with both sums over the antennas of the burst mask. Equality passes.

The limit of 3/4 is fixed, with no register field. Clipped samples keep
little of their energy, and a training symbol so weakened can mislead the
integer-offset search. The saturated antennas, which stay the strongest
even when clipped, also set ``d^``, and at that timing the correlations of
the other antennas need not hold their own channel's peak,
which leaves their fractional and integer offsets wrong. A burst left on
one antenna, or on antennas whose own metric at ``d^`` is weak, is
therefore rejected rather than received with another bin's data. The
metric of the burst mask depends on the channel and on the SNR of its
antennas. On a flat channel it is about ``(rho / (1 + rho))^2`` at an SNR
``rho`` per antenna, so a burst with a saturated antenna is rejected below
about 8 dB of SNR on the others. In multipath the metric is lower, and most
strong multipath bursts with a saturated antenna are rejected (architecture
specification, section 9.5.5). No test acts on a search in which no
antenna of the search mask is saturated and every antenna of ``ANT_MASK``
is in it. The architecture specification (section 9.5.5) gives the rates
measured with these tests.

A burst whose mask is smaller than ``ANT_MASK`` counts in
``CNT_EXCLUDED``, and the fractional offset, the integer-offset search, the
channel estimate and the combiner use the burst mask only. A saturated
antenna is thus left out of the fractional offset even when it is still in
the search mask, because clipping each component separately bends the
phase of its correlations.

4 Registers
===========

4.1 Map
-------

All registers are 32 bits wide at word addresses. The register map is given
below. Access types: RW read and write, RO read only, W1C read, write one to
clear.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Offset
     - Name
     - Access
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x5043_4E01
   * - 0x004
     - ``RX_CTRL``
     - RW
     - Arm and counter clear
   * - 0x008
     - ``RX_CFG``
     - RW
     - Antennas, search window, integer-offset range
   * - 0x00C
     - ``JOB_START``
     - RW
     - ``window_start`` of the next job
   * - 0x010
     - ``RX_JOB``
     - RW
     - Window length, MCS, symbol count. A write pushes a job
   * - 0x014
     - ``QUEUE_STATUS``
     - RO
     - Queue and context state
   * - 0x018
     - ``IRQ_STATUS``
     - W1C
     - Interrupt events
   * - 0x01C
     - ``IRQ_ENABLE``
     - RW
     - Interrupt enables
   * - 0x020
     - ``ERR_STATUS``
     - W1C
     - Error events
   * - 0x024
     - ``SAMPLE_COUNT``
     - RO
     - Sample count
   * - 0x028
     - ``GAIN_STATUS``
     - RO
     - Current gain word and last gain step
   * - 0x02C
     - ``STEP_INDEX``
     - RO
     - Sample index of the last gain step
   * - 0x030
     - ``JOB_DONE_INFO``
     - RO
     - Tag and lost flag of the last completed job
   * - 0x040
     - ``SYNC_TIMING``
     - RO
     - Timing index. A read consumes the status and takes a snapshot
   * - 0x044
     - ``SYNC_FREQ``
     - RO
     - Offsets and tag (snapshot)
   * - 0x048
     - ``SYNC_METRIC``
     - RO
     - Metric peak, burst antenna mask and first LLR subcarrier (snapshot)
   * - 0x04C
     - ``SYNC_POWER01``
     - RO
     - Training power of antennas 0 and 1 (snapshot)
   * - 0x050
     - ``SYNC_POWER23``
     - RO
     - Training power of antennas 2 and 3 (snapshot)
   * - 0x054
     - ``SYNC_APPLIED``
     - RO
     - Applied fractional offset, cyclic-prefix use and tag (snapshot)
   * - 0x05C
     - ``SYNC_GAIN``
     - RO
     - Gain steps in the burst's gain log (snapshot)
   * - 0x080
     - ``LISTEN_CFG``
     - RW
     - Listen threshold and hold-off
   * - 0x084
     - ``FINE_CFG``
     - RW
     - Fine metric threshold and antenna exclusion
   * - 0x088
     - ``AGC_CFG``
     - RW
     - AGC enable, initial gain, target and step
   * - 0x08C
     - ``AGC_LIMITS``
     - RW
     - Gain limits, settle time and RFIC latency
   * - 0x090
     - ``FAULT_CFG``
     - RW
     - Listen-antenna fault limits
   * - 0x094
     - ``RX_TUNE``
     - RW
     - Window backoff, loop gains, LLR scale
   * - 0x098
     - ``ACQ_TUNE``
     - RW
     - Peak contrast and integer-offset charge weight
   * - 0x09C
     - ``TRACK_CFG``
     - RW
     - Cyclic-prefix weight and limit, running-phase leak and prediction
       weight
   * - 0x0A0 + 4a
     - ``IQ_CORR0`` .. ``IQ_CORR3``
     - RW
     - I/Q imbalance correction of antenna ``a``
   * - 0x0C0
     - ``CNT_FALSE_ALARM``
     - RO
     - Searches that ended as false alarms
   * - 0x0C4
     - ``CNT_JOB_DONE``
     - RO
     - Completed jobs
   * - 0x0C8
     - ``CNT_TIMEOUT``
     - RO
     - Jobs retired with ``JOB_TIMEOUT``
   * - 0x0CC
     - ``CNT_LOST_SYMBOL``
     - RO
     - Symbols lost to capture overrun
   * - 0x0D0
     - ``CNT_FFT_SAT``
     - RO
     - Symbols with FFT output saturation
   * - 0x0D4
     - ``CNT_EXCLUDED``
     - RO
     - Accepted bursts with at least one antenna excluded

Counters are 32 bits, saturate at 0xFFFF_FFFF and are cleared by
``RX_CTRL.CNT_CLEAR``.

4.2 Fields
----------

The fields of every register are listed below with their reset values.
Fields not listed read as zero and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 18 10 20 10 42

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``RX_CTRL``
     - 0
     - ``ARM``
     - 0
     - Jobs are taken from the queue while set
   * - ``RX_CTRL``
     - 1
     - ``CNT_CLEAR``
     - 0
     - Writing 1 clears every counter. Reads as 0
   * - ``RX_CFG``
     - 3:0
     - ``ANT_MASK``
     - 0xF
     - Antennas used by the search
   * - ``RX_CFG``
     - 5:4
     - ``LISTEN_ANT``
     - 0
     - Antenna of the listen detector
   * - ``RX_CFG``
     - 6
     - ``FAILOVER``
     - 0
     - Move listening to the next antenna in ``ANT_MASK`` on a listen fault
   * - ``RX_CFG``
     - 14:8
     - ``SEARCH_WIN``
     - 64
     - Candidates of the fine search, 2..64, even
   * - ``RX_CFG``
     - 25:16
     - ``IFO_RANGE``
     - 16
     - Integer-offset search range, 0..512
   * - ``JOB_START``
     - 31:0
     - ``WINDOW_START``
     - 0
     - First sample of the next pushed job's window
   * - ``RX_JOB``
     - 15:0
     - ``WINDOW_LEN``
     - 0
     - Window length in samples, 1..65535
   * - ``RX_JOB``
     - 17:16
     - ``MCS``
     - 0
     - 0 QPSK, 1 16QAM, 2 64QAM, 3 256QAM
   * - ``RX_JOB``
     - 27:18
     - ``NSYM``
     - 0
     - Data symbols of the burst, 1..1023
   * - ``QUEUE_STATUS``
     - 3:0
     - ``COUNT``
     - 0
     - Jobs waiting in the queue, 0..8
   * - ``QUEUE_STATUS``
     - 6:4
     - ``NEXT_TAG``
     - 0
     - Tag of the next accepted push
   * - ``QUEUE_STATUS``
     - 10:8
     - ``ACQ_STATE``
     - 0
     - 0 IDLE, 1 PREROLL, 2 LISTEN, 3 SEARCH, 4 HANDOVER
   * - ``QUEUE_STATUS``
     - 13:12
     - ``RX_STATE``
     - 0
     - 0 IDLE, 1 RECEIVE, 2 FLUSH. RECEIVE while the windows of a burst
       are read, FLUSH from the end of its last window until the next
       burst is taken or a flush block has been read into the FFT (section
       3.4), and IDLE otherwise, also after the last LLR has left
   * - ``QUEUE_STATUS``
     - 18:16
     - ``ACQ_TAG``
     - 0
     - Tag of the job in acquisition
   * - ``QUEUE_STATUS``
     - 22:20
     - ``RX_TAG``
     - 0
     - Tag of the burst being read from the capture buffer
   * - ``QUEUE_STATUS``
     - 25:24
     - ``LISTEN_ANT``
     - 0
     - Antenna listening now, after any failover
   * - ``QUEUE_STATUS``
     - 28
     - ``SYNC_PENDING``
     - 0
     - A published status has not been consumed
   * - ``IRQ_STATUS``
     - 0
     - ``SYNC_DONE``
     - 0
     - A burst's status was published
   * - ``IRQ_STATUS``
     - 1
     - ``JOB_DONE``
     - 0
     - The last beat of a job was transferred
   * - ``IRQ_STATUS``
     - 2
     - ``JOB_TIMEOUT``
     - 0
     - A job was retired without a burst
   * - ``IRQ_STATUS``
     - 3
     - ``LISTEN_ANT_FAULT``
     - 0
     - The listen antenna was declared dead or saturated
   * - ``IRQ_STATUS``
     - 4
     - ``ERROR``
     - 0
     - An ``ERR_STATUS`` bit was set by an event
   * - ``IRQ_ENABLE``
     - 4:0
     - as ``IRQ_STATUS``
     - 0
     - ``irq_o`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``
   * - ``ERR_STATUS``
     - 0
     - ``QUEUE_FULL``
     - 0
     - A push was dropped because eight jobs were queued
   * - ``ERR_STATUS``
     - 1
     - ``BAD_JOB``
     - 0
     - A job was dropped for a zero or out-of-range field
   * - ``ERR_STATUS``
     - 2
     - ``OVERRUN``
     - 0
     - A symbol was lost to capture overrun
   * - ``ERR_STATUS``
     - 3
     - ``STATUS_OVERWRITTEN``
     - 0
     - A status was published over one not yet consumed
   * - ``ERR_STATUS``
     - 4
     - ``ALL_EXCLUDED``
     - 0
     - Every antenna of a detected burst was dead or saturated
   * - ``ERR_STATUS``
     - 5
     - ``FFT_SAT``
     - 0
     - An FFT output was saturated
   * - ``GAIN_STATUS``
     - 6:0
     - ``GAIN``
     - 64
     - Gain word now on ``rf_gain_o``
   * - ``GAIN_STATUS``
     - 13:8
     - ``STEP_DB``
     - 0
     - Size of the last gain step in dB, signed (new minus old)
   * - ``STEP_INDEX``
     - 31:0
     - ``STEP_INDEX``
     - 0
     - First sample taken at the gain after the last step
   * - ``JOB_DONE_INFO``
     - 2:0
     - ``TAG``
     - 0
     - Tag of the last completed job
   * - ``JOB_DONE_INFO``
     - 3
     - ``LOST``
     - 0
     - That job had at least one lost symbol
   * - ``SYNC_TIMING``
     - 31:0
     - ``TIMING_INDEX``
     - 0
     - Sample index of the first training sample after the cyclic prefix
   * - ``SYNC_FREQ``
     - 15:0
     - ``EPS_FRAC``
     - 0
     - Fractional offset of the training symbol alone, signed, 2^-16
       subcarrier spacings per LSB (section 3.5)
   * - ``SYNC_FREQ``
     - 26:16
     - ``EPS_INT``
     - 0
     - Integer offset, signed, -512..511
   * - ``SYNC_FREQ``
     - 27
     - ``EPS_INT_VALID``
     - 0
     - Clear when the training symbol was lost
   * - ``SYNC_FREQ``
     - 31:29
     - ``TAG``
     - 0
     - Job tag of the burst
   * - ``SYNC_METRIC``
     - 15:0
     - ``METRIC_PEAK``
     - 0
     - M at the chosen timing, unsigned, 2^-16 per LSB, saturated at 0xFFFF
   * - ``SYNC_METRIC``
     - 19:16
     - ``BURST_MASK``
     - 0
     - Antennas combined for this burst
   * - ``SYNC_METRIC``
     - 29:20
     - ``START_SC``
     - 0
     - Subcarrier of the first LLR of every symbol, signed (section 5.2)
   * - ``SYNC_POWERxy``
     - 15:0, 31:16
     - ``POWERx``, ``POWERy``
     - 0
     - Training energy ``R_a`` of the antenna shifted right by 20 bits,
       saturated at 0xFFFF
   * - ``SYNC_APPLIED``
     - 17:0
     - ``EPS_APPLIED``
     - 0
     - Fractional offset applied by the NCO and the integer-offset search,
       signed, 2^-16 subcarrier spacings per LSB. The burst's offset is
       ``EPS_INT + EPS_APPLIED`` (section 3.5)
   * - ``SYNC_APPLIED``
     - 24
     - ``CP_USED``
     - 0
     - The cyclic-prefix estimate entered ``EPS_APPLIED``
   * - ``SYNC_APPLIED``
     - 31:29
     - ``TAG``
     - 0
     - Job tag of the burst
   * - ``SYNC_GAIN``
     - 4:0
     - ``STEPS``
     - 0
     - Gain steps in the burst's gain log, 0..21 (section 7.1)
   * - ``SYNC_GAIN``
     - 8
     - ``LOG_FULL``
     - 0
     - The span of the burst held more gain steps than the log, and the
       oldest were left out (section 7.3)
   * - ``SYNC_GAIN``
     - 31:29
     - ``TAG``
     - 0
     - Job tag of the burst
   * - ``LISTEN_CFG``
     - 15:0
     - ``THRESH``
     - 0x8000
     - Listen threshold on ``|Gamma| / Phi``, 2^-16 per LSB
   * - ``LISTEN_CFG``
     - 23:16
     - ``HOLDOFF``
     - 32
     - Samples a peak must stay the maximum before it is confirmed. A job
       whose shadow copy has ``HOLDOFF + BACKOFF`` above 128 is retired at
       PREROLL with ``BAD_JOB`` (section 3.4)
   * - ``FINE_CFG``
     - 15:0
     - ``THRESH``
     - 0x4000
     - Threshold on M, 2^-16 per LSB
   * - ``FINE_CFG``
     - 19:16
     - ``DEAD_SHIFT``
     - 4
     - Antenna ``a`` is dead when ``R_a * 2^DEAD_SHIFT`` is below the
       largest ``R`` of the antennas that are not saturated (section 3.6)
   * - ``FINE_CFG``
     - 29:20
     - ``SAT_LIMIT``
     - 16
     - Limit of the rate test of antenna saturation, in clipped samples
       per 1,023 samples of the training symbol taken at the final gain.
       The other two saturation tests have fixed limits (section 3.6)
   * - ``AGC_CFG``
     - 0
     - ``EN``
     - 1
     - AGC loop enable
   * - ``AGC_CFG``
     - 1
     - ``DC_SCALED``
     - 0
     - The RFIC's DC offset scales with its gain, so the DC estimate from
       before a gain step is scaled by the step (section 7)
   * - ``AGC_CFG``
     - 14:8
     - ``INIT_GAIN``
     - 64
     - Gain word loaded at the first PREROLL after reset. From reset until
       then the gain word is 64
   * - ``AGC_CFG``
     - 23:16
     - ``TARGET``
     - 144
     - Target of log2 mean power of raw samples, 2^-3 per LSB. It also
       sets ``H``, which places the overdrive boundary of the saturation
       tests (section 3.6)
   * - ``AGC_CFG``
     - 27:24
     - ``MAX_STEP``
     - 8
     - Largest gain step in dB, but for the attack step of 32 dB down
       (section 7)
   * - ``AGC_CFG``
     - 31:28
     - ``DEADBAND``
     - 2
     - No step while the error is at most this many dB
   * - ``AGC_LIMITS``
     - 6:0
     - ``MIN_GAIN``
     - 0
     - Lowest gain word
   * - ``AGC_LIMITS``
     - 14:8
     - ``MAX_GAIN``
     - 127
     - Highest gain word
   * - ``AGC_LIMITS``
     - 23:16
     - ``SETTLE``
     - 16
     - Samples ignored after a step has taken effect
   * - ``AGC_LIMITS``
     - 27:24
     - ``LATENCY``
     - 4
     - Samples from a gain word change to its effect at the antenna
   * - ``FAULT_CFG``
     - 7:0
     - ``FLOOR``
     - 48
     - Dead when log2 mean power stays below this at maximum gain,
       2^-3 per LSB
   * - ``FAULT_CFG``
     - 15:8
     - ``CLIP_LIMIT``
     - 32
     - Saturated when a 64-sample block has more clipped samples than this
       at minimum gain
   * - ``RX_TUNE``
     - 7:0
     - ``BACKOFF``
     - 8
     - Samples by which every FFT window starts before the estimated start.
       It must cover the lag of the acquired timing behind the first strong
       path, and the EVM figures hold while it plus the delay of every
       strong path behind that timing is at most 24 (section 3.4)
   * - ``RX_TUNE``
     - 11:8
     - ``KP_SHIFT``
     - 1
     - Proportional gain of the tracking loop, 2^-KP_SHIFT. Every pair of
       ``KP_SHIFT`` and ``KI_SHIFT`` is stable while symbols are measured,
       because the loop takes its innovation against the prediction that
       the pilots were turned by. Repeated runs of lost symbols can make
       some pairs diverge (architecture specification, section 9.13.3)
   * - ``RX_TUNE``
     - 15:12
     - ``KI_SHIFT``
     - 2
     - Integral gain of the tracking loop, 2^-KI_SHIFT
   * - ``RX_TUNE``
     - 23:16
     - ``LLR_SCALE``
     - 64
     - LLR scale (section 5.4)
   * - ``ACQ_TUNE``
     - 3:0
     - ``CONTRAST``
     - 8
     - Peak contrast threshold, 2^-2 per LSB. 0 turns the test off
   * - ``ACQ_TUNE``
     - 11:8
     - ``IFO_CHARGE``
     - 4
     - Weight of the zero-bin charge of the integer-offset search, 2^-3 per
       LSB. 0 gives the ratio metric of the training-sequence reference
   * - ``TRACK_CFG``
     - 4:0
     - ``CP_WEIGHT``
     - 16
     - Weight of the cyclic-prefix estimate in ``EPS_APPLIED``, 2^-4 per
       LSB, 0..16. 0 applies ``EPS_FRAC`` alone. A write that would leave
       a value above 16 is refused (section 4.4). The EVM figures hold at
       16, and section 3.5 gives the cost of 0
   * - ``TRACK_CFG``
     - 15:8
     - ``CP_LIMIT``
     - 80
     - Largest difference between the cyclic-prefix estimate and
       ``EPS_FRAC`` for which the estimate is used, 2^-10 subcarrier
       spacings per LSB
   * - ``TRACK_CFG``
     - 17:16
     - ``RUN_LEAK``
     - 2
     - Leak of the channel estimator's running phase sum, ``1 -
       2^-RUN_LEAK`` per outer pilot, with 0 turning the running phase off
       (architecture specification, section 9.12). The EVM figures hold at
       2, and section 3.5 gives the cost of 0
   * - ``TRACK_CFG``
     - 23:20
     - ``PRED_WEIGHT``
     - 0
     - Weight of the tracking loop's prediction in the channel estimator's
       running phase, in eighths of a reference pilot (architecture
       specification, section 9.12). The EVM figures hold at 0
       (section 3.5)
   * - ``IQ_CORRa``
     - 15:0
     - ``GAIN``
     - 0x4000
     - Quadrature gain correction, 2^-14 per LSB, signed, applied to every
       capture read and to the listen detector's samples (section 7.2)
   * - ``IQ_CORRa``
     - 31:16
     - ``PHASE``
     - 0
     - Quadrature phase correction, 2^-14 per LSB, signed, applied with
       ``GAIN``

4.3 Shadow copy and validity
----------------------------

``RX_CFG``, ``LISTEN_CFG``, ``FINE_CFG``, ``AGC_CFG`` (but for ``EN`` and
``INIT_GAIN``), ``AGC_LIMITS``, ``FAULT_CFG``, ``RX_TUNE``, ``ACQ_TUNE``,
``TRACK_CFG`` and ``IQ_CORRa`` are
copied into a job's shadow copy when the job enters PREROLL. The job uses
only its shadow copy, so firmware may change these registers while earlier
jobs run.

Each register is copied as it stands at PREROLL entry, and a job that has
been taken enters PREROLL whatever ``ARM`` is. Two fields written in
separate accesses can therefore reach a job apart, when its PREROLL begins
between the writes. Fields that depend on each other (``SEARCH_WIN`` and
``CONTRAST``, section 3.6) must be written before the jobs that need them
are pushed.

A push with ``WINDOW_LEN = 0`` or ``NSYM = 0`` is dropped with ``BAD_JOB``. A
job whose shadow copy has ``ANT_MASK = 0``, ``LISTEN_ANT`` outside
``ANT_MASK``, ``SEARCH_WIN`` odd, below 2 or above 64, ``IFO_RANGE`` above
512, ``CONTRAST`` at or above ``4 SEARCH_WIN`` (within the ranges of
the fields, ``SEARCH_WIN = 2`` with ``CONTRAST`` 8 or more), or ``HOLDOFF
+ BACKOFF`` above 128 is retired at PREROLL with
``BAD_JOB`` and produces no LLRs. The two fields are in different
registers, so the job is refused rather than a write, which would depend on
the order in which firmware writes them.

A job refused at PREROLL raises ``BAD_JOB`` alone and never starts its
PREROLL, so nothing that a PREROLL does happens for it. The gain word keeps
its value, and the load of ``INIT_GAIN`` waits for the first PREROLL that
does start. No DC estimator, lane, capture or listen detector is started
or cleared for it. The listen antenna in use, the record of failed
antennas and a fault hold (section 7.5) stay as they are until the next
PREROLL.

4.4 Errors and collisions
-------------------------

An access to an offset that is not in the map, and a write to a RO register,
complete with ``PSLVERR`` and have no effect. A write to ``TRACK_CFG`` whose
result, after its byte strobes, would have ``CP_WEIGHT`` above 16 is refused
whole in the same way: every field keeps its value and ``PSLVERR`` is
asserted. A read of any mapped register
is an ordinary read. Requests that meet on one register or resource resolve
as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - ``RX_JOB`` push reaching the queue while eight jobs are queued
     - A push reaches the queue in the cycle after the access phase of its
       write. It is dropped and ``QUEUE_FULL`` set when eight jobs are
       queued in that cycle, and a job leaving the queue in that cycle does
       not make room for it. A write whose access phase falls in the cycle
       in which the head job is taken (the last cycle in which ``COUNT``
       reads 8) is therefore accepted, and one a cycle earlier is dropped
   * - ``RX_JOB`` push reaching the queue in the cycle a job leaves it,
       fewer than eight queued in that cycle
     - Both happen. The pushed job goes behind every job still queued
   * - W1C write to a bit in the cycle an event sets it
     - The bit stays set
   * - Status published while the previous one is unconsumed
     - The new status replaces it and ``STATUS_OVERWRITTEN`` is set
   * - Status published between a ``SYNC_TIMING`` read and the reads of the
       other ``SYNC_*`` registers
     - The other registers return the snapshot taken by the ``SYNC_TIMING``
       read, so every field belongs to one burst. The new status waits for
       the next ``SYNC_TIMING`` read
   * - Shadowed register written in the cycle a job enters PREROLL
     - The job's shadow copy takes the old value
   * - ``ARM`` cleared while a job runs
     - The queue is frozen and the running job and received bursts complete
   * - ``ARM`` cleared in the cycle the head job would be taken
     - The job is taken and runs, because the write takes effect at the end
       of its access cycle. No further job is taken
   * - Stronger detection in the cycle the running search responds
     - The response is taken and the search is not aborted. The detection is
       kept as a weaker one would be (section 3.3)
   * - Status published in the cycle of a ``SYNC_TIMING`` read
     - The read returns the older status and the other ``SYNC_*`` registers
       return its snapshot. The new status is pending without
       ``STATUS_OVERWRITTEN`` and waits for the next ``SYNC_TIMING`` read
   * - ``CNT_CLEAR`` in the cycle a counter increments
     - The counter reads 0 afterwards

4.5 Event table
---------------

The block reacts to faults and exceptional cases as listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Case
     - Action
     - Report
   * - Push with eight jobs queued
     - Push dropped
     - ``QUEUE_FULL``, ``ERROR``
   * - Push with a zero field
     - Push dropped
     - ``BAD_JOB``, ``ERROR``
   * - Job whose shadow copy has an out-of-range field or ``HOLDOFF +
       BACKOFF`` above 128
     - Job retired at PREROLL
     - ``BAD_JOB``, ``ERROR``
   * - Window ends with no accepted burst
     - Job retired, next job taken
     - ``JOB_TIMEOUT``
   * - Window already over when the job is taken
     - Job retired at once
     - ``JOB_TIMEOUT``
   * - Fine metric below ``FINE_CFG.THRESH``, or a sample of the search
       already overwritten in the capture buffer
     - False alarm, back to LISTEN in the same window
     - ``CNT_FALSE_ALARM``
   * - Search of a burst with no DC estimate that ends before its cyclic
       prefix (section 7.6.1)
     - False alarm, back to LISTEN in the same window
     - ``CNT_FALSE_ALARM``
   * - Every antenna dead or saturated, in a search that met the fine
       threshold and the contrast test with no sample overwritten
     - Treated as a false alarm
     - ``CNT_FALSE_ALARM``, ``ALL_EXCLUDED``, ``ERROR``
   * - Detection with no antenna left in the search mask (block power at
       the current gain of every ``ANT_MASK`` antenna at least 176)
     - Treated as a false alarm at once
     - ``CNT_FALSE_ALARM``, ``ALL_EXCLUDED``, ``ERROR``
   * - Listen antenna dead or saturated (section 7)
     - AGC restored to the last good gain and held, optional failover
     - ``LISTEN_ANT_FAULT``
   * - Data symbol lost to capture overrun
     - Its LLRs are sent as zeros with the lost flag
     - ``OVERRUN``, ``ERROR``, ``CNT_LOST_SYMBOL``
   * - Training symbol lost to capture overrun
     - Every LLR of the job is sent as zero with the lost flag,
       ``EPS_INT_VALID`` clear
     - ``OVERRUN``, ``ERROR``, ``CNT_LOST_SYMBOL``
   * - FFT output saturated
     - Value saturated, processing continues
     - ``FFT_SAT``, ``ERROR``, ``CNT_FFT_SAT``
   * - Status not consumed before the next
     - Overwritten
     - ``STATUS_OVERWRITTEN``, ``ERROR``

A push with a zero field that reaches the queue while eight jobs are
queued is dropped with ``BAD_JOB`` alone, without ``QUEUE_FULL``.

A fine search reports one outcome, taken in the order of the table: a
search with a sample overwritten in the capture buffer is a false alarm
without ``ALL_EXCLUDED``, whatever its metric and masks, then a search with
no DC estimate, then a metric or contrast below its limit, and only then an
empty burst mask. A detection
kept behind a running search and taken up after that search failed waits
while no antenna is left in the search mask. It is searched once an
antenna returns, and dropped when its window times out.

5 LLR stream
============

5.1 Beats
---------

Every beat carries up to eight LLRs. Byte lane ``i`` (``tdata[8i+7:8i]``)
holds the LLR that follows those of lanes ``0..i-1``, as a 6-bit two's
complement value sign-extended to 8 bits. A positive LLR means that the bit
is more likely 0. Every symbol starts on a new beat. ``TKEEP`` is 0xFF on
every beat but the last of a symbol, where it marks the lanes in use
(lowest lanes first) and unused lanes are zero. The beat count per symbol
follows from 825 data subcarriers.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - MCS
     - LLRs per subcarrier
     - LLRs per symbol
     - Beats per symbol
     - Last ``TKEEP``
   * - QPSK
     - 2
     - 1,650
     - 207
     - 0x03
   * - 16QAM
     - 4
     - 3,300
     - 413
     - 0x0F
   * - 64QAM
     - 6
     - 4,950
     - 619
     - 0x3F
   * - 256QAM
     - 8
     - 6,600
     - 825
     - 0xFF

``TLAST`` is set on the last beat of the last data symbol of a job, and only
there. The training symbol produces no LLRs. A job that times out or is
dropped produces no beats.

5.2 Order
---------

Each symbol's LLRs follow its data subcarriers in the order below, pilots
skipped. Within a subcarrier the ``B/2`` in-phase bits come first, then the
``B/2`` quadrature bits, each axis starting with its sign bit.

The outer data subcarriers (``72 <= |f| <= 440``) go first, in the order in
which their FFT bins ``(f + eps_int) mod 1024`` leave the FFT, starting at
the first outer pilot to leave and wrapping at bin 1023. The first LLR
therefore belongs to the subcarrier ``S`` just above that pilot, and the
outer data subcarriers are sorted by

.. code-block:: text

   (f - S) mod 1024        ascending, over f = -440..-72 and +72..+440

``S`` depends on ``eps_int`` alone. It is published as
``SYNC_METRIC.START_SC`` before the first LLR of the burst and in ``TUSER``
with every beat, so a decoder can rebuild the order. The inner data
subcarriers follow, ``f = -71..-1`` and then ``f = +1..+71``, because their
channel estimate is interpolated from the symbol's own pilots.

The outer pilots are ``f = +81, +97, .., +433`` and ``f = -432, -416, ..,
-80``, so the first outer pilot leaves the FFT within its first 161 bins.
Two examples follow.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - ``eps_int``
     - ``S``
     - Outer data subcarriers in order
   * - 0
     - +82
     - +82..+440, then -440..-72, then +72..+80
   * - 511
     - -431
     - -431..-72, then +72..+440, then -440..-433

In the second example the pilot ``f = -432`` sits at bin 79, the first
outer pilot to leave, and the subcarriers ``f = -440..-433`` at bins 71..78
go last.

5.3 TUSER
---------

``TUSER`` carries the attributes of each beat.

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``TAG``
     - Job tag
   * - 3
     - ``JOB_FIRST``
     - First beat of the job
   * - 4
     - ``SYM_FIRST``
     - First beat of a symbol
   * - 5
     - ``LOST``
     - The symbol was lost; all its LLRs are zero
   * - 15:6
     - ``START_SC``
     - Subcarrier ``S`` of the burst's first LLR, signed, the same on every
       beat of the job (section 5.2). When the training symbol was lost,
       ``S`` follows the ``EPS_INT`` that the search found on the lost
       samples, which carries no meaning, and every LLR is zero

5.4 Demapping
-------------

Data subcarriers carry Gray-mapped square QAM with unit mean energy. Each
axis carries ``m = B/2`` bits ``b0..b(m-1)`` on the PAM levels
``+-1, +-3, .., +-(2^m - 1)``, scaled by ``1/sqrt(2(M-1)/3)``. With ``y``
the equalized value in PAM units, the bit metrics are given below, and bit
``bj`` is 0 on the levels where its metric ``mj`` is positive.

.. code-block:: text

   m0 = y
   mj = |m(j-1)| - 2^(m-j)      for j = 1 .. m-1

64QAM, for example, has ``m1 = |y| - 4`` and ``m2 = ||y| - 4| - 2``, so
with ``b0 = 0`` and ``b1 = 1`` bit ``b2`` is 0 on level 1 and 1 on level 3.
The LLR of bit ``bj`` is ``sat6(round(mj x W x LLR_SCALE / 32))``, where
``round`` rounds half away from zero, ``W = min(CSI / CSI_ref, 255/16)``
quantized down to 1/16, ``CSI = sum_a |H_a|^2`` of the subcarrier and
``CSI_ref`` the mean CSI over the burst's 738 trained bins. ``sat6`` limits
to -31..31.

6 Lost symbols and overrun
==========================

The capture buffer holds 4,096 sample periods. LLR backpressure first fills
the 825-beat skid buffer, then stalls the receive chain. A symbol whose
samples were overwritten before they were read is lost. Its LLRs are sent as
zeros with ``LOST`` set, so the job keeps its exact LLR count. When the
training symbol is lost, every LLR of the job is zero with ``LOST`` set and
``EPS_INT_VALID`` is clear. Every symbol whose own samples were overwritten,
the training symbol included, sets ``OVERRUN`` and counts once in
``CNT_LOST_SYMBOL``. A data symbol sent as zeros only because the training
symbol was lost does not count.

Without backpressure no symbol is lost, with one exception. A burst
searched late behind a false alarm, right after a one-symbol burst that was
itself read late, can lose its training symbol to a flush block (section
3.4).

``JOB_DONE_INFO`` describes only the last completed job. After a stall the
skid buffer can release several short jobs within a few hundred cycles, and
firmware then reads the tag and ``LOST`` of the last of them only. The
stream itself marks every lost symbol in ``TUSER``, which is therefore the
record of loss per job. In ``limit_done_info_stall`` two one-symbol jobs
leave 207 cycles apart after a stall, and ``JOB_DONE_INFO`` read afterwards
shows the second without ``LOST``, although the first lost every symbol.
``OVERRUN``, ``ERROR`` and ``CNT_LOST_SYMBOL`` report the loss.

7 AGC and front end
===================

The gain word sets the RFIC gain in steps of 1 dB. The AGC measures the
mean power of the listen antenna's raw samples over blocks of 64 samples,
skipping ``SETTLE`` samples after a step has taken effect (``LATENCY``
samples after the word changed). It steps the gain by the error between
``TARGET`` and ``log2`` of the measured power, converted to dB (3.01 dB per
unit of log2) and rounded, limited to ``MAX_STEP`` and applied only when the
error exceeds ``DEADBAND``. A block whose power reads at least 180 (2^-3
log2 units, most components clipped) under-reads the input, and a step down
by more than ``MAX_STEP`` is then taken as an attack step of 32 dB. The
gain stays within ``MIN_GAIN..MAX_GAIN``. The AGC runs in PREROLL and
LISTEN. It is frozen from the listen detector's candidate (the first sample
above threshold) until the detection is rejected or, for an accepted burst,
until 256 samples after
the last sample of the burst's last data symbol (the end of the DC window
that follows the burst), so that a following job's PREROLL cannot step the
gain under a burst still being captured or into that window. The freeze
takes hold 15 cycles after the strobe of the candidate, so the loop can
still change the gain word on the strobes of the three samples after it.
The candidate is never later than T0, so no step of the loop has its
first sample at the new gain (``STEP_INDEX``) later than sample ``T0 +
LATENCY + 4``. A restore of a listen-antenna fault (section 7.5) found in
the last block before the freeze is applied on the next strobe even though
the loop is frozen, so its ``STEP_INDEX`` is at most ``T0 + LATENCY + 5``.

7.1 Gain log
------------

Every gain step that reaches the antennas is logged by the block with the
index of its first sample at the new gain (``STEP_INDEX``) and its size in
dB (``STEP_DB``, new word minus old, saturated to -32..31). When the search
of a detection at ``T0`` begins, the block copies into the burst's gain log
every logged step that falls at or after sample ``T0 - 1343``, compared
modulo 2^32:

.. code-block:: text

   in_span(i) = (i - (T0 - 1343)) mod 2^32 < 2^31

No sample before ``T0 - 1343`` is read for the burst, so an older step moves
no sample of it and is left out. A step logged 2^20 + 8 or more samples
before the search begins is left out as well (one logged 2^20 or more
samples before it may be), so that a step from more than 2^31 samples
before the burst can never read as a later one. A stronger
detection that restarts the search applies the test again for its own
``T0`` (section 3.3).

Only a change of the gain word is a step. A restore of section 7.5, or the
load of ``INIT_GAIN`` at the first PREROLL, to the word that ``rf_gain_o``
already holds changes nothing. It is not logged and not counted in
``SYNC_GAIN.STEPS``, and it blanks no sample and restarts no DC estimator.

The gain log holds up to 21 steps. The AGC changes the
gain at most once in ``66 + LATENCY + SETTLE`` samples (a block of 64
samples, the decision and the settle blanking), and it is frozen from the
listen detector's candidate, so the steps of a burst fall between sample
``T0 - 1343`` and sample ``T0 + LATENCY + 5`` (section 7). That span holds
at most ``floor((1348 + LATENCY) / (66 + LATENCY + SETTLE)) + 1`` steps,
which is 21 at ``LATENCY = SETTLE = 0`` and 16 at the reset values, so no
register setting fills more than the log holds for a burst whose search
begins at its detection.

7.2 Gain periods
----------------

The ``K`` steps of a burst's log, at ``i_1 < i_2 < .. < i_K`` in sample
order with sizes ``b_1 .. b_K``, divide the burst's samples into ``K + 1``
gain periods. Sample ``t`` lies in period ``k``, where ``k`` is the number
of logged steps with ``(t - i_j) mod 2^32 < 2^31``. Period ``K`` is the
final gain, at which the burst is received. Each sample is brought to the
final gain by the sum of the steps after its period, and has the DC of its
own period removed first:

.. code-block:: text

   D_k   = sat(b_(k+1) + .. + b_K, -32, 31)         D_K = 0, summed exactly, saturated once
   dc_k  = dc                                        k = K, or DC_SCALED clear
   dc_k  = sat16((dc x G(min(-D_k, 31)) + 2^13) >> 14)   k < K and DC_SCALED set
   d     = 16 r - dc_k                               (17 bits)
   im1   = (GAIN d.im + PHASE d.re + 2^13) >> 14     (20 bits)
   g     = G(D_k)
   re2, im2 = (d.re g + 2^13) >> 14, (im1 g + 2^13) >> 14
   out   = sat16(re2), sat16(im2)

Here ``r`` is the raw sample, ``dc`` is the burst's DC estimate at the final
gain (section 7.6), ``GAIN`` and ``PHASE`` are the antenna's
``IQ_CORRa`` fields, shifts are arithmetic and ``G(s)`` is the 20-bit gain
table of the architecture specification (section 9.3), ``round(2^14 x
10^(s/20))`` for ``s`` in -32..31. Samples of the final period pass the
step stage unchanged (``G(0) = 2^14``). The same correction is applied to
the samples read by the fine search and to those read into the FFT.
With one step in the log (``K = 1``) the rule is the single-step rule of
the first release: ``D_0`` is ``STEP_DB``, and ``dc_0`` is the estimate
scaled back to the old gain.

The fine engine's saturation tests (section 3.6) count the clips of the
final period, at or after ``i_K``, those of the earlier periods, and those
before the overdrive boundary, separately.

7.3 Overflow of the log and clipped samples
-------------------------------------------

The AGC is frozen from the candidate of a detection until its search ends,
and a detection kept behind that search (section 3.3) is searched two
cycles after the search fails. No gain step can fall between the two, except
when the search mask is empty at that moment, because every antenna of
``ANT_MASK`` has a block power of at least 176 at the current gain (section
3.6). The kept detection then waits in LISTEN while the AGC runs. The first
gain step that follows leaves no antenna with a block at the current gain,
so the kept detection is searched right after it, and that step is in its
gain log (section 7.1). Its search takes an estimate from before the step,
scaled by the step when ``DC_SCALED`` is set (section 7.6). Each
failed search ahead
of a kept detection can therefore add at most one step to its span.

Every other step in the span of a kept detection was decided before the
candidate that froze the AGC, and so has its ``STEP_INDEX`` no later than
sample ``T0 - d + LATENCY + 5`` (section 7). Here ``T0`` belongs to the
kept detection and ``T0 - d`` to the first detection searched in the
freeze. The span then holds at most the number of steps below, where ``n``
counts the failed searches ahead of the kept detection that ended with an
empty search mask:

.. code-block:: text

   floor((1348 + LATENCY - d) / (66 + LATENCY + SETTLE)) + 1 + n

With ``n = 0`` this never exceeds 21, so the log overflows only when a
failed search ends with an empty search mask. It passes 21 only when ``d``
is at most ``1348 + LATENCY - (21 - n) x (66 + LATENCY + SETTLE)``. For
``n = 1`` that is 28 samples at ``LATENCY = SETTLE = 0``, 9 at ``LATENCY =
1`` and 8 at ``SETTLE = 1``, and no other setting qualifies. These limits
are one sample lower when the last step before the candidate is a step of
the loop rather than a restore. Each further failed search with an empty
search mask raises the limit by ``66 + LATENCY + SETTLE``.

The kept detection's T0 lies at least 13 samples and at least ``HOLDOFF +
1`` samples after the T0 of the detection it was kept behind, and at least
``HOLDOFF + 2`` samples after it when the kept detection starts a new run
of samples above threshold. The listen detector confirms a peak only after
``HOLDOFF`` samples that do not exceed it, and takes no new candidate until
the metric of a confirmed peak is ready (architecture specification,
section 9.4.5). With ``n = 1`` an overflow therefore needs ``LATENCY =
SETTLE = 0`` and ``HOLDOFF`` of at most 27, and the AGC must also have
stepped in every block of the span up to the candidate. The case
``gain_log_overflow`` of the verification specification (section 5.8)
reaches it at ``HOLDOFF = 0``, with ``d = 19`` and 22 steps in the span.

When the log does overflow it keeps the 21 steps nearest the final gain, the
samples before the oldest of them are treated as samples of period 0, and
the burst is received as usual. Its status reports the overflow in
``SYNC_GAIN.LOG_FULL``, and ``SYNC_GAIN.STEPS`` gives the number of steps in
its log (0 to 21) in every case. The step pushed out of the log is aged
like the steps in it (section 7.1), so an old one never reads as a step of
the span modulo 2^32, and ``LOG_FULL`` is set only when a step of the
burst's span was pushed out.

A clipped sample cannot be restored. It is brought to the final gain like
any other sample of its period, keeping the bent phase and the reduced
magnitude of its clipping, and its clip flag is passed on unchanged. A
burst far above the listening level clips on every antenna until the attack
step. The clipped samples before the step enter the listen detector and
the fine sums (P1, P2 and R) as they are. An antenna is saturated when more
than 8 samples of ``d^ - BACKOFF .. d^ + 1023`` clipped before the
overdrive boundary, or more than 48 before the final gain (section 3.6),
because the integer offset found from such a training symbol can be wrong.
The samples before the attack step of such a burst were taken more than
``H`` dB above the final gain, so the boundary lies at or after that step.
A burst whose attack step reaches the antennas more than ``8 - BACKOFF``
samples after ``d^`` (any step after ``d^`` at the reset ``BACKOFF``)
therefore loses every antenna that clipped. When that is
every antenna, it raises ``ALL_EXCLUDED`` and ``ERROR``, and the detection
is a false alarm.

7.4 Gain-step settings
----------------------

Every ``MAX_STEP`` value from 0 to 15 is accepted, and the gain log serves
every step of a burst whatever the setting. With ``MAX_STEP = 0`` the loop
takes attack steps only. ``SETTLE`` and ``LATENCY`` change the spacing of
the steps but never the number that the log can hold for a burst.

The table below gives, for bursts 10 to 45 dB above the listening level
with ``SETTLE`` and ``LATENCY`` at their reset values, the most steps that
reached the antenna inside the training symbol, the levels at which two or
more did, and the largest EVM loss against the float model (``make
level-sweep``, 256QAM on a multipath channel at 30 dB SNR, at two burst
timings 32 samples apart).

.. list-table::
   :header-rows: 1
   :widths: 16 24 24 36

   * - ``MAX_STEP``
     - Most steps inside the training symbol
     - Levels with two or more
     - Largest EVM loss against the float model
   * - 4
     - 3
     - 20, 25 and 27 dB
     - +0.07 dB
   * - 6
     - 2
     - 25 and 27 dB
     - +0.09 dB
   * - 8 (reset value)
     - 1
     - None
     - +0.07 dB

Every burst of the sweep passed its checks. The sweep does not cover
``MAX_STEP`` below 4.

The burst levels that were acquired on every antenna and decoded within
the EVM target are given in the table below, for 256QAM bursts on a
multipath channel at 30 dB SNR (verification specification, section 5.10).
Levels are in dB above the listening level, and each figure comes from
``make case-level_<settings>_<level>``.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - AGC settings
     - Levels acquired and decoded
     - Levels that fail
   * - Reset values
     - 0, 2, 20, 30, 34, 36, 38, 45, 50, 55, 65, 80 and 85 dB, the last
       with a third attack step
     - Full scale at gain word 0, lost as a false alarm
   * - ``MAX_STEP`` = 4
     - 0, 18, 20, 30, 38, 45, 50, 55, 65, 70 and 80 dB. Two or more steps
       fall inside the training symbol at 20, 55 and 80 dB
     - Full scale at gain word 0, lost as a false alarm

A burst at full scale at gain word 0 takes its fourth attack step, to gain
word 0, inside the training symbol, 75 samples in at the reset settings and
59 at ``MAX_STEP`` = 4, and every antenna clips up to that step, on 70 to
72 and on 54 to 56 samples of the span (``make case-level_reset_fs`` and
``case-level_step4_fs``). That step is the overdrive boundary, so every
antenna fails the third test of section 3.6, the detection is a false
alarm with ``ALL_EXCLUDED``, and the job ends with ``JOB_TIMEOUT``. A
burst at the top of the deadband, 2 dB above ``TARGET``, clips at a few
peaks and is decoded within the target (``make case-level_reset_02``).

The figures hold for one seed and one channel, with the cyclic prefix in
LISTEN. Where the steps fall depends on the timing of the AGC blocks
against the burst, so other bursts near these levels can have one step
more or less inside the training symbol. When PREROLL ends inside the
burst's clipped cyclic prefix, the last PREROLL block of the antennas other
than the listen antenna reads near the clip ceiling. These antennas measure
again after each later gain step (section 3.6), so the search mask is
judged at the gain the burst is received with, and a burst 26 dB above the
listening level at the reset settings is acquired on every antenna
(``make case-clip_cp_in_preroll``).

The freeze of the AGC sets two further limits. While a false alarm is
searched the gain cannot move, so a burst far above the listening level
whose cyclic prefix begins during that search takes its attack step inside
its training symbol once the search has failed. It is detected on its
clipped cyclic prefix, and its training symbol is clipped up to the step.
When the step comes after the first sample of the training symbol at the
reset ``BACKOFF``, the detection is a false alarm (section 3.6) and the job ends with
``JOB_TIMEOUT`` unless a later detection passes. At the reset settings a
burst 30 dB above the listening level was lost when its prefix began 732
samples or less after the false alarm's detection, with the step 12
samples or more into the training symbol, and received when the step fell
88 samples or more before the training symbol (``make
case-limit_search_strong``). The
freeze also lasts until 256 samples after an accepted burst, so a burst
whose cyclic prefix starts right after a much stronger or weaker one takes
its gain steps inside its training symbol. All of them are in the burst's
gain log (section 7.1). A 256QAM burst at the listening level right after
one 30 dB above it took four steps there and decoded at -31.18 dB of EVM
against -31.58 dB for the float model, and a burst 38 dB above one at the
listening level was not detected (``make case-limit_strong_neighbour``).

7.5 Listen-antenna fault
------------------------

The listen antenna is declared dead only while the gain is at ``MAX_GAIN``
and after settling, when a block's power stays below ``FAULT_CFG.FLOOR``. It
is declared saturated only while the gain is at ``MIN_GAIN`` and after
settling, when a block has more than ``CLIP_LIMIT`` clipped samples (a
component at -2048 or +2047). On either, the gain word returns to the last
gain at which a block was in range (64 when no block has been in range
since reset), the AGC is held, and ``LISTEN_ANT_FAULT`` is raised. With ``FAILOVER`` set, listening moves to the next antenna of
``ANT_MASK`` in increasing order (wrapping) and the AGC resumes there. An
antenna on the record of failed antennas is not tried again, and when none
is left the fault hold is set as without ``FAILOVER``. The fault hold ends
at the next PREROLL.

After a failover the following jobs start on the antenna in use, with the
record of failed antennas kept, while ``FAILOVER`` stays set and
``LISTEN_ANT`` still names the antenna that failed. A reset ends this, as
does a change of ``LISTEN_ANT``, a cleared ``FAILOVER``, a fault hold or the
antenna in use leaving ``ANT_MASK``, and the next PREROLL then starts on
``LISTEN_ANT`` with an empty record. A register change is seen while no job
is in acquisition and at PREROLL. To retry the antenna that failed,
firmware changes ``LISTEN_ANT`` or clears ``FAILOVER`` between jobs.

In the job in which the failover happens the listen detector can miss a
burst for a while. The restore of the gain word is logged saturated to
-32 dB, and the delayed samples that the detector pairs with the new
antenna's were taken while the gain climbed on the dead antenna. The
detector's sums are free of such pairs 1,279 samples after the first sample
at the restored gain. With the reset AGC settings and the gain at 64, a dead
antenna is found after eight steps, about 758 samples into PREROLL, so a
burst with T0 up to about 700 samples into the window can be missed (about
1,380 at ``MAX_STEP`` = 4).

7.6 DC estimates
----------------

All four DC estimators run during PREROLL, for 256 samples after every
gain step has reached the antenna and for 256 samples after the air time of
every detected burst has ended (section 7.6.2). Each is a growing average:
after a restart (the first PREROLL after reset, every gain step and the end
of every such air time) sample ``n`` enters with weight ``2^-floor(log2
n)``, down to 2^-10, so the estimate is close to the mean of the samples
seen since the restart and then becomes a 1,024-sample leaky average. A
sample with a component at -2048 or +2047 does not enter the estimate and
does not count as a sample, so an antenna held at full scale keeps the
estimate it had before. The restart at the end of an air time keeps the
samples of that burst, which a following job's PREROLL may have averaged,
out of every later estimate.

7.6.1 Kept estimates
~~~~~~~~~~~~~~~~~~~~

The block takes estimates of all four antennas at these sample counts:

* 272 samples after every restart, at the end of the settling window.
* Every multiple of 704, once the settling window of the latest restart has
  ended.
* 8, 16, 32 and 64 samples after a restart at which the block kept no
  estimate.

Two of these that fall on one sample count give one estimate.

A gain step counts as a restart for these from the change of the gain word,
``LATENCY + 1`` samples before its ``STEP_INDEX``, because the estimators
restart on every sample until the new gain reaches the antenna. Its marks
count from ``STEP_INDEX``. The marks of the first PREROLL count from its
first sample, and those of the end of an air time from the sample at which
the end takes effect.

The block keeps the eight newest estimates, each with the sample count at
which it was taken and the sum of the gain steps logged since then (those
whose ``STEP_INDEX`` is later). No estimate is kept from reset until the
first PREROLL's first mark.

A burst's estimate ``dc`` at its final gain is chosen when its search
begins in LISTEN, with T0 that of the detection (section 3.3). Sample
T0 - 1343 lies 64 samples before the cyclic prefix, and sample T0 - 1279 is
the first sample of the prefix. The burst takes the estimate of the first
rule that applies:

1. The newest kept estimate taken no later than sample T0 - 1343, other
   than those of the 8, 16 and 32-sample marks.
2. The newest kept estimate taken no later than sample T0 - 1279.

A burst for which neither rule finds an estimate has none that is free of
its own samples. Its search runs, but it fails as a false alarm when it
ends (section 4.5), whatever its metric and masks, and the job goes on
listening. A search restarted on a stronger peak keeps the estimate chosen
when the search began, and with it this outcome.

With ``AGC_CFG.DC_SCALED`` set, the chosen estimate is scaled to the final
gain, ``sat16((e x G(s) + 2^13) >> 14)``, where ``e`` is the kept estimate
and ``s`` the sum of the steps since it was taken, saturated once to
-32..31. With the bit clear the estimate is taken as it is. The DC of each
earlier gain period follows from ``dc`` (section 7.2).

Rule 1 serves a burst whose cyclic prefix or training symbol holds gain
steps with the estimate from before them, because every estimate taken
after a step averages samples of the burst or has not been taken. The same
holds for a burst whose cyclic prefix begins less than 336 samples after a
step or after an earlier air time has ended. Such a burst takes an
estimate from before that step, or from before the earlier burst, scaled by
the steps since. Right behind an earlier burst this is the estimate that the
earlier burst took.

Rule 2 serves a burst that has no kept estimate for rule 1 but one from
before its cyclic prefix, for example the first burst of a job that started
late (section 3.3), or of a job pushed in time whose PREROLL loads a new
gain (``AGC_CFG.INIT_GAIN``) and so begins with a gain step. The newest of
the 8, 16, 32 and 64-sample estimates that ends before the cyclic prefix is
then taken, which holds samples of the prefix only when the listen peak lies
after the burst's T0. The short estimates serve rule 2 alone, because an
estimate of the same restart that ends before the prefix is at least as
long. A job pushed in time always has such an estimate, because its PREROLL
begins 1,344 samples before its window. The shortest estimate has 8
samples, and its noise falls on the data subcarriers next to the receiver's
DC bin (see the end of this section).

An estimate that holds samples of the burst's cyclic prefix or training
symbol would carry the mean of those samples, and at ``|EPS_INT|`` of about
60 or more a trained subcarrier lies within 12 spacings of the sampler's DC
or on it. Such a mean removes most of the subcarrier's training energy,
which can move the integer offset, and lands on the data subcarriers next
to the sampler's DC. No estimate of that kind is therefore taken. A late
first job after reset, with no estimate kept, receives its burst only when
its latest restart before the burst falls at least 8 samples before the
cyclic prefix, that is with PREROLL beginning by T0 - 1287 and no gain step
after it (``make case-probe_late_dc_rule3_ifo`` and
``case-dc_late_from1284_p7203``).

7.6.2 Discards and air times
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the search of a burst passes, every kept estimate taken after the
later of sample T0 - 1343 and the estimate that the burst took is
discarded, with T0 that of the detection whose search began in LISTEN
(section 3.3), also when the search was restarted on a stronger peak. The
burst's own estimate is kept. From then until the burst has left the air
(from the sample after its last data sample, ``timing_index + 1280 NSYM +
1024``) no estimate is taken.

A detection that ends without a burst being accepted is handled in the same
way, because the burst that it detected may be on the air. This covers a
search that fails for any of the reasons of section 4.5, a detection
treated as a false alarm at once because its search mask is empty, and a
kept detection dropped when its job times out (section 3.3). Every kept
estimate taken after the later of sample T0 - 1343 and the estimate that
its search took (T0 - 1343 alone when it took none) is discarded, with T0
as above, or that of the detection itself when it was not searched. No
estimate is then taken until sample ``T0r + 1 + 1280 NSYM``, where ``T0r``
is the T0 of the detection last searched, or of the detection that was
not searched, and ``NSYM`` that of the job. When two such air times
overlap, the later end holds. At its end the estimators restart and run
for 256 samples, as after an accepted burst, but the AGC is not frozen for
them. When that end falls inside a later burst, the restart changes the
listen antenna's DC estimate under that burst's own detection. A detection whose search is aborted by a stronger peak, and a kept
detection that is replaced by a stronger one, discard nothing.

The end of an air time, accepted or not, is compared with the sample count
modulo 2^32, so an end that has already passed when the search ends, as
for a kept burst searched late, takes effect at once. After an accepted
burst the estimators then run from that sample to 256 samples after the
end, where the AGC freeze of the burst ends, and after a rejection for 256
samples from that sample. A restart ends the
marks of an earlier restart that have not yet been reached, and no
estimate is taken in the cycle of a restart, a pass or a rejection.

A kept estimate taken 2^30 samples or more before the current sample
count counts as taken before every limit, so that one estimate can serve
a run of back-to-back bursts for any length of time.

A kept estimate therefore holds no sample of a burst within the air time
that its detection implies, whether the burst was accepted or not, and the
estimate that a burst takes ends before the burst's cyclic prefix.

Eight kept estimates hold the estimate of rule 1 while fewer than eight
estimates are taken between sample T0 - 1343 and the start of the search.
A search that starts by sample T0 + 769 sees at most three estimates taken
at multiples of 704 in that span, so its estimate is lost only when five
restarts between T0 - 1615 and T0 + LATENCY + 5 are each followed by 272
samples without a restart. The four short marks after a restart with no
estimate kept, its settling mark and three multiples of 704 make eight, so
the estimate of rule 2 stays kept until such a search starts, unless gain
steps after the short marks add settling marks of their own. Each such
step followed by 272 samples without a restart adds one estimate. Each further
704 samples before the search begins adds one more estimate, and a
detection kept behind a failed search (section 7.3) can start its search
that late. A burst whose estimate is lost in this way has none, and its
search fails as above.

``DC_SCALED`` states a property of the RFIC, which the integrator must set
to match it. It is set when the DC offset at the sampler scales with the
gain, as an offset that arises ahead of the variable-gain stage does, and
left clear (the reset value) when the offset stays fixed across a gain
change. An offset that behaves otherwise than ``DC_SCALED`` states is left
with an error of ``|1 - 10^(s/20)|`` of its size after the steps of ``s``
dB in total.

The estimate that a burst subtracts averages 8 to about 1,000 samples and
keeps part of their noise. Once the carrier offset has been removed, this
residual DC falls on the data subcarriers next to the receiver's DC bin, in
every receiver that follows the rule. The rule thus has a loss of its own
against the exact DC of the input. It is given below for the cases of the
verification specification (section 5.9), with 256QAM at 30 dB SNR, as the
EVM of a floating-point receiver that follows the rule less that of one that
removes the exact DC.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Data subcarriers within eight bins of the DC bin (dB)
     - Whole burst (dB)
   * - ``dc_step_in_training``
     - 1.3
     - 0.0
   * - ``dc_step_gap_training``
     - 1.3
     - 0.0
   * - ``dc_prev_step_burst``, first and second burst
     - 1.1 and 0.6
     - 0.0
   * - ``dc_fixed_step_two``
     - 4.0
     - 0.1
   * - ``dc_fixed_step``, three steps, ``DC_SCALED`` clear
     - 6.1
     - 0.3
   * - ``dc_step_late_training``, four steps, ``DC_SCALED`` set
     - 0.7
     - 0.3
   * - ``dc_attack_fixed``, attack step, ``DC_SCALED`` clear
     - 21.5
     - 5.1

The loss is largest with a fixed DC across gain steps
(``dc_fixed_step_two`` and ``dc_fixed_step``), because the error of an estimate taken before the
steps keeps its size while the signal falls with the gain. Each figure is
printed by ``make case-<name>``. The EVM target of the requirements is an
implementation loss, and it is measured against a floating-point receiver
that follows this rule.

8 Reset
=======

``rst_ni`` low resets every register of the block to its reset value, at
once and asynchronously. The internal reset is released two clock edges
after ``rst_ni`` rises. While it is asserted:

* ``pready_o`` is low, so no APB transfer completes, and ``pslverr_o`` and
  ``prdata_o`` are low.
* ``m_axis_tvalid_o`` is low. A packet that was open is truncated without
  ``TLAST``. The next packet after reset starts with ``JOB_FIRST`` set.
* ``rf_gain_o`` is ``AGC_CFG.INIT_GAIN``'s reset value (64).
* ``irq_o`` is low, the queue is empty, ``SAMPLE_COUNT`` is 0 and the sample
  strobes are ignored.

An APB transfer may start in the first cycle after the internal reset is
released. The block has no other reset and no other clock domain.
