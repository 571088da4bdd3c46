.. ============================================================================
.. architecture.rst : units, numerology, timing and numerics
.. ============================================================================

=======================================
Pecan-RX architecture specification
=======================================

1 Block structure
=================

Pecan-RX runs on one clock at 360 MHz, four cycles per sample period. An
acquisition side listens for a burst and synchronizes to it, and a receive
side demodulates it. Both work on one capture buffer of raw samples. The
acquisition side hands each accepted burst to the receive side as a burst
descriptor, so the acquisition of one job can overlap the receive tail of
the job before it.

.. code-block:: text

   rf 4 x I/Q --> frontend (DC, power, AGC) --> rf_gain_o
        |               | listen lane
        v               v
   capture <------- listen ------> sequencer ------> fine (32 lanes)
   (4,096 x 4)                        |   ^              |
        |  bit-reversed reads         |   +--- result ---+
        v                             v burst descriptor
   condition -> reader -> nco -> fft -> specbuf -> chest -> mrc -> demap -> llr_out -> AXI4-Stream
                                   |                 ^  |        |
                                   +--> ifo ---------+  +<- track <+
   APB4 <-> csr <-> sequencer (jobs, states, clock enables, SRAM sleep) -> irq_o

Every unit is a module with prefix ``pcn_``. All transfer types live in
``pcn_pkg`` and are given to the units as type parameters where a unit has a
request and response. The hierarchy below is fixed, because the testbench
binds its monitors to these instance names.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Instance
     - Module
     - Job
   * - ``u_frontend``
     - ``pcn_frontend``
     - DC, power and clip per antenna, AGC, listen-antenna fault check
   * - ``u_capture``
     - ``pcn_capture``
     - Raw sample buffer, slot schedule, sample count, margins
   * - ``u_cond_search[0..3]``
     - ``pcn_condition``
     - Conditioning of the search read ports (pairs)
   * - ``u_cond_reader``
     - ``pcn_condition``
     - Conditioning of the reader port
   * - ``u_listen``
     - ``pcn_listen``
     - Cyclic-prefix autocorrelator and peak detection
   * - ``u_fine``
     - ``pcn_fine_sync``
     - Fine timing, fractional offset, antenna energy and clip counts
   * - ``u_reader``
     - ``pcn_reader``
     - Symbol windows in bit-reversed order, descriptors, flush
   * - ``u_nco``
     - ``pcn_nco``
     - Fractional-offset and loop derotation
   * - ``u_fft``
     - ``pcn_fft``
     - 1,024-point R2^2 SDF FFT, four antennas interleaved
   * - ``u_specbuf``
     - ``pcn_specbuf``
     - Two spectra of four antennas
   * - ``u_ifo``
     - ``pcn_ifo``
     - Integer-offset search
   * - ``u_chest``
     - ``pcn_chest``
     - Channel estimate and back-end bin order
   * - ``u_track``
     - ``pcn_track``
     - Common phase and slope tracking loop
   * - ``u_mrc``
     - ``pcn_mrc``
     - Maximum-ratio combining and reciprocal
   * - ``u_demap``
     - ``pcn_demap``
     - Max-log LLRs and beat packing
   * - ``u_llr_out``
     - ``pcn_llr_out``
     - Skid buffer and AXI4-Stream port
   * - ``u_sequencer``
     - ``pcn_sequencer``
     - Job queue, contexts, clock enables, SRAM sleep
   * - ``u_csr``
     - ``pcn_csr``
     - APB4 register file and interrupt

2 Numerology
============

The numbers below are fixed.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Value
   * - FFT size N, cyclic prefix
     - 1,024 and 256 samples
   * - Symbol period
     - 1,280 samples, 5,120 cycles
   * - Used subcarriers
     - f = -440..-1 and +1..+440, at FFT bin ``f mod 1024``
   * - Pilots
     - 55, at used index ``u = 8, 24, .., 872`` (section 3.2)
   * - Data subcarriers
     - 825
   * - Training bins
     - k = 72..440 at amplitude 1/2 and k + 512 = 584..952 at amplitude 2
   * - Fine-timing sums
     - P1 over n = 1..383, P2 over n = 1..127, R over n = 1..383
   * - Capture depth
     - 4,096 sample periods
   * - PREROLL lead
     - 1,344 samples (one symbol and a 64-sample AGC settle)

3 Sequences
===========

3.1 Training symbol
-------------------

A 9-bit Fibonacci LFSR with polynomial x^9 + x^5 + 1 generates the PN bits.
Its state ``s[8:0]`` starts at all ones. Each step outputs ``s[8]`` and
shifts left with ``s[0] = s[8] xor s[4]``. The first 369 outputs give
``c_k`` for k = 72..440 in order, ``c_k = 1 - 2 x bit``. The next 55 outputs
give the pilot polarities.

The training spectrum is ``X[k] = C[k] exp(-j 3 pi k / 4)`` with
``C[k] = c_k / 2`` and ``C[k + 512] = 2 c_k`` for k = 72..440, and zero in
every other bin. Its time-domain symbol ``x[n] = IDFT(X)[n]`` satisfies
``x[768 - n] = conj(x[n])`` and ``x[1024 - n] = conj(x[768 + n])``. The
used bins with ``|f| < 72`` carry no training energy, because their partners
512 bins away are guard bins.

3.2 Pilots and data
-------------------

Used subcarriers are indexed ``u = 0..879`` in increasing frequency
(u = 0 is f = -440, u = 439 is f = -1, u = 440 is f = +1). Pilot ``j``
(j = 0..54) sits at ``u = 16j + 8``, so pilots lie at f = -432, -416, ..,
-16, +1, +17, .., +433. Pilot ``j`` carries the real value ``p_j = 1 - 2 x
bit_(369+j)`` of the PN sequence in every data symbol. Data subcarriers
carry Gray QAM at unit mean energy as the interface specification (section
5.4) defines.

Data symbol ``m`` (m = 1..NSYM) follows the training symbol (m = 0), every
symbol with its own 256-sample cyclic prefix.

4 Capture buffer
================

4.1 Storage and slots
---------------------

The buffer holds raw samples of the four antennas for 4,096 sample periods.
A word holds two consecutive time indices (even index first), 2 x 4 x 24 =
192 bits, in 2,048 words of five 2,048 x 39 macros side by side. Sample
``t`` sits in word ``t[11:1]``, half ``t[0]``.

The buffer has one access per cycle on a fixed 8-cycle schedule. Phase 0 of
the schedule is the cycle after the strobe of an odd sample.

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - Phase
     - Owner
     - Use
   * - 0
     - write
     - Stores the even and odd sample just received
   * - 1
     - listen
     - Reads the word holding ``y[t - 1024]`` of the listen antenna
   * - 2
     - search port 0
     - Fine engine, forward window
   * - 3
     - search port 1
     - Fine engine, backward window
   * - 4
     - reader
     - Symbol reader, first of two
   * - 5
     - reader
     - Symbol reader, second of two
   * - 6
     - search port 2
     - Fine engine, spare (P2)
   * - 7
     - search port 3
     - Fine engine, spare (P2)

4.2 Margins
-----------

A sample ``t`` is readable once its word has been written and until the
word is overwritten 4,096 samples later. A read of a sample not yet
written is never issued: requesters wait until ``written_count_o > t``. A
read of an overwritten sample returns ``lost`` set. The reader starts a
symbol window only after the window's last sample is written.

Bit-reversed reading reads sample ``u`` of a window ``start + 4 x
bitrev(u)`` cycles after the read start and the sample is overwritten
``12,288 + 4u`` cycles after T0. The worst case (u = 31) leaves about 4,800
cycles of margin when the training read starts 3,650 cycles after T0 and
about 4,200 when a flush delays it to 4,250.

5 Units and interfaces
======================

Every module has ``clk_i`` and ``rst_ni``. A gated unit receives its gated
clock as ``clk_i``. Valid/ready pairs follow AXI rules: a transfer happens
in a cycle where both are high, and a raised valid stays high with stable
payload until the transfer. Responses of the capture, conditioning and
spectrum buffer ports come a fixed number of cycles after the accepted
request, in order, and cannot be refused.

5.1 pcn_frontend
----------------

.. code-block:: text

   cfg_i              pcn_cfg_t      in   job shadow copy (register copy when idle)
   preroll_i          1              in   pulse, start of PREROLL: load listen_ant, clear fault hold
   lane_en_i          4              in   lanes that compute power, DC and clips
   dc_track_i         1              in   run all four DC estimators (PREROLL)
   agc_run_i          1              in   AGC loop may step (PREROLL, LISTEN)
   agc_freeze_i       1              in   hold the gain (detection to burst end)
   rf_valid_i         1              in   sample strobe
   rf_sample_i        pcn_raw_vec_t  in   four raw samples
   sample_index_i     32             in   index of the sample on rf_sample_i
   rf_gain_o          7              out  gain word
   listen_valid_o     1              out  one per sample
   listen_sample_o    pcn_iq_t       out  listen antenna, DC removed, raw x 16 units
   listen_index_o     32             out  its sample index
   listen_ant_o       2              out  antenna listening now
   listen_dc_o        pcn_iq_t       out  DC estimate of the listen antenna
   dc_o               pcn_iq_vec_t   out  DC estimates, raw x 16 units
   power_o            4 x 16         out  log2 block power per lane, 2^-3 per LSB
   step_valid_o       1              out  a gain step is recorded
   step_index_o       32             out  first sample at the new gain
   step_db_o          6 signed       out  step size, new minus old
   fault_o            1              out  listen fault hold active
   fault_event_o      1              out  pulse, fault declared

5.2 pcn_capture
---------------

.. code-block:: text

   sleep_i              1                  in   macros deselected
   write_en_i           1                  in   store samples
   rf_valid_i           1                  in
   rf_sample_i          pcn_raw_vec_t      in
   listen_ant_i         2                  in
   sample_count_o       32                 out  strobes since reset
   written_count_o      32                 out  samples t < this are readable
   listen_old_valid_o   1                  out  one per sample while writing
   listen_old_o         pcn_raw_t          out  y[t - 1024] of the listen antenna
   listen_old_index_o   32                 out  t - 1024
   search_req_valid_i   4                  in   search ports 0..3
   search_req_i         4 x pcn_cap_req_t  in   index of the even sample of a pair
   search_req_ready_o   4                  out  high in the port's slot
   search_rsp_valid_o   4                  out
   search_rsp_o         4 x pcn_cap_pair_rsp_t out
   reader_req_valid_i   1                  in
   reader_req_i         pcn_cap_req_t      in
   reader_req_ready_o   1                  out  high in slots 4 and 5
   reader_rsp_valid_o   1                  out
   reader_rsp_o         pcn_cap_rsp_t      out

5.3 pcn_condition
-----------------

Parameters ``in_t`` and ``out_t`` (``pcn_cap_rsp_t`` to ``pcn_cond_rsp_t``,
or ``pcn_cap_pair_rsp_t`` to ``pcn_cond_pair_rsp_t``).

.. code-block:: text

   cond_i       pcn_cond_t   in   coefficients of the burst
   in_valid_i   1            in
   in_i         in_t         in
   out_valid_o  1            out  fixed latency
   out_o        out_t        out

For each antenna, with ``r`` the raw sample and ``dc`` in raw x 16 units::

   d   = 16 r - dc
   re1 = d.re
   im1 = round((GAIN x d.im + PHASE x d.re) / 2^14)
   if step_valid and index < step_index:
       (re2, im2) = round((re1, im1) x G(step_db) / 2^14)
   else:
       (re2, im2) = (re1, im1)
   out = saturate16(re2, im2);   clip = r.re or r.im at -2048 or +2047

``G(s) = round(2^14 x 10^(s / 20))`` for s = -32..31, a constant table.
Every ``round`` here is ``floor(x + 1/2)``.

5.4 pcn_listen
--------------

.. code-block:: text

   sleep_i            1             in
   clear_i            1             in   clear history and sums (PREROLL)
   enable_i           1             in
   cfg_i              pcn_cfg_t     in   threshold and hold-off
   cur_valid_i        1             in   from the front end
   cur_sample_i       pcn_iq_t      in
   cur_index_i        32            in
   old_valid_i        1             in   from the capture buffer
   old_sample_i       pcn_raw_t     in   y[t - 1024], raw
   old_index_i        32            in
   old_dc_i           pcn_iq_t      in   DC of the listen antenna
   detect_valid_o     1             out  pulse, confirmed peak
   detect_o           pcn_detect_t  out  T0 and its metric
   pending_o          1             out  threshold crossed, peak not yet confirmed

The correlator keeps ``Gamma(t) = sum over m = 0..255 of y[t-m] x
conj(y[t-m-1024])`` and ``Phi(t) = sum over m = 0..255 of (|y[t-m]|^2 +
|y[t-m-1024]|^2) / 2`` recursively with a 256-entry history. A sample is
above threshold when ``|Gamma|^2 x 2^32 > THRESH^2 x Phi^2``. The peak is
the sample with the largest ``|Gamma|^2 / Phi^2`` (compared by
cross-multiplication) in a run above threshold. It is confirmed when
``HOLDOFF`` further samples have not exceeded it, and reported with its
metric ``|Gamma| / Phi`` in 2^-16 units.

5.5 pcn_fine_sync
-----------------

Type parameters ``req_t = pcn_search_req_t`` and ``rsp_t = pcn_search_rsp_t``.

.. code-block:: text

   req_valid_i        1                          in   start a search
   req_i              req_t                      in
   req_ready_o        1                          out
   abort_i            1                          in   abandon the running search
   rsp_valid_o        1                          out  pulse
   rsp_o              rsp_t                      out
   written_count_i    32                         in
   cap_req_valid_o    4                          out  search ports 0..3
   cap_req_o          4 x pcn_cap_req_t          out
   cap_req_ready_i    4                          in
   cap_rsp_valid_i    4                          in   conditioned
   cap_rsp_i          4 x pcn_cond_pair_rsp_t    in
   busy_o             1                          out

The candidates are ``d = centre - SEARCH_WIN/2 .. centre + SEARCH_WIN/2 - 1``
with ``centre = T0 - 1023``. The search mask is ``ANT_MASK`` less every
antenna whose last block power from the front end is at least 176 (log2 of
22 in 2^-3 units, within 1 dB of a full-scale square wave). A stuck or
saturated antenna would otherwise dominate the denominator of M and make the
healthy antennas fail the dead test. When no antenna is left, the detection
counts as a false alarm with ``ALL_EXCLUDED``. For antenna ``a`` in the
search mask::

   P1_a(d) = sum n = 1..383  y_a[d + n] x y_a[d + 768 - n]
   R_a(d)  = sum n = 1..383  |y_a[d + n]|^2
   P2_a(d) = sum n = 1..127  y_a[d + 768 + n] x y_a[d + 1024 - n]
   M(d)    = sum_a |P1_a(d)|^2 / sum_a R_a(d)^2

The winner maximizes M, compared by cross-multiplication, and on equal M
the earlier candidate wins. The result passes when ``M >= FINE_THRESH``.
``eps_frac = angle(sum_a conj(P1_a) P2_a) / 2 pi`` in 2^-16 turns, from a
CORDIC. ``metric_peak`` is M in 2^-16 units, saturated, formed by a
shift-and-subtract division. ``power[a] = min(R_a >> 20, 0xFFFF)`` at the
winner. ``clip_count[a]`` counts the clipped samples of antenna ``a`` among
``d + 1 .. d + 1023``, saturated at 1,023. An antenna of the search mask is
dead when ``R_a x 2^DEAD_SHIFT < max R`` and saturated when its clip count
exceeds ``SAT_LIMIT``. ``fft_exp`` follows from ``b``, the index of the
most significant one of ``max_a R_a``: ``fft_exp = 0`` for ``b <= 22``,
else ``min(10, (b - 21) >> 1)``.

The response comes no later than 3,650 cycles after the request in a run
with ``SEARCH_WIN = 64``.

5.6 pcn_cordic
--------------

Parameters ``Width`` (data), ``Iterations`` and ``Vectoring``. Angles are in
turns, ``AngleWidth`` bits per turn (2^16 is one turn). One input and one
output per cycle, fixed latency, gain-compensated output.

.. code-block:: text

   in_valid_i   1        in
   in_x_i       Width    in
   in_y_i       Width    in
   in_angle_i   16       in   rotation angle (rotation mode)
   out_valid_o  1        out
   out_x_o      Width    out  rotated x, or magnitude (vectoring)
   out_y_o      Width    out  rotated y
   out_angle_o  16       out  angle of (x, y) (vectoring)

5.7 pcn_reader
--------------

.. code-block:: text

   burst_valid_i      1               in
   burst_i            pcn_burst_t     in
   burst_ready_o      1               out
   detect_pending_i   1               in   a detection is pending (no flush may start)
   written_count_i    32              in
   cap_req_valid_o    1               out
   cap_req_o          pcn_cap_req_t   out
   cap_req_ready_i    1               in
   cap_rsp_valid_i    1               in   conditioned
   cap_rsp_i          pcn_cond_rsp_t  in
   cond_o             pcn_cond_t      out  coefficients of the burst being read
   out_valid_o        1               out  to the NCO
   out_o              pcn_tsample_t   out
   out_ready_i        1               in
   busy_o             1               out  a burst is being read
   flushing_o         1               out
   lost_event_o       1               out  pulse per lost symbol

Window ``m`` (m = 0 training, 1..NSYM data) starts at ``timing_index + 1280 m
- BACKOFF``. The reader waits until ``written_count_i`` passes the window's
last sample, then reads sample ``start + bitrev(p)`` for ``p = 0..1023`` and
sends antennas 0..3 of each sample on four consecutive transfers
(``offset = bitrev(p)``). ``first`` marks the first transfer of a window and
``final_sample`` the last. A symbol is lost when any of its reads returns
``lost``. After the last data symbol, when ``detect_pending_i`` is low, the
reader sends one flush block (``kind = SYM_FLUSH``, zero samples, no reads).
When a detection is pending at that moment the flush is owed instead. The
next burst's training symbol then pushes the old symbol out, or, when the
detection comes to nothing, the owed flush is sent as soon as no detection
is pending and no burst waits.

5.8 pcn_nco
-----------

.. code-block:: text

   in_valid_i       1               in
   in_i             pcn_tsample_t   in
   in_ready_o       1               out
   upd_valid_i      1               in   from the tracking loop
   upd_i            pcn_nco_upd_t   in
   out_valid_o      1               out
   out_o            pcn_tsample_t   out
   out_ready_i      1               in

Phase is in turns with 32 bits per turn. The rate is ``w = -eps_frac x
2^6 + f_loop`` per sample. With ``Phi_0 = 0`` at the training window
start, ``Phi_(m+1) = Phi_m + 1280 w_m + phase_loop(m+1)``, and sample ``u``
of window ``m`` is rotated by ``exp(j 2 pi (Phi_m + w_m u))``. An update
measured on symbol ``m`` (``apply_index = m + 3``) sets ``f_loop`` and the
phase step from window ``m + 3`` on, and the NCO waits for it before it
starts that window. Flush blocks pass unrotated.

5.9 pcn_fft
-----------

.. code-block:: text

   sleep_i        1               in
   in_valid_i     1               in
   in_i           pcn_tsample_t   in   bit-reversed order, antennas interleaved
   in_ready_o     1               out
   out_valid_o    1               out
   out_o          pcn_fbin_t      out  natural order, antennas interleaved
   out_ready_i    1               in
   sat_event_o    1               out  pulse per symbol with saturation

The FFT computes ``Y[k] = sum n x[n] exp(-j 2 pi n k / 1024)`` for each
antenna. It is a radix-2^2 single-path delay-feedback pipeline in
decimation in time, fed in bit-reversed order and producing bins in natural
order, and it advances only on accepted input. A block's output leaves
while the next block enters, so the last symbol of a burst needs a flush
block or the next burst's training symbol behind it. Because the arithmetic
adds 17 pipeline steps to a block, the FFT takes 18 further steps of zero
input after a flush block, with ``in_ready_o`` low, so that every bin of the
symbol ahead of the flush leaves. The ``lost`` flag of a block's descriptor
is the OR over all its input transfers. Internal words grow by
one bit per radix-2 stage, so no stage can overflow. The output is
``saturate16(round(Y / 2^fft_exp))`` with ``fft_exp`` from the symbol
descriptor (the block exponent), and ``sat`` marks a saturated bin.
``sat_event_o`` counts only bins of antennas in the burst mask, because an
excluded stuck antenna saturates by nature.

5.10 pcn_specbuf
----------------

.. code-block:: text

   sleep_i           1                 in
   in_valid_i        1                 in   from the FFT
   in_i              pcn_fbin_t        in
   in_ready_o        1                 out  low while no slot is free
   sym_valid_o       1                 out  a stored symbol's first bin is written
   sym_o             pcn_spec_sym_t    out
   sym_ready_i       1                 in
   progress_o        2 x 11            out  bins of each slot with all antennas written
   rd_req_valid_i    1                 in
   rd_req_i          pcn_spec_req_t    in
   rd_req_ready_o    1                 out
   rd_rsp_valid_o    1                 out
   rd_rsp_o          pcn_spec_rsp_t    out  four antennas of one bin
   release_i         1                 in   slot no longer needed
   release_slot_i    1                 in

Training and data symbols are stored, flush blocks are dropped. Slots are
used alternately.

5.11 pcn_ifo
------------

.. code-block:: text

   sleep_i      1               in
   in_valid_i   1               in   FFT output transfers (tap)
   in_i         pcn_fbin_t      in
   rsp_valid_o  1               out  pulse per training symbol
   rsp_o        pcn_ifo_rsp_t   out

For the training symbol, ``L[b] = log2(sum over the burst mask of |Y_a[b]|^2)``
in fixed point, then ``Lambda(s) = sum k = 72..440 of L[(k + s + 512) mod
1024] - L[(k + s) mod 1024]`` for ``s = -IFO_RANGE .. min(IFO_RANGE, 511)``,
four shifts per cycle from edge differences. ``eps_int`` is the maximizing
``s``. On equal Lambda the shift of smaller magnitude wins, and of two with
equal magnitude the negative one. A lost training symbol gives ``valid = 0``.

5.12 pcn_chest
--------------

.. code-block:: text

   sleep_i           1                 in
   sym_valid_i       1                 in   from the spectrum buffer
   sym_i             pcn_spec_sym_t    in
   sym_ready_o       1                 out
   progress_i        2 x 11            in
   rd_req_valid_o    1                 out
   rd_req_o          pcn_spec_req_t    out
   rd_req_ready_i    1                 in
   rd_rsp_valid_i    1                 in
   rd_rsp_i          pcn_spec_rsp_t    in
   release_o         1                 out
   release_slot_o    1                 out
   ifo_valid_i       1                 in
   ifo_i             pcn_ifo_rsp_t     in
   slope_valid_i     1                 in
   slope_i           pcn_slope_upd_t   in
   eq_valid_o        1                 out  one per used subcarrier, LLR order
   eq_o              pcn_eq_req_t      out
   eq_ready_i        1                 in

The estimator reads bin ``(f + eps_int) mod 1024`` of symbol ``m`` for
subcarrier ``f`` and rotates it by ``j^(-eps_int x m)``. On the training
symbol it forms ``H_a[f] = Y_a / X[f]`` on the 738 training bins (sign,
multiple of pi/4 and power of two), smooths within each run of training
bins with a fixed filter, and stores the estimate and CSI. For data
symbols it sends every used subcarrier (pilots included) in the order of
the interface specification (section 5.2), one per four cycles at most.
The inner region ``|f| < 72`` is estimated per symbol from the symbol's own
pilots and the nearest trained estimates, after the known phase slope of
``BACKOFF`` is removed. A slope update measured on symbol ``m`` applies
from symbol ``m + 2``. Slope updates are increments in 2^-20 turns per
subcarrier, and the estimator rotates the estimate of subcarrier ``f`` by
``exp(j 2 pi S f)`` with ``S`` the sum of the updates received so far.

5.13 pcn_track
--------------

.. code-block:: text

   pilot_valid_i     1                 in   from the equalizer
   pilot_i           pcn_pilot_t       in
   nco_valid_o       1                 out
   nco_o             pcn_nco_upd_t     out  one per data symbol
   slope_valid_o     1                 out
   slope_o           pcn_slope_upd_t   out  one per data symbol

The loop measures the common phase error and the phase slope over the
outer pilots (``|f| >= 72``) of each data symbol and runs a second-order
loop with gains ``2^-KP_SHIFT`` and ``2^-KI_SHIFT``. The inner pilots are
left out because they also form the inner channel estimate. The loop sends
exactly one NCO update and one slope update per data symbol
(``apply_index = m + 3`` and ``m + 2``), with zero correction for a lost
symbol. The NCO adds its loop terms to the rotation, so a measured residual
is fed back with the opposite sign. Each slope update is the change of the
rounded running total, so that rounding never accumulates. Its state
resets at each training symbol.

5.14 pcn_mrc
------------

.. code-block:: text

   eq_valid_i      1               in
   eq_i            pcn_eq_req_t    in
   eq_ready_o      1               out
   data_valid_o    1               out  data subcarriers
   data_o          pcn_eq_rsp_t    out
   data_ready_i    1               in
   pilot_valid_o   1               out  pilot subcarriers, never refused
   pilot_o         pcn_pilot_t     out

``z = sum over the burst mask of conj(H_a) Y_a`` on one complex multiplier
(four cycles per subcarrier), and ``value = z / CSI`` in PAM units with 8
fractional bits through a shared reciprocal unit. ``weight`` is ``W`` of the
interface specification (section 5.4) in 2^-4 units. Pilots leave as ``z``.

5.15 pcn_demap
--------------

.. code-block:: text

   in_valid_i     1                in
   in_i           pcn_eq_rsp_t     in
   in_ready_o     1                out
   out_valid_o    1                out
   out_o          pcn_llr_beat_t   out
   out_ready_i    1                in

5.16 pcn_llr_out
----------------

.. code-block:: text

   sleep_i           1                in
   in_valid_i        1                in
   in_i              pcn_llr_beat_t   in
   in_ready_o        1                out
   m_axis_*                           out  stream port of the top level
   job_done_valid_o  1                out  pulse on the TLAST transfer
   job_done_o        pcn_job_done_t   out
   empty_o           1                out

The skid buffer holds 825 beats in SRAM.

5.17 pcn_sequencer
------------------

.. code-block:: text

   cfg_i              pcn_cfg_t          in   register copy
   arm_i              1                  in
   job_push_i         1                  in   RX_JOB write
   job_i              pcn_job_t          in   job fields, tag assigned here
   sample_count_i     32                 in
   detect_valid_i     1                  in
   detect_i           pcn_detect_t       in
   detect_pending_i   1                  in
   search_req_valid_o 1                  out
   search_req_o       pcn_search_req_t   out
   search_req_ready_i 1                  in
   search_abort_o     1                  out
   search_rsp_valid_i 1                  in
   search_rsp_i       pcn_search_rsp_t   in
   frontend control   preroll_o, lane_en_o, dc_track_o, agc_run_o, agc_freeze_o
   dc_i, step_*       from the front end, latched into the burst's pcn_cond_t
   job_cfg_o          pcn_cfg_t          out  shadow copy of the running job
   burst_valid_o      1                  out
   burst_o            pcn_burst_t        out
   burst_ready_i      1                  in
   reader_busy_i      1                  in
   reader_flushing_i  1                  in
   reader_pending_o   1                  out  no flush may start
   ifo_valid_i        1                  in
   ifo_i              pcn_ifo_rsp_t      in
   job_done_valid_i   1                  in
   job_done_i         pcn_job_done_t     in
   status_valid_o     1                  out  publish SYNC_*
   status_o           pcn_sync_status_t  out
   events_o           pcn_events_t       out  one-cycle pulses
   live_o             pcn_live_status_t  out
   clk_en_o           pcn_clk_en_t       out
   ram_sleep_o        pcn_ram_sleep_t    out

5.18 pcn_csr
------------

.. code-block:: text

   APB4 slave        psel_i .. pslverr_o as at the top level
   cfg_o             pcn_cfg_t           out
   arm_o             1                   out
   job_push_o        1                   out
   job_o             pcn_job_t           out
   status_valid_i    1                   in
   status_i          pcn_sync_status_t   in
   events_i          pcn_events_t        in
   live_i            pcn_live_status_t   in
   irq_o             1                   out

The sequencer raises every event as a one-cycle pulse in ``events_o``,
including ``queue_full`` and ``bad_job`` for pushes. The register file sets
``STATUS_OVERWRITTEN`` itself when ``status_valid_i`` arrives while a status
is pending, and takes ``JOB_DONE_INFO`` from ``live_i.done_tag`` and
``live_i.done_lost``.

6 Burst timeline
================

T0 is the cycle of the strobe of the training symbol's last sample. The
table gives the budget for ``SEARCH_WIN = 64``.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Ends (cycles after T0)
   * - Listen peak confirmed after the 32-sample hold-off
     - 150
   * - Fine search, two passes of 32 candidates (383 steps x 4 antennas)
     - 3,350
   * - P2 at the winner, CORDIC angle, metric peak
     - 3,650
   * - Training symbol read into the FFT
     - 7,750
   * - Data symbol 1 read, training spectrum written
     - 11,900
   * - Integer-offset search done (range 16 to 512)
     - 11,950 to 12,200
   * - First data bin of data symbol 1 in LLR order (worst position 583)
       written, equalized, first LLR
     - 14,400
   * - Requirement
     - 15,360

After acquisition the reader works through the backlog at one symbol per
4,096 cycles and is paced by arrival from data symbol 4 on. The back end
finishes a symbol within 4,096 cycles.

7 Flow control and descriptors
==============================

The receive side is a valid/ready chain from the reader to the stream
port. The capture writer never stalls. LLR backpressure fills the skid
buffer, then stalls the back end, the spectrum buffer, the FFT and the
reader, and finally shows up as lost symbols. Every symbol travels with its
``pcn_sym_desc_t`` and units switch burst context at descriptor boundaries.
The NCO's wait for the update of symbol ``m - 3`` cannot deadlock, because
that update needs only symbols up to ``m - 1`` to have entered the FFT.

8 Power
=======

Per-unit clock enables come from the sequencer through clock-gate wrappers.
In LISTEN only the capture write path, the listen detector, the listen
lane, the sample counter, the sequencer and the register file are clocked.
The fine engine is clocked only in SEARCH. The receive side is clocked
while it holds a burst. SRAMs that no context uses are put to sleep, which
deselects the macros because they have no sleep pin.
