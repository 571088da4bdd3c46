.. ============================================================================
.. architecture.rst : units, numerology, timing and unit design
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
   * - ``u_sequencer.u_dc_history``
     - ``pcn_dc_history``
     - DC estimates, the burst's gain log and the DC of every gain period
   * - ``u_sequencer.u_dc_history.u_store``
     - ``pcn_dc_store``
     - Kept DC estimates and the choice of a burst's estimate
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
     - Fine engine, clip sequence and help for ports 0 and 1
   * - 7
     - search port 3
     - Fine engine, clip sequence and help for ports 0 and 1

4.2 Margins
-----------

A sample ``t`` is readable once its word has been written and until the
word is overwritten 4,096 samples later. Requesters never read a sample
that is not yet written, because they wait until ``written_count_o > t``.
A read of an overwritten sample returns ``lost`` set. The reader starts a
symbol window only after the window's last sample is written.

Bit-reversed reading reads sample ``u`` of a window ``start + 4 x
bitrev(u)`` cycles after the read start. Sample ``u`` of the training
window is overwritten ``12,292 + 4 (u - BACKOFF)`` cycles after T0, so the
worst case (u = 31, bitrev(u) = 992) requires the training read to start by
``8,448 - 4 BACKOFF`` cycles after T0.

A burst read alone starts at ``3,753 + 4 (HOLDOFF + w - 32)`` cycles, or
``3,831 + 4 (HOLDOFF + w - 32)`` when its search takes the whole bound of
3,650 cycles. A flush block of the burst before is sent only while the
burst has not been handed over and frees the reader 4,116 cycles after it
starts, so it delays the read by less than 4,116 cycles, however late the
burst before was (interface specification, section 3.4). With ``w`` up to
6 and 8 cycles of slot phase the read starts by ``7,827 + 4 (HOLDOFF +
w)`` cycles. The sequencer refuses a job whose ``HOLDOFF + BACKOFF``
exceeds 128, which leaves at least 85 cycles, and about 460 cycles at the
reset values. A burst searched late behind a false alarm starts its search
up to 3,560 cycles late and is not covered by this margin.

5 Units and interfaces
======================

Every module has ``clk_i`` and ``rst_ni``. A gated unit receives its gated
clock as ``clk_i``. Valid/ready pairs follow AXI rules. A transfer happens
in a cycle where both are high, and a raised valid stays high with stable
payload until the transfer. Responses of the capture, conditioning and
spectrum buffer ports come a fixed number of cycles after the accepted
request, in order, and cannot be refused. The design of each unit is
given in section 9, under the subsection number of its port list.

5.1 pcn_frontend
----------------

The ports of ``pcn_frontend`` are listed below.

.. code-block:: text

   test_mode_i        1              in   opens every lane clock gate
   cfg_i              pcn_cfg_t      in   job shadow copy (register copy when idle)
   preroll_i          1              in   pulse, start of PREROLL: load listen_ant, clear fault hold
   lane_en_i          4              in   lanes that compute power, DC and clips
   dc_track_i         1              in   run all four DC estimators (PREROLL, after a burst)
   dc_restart_i       1              in   pulse, restart the DC estimators (end of a burst)
   agc_run_i          1              in   AGC loop may step (PREROLL, LISTEN)
   agc_freeze_i       1              in   hold the gain (candidate to burst end)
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
   power_o            4 x 16         out  log2 block power per lane at the current gain, 2^-3 per LSB
   step_valid_o       1              out  a gain step is recorded
   step_index_o       32             out  first sample at the new gain
   step_db_o          6 signed       out  step size, new minus old
   fault_o            1              out  listen fault hold active
   fault_event_o      1              out  pulse, fault declared

5.2 pcn_capture
---------------

The ports of ``pcn_capture`` are listed below.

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
   listen_old_missing_o 1                  out  y[t - 1024] not written in this run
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

The ports of ``pcn_condition`` are listed below.

.. code-block:: text

   cond_i       pcn_cond_t   in   coefficients of the burst
   in_valid_i   1            in
   in_i         in_t         in
   out_valid_o  1            out  fixed latency
   out_o        out_t        out

``cond_i`` holds the burst's gain log (section 9.17.4). Its newest step is
``step_valid``, ``step_index`` and ``step_db``, and the period before it
has the DC ``dc_pre``. The older steps are ``earlier[0..19]``, newest
first, each with the first sample at its new gain (``index``), the sum of
the steps from it to the final gain (``gain_db``) and the DC of the period
before it (``dc``). Every sample ``t`` of an input is corrected on its own,
where ``t`` is the input's ``index`` for a single response and ``index`` or
``index + 1`` for the two samples of a pair. For each antenna, with ``r``
the raw sample and every DC in raw x 16 units::

   before(e) = e.valid and (t - e.index) mod 2^32 >= 2^31
   (dc_k, s) = (dc, 0)                  if not before(newest)
             = (e.dc, e.gain_db)        e the oldest entry of earlier with before(e)
             = (dc_pre, step_db)        otherwise
   d   = 16 r - dc_k
   re1 = d.re
   im1 = round((GAIN x d.im + PHASE x d.re) / 2^14)
   (re2, im2) = round((re1, im1) x G(s) / 2^14)
   out = saturate16(re2, im2);   clip = r.re or r.im at -2048 or +2047

``G(s) = round(2^14 x 10^(s / 20))`` for s = -32..31, a constant table, and
``G(0) = 2^14``. Every ``round`` here is ``floor(x + 1/2)``. With
``earlier`` empty this reduces to the correction of a single step.

5.4 pcn_listen
--------------

The ports of ``pcn_listen`` are listed below.

.. code-block:: text

   sleep_i            1             in
   clear_i            1             in   clear history and sums (PREROLL)
   enable_i           1             in
   cfg_i              pcn_cfg_t     in   threshold, hold-off and I/Q correction
   listen_ant_i       2             in   antenna listening now
   cur_valid_i        1             in   from the front end
   cur_sample_i       pcn_iq_t      in
   cur_index_i        32            in
   old_valid_i        1             in   from the capture buffer
   old_sample_i       pcn_raw_t     in   y[t - 1024], raw
   old_missing_i      1             in   y[t - 1024] not written in this run
   old_index_i        32            in
   old_dc_i           pcn_iq_t      in   DC of the listen antenna
   step_valid_i       1             in   latest gain step of the AGC
   step_index_i       32            in   its first sample at the new gain
   step_db_i          6 signed      in   its size in dB
   detect_valid_o     1             out  pulse, confirmed peak
   detect_o           pcn_detect_t  out  T0 and its metric
   pending_o          1             out  threshold crossed, peak not yet confirmed

The correlator keeps ``Gamma(t) = sum over m = 0..255 of y[t-m] x
conj(y'[t-m-1024])`` and ``Phi(t) = sum over m = 0..255 of (|y[t-m]|^2 +
|y'[t-m-1024]|^2) / 2`` recursively with a 256-entry history. ``y`` is the
listen antenna's sample with its DC estimate removed and the I/Q correction
of its ``IQ_CORRa`` applied. ``y'`` is the delayed sample so corrected and
brought to the gain of the current one, scaled by the gain steps that the
AGC has made between the two, so that a step inside the cyclic prefix or
the training symbol leaves the peak at T0. A pair whose delayed sample
clipped adds the product of the two magnitudes to Phi, and a delayed
sample that capture did not write counts as zero. The threshold, the peak
and Gamma thus all see corrected samples. A sample is above threshold when ``|Gamma|^2 x 2^32 > THRESH^2 x Phi^2``. The peak is
the sample with the largest ``|Gamma|^2 / Phi^2`` (compared by
cross-multiplication) in a run above threshold. It is confirmed when
``HOLDOFF`` further samples have not exceeded it, and reported with its
metric ``|Gamma| / Phi`` in 2^-16 units.

5.5 pcn_fine_sync
-----------------

Type parameters ``req_t = pcn_search_req_t`` and ``rsp_t = pcn_search_rsp_t``.

The ports of ``pcn_fine_sync`` are listed below.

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
antenna whose last block power at the current gain from the front end
(section 9.1.2) is at least 176 (log2 of 22 in 2^-3 units, within 1 dB of
a full-scale square wave). A stuck or
saturated antenna would otherwise dominate the denominator of M and make the
healthy antennas fail the dead test. A detection that finds the search mask
empty is handled by the sequencer (section 9.17.5). The timing metric is formed
over the search mask. For antenna ``a`` in the search mask::

   P1_a(d) = sum n = 1..383  y_a[d + n] x y_a[d + 768 - n]
   R_a(d)  = sum n = 1..383  |y_a[d + n]|^2
   P2_a(d) = sum n = 1..127  y_a[d + 768 + n] x y_a[d + 1024 - n]
   M(d)    = sum_a |P1_a(d)|^2 / sum_a R_a(d)^2

The winner ``d^`` maximizes M, compared by cross-multiplication, and on
equal M the earlier candidate wins. The result passes when ``M >=
FINE_THRESH`` and the winner stands out from the window by the contrast test
of the interface specification (section 3.6) with ``CONTRAST`` of the
request, which rejects a tone or any other stationary signal.
``eps_frac = angle(sum_a conj(P1_a) P2_a) / 2 pi`` in 2^-16 turns, from a
CORDIC, with the sum over the burst mask defined below, or over the search
mask when the burst mask is empty. ``metric_peak`` is M in 2^-16 units,
saturated, formed by a shift-and-subtract division. ``power[a] = min(R_a >>
20, 0xFFFF)`` at the winner. ``clip_count[a]`` counts the clipped samples of
antenna ``a`` among ``d^ + 1 .. d^ + 1023``, the training symbol of the
winner, that were taken at the burst's final gain, saturated at 1,023. The
request carries the gain log that the sequencer latched at the detection
(``step_valid``, ``step_index``), the same one that the burst's
conditioning uses. A sample ``t`` is at the final gain when ``step_valid``
is clear or ``(t - step_index) mod 2^32 < 2^31``, which is the complement
of the conditioning's test for a sample to be scaled (section 5.3). The
sequencer clears ``step_valid`` unless ``(step_index - (T0 - 1343)) mod
2^32 < 2^31`` (section 9.17.4), so a step too old to matter can never read
as a later one.

The antenna masks are decided at the winner, over the antennas of the
search mask. With ``n`` the number of samples of ``d^ + 1 .. d^ + 1023`` at
the final gain (1,023 when ``step_valid`` is clear), an antenna is
saturated when

.. code-block:: text

   clip_count x 1023  >  SAT_LIMIT x max(n, 128)

so ``SAT_LIMIT`` is a number of clips per 1,023 samples at the final gain,
and the test is ``clip_count > SAT_LIMIT`` when the whole span is at that
gain. An antenna that clips only while the burst is present is caught. The
floor of 128 keeps a few clips just after a late step from excluding an
antenna on their own. An antenna is also saturated when more than 48
samples of ``d^ - BACKOFF .. d^ + 1023`` taken before the final gain
clipped (``early_count > 48``), with ``BACKOFF`` of the request. These are
the samples that the FFT window of the training symbol takes in. A step
after ``d^ + 1023`` leaves no sample at the final gain, and the whole range
then counts as early. An antenna is saturated as well when more than 8
samples of that range taken before the overdrive boundary clipped
(``overdrive_count > 8``). The boundary is the
newest step of the burst's gain log whose preceding period lay more than ``H`` dB above the final
gain, with ``H`` set by ``TARGET`` (interface specification, section 3.6).
The sequencer derives it from the latched log and the shadow ``TARGET``
and passes it in the request (``overdrive_valid``, ``overdrive_index``). A
sample ``t`` lies before it when ``overdrive_valid`` is set and ``(t -
overdrive_index) mod 2^32 >= 2^31``. A burst far above the listening level
clips on nearly every sample before its attack step. Those samples were
taken more than ``H`` dB above the final gain, so the boundary lies at or
after that step, and a burst whose attack step falls more than about 8
samples before ``d^ - BACKOFF`` loses every antenna that clipped, and is a
false alarm when that is every antenna. The
integer offset of such a training symbol is often wrong (section 9.5.5).

An antenna is dead when ``R_a x 2^DEAD_SHIFT`` is below the largest ``R``
of the search-mask antennas that are not saturated, so a saturated antenna
never makes the others dead. ``fft_exp`` follows from ``b``, the index of
the most significant one of that largest ``R``, which is also the largest
``R_a`` of the burst mask (the search mask less the dead and saturated
antennas) whenever that mask is not empty. It is 0
for ``b <= 22`` and ``min(10, (b - 21) >> 1)`` otherwise, and 0 when no
antenna of the search mask is left unsaturated. ``mask_cleared`` is set
when the burst mask is not empty but must be emptied, which the sequencer
then does. That is the case when the burst mask holds exactly one antenna
while an antenna of the search mask is saturated or an antenna of the
job's ``ANT_MASK`` (``job_ant_mask`` of the request) is not in the search
mask, and when an antenna of the search mask is saturated and ``4 x
sum_b |P1_a(d^)|^2 < 3 x sum_b R_a(d^)^2`` over the burst mask.

``lost`` is set when any capture response of the search came back flagged
lost, and ``pass`` is then clear whatever the metric. The sequencer handles
such a result as a failed search (section 9.5.10).

The response comes no later than 3,650 cycles after the request in a run
with ``SEARCH_WIN = 64``.

5.6 pcn_cordic
--------------

Parameters ``Width`` (data), ``Iterations``, ``Vectoring`` and ``OutShift``.
Angles are in turns, ``AngleWidth`` bits per turn (2^16 is one turn). One
input and one output per cycle, fixed latency, gain-compensated output
scaled by ``2^-OutShift`` (0 by default).

The ports of ``pcn_cordic`` are listed below.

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

The ports of ``pcn_reader`` are listed below.

.. code-block:: text

   burst_valid_i      1               in
   burst_i            pcn_burst_t     in
   burst_ready_o      1               out
   next_due_valid_i   1               in   a burst is searched or offered
   next_due_i         32              in   sample by which it can be handed over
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
   busy_o             1               out  windows or a flush block being sent
   flushing_o         1               out  flush block owed or being sent
   lost_event_o       1               out  pulse per lost symbol

Window ``m`` (m = 0 training, 1..NSYM data) starts at ``timing_index + 1280 m
- BACKOFF``. The reader waits until ``written_count_i`` passes the window's
last sample, then reads sample ``start + bitrev(p)`` for ``p = 0..1023`` and
sends antennas 0..3 of each sample on four consecutive transfers
(``offset = bitrev(p)``). ``first`` marks the first transfer of a window and
``final_sample`` the last. A symbol is lost when any of its reads returns
``lost``. The last data symbol is pushed out of the FFT either by one flush
block (``kind = SYM_FLUSH``, zero samples, no reads) or by the next burst's
training window, which takes the place of the flush block when the burst is
offered in time (section 9.7.4).

5.8 pcn_nco
-----------

The ports of ``pcn_nco`` are listed below.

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
of window ``m`` is rotated by ``exp(j 2 pi (Phi_m + w_m u))`` and halved
(section 9.8.3). An update
measured on symbol ``m`` (``apply_index = m + 3``) sets ``f_loop`` and the
phase step from window ``m + 3`` on, and the NCO waits for it before it
starts that window. An update is taken only when its ``serial`` is that of
the burst in progress. Flush blocks pass unrotated.

5.9 pcn_fft
-----------

The ports of ``pcn_fft`` are listed below.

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
``saturate16(round(2 Y / 2^fft_exp))`` with ``fft_exp`` from the symbol
descriptor (the block exponent), and ``sat`` marks a saturated bin. The
factor 2 undoes the halving in the NCO, so a bin keeps the scale for which
the fine engine chose ``fft_exp``.
``sat_event_o`` counts only bins of antennas in the burst mask, because an
excluded stuck antenna saturates by nature.

5.10 pcn_specbuf
----------------

The ports of ``pcn_specbuf`` are listed below.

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
   rd_req_ready_o    1                 out  low while the requested slot is written
   rd_rsp_valid_o    1                 out
   rd_rsp_o          pcn_spec_rsp_t    out  four antennas of one bin
   release_i         1                 in   slot no longer needed
   release_slot_i    1                 in

Training and data symbols are stored, flush blocks are dropped. Slots are
used alternately. Each slot has a memory bank of its own, so a read is
refused only in a cycle in which its own slot is written.

5.11 pcn_ifo
------------

The ports of ``pcn_ifo`` are listed below.

.. code-block:: text

   sleep_i      1               in
   in_valid_i   1               in   FFT output transfers (tap)
   in_i         pcn_fbin_t      in
   rsp_valid_o  1               out  pulse per training symbol
   rsp_o        pcn_ifo_rsp_t   out

For the training symbol, ``L[b] = log2(sum over the burst mask of |Y_a[b]|^2)``
is formed in fixed point, and for ``s = -IFO_RANGE .. min(IFO_RANGE, 511)``
the unit evaluates the metric of the interface specification, section 3.5.

.. code-block:: text

   Q(s)      = 8 Lambda(s) - W Z(s)
   Lambda(s) = sum k = 72..440 of L[(k + s + 512) mod 1024] - L[(k + s) mod 1024]
   Z(s)      = sum f in {-71..-1, +1..+71} of Lz[(f + s) mod 1024]
   Lz[0]     = min(L[1], L[1023]),  Lz[b] = L[b] for b = 1..1023

``W`` is ``ctx.ifo_charge`` of the training block, in units of 2^-3. The
receiver's DC bin enters ``Z`` through the smaller of its two neighbours,
so residual DC does not favour ``s = 0`` and every shift keeps 142 terms.
Four shifts are evaluated per cycle from edge differences. ``eps_int`` is the
maximizing ``s`` and ``peak_metric`` its ``Q``. On equal ``Q`` the shift of
smaller magnitude wins, and of two with equal magnitude the negative one.
``W = 0`` gives the decision of ``Lambda`` alone. The response carries
``ctx.tag`` and ``ctx.serial`` of the block, and a lost training symbol
gives ``valid = 0``.

5.12 pcn_chest
--------------

The ports of ``pcn_chest`` are listed below.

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
   pred_valid_i      1                 in   from the tracking loop
   pred_i            pcn_pred_upd_t    in
   eq_valid_o        1                 out  one per used subcarrier, LLR order
   eq_o              pcn_eq_req_t      out
   eq_ready_i        1                 in

The estimator reads bin ``(f + eps_int) mod 1024`` of symbol ``m`` for
subcarrier ``f`` and rotates it by ``j^(-eps_int x m)``. The integer-offset
result is matched to its training symbol by ``serial``. On the training
symbol it forms ``H_a[f] = Y_a / X[f]`` on the 738 training bins (sign,
multiple of pi/4 and power of two), smooths within each run of training
bins with a fixed filter, and stores the estimate and CSI. For data
symbols it sends every used subcarrier (pilots included) in the order of
the interface specification (section 5.2), one per four cycles at most,
and every request carries the start subcarrier ``S`` as ``start_sc``. The
training symbol is walked in the same cyclic order, so the first data
symbol can start while the least squares still runs.
The inner region ``|f| < 72`` is estimated per symbol from the symbol's own
pilots and the nearest trained estimates, after the known phase slope of
``BACKOFF`` is removed. The prediction sent after symbol ``m`` applies to
symbol ``m + 2`` and is matched to the burst by its ``serial``. It holds
absolute values, the phase ``thp`` in 2^-16 turns, the slope ``sgp``
in 2^-20 turns per subcarrier and ``weighted``, and the estimator turns the
estimate of subcarrier ``f`` by ``thp + sgp f`` (section 9.12.7).

5.13 pcn_track
--------------

The ports of ``pcn_track`` are listed below.

.. code-block:: text

   pilot_valid_i     1                 in   from the equalizer
   pilot_i           pcn_pilot_t       in
   nco_valid_o       1                 out
   nco_o             pcn_nco_upd_t     out  one per data symbol
   pred_valid_o      1                 out
   pred_o            pcn_pred_upd_t    out  one per data symbol up to NSYM - 2

The loop measures the common phase and the phase slope over the outer
pilots (``|f| >= 72``) of each data symbol, against the prediction that the
estimator turned them by. The inner pilots are left out because they also
form the inner channel estimate. An alpha-beta tracker with gains
``2^-KP_SHIFT`` and ``2^-KI_SHIFT`` (``pcn_track_loop``) keeps phase, slope
and their rates, and after every data symbol ``m`` it sends the NCO loop
frequency for window ``m + 3`` and the predicted phase and slope of symbol
``m + 2``, absolute values that the estimator applies as they are. A
prediction past NSYM is not sent. A lost symbol leaves the state alone.
Both updates carry the serial of the burst (``desc.ctx.serial``), and the
state restarts at data symbol 1 of every burst (section 9.13).

5.14 pcn_mrc
------------

The ports of ``pcn_mrc`` are listed below.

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
interface specification (section 5.4) in 2^-4 units. Pilots leave with
``z / CSI_ref`` in transmitted units, which is their equalized value
weighted by their CSI (section 9.14.3). ``start_sc`` passes from the
request to the response unchanged.

5.15 pcn_demap
--------------

The ports of ``pcn_demap`` are listed below.

.. code-block:: text

   in_valid_i     1                in
   in_i           pcn_eq_rsp_t     in
   in_ready_o     1                out
   out_valid_o    1                out
   out_o          pcn_llr_beat_t   out
   out_ready_i    1                in

Each beat carries the ``start_sc`` of its subcarriers.

5.16 pcn_llr_out
----------------

The ports of ``pcn_llr_out`` are listed below.

.. code-block:: text

   sleep_i           1                in
   in_valid_i        1                in
   in_i              pcn_llr_beat_t   in
   in_ready_o        1                out
   m_axis_*                           out  stream port of the top level
   job_done_valid_o  1                out  pulse on the TLAST transfer
   job_done_o        pcn_job_done_t   out
   empty_o           1                out

The skid buffer holds 825 beats in SRAM. ``TUSER`` carries ``start_sc`` in
bits 15:6 (interface specification, section 5.3).

5.17 pcn_sequencer
------------------

The ports of ``pcn_sequencer`` are listed below.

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
   frontend control   preroll_o, lane_en_o, dc_track_o, dc_restart_o, agc_run_o, agc_freeze_o
   dc_i, step_*       from the front end, to the DC history (section 9.17.3)
   job_cfg_o          pcn_cfg_t          out  shadow copy of the running job
   burst_valid_o      1                  out
   burst_o            pcn_burst_t        out
   burst_ready_i      1                  in
   next_due_valid_o   1                  out  SEARCH or HANDOVER
   next_due_o         32                 out  sample by which the burst is offered
   reader_busy_i      1                  in
   reader_flushing_i  1                  in
   ifo_valid_i        1                  in
   ifo_i              pcn_ifo_rsp_t      in
   job_done_valid_i   1                  in
   job_done_i         pcn_job_done_t     in
   status_valid_o     1                  out  publish SYNC_*
   status_o           pcn_sync_status_t  out
   gain_status_o      pcn_gain_status_t  out  SYNC_GAIN, with status_o
   events_o           pcn_events_t       out  one-cycle pulses
   live_o             pcn_live_status_t  out
   clk_en_o           pcn_clk_en_t       out
   ram_sleep_o        pcn_ram_sleep_t    out

5.18 pcn_csr
------------

The ports of ``pcn_csr`` are listed below.

.. code-block:: text

   APB4 slave        psel_i .. pslverr_o as at the top level
   cfg_o             pcn_cfg_t           out
   arm_o             1                   out
   job_push_o        1                   out
   job_o             pcn_job_t           out
   status_valid_i    1                   in
   status_i          pcn_sync_status_t   in
   gain_status_i     pcn_gain_status_t   in   taken with status_i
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
table gives the steps of a burst with ``SEARCH_WIN = 64`` and two or more
data symbols. The fine search result, the reader's windows and the first
LLR are taken from the records of ``make case-latency_p511`` (``IFO_RANGE
= 512``) in the run of ``make test`` on the release RTL. The listen, FFT,
integer-offset and least-squares steps were read from the handshakes of a
simulation of the same case, and of ``make case-smoke`` (``IFO_RANGE =
16``) where it differs, on the RTL before release 1.0, and were not read
again on the release RTL.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Ends (cycles after T0)
   * - Listen peak confirmed after the 32-sample hold-off
     - 142
   * - Fine search, requested at 143 (budget 3,650)
     - 3,715
   * - Training symbol read into the FFT from 3,753
     - 7,848
   * - Data symbol 1 read into the FFT, training spectrum written but its
       last 17 transfers
     - 11,944
   * - Block behind data symbol 1 (data symbol 2 or a flush block) enters
       from 11,945, last training bins leave
     - 11,962
   * - Integer-offset search done, ``SYNC_*`` published, range 16 and 512
     - 11,998 and 12,245
   * - Least squares of the 738 training bins, CSI_ref (section 9.12.5),
       measured with the search done at 12,234
     - 12,994
   * - First LLR, measured by ``make case-latency_m512`` and
       ``make case-latency_p511`` on the release RTL
     - 13,035
   * - Requirement
     - 15,360

After acquisition the reader works through the backlog at one symbol per
4,096 cycles and is paced by arrival from data symbol 4 on. The back end
finishes a symbol within 4,096 cycles. The first LLR of a one-symbol burst
follows the block behind its data symbol in the same way. A one-symbol
burst with the next burst right behind it waits for that burst's training
window (section 9.7.4), so its first LLR took 15,076 cycles in ``make
case-second_burst_n1_worst`` and the second burst's 13,035.

7 Flow control and descriptors
==============================

The receive side is a valid/ready chain from the reader to the stream
port. The capture writer never stalls. LLR backpressure fills the skid
buffer, then stalls the back end, the spectrum buffer, the FFT and the
reader, and finally shows up as lost symbols. Every symbol travels with its
``pcn_sym_desc_t`` and units switch burst context at descriptor boundaries.
The NCO's wait for the update of symbol ``m - 3`` cannot deadlock, because
that update needs only symbols up to ``m - 1`` to have entered the FFT.
The reader's wait for the next burst behind a last symbol (section 9.7.4)
ends within one block, and an update of an earlier burst never stalls a
newer one, because it carries the earlier burst's serial (section 9.17.1).

8 Power
=======

Per-unit clock enables come from the sequencer through clock-gate wrappers.
In LISTEN only the capture write path, the listen detector, the listen
lane with the gain loop and the listen-antenna check, the sample counter,
the sequencer and the register file are clocked. Each front-end lane has a
gate of its own behind the front-end gate (section 9.1.6), so the other
three lanes are clocked in LISTEN only while their DC estimators run after
a gain step, and they measure one block power in that time. The fine engine is clocked only in SEARCH. The four front-end
lanes are also clocked for the 256 samples after each accepted burst in
which the DC estimators run again (section 9.17.3). The receive side is clocked while
it holds a burst or LLRs are left to send, and while the reader waits for
the next burst behind a last symbol or sends a flush block (section
9.7.4). Its clock stops once the reader is idle, no burst is in flight or
offered and the stream port is empty. SRAMs that no context uses are put
to sleep, which deselects the macros because they have no sleep pin.

Each RAM wrapper that holds macros clocks them through a gate of its own,
which is open only in the cycles that access the RAM, because a macro draws
its clock-pin energy on every edge whether it is selected or not. The gate
serves every bank of the wrapper.

Power is measured on the synthesized netlist at the slow corner by ``make
power``, which runs synthesis first when no netlist is present. The
simulator runs the netlist with the kit's cell models from an
unknown state, the nets of the block are dumped over a window of cycles,
and OpenSTA's ``report_power`` reads the dump with every cell pin
annotated. The two modes are simulated and analysed side by side.

The listen window is cycles 16,000 to 27,264 of a job that listens on
antenna 0 to noise alone. Its PREROLL starts capture and the listen
detector at sample 656 and LISTEN begins at sample 2,000, so the detector's
sums cover 256 pairs well before the window, which starts near sample
4,000. The window is 2,816 samples long. This is a whole number of AGC
blocks (44 of 64 samples), turns of the listen history (11 of 256 pairs)
and periods of the sequencer's DC history (4 of 704 samples), and it holds
1,408 capture writes. The gain does not step in this job, so no DC window
after a step falls inside it.

The receive window is cycles 36,500 to 41,620 of the case
``evm_256qam_30db``, the symbol period in which the FFT takes data symbol
4 of the 256QAM burst. In it the reader and the FFT handle the 1,024
samples of each antenna for one symbol, the back end takes its 880 used
subcarriers with the 55 pilots, and the equalizer, the demapper and the
stream output each handle its 825 data subcarriers. The training symbol
and data symbols 1 to 3 are read from the capture buffer at one per 4,096
cycles, faster than they arrived, so a window over them would overstate
the steady receive power.

The unit table is formed from the power tool's report of every instance.
Registers, clock gates and macros count to the unit in their instance
name, and a combinational gate is shared evenly among the units of the
registers, macros and outputs that it drives. A unit is active in LISTEN
when its own cells draw more than 1 uW of internal power in the listen
window. The run fails when a cell pin is left without activity from the
dump, when a section of a report is missing or a line of it cannot be read,
when an instance of the netlist is missing from the instance report, when
the ratio misses its target, and when a unit outside the LISTEN set of the
first paragraph is active.

The figures below come from a run of ``make power`` on the current RTL
after ``make synth``. It took about 50 minutes on a machine shared with
layout runs and simulations, most of it in the netlist simulation of the
receive window. The power analysis is slow because the
tool evaluates every instance once and the complex AND-OR cells of the
library carry many internal-power tables each. The dynamic power (internal
and switching) by cell group is given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Group
     - LISTEN (mW)
     - 256QAM receive (mW)
   * - Registers
     - 4.57
     - 8.38
   * - Clock gates
     - 0.06
     - 0.19
   * - SRAM macros
     - 2.69
     - 33.75
   * - Combinational gates
     - 0.46
     - 4.38
   * - Total
     - 7.77
     - 46.70

The listen figure is 16.6 % of the receive figure (16.64 %), which misses
the target of at most 15 %, and ``make power`` fails on it. The sequencer
draws 3.69 mW in LISTEN and 3.70 mW in receive, almost all of it in its
registers, most of which are the 8,081 registers of the DC history (section 9.17.3,
``make synth-unit-pcn_dc_history``). The sequencer has no clock gate, so
they take every clock edge in every mode. Taking the sequencer's figure off
both modes would leave the listen figure at about 9.5 % of the receive
figure.

The FFT takes 28.5 mW of the receive figure. Leakage, mostly of the SRAM
macros, is 14.2 mW in LISTEN and 14.4 mW in receive and is not part of the
target.

In LISTEN the units below drew dynamic power in the same run, from the
unit table of ``make power``.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Unit
     - LISTEN (mW)
   * - Sequencer
     - 3.69
   * - Listen detector (history RAM 1.47)
     - 2.04
   * - Capture buffer and sample counter (macros 1.22)
     - 1.47
   * - Register file
     - 0.34
   * - Listen lane, gain loop, listen-antenna check and front-end outputs
     - 0.14
   * - Input registers, reset synchronizer and clock gates
     - 0.09
   * - Front-end lanes 1 to 3
     - 0.00

Lanes 1 to 3 take no clock edge in the window, and with their inputs held
at zero (section 9.1.6) their gates no longer follow the samples of the
other antennas. Every other unit, the receive side included, drew less
than 0.01 mW. Every unit active in LISTEN belongs to the LISTEN set of the
first paragraph, so the unit check of ``make power`` passes.

9 Unit design
=============

9.1 Front end
-------------

9.1.1 Lanes
~~~~~~~~~~~

``pcn_frontend`` holds one ``pcn_fe_lane`` per antenna, the gain loop
``pcn_agc`` and the listen-antenna check ``pcn_listen_fault``. Every lane
has a DC estimator, a block power meter and a clip counter. The gain word is
shared by all antennas.

The DC estimator is a growing average. After a restart, sample ``n``
(n = 1, 2, ..) enters with weight ``2^-s``, so the estimate follows the mean
of the samples seen since the restart and then becomes a 1,024-sample leaky
average. The accumulator has 28 bits per component, and the estimate is
bits 25:10 in raw x 16 units. A sample with a clipped component (-2048 or
+2047) is skipped and does not advance ``n``, so the estimate of an antenna
held at full scale stays as it was before the clipping began.

.. code-block:: text

   d   = 16 r - dc
   acc = acc + d x 2^(10 - s),   s = min(10, floor(log2 n))     (re and im alike)
   dc  = acc[25:10]

The estimators restart at the first PREROLL after reset, at every gain
step and when the sequencer's ``dc_restart_o`` marks the end of an accepted
burst (section 9.17.3). After a step the restart is held until the first
sample taken at the new gain.

The power meter squares the raw sample of every measured strobe, sums
``re^2 + im^2`` over a block of 64 measured samples into a 30-bit energy E,
and counts the samples with a component at -2048 or +2047. The block power
is the base-2 logarithm of the mean in 2^-3 units.

.. code-block:: text

   power = 0                                      for E < 64
   power = 8 (e - 6) + #{k : m >= T_k}             otherwise
   e = floor(log2 E),  m = floor(E 2^(7 - e))      (8-bit mantissa, 128..255)
   T_k = ceil(128 x 2^(k/8)),  k = 1..7  =  140, 153, 166, 182, 198, 216, 235

The largest power is 191. The lane's power and clip count change four
cycles after the strobe of the block's last sample. The lane also flags
whether its power was measured at the current gain. The flag is cleared by
every gain change and set with a new power, unless a gain change came
after the block's last sample. ``power_o`` shows the power of a flagged
lane and 0 for the others, while the gain loop and the listen-antenna
check read the power as it is.

9.1.2 Activity and blocks
~~~~~~~~~~~~~~~~~~~~~~~~~

A lane is active while its ``lane_en_i`` bit is set. The lane of
``listen_ant_o`` is also active while ``agc_run_i``, ``agc_freeze_i`` or
``dc_track_i`` is high, so the listen detector is fed through a search.
Only active lanes measure. All four DC estimators run on every strobe while
``dc_track_i`` is high, and during the DC window after a gain change
(section 9.1.3), whatever ``lane_en_i`` is.

A lane of ``ANT_MASK`` whose power is not flagged as taken at the current
gain is also active during the DC window, so after every gain step it
measures one block from the first sample after the settle blanking and
stops when that block's power appears. The block ends ``LATENCY + SETTLE +
64`` samples after the step, which leaves at least 16 samples of the
window for the lane's pipeline when ``SETTLE`` is at most 176. With a
longer ``SETTLE`` no such block is taken, and a lane idle in LISTEN has
no power at the current gain until it next measures.

A lane discards its partial block (a restart) when it becomes active and on
every gain change. The listen lane also restarts in the cycle after
``preroll_i`` or a fault, and when the loop resumes (``agc_run_i`` high,
``agc_freeze_i`` low and no fault hold, after any of them was not). A block
that the loop acts on was therefore measured entirely at one gain and while
the loop ran. Samples in the settle blanking of section 9.1.3 are not
measured by any lane.

9.1.3 Gain loop
~~~~~~~~~~~~~~~

The loop acts on the listen lane's block that ends with sample n. Its
decision is taken in the strobe cycle of sample n + 1, only if the loop runs
in that cycle, and a resulting gain change is applied on the clock edge that
ends the strobe cycle of sample a = n + 2. The decision is formed as below.

.. code-block:: text

   error = TARGET - power                         (2^-3 log2 units)
   db    = floor((1541 error + 2048) / 4096)      (3.0098 dB per log2 unit, round half up)
   no step while |db| <= DEADBAND
   step  = -32                                    if power >= 180 and db < -MAX_STEP (attack)
   step  = min(max(db, -MAX_STEP), MAX_STEP)      otherwise
   new   = min(max(gain + step, MIN_GAIN), MAX_GAIN)      a change only if new != gain

A block of raw samples at full scale on both components reads a power of
183, and a block in which most components clip reads close to it. Such a
block no longer measures the input, because its power stays near 183
however far the input is above full scale. The loop then takes the attack
step of 32 dB instead of ``MAX_STEP``, so the gain for a burst far above
the listening level falls by 32 dB at the first decision, and the next
blocks correct it in steps of at most ``MAX_STEP``. The attack depends on
the power alone, not on ``TARGET``, and it only replaces a step that would
otherwise be ``-MAX_STEP``. In the level sweep of the verification
specification, the blocks of the burst 20 dB above the listening level read
at most 179 and those of the burst 30 dB above it read 180 to 182. The
attack step is the largest step that the gain log and the listen
detector's step sums hold (-32 dB).

A pending step is dropped when the loop stops before sample a, and it is
not applied when the loop does not run in the strobe cycle of a. The change
and its timing are given in the table below, with ``L = LATENCY`` and
``S = SETTLE``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Sample
   * - Last sample seen with the old word on ``rf_gain_o``
     - a
   * - First sample taken at the new gain (``step_index_o``)
     - a + 1 + L
   * - Samples not measured (settle blanking)
     - a .. a + L + S
   * - First sample of the next block
     - a + L + S + 1
   * - Samples on which every DC estimator runs
     - a + 1 .. a + L + 256

The DC window after a step that falls inside a burst averages samples of
the burst itself. A burst then takes an estimate from before the step,
scaled by the step, when one exists and ``AGC_CFG.DC_SCALED`` is set
(section 9.17.3). The sequencer holds the loop while the listen
detector's ``pending_o`` is high, from 15 cycles after the strobe of the
candidate (section 9.4.5). A step needs the loop to run in the strobe cycle
of a, so a is at most the candidate's index plus 3 and ``step_index_o`` at
most T0 + L + 4. A restore of section 9.1.4 needs the loop to run only at
the block check in the strobe cycle of n + 1, so a restore found in the
last check before the hold is applied at a up to the candidate plus 4,
with ``step_index_o`` at most T0 + L + 5.

With no change the next block follows the last one without a gap. A step
therefore takes 64 + L + S + 2 samples, 86 at the reset values. The gain
word is 64 after reset. The first ``preroll_i`` after reset loads
``cfg_i.agc_init_gain`` through the restore path of section 9.1.4
(``init_load`` of ``pcn_frontend``), so it is applied even while the loop
is held and logged like a restore. From then on the word keeps its value
across jobs, and later PREROLLs do not load it.

The gain word, the pending word and the restore gain are stored as their
XOR with 64, so every register of the front end resets to zero. The front
end runs from a clock that is stopped until the first job, and the internal
reset has no falling edge at power-up. A two-state simulator therefore never
runs the reset branch of these registers and leaves them at zero, which is
then still the reset state.

The front end reports the last change, a restore of section 9.1.4
included, and the DC history logs every one it sees (section 9.17.4).
``step_valid_o`` is set by the first change after reset, ``step_index_o`` is
``a + 1 + LATENCY`` and ``step_db_o`` is the new word minus the old one,
saturated to -32..31. A restore can move the gain by more than 31 dB, and
then its logged size is saturated. This cannot happen inside a burst,
because the fault check is held with the loop. Two changes are at least
``66 + LATENCY + SETTLE`` samples apart, a block of 64 samples after the
blanking and the two samples of the decision, and this spacing sizes the
gain log.

9.1.4 Listen-antenna fault
~~~~~~~~~~~~~~~~~~~~~~~~~~

The check runs on the same decisions as the loop, only while the loop runs,
and also when ``AGC_CFG.EN`` is clear. A block is classified as below, with
``gain`` the word at which the whole block was measured.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Class
     - Condition
   * - dead
     - ``gain = MAX_GAIN`` and ``power < FLOOR``
   * - saturated
     - ``gain = MIN_GAIN`` and more than ``CLIP_LIMIT`` clipped samples
   * - in range
     - ``power >= FLOOR`` and at most ``CLIP_LIMIT`` clipped samples

An in-range block records its gain as the restore gain (64 after reset). A
dead or saturated block raises ``fault_event_o`` for one cycle, five cycles
after the strobe of the block's last sample, takes no gain step, and sets
the gain word back to the restore gain at sample n + 2 as in section 9.1.3.

With ``FAILOVER`` set, ``listen_ant_o`` moves to the first antenna of
``ANT_MASK`` after the faulty one in increasing order with wrap, and the
loop goes on there. An antenna on the record of failed antennas ends the
tour. When there is no such antenna, or ``FAILOVER`` is clear, the fault
hold is set instead. ``fault_o`` shows the hold, which stops the loop and
the check but not a restore already decided.

``preroll_i`` clears the hold. It also clears the record and loads
``listen_ant_o`` from ``cfg_i.listen_ant``, except while a failover is kept,
and then both stay as they are. A failover is kept from the cycle in which
it happens for as long as every condition below holds.

* ``cfg_i.failover_en`` is set.
* ``cfg_i.listen_ant`` equals the value loaded at the last ``preroll_i``,
  and that antenna is on the record.
* ``cfg_i.ant_mask`` holds ``listen_ant_o``.
* No fault has set the hold since.

``cfg_i`` is the live configuration outside a job and the shadow copy
inside one, so a register write is seen between jobs and at ``preroll_i``.
A failover inside a job leaves the listen detector unreliable for a while
(interface specification, section 7). The restore is logged saturated to
-32 dB (section 9.1.3), and the pairs whose current sample lies less than
1,024 samples after the restore scale their delayed sample, taken at the
gain of the dead antenna, by that limited size (section 9.4.3). The
detector is reliable again once its 256-pair sums hold no such pair. A
kept failover avoids this in every later job.

9.1.5 Listen output
~~~~~~~~~~~~~~~~~~~

``listen_valid_o`` follows every strobe by one cycle while the listen lane
is active. ``listen_sample_o`` is ``16 r - dc`` of the listen antenna,
saturated to 16 bits, with the DC estimate of the strobe cycle (before its
update by this sample), and ``listen_index_o`` is ``sample_index_i`` of the
strobe. ``listen_dc_o`` and ``dc_o`` show the registered estimates.

9.1.6 Lane clocks
~~~~~~~~~~~~~~~~~

Every lane is clocked through a gate of its own (``g_lane[k].u_gate``),
which is placed behind the front-end gate of the top level. A lane's gate is
open in the cycles listed below, which are the only cycles in which a
register of the lane can change, so a lane behaves exactly as it would on a
free clock.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cycle
     - Registers that change
   * - Strobe of a measured sample
     - Squares and their valid flag
   * - Strobe while ``dc_track_i`` is high or in the DC window of section
       9.1.3
     - DC accumulators and sample count
   * - DC restart
     - DC sample count
   * - Block restart (activation, gain change, listen-lane restart)
     - Block count, energy and clip count
   * - A block still in the lane's pipeline (``busy_o``)
     - Accumulation, normalization, ``power_o``, ``clips_o`` and
       ``block_valid_o``

In LISTEN only the listen lane measures, apart from the block that each
lane of ``ANT_MASK`` measures inside the DC window after a gain change
(section 9.1.2). The other three lanes take edges only during the DC
restart and DC window after a gain change, in the cycle of the change and
for at most four cycles after their last measured strobe, which follows
the entry into LISTEN and a listen-antenna failover.
``test_mode_i`` opens every lane gate.

A stopped clock does not keep the lane's arithmetic still, because the
samples of all four antennas change at every strobe. Each lane therefore
ANDs its raw input with its enable, ``measure_i`` or ``dc_run_i``, which
are the only conditions under which a register of the lane takes the
sample. While both are low the squarers, the DC difference and the clip
tests see zero. The gate adds one AND level ahead of the squarers and
changes no result and no cycle.

9.2 Capture buffer
------------------

9.2.1 Schedule
~~~~~~~~~~~~~~

``pcn_capture`` keeps its 2,048 x 192 words in a single-port RAM
(``pcn_ram_sp``). Sample t of all four antennas sits in bits 95:0 of word
``t[11:1]`` for even t and in bits 191:96 for odd t, each half a
``pcn_raw_vec_t``.

The RAM makes one access per cycle on the 8-cycle frame of section 4.1.
Even or odd is bit 0 of the sample count. With strobes every fourth cycle
the even strobe falls in phase 3 and the odd strobe in phase 7. The phase
counter runs freely from reset and is set back to 0 after every odd strobe,
so a restart of the strobes realigns it. The accesses of the phases are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Phase
     - Owner
     - Access
   * - 0
     - write
     - Word of the pair whose odd strobe was in the cycle before
   * - 1
     - listen
     - Word of ``written_count_o - 1024``, only after a write in phase 0
   * - 2, 3
     - search ports 0, 1
     - Word of the requested even index
   * - 4, 5
     - reader
     - Word holding the requested index
   * - 6, 7
     - search ports 2, 3
     - Word of the requested even index

9.2.2 Writes and counts
~~~~~~~~~~~~~~~~~~~~~~~

``sample_count_o`` counts strobes since reset, so a sample's index is the
count in its strobe cycle. A pair is written in phase 0 when ``write_en_i``
was high at both of its strobes. ``written_count_o`` becomes the odd index
plus one at the end of that phase, so it is W in phases 1..7 of the frame.
``written_count_o`` counts whole words only. The counter needs every
strobe, so the top level must keep the clock of ``u_capture`` running while
strobes arrive. Its data registers load only on use.

9.2.3 Read ports
~~~~~~~~~~~~~~~~

``search_req_ready_o[p]`` is high in the phase of port p and
``reader_req_ready_o`` in phases 4 and 5, unless ``sleep_i`` is high. Ready
depends on the phase alone. A request is served in the cycle it is accepted
and its response is valid exactly two cycles later. Responses of a port come
in request order. A search request must have an even index, and every
request must have ``index < written_count_o``. Both are asserted.

``lost`` is decided in the acceptance cycle by the rule below, where ``R``
is the number of samples written in the current run (section 9.2.4),
counted up to 4,096 and held there.

.. code-block:: text

   lost = (written_count_o - index) mod 2^32 > R

The write of a frame comes before every read of that frame, and
``written_count_o`` in phases 2..7 already counts it, so the rule has no
slack. Word ``t[11:1]`` is overwritten by the write that makes
``written_count_o = t + 4097`` or ``t + 4098``, which is exactly where
``lost`` begins once the run holds 4,096 samples. In a shorter run ``lost``
begins at the first sample of the run, so a read of a word left from an
earlier run, or never written, is flagged like an overwritten one.

Both margins are checked by assertions against a record, kept only in
simulation, of the pair last written to each word. A read not flagged
``lost`` must find its own pair in the word, not an older one (the sample
was never written) and not a newer one (it was overwritten), and a read that
finds a newer pair must be flagged ``lost``. The listen read must find the
pair of ``W - 1024`` once the run is 1,024 samples long.

A search response carries both samples of the word (``sample[0]`` is the
requested even index), a reader response the requested sample. All ports
share one response register, so ``search_rsp_o`` and ``reader_rsp_o`` are
valid only with their own valid bits.

9.2.4 Delayed listen samples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After a write in phase 0 of a frame with ``W = written_count_o``, phase 1
reads the word of ``W - 1024``. ``listen_old_valid_o`` is high in phase 3
with ``y[W - 1024]`` and in phase 7 with ``y[W - 1023]``, both of
``listen_ant_i`` as it is in phase 2, and ``listen_old_index_o`` gives the
index. With regular strobes these are the strobe cycles of samples W and
W + 1, so the delayed sample arrives in the strobe cycle of its partner.

A strobe with ``write_en_i`` low ends the run of writes, and the next pair
written starts a new one, so a run holds only samples written without a
gap. For an index below the first sample of the run, that is for the first
1,024 samples written in the run, ``listen_old_o`` is zero and
``listen_old_missing_o`` is high.

9.3 Conditioning
----------------

``pcn_condition`` applies the correction of section 5.3 to every antenna of
every sample of a capture response, with ``cond_i`` taken in the input
cycle. Every rounding is round half up, done as ``(x + 2^13) >> 14`` with an
arithmetic shift.

The parameter ``Passes`` sets how many cycles one input takes. The datapath
is built for ``lanes / Passes`` antenna samples, where the lanes are four
for a single response and eight for a pair. The first pass is taken from
the input and the others from a copy of the input, of the DC and gain of
each sample's period and of the I/Q coefficients, held in the input cycle,
so the results do not depend on ``Passes``. The instances use the settings
below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - Instance
     - ``Passes``
     - Input spacing
     - Latency (cycles)
   * - ``u_cond_reader``
     - 1
     - 1
     - 5
   * - ``u_cond_search[0..3]``
     - 8
     - 8
     - 12

The latency is ``4 + Passes`` from ``in_valid_i`` to ``out_valid_o``. Inputs
closer than ``Passes`` cycles are not allowed, which is asserted. A search
port delivers one pair per 8-cycle frame, so ``Passes = 8`` keeps up with it
and needs one lane of multipliers instead of eight.

The gain period of every sample is found in its input cycle. The input's
index is compared with the newest step and with the 20 older entries of the
log at once, one 32-bit subtraction each. The log is ordered newest first
with its valid entries first, so the steps that a sample precedes form a
prefix, and the last of them is picked by a one-hot AND-OR over the
entries' DC and ``gain_db``, followed by the lookup of ``G``. The compare,
the pick and the DC subtraction of stage 1 share a cycle, which keeps the
latency at ``4 + Passes``. Synthesized alone for the slow corner at
2,778 ps, that path leaves +1,061 ps in the reader's instance (``make
synth-unit-pcn_condition``: 22,720 cells, 1,502 registers, 2,895 um^2).

The two samples of a pair each get their own period, DC and gain, and go
through the same arithmetic as a reader sample. Sample ``t + 1`` shares the
subtraction of sample ``t``, and precedes a step when that difference plus
one is negative modulo 2^32. Its pick and lookup run beside those of sample
``t``. In a search instance they feed only the held copy, because the first
pass takes sample ``t``.

The pipeline stages are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - ``d``, clip flags, coefficients and ``g = G(gain_db)`` of the pass
       registered
   * - 2
     - ``GAIN d.im`` and ``PHASE d.re``, 16 x 17 bits
   * - 3
     - ``im1``
   * - 4
     - ``re1`` and ``im1`` times the low and the high 10 bits of g
   * - 5
     - Partial products joined, rounded and saturated

``G`` is the 20-bit table ``pcn_gain_table``, written by
``scripts/gen_gain_table.py``. With g = 2^14 the step stage passes its
input unchanged.

A sample that clipped before a step is scaled like any other of its
period, so its components end near ``2048 x 16 x G(s) / 2^14`` with the
phase bent by clipping each component on its own, and its clip flag is
passed on unchanged. The fine engine uses these samples in its sums, and
an antenna with more than 8 such clips among ``d^ - BACKOFF .. d^ + 1023``
before the overdrive boundary, or more than 48 before the final gain, is
saturated (section 5.5). Clipped samples before ``d^ - BACKOFF`` count in no
test, and the symbol reader passes those of its window to the FFT of the
training symbol, from which the least-squares estimate is formed. Every
step inside the burst's span is in the log (section 9.17.4), so a sample
before an earlier step is brought to the final gain like the others.

9.4 Listen detector
-------------------

9.4.1 Pairing
~~~~~~~~~~~~~

``pcn_listen`` holds the last current and the last delayed sample it
received, and registers the delayed sample less its DC estimate in the
cycle after it arrives. When the indices differ by exactly 1,024 and that
difference is registered, the pair enters the pipeline. When they differ otherwise, the one behind in index is dropped,
because its partner can no longer arrive. Inputs are taken only while
``enable_i`` is high, ``sleep_i`` low and ``clear_i`` low. In the top level
a pair enters two cycles after the strobe of its current sample, at most
once every four cycles, which is asserted.

9.4.2 Correlation
~~~~~~~~~~~~~~~~~

Both samples of a pair take the I/Q correction of section 5.3 with
``GAIN`` and ``PHASE`` of ``cfg_i.iq_corr[listen_ant_i]``. The current
sample ``c`` arrives from the front end as ``16 r - dc`` saturated to 16
bits (section 9.1.5) and is corrected as it is. The delayed sample is
formed from ``r_old``, which is ``old_sample_i``, with dc the value of
``old_dc_i`` in the cycle after ``old_valid_i``, which in the top level is
the estimate after the update by the current sample's strobe. The steps
``s`` are those of section 9.4.3 and G is the table of section 5.3.

.. code-block:: text

   a.re = c.re
   a.im = sat16((GAIN c.im + PHASE c.re + 2^13) >> 14)
   d    = 16 r_old - dc                                       (17 bits)
   im1  = (GAIN d.im + PHASE d.re + 2^13) >> 14              (20 bits)
   b.re = sat16((d.re G(s) + 2^13) >> 14)
   b.im = sat16((im1 G(s) + 2^13) >> 14)
   b    = 0                                      when old_missing_i

Each pair gives one history entry of three 32-bit words.

.. code-block:: text

   p.re = sat32(a.re b.re + a.im b.im),   p.im = sat32(a.im b.re - a.re b.im)
   e    = floor((|a|^2 + |b|^2) / 2)
   e    = mag(a) mag(b)             when r_old has a part at -2048 or +2047
   mag(x) = max(L + ceil(S / 4), ceil((27 L + 19 S) / 32))
   L = max(|x.re|, |x.im|),   S = min(|x.re|, |x.im|)
   Gamma += p - p_expired,   Phi += e - e_expired       (40 bits each)

A clipped delayed sample keeps roughly its phase but not its magnitude,
which can lie far from that of the current sample once it is brought to
the current gain. With the mean of the two squares such a pair would lower
the metric of every window that holds it, and a window that sheds it while
moving past T0 would peak late, the more so after a gain step, because
every pair carries the gain of its current sample. With the product of the
magnitudes a clipped pair of the cyclic prefix weighs on the metric about
as a matched pair does, and a clipped pair on noise as a noise pair does.
``mag`` follows the chords of ``|x|`` through ``S / L`` = 0, 1/2 and 1
from above, and lies between ``|x|`` and 3.2 % above it for ``L`` of 1024
or more. It never reads low, so
every pair keeps ``|p| <= e + 1/2`` and ``|Gamma| <= Phi + 128`` holds
also for a stretch stuck at full scale, where both samples are equal. A pair whose delayed sample was never
written (section 9.2.4) keeps the energy of its current sample in Phi, and
a detection therefore needs most of its window to hold written pairs.

The I/Q products of both samples are registered in stage 1 and rounded in
stage 2, beside the lookup of ``G(s)``. The DC difference of the delayed
sample is registered before the pair launches, which keeps the subtraction
out of the multiplier's cycle, so the correction adds no stage and
``pending_o`` keeps its timing. The magnitudes of a clipped pair are
registered in stage 5 and multiplied in stage 6, in place of the sum of
squares.

The history is a 256 x 96 single-port RAM (three 256x32 macros) on one
pointer. It is read when the scaled sample ``b`` is registered, three cycles
after the pairing cycle, and written three cycles after the read, before
the next pair can reach it. A fill counter counts entries written since
the last clear. The entry read is subtracted only while the counter is 256,
so ``clear_i`` takes one cycle. The sums and the pipeline are cleared with
it, and a pair of a sample strobed before the clear never enters the sums.
Only samples whose sums cover 256 pairs are tested.

9.4.3 Gain steps
~~~~~~~~~~~~~~~~

Every new step the AGC reports (``step_valid_i`` with a ``step_index_i``
other than the last one seen, and a size other than 0) takes a free entry
of a 16-entry list holding its index and its size. For the pair of current
sample ``t``, ``s`` is the sum of the sizes of the entries whose age ``(t - index) mod 2^32`` is
below 1,024, limited to -32..31 dB, so ``b`` carries the gain of sample
``t``. An entry is freed when a current sample arrives whose age
``(t - index) mod 2^32`` for it lies between 1,032 and 2^32 - 65, which
leaves eight samples for the last pair that needs it to launch and keeps
the steps up to 64 samples ahead. The list is kept through ``clear_i``,
because the pairs after a late PREROLL still reach back to the steps before
it. An attack step of section 9.1.3 followed by a further step down inside
1,024 samples leaves ``s`` at its limit of -32 dB. The delayed sample of
such a pair was normally taken before the attack while the input clipped,
and the pair then takes the energy of a clipped pair (section 9.4.2). The AGC steps no more than
once in ``66 + LATENCY + SETTLE`` samples (section 9.1.3), so at most 16
entries are in use, which is asserted. The sum of the sizes with the table
lookup, and the two partial products of ``d x G(s)`` (low and high 10 bits
of G, joined and rounded in the next stage) add three pipeline stages ahead
of the correlation.

9.4.4 Metric tests
~~~~~~~~~~~~~~~~~~

Each tested sample is reduced to a 15-bit Phi by one shift for Gamma and
Phi. ``|Gamma| <= Phi + 128`` keeps the shifted Gamma within 17 bits, which
is asserted. The tests are formed as below.

.. code-block:: text

   s = max(0, bitlength(Phi) - 15),   Gn = Gamma >> s,   Pn = Phi >> s
   A = Gn.re^2 + Gn.im^2,   B = Pn^2
   above threshold:   A x 2^32 > THRESH^2 x B
   greater than peak: A x B_peak > A_peak x B

Products wider than 17 x 16 bits are formed from partial products in one
stage and summed in the next.

9.4.5 Peaks
~~~~~~~~~~~

The peak search has three states. In IDLE a sample above threshold becomes
the candidate and ``pending_o`` rises. In CANDIDATE a greater sample
replaces the candidate, and any other sample counts towards the hold-off.
When ``HOLDOFF`` samples have followed the candidate without replacing it,
the candidate is confirmed (with ``HOLDOFF = 0`` at once) and the state
becomes CONFIRMED. There a sample below threshold returns to IDLE and a
greater one starts a new candidate in the same run.

``detect_o.peak_index`` is the candidate's index (T0), and
``detect_o.peak_metric`` is formed as below, which is
``floor(2^16 |Gn| / Pn)``.

.. code-block:: text

   metric = 0xFFFF                                    if A_peak >= B_peak
   metric = floor(sqrt(floor(A_peak 2^32 / B_peak)))  otherwise

A restoring division (32 cycles) and a digit-by-digit square root (16
cycles) start when a candidate is taken and restart with every replacement.
``detect_valid_o`` is high for one cycle 16 cycles after the strobe of
sample T0 + HOLDOFF when the metric is ready, which it is for
``HOLDOFF >= 12``, and otherwise in the cycle after it is. Until then no new
candidate is taken, so the next candidate is at least 13 samples after T0
for every ``HOLDOFF``. With ``HOLDOFF = 32`` the detection comes 144 cycles
after the strobe of T0. A pair enters the pipeline two cycles after the
strobe of its current sample and reaches the peak search (stage 12) twelve
cycles later. ``pending_o`` is therefore high from 15 cycles after the
strobe of the candidate until the cycle of ``detect_valid_o``, that cycle
included.

9.4.6 Detection record
~~~~~~~~~~~~~~~~~~~~~~

Every time a candidate is taken, the detector also latches the normalized
correlation ``Gn`` of that sample (the 17-bit ``Gamma >> s`` of section
9.4.4) and a clip flag, and the detection reports them in
``detect_o.gamma_re``, ``detect_o.gamma_im`` and ``detect_o.cp_clip``.
A replacement candidate overwrites them with its own, so the record always
belongs to its peak index, and a detection kept behind a running search
keeps its own values. Gamma carries the gain-step compensation of section
9.4.3, because every pair in its sum does. The sequencer passes the three
fields to the fine engine with the search (section 9.5.11).

``cp_clip`` is set when one of the 256 pairs in the sums had a raw part of
the listen antenna at -2048 or +2047 in its current or its delayed sample.
The delayed sample arrives raw and is tested as it is. The current sample
arrives as ``16 r - dc`` saturated to 16 bits, formed with the DC estimate
of its strobe cycle (section 9.1.5), which is one cycle before
``cur_valid_i``. The detector registers ``old_dc_i`` in every cycle, adds
that estimate back and compares ``16 r`` with -32,768 and +32,752. A
current part saturated at -32,768 or +32,767 also counts as clipped,
because ``16 r`` cannot be recovered from it. This widens the raw test only
for a sample within ``|dc| / 16`` raw steps of full scale, on the side
towards which the DC estimate pushes it, and the bit-true model must
follow the same rule.

A counter of the pairs since the last clipped one runs beside the sums. It
is 0 after a clipped pair, counts up to 256 and stays there, and
``clear_i`` sets it to 256. A tested sample is flagged while the counter
is below 256, which covers exactly the pairs of its Gamma. The clip test of
a pair travels down the pipeline with it.

The detector keeps Gn and the flag in stage 9 and latches them from there
when stage 12 takes the candidate. Pairs launch at most once every four
cycles, so stage 9 still holds the sample that stage 12 decides on, and an
assertion compares A of stage 12 with the squares of the stage-9 Gn. The
record adds about 155 flops (32 of them for the DC estimate) and the adders
of the DC add-back, and it leaves the timing of ``detect_valid_o`` as it
was.

9.5 Fine timing engine
----------------------

9.5.1 Structure
~~~~~~~~~~~~~~~

``pcn_fine_sync`` evaluates M(d) of section 5.5 over the search window,
picks the winner, tests its contrast against the window, and forms the
fractional offset, the metric peak, the antenna energies, the clip counts
and the antenna masks of the winner. It is built from the modules below,
all in ``rtl/acq``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Content
   * - ``pcn_fine_sync``
     - Request and pass sequencing, P2 sequencing, applied fraction,
       response
   * - ``pcn_fine_step``
     - Window loads and the step sequence of one pass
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
     - Squares, numerator and denominator, arg max by cross-multiplication,
       squares of the winner
   * - ``pcn_fine_contrast``
     - Window sums of numerator and denominator, contrast test
   * - ``pcn_fine_clip``
     - Clip counts of every candidate span and wide range
   * - ``pcn_fine_angle``
     - Sum of conj(P1_a) P2_a, normalization, CORDIC angle of the sum and
       of the listen detector's Gamma
   * - ``pcn_fine_result``
     - Metric peak division, power, saturated and dead masks, ``fft_exp``,
       one-antenna and burst-mask metric tests
   * - ``pcn_fine_mult``
     - Wide multiplier split into registered partial products

9.5.2 Reads
~~~~~~~~~~~

Every read returns a pair of samples of all four antennas. The engine reads
three kinds of sequence. The forward sequence of a pass holds samples
``base + 1 .. base + 414`` in rising order and the backward sequence samples
``base + 798 .. base + 385`` in falling order, where ``base`` is the first
candidate of the pass. After the winner d is known the same two sequences
carry ``d + 769 .. d + 895`` and ``d + 1023 .. d + 897`` for P2. The clip
sequence holds ``d0 - BACKOFF .. d0 + SEARCH_WIN + 1022`` once, where d0 is
the first candidate and ``BACKOFF`` comes with the request. It starts on
the pair that holds ``d0 - BACKOFF``, and the clip counts sort its samples
by index, so the other sample of that pair counts nowhere.

Port 0 reads the forward sequence and port 1 the backward one. Ports 2 and
3 help them while their queue has at least three free entries, which covers
the window loads and P2, and otherwise read the clip sequence. A request
is committed to a port register when its pair has been written
(``written_count_i - index - 2``, taken modulo 2^32, below 2^31), its queue has a free entry and the port
register is empty, and it then waits for the port slot with a stable
payload. Each port keeps a four-entry queue of tags (destination and queue
entry) for its requests in flight, so the responses of a port may come at
any fixed latency up to about 30 cycles. Two ports of one direction must
not answer in the same cycle, which holds while all four ports have the
same latency.

9.5.3 Passes
~~~~~~~~~~~~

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

9.5.4 Arg max
~~~~~~~~~~~~~

The arg max forms ``num = sum_a |P1_a|^2`` and ``den = sum_a R_a^2`` over
the antennas of ``ant_mask`` for one candidate per cycle and compares
``num_c x den_b`` with ``num_b x den_c`` exactly. The comparison takes five
cycles from reading a best to writing it back (a register stage after the
read, three multiplier stages and the compare), so five bests are kept and
candidates go to them in turn. After the last candidate the bests 1 to 4
are folded into best 0. On equal M the lower candidate index wins, which
gives the same winner as a scan in candidate order. A candidate with
``den = 0`` (every masked sample zero) is taken as 0 / 1 in the comparison
and in the metric peak, and as 0 / 0 in the sums of the contrast test.
After the fold the two cross multipliers are idle, and the contrast test
(section 9.5.7) passes its operands through them once. In the cycle the
fold ends, the winner's P1 and R are loaded back into the input registers
and pass the squarers once more. The input registers then hold, so the
per-antenna ``|P1_a|^2`` and ``R_a^2`` of the winner stay at the squarers'
outputs until the next search, and the result module reads them there
(section 9.5.5). No best keeps them.

9.5.5 Results
~~~~~~~~~~~~~

The response fields are formed as listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Forming
   * - ``timing_index``
     - First candidate plus the winner index, modulo 2^32
   * - ``pass``
     - ``metric_peak >= fine_thresh``, which equals ``M >= fine_thresh``
       in 2^-16 units, and the contrast test of section 9.5.7
   * - ``metric_peak``
     - ``min(0xFFFF, floor(num x 2^16 / den))`` by 16 steps of restoring
       division. ``num >= den`` saturates at once
   * - ``eps_frac``
     - Angle of ``sum_a conj(P1_a) P2_a`` over the burst mask (the search
       mask if the burst mask is empty) in 2^-16 turns. The sum is shifted right until its larger part fits in 22 bits
       and then vectored by a 24-bit CORDIC with 20 iterations. The products
       start when the P2 sums are drained and the masks are known
   * - ``eps_applied``
     - ``eps_frac`` refined by the cyclic-prefix estimate, 18 bits signed
       (section 9.5.11)
   * - ``cp_used``
     - Set when the cyclic-prefix estimate entered ``eps_applied``
   * - ``power``
     - ``min(R_a >> 20, 0xFFFF)`` of the winner, 0 outside the mask
   * - ``clip_count``
     - Clipped samples at the final gain among ``d + 1 .. d + 1023``, 0
       outside the mask
   * - ``sat_mask``
     - ``clip_count x 1023 > SAT_LIMIT x max(n, 128)``, ``early_count >
       48`` or ``overdrive_count > 8``, antennas of the mask only, with
       ``n`` the span samples at the final gain, ``early_count`` the
       clipped samples of ``d - BACKOFF .. d + 1023`` before the final gain
       and ``overdrive_count`` those before the overdrive boundary (section
       5.5)
   * - ``lost``
     - Any response of the search flagged lost by the capture buffer
   * - ``dead_mask``
     - ``R_a x 2^DEAD_SHIFT < R_ref``, antennas of the mask only, where
       ``R_ref`` is the largest ``R`` of the mask antennas that are not
       saturated
   * - ``fft_exp``
     - From the top bit b of ``R_ref``, 0 for ``b <= 22`` or ``R_ref = 0``,
       else ``min(10, (b - 21) >> 1)``
   * - ``mask_cleared``
     - The burst mask (the mask less the dead and saturated antennas) is
       not empty and the one-antenna test or the burst-mask metric test
       below holds. The sequencer then takes an empty burst mask

Clip counts come from three base counts over the ranges of the first
candidate and three 64-bit maps per antenna. The final base counts the
clips at the final gain among ``d0 + 1 .. d0 + 1023``, the span of the
first candidate. The early base counts the clips before the final gain and
the overdrive base those before the overdrive boundary, both among ``d0 -
BACKOFF .. d0 + 1023``, the wide range of the first candidate. The head
map holds the clipped samples of the first ``SEARCH_WIN - 1`` samples of
the span, the wide head map those of the wide range, and the tail map
those of the ``SEARCH_WIN - 1`` samples after both, at every gain. The
count of candidate k is its base count less the bits of its head map below
k plus the tail bits below k, so the final count covers
``d0 + k + 1 .. d0 + k + 1023`` and the other two cover
``d0 + k - BACKOFF .. d0 + k + 1023``.
The counts are read at the winner's index, which makes the span ``d^ + 1
.. d^ + 1023``, the training symbol of the winner less its first sample,
and the wide range ``d^ - BACKOFF .. d^ + 1023``, the samples that the FFT
window of the training symbol takes in. Whether a sample is at the final
gain is decided from ``t - step_index`` in the register stage after the
response, where sample ``t + 1`` of a pair is at the final gain also when
``t - step_index`` is -1, and only the base counts use it. A sample is
placed before the overdrive boundary in the same stage by the same rule,
with ``overdrive_index`` in place of ``step_index``. The early and
overdrive bases are 11 bits wide, because the wide range holds up to 1,152
samples.

Because the samples before the final gain lie below ``step_index``, they
fill the low end of each map. The early boundary is registered after the
request as ``step_index - d0 - 1`` for the head map, that less 1,023 for
the tail map and ``step_index - d0 + BACKOFF`` for the wide head map, each
limited to 0..64 and 0 when negative or not valid. The overdrive boundary
splits the wide head and the tail map in the same way, from
``overdrive_index``, and one function forms all five limits. The
popcounts of the head and tail maps run twice on the same logic. The query
cycle counts their bits below k, and the next cycle those below the
smaller of k and the map's early boundary. In that same cycle three more
sets of popcounts count the wide head bits below the smaller of k and its
early boundary, and the wide head and tail bits below the smaller of k and
their overdrive boundaries. The count at the final gain is the final base
less the head's bits at the final gain plus the tail's, ``early_count`` is
the early base less the wide head's early bits plus the tail's, and
``overdrive_count`` is formed from its own base and popcounts in the same
way. All three are formed in the third cycle. The early test
(``early_count > 48``) and the overdrive test (``overdrive_count > 8``)
leave one flag each per antenna, and their OR is the early flag that the
result module receives.

``n`` is formed in the same module as ``d0 + 1024 - step_index`` plus the
winner's index k, limited to 128..1023 (1,023 with ``step_valid`` clear,
128 when negative). The difference ``d0 + 1024 - step_index`` is
registered after the request. The index is added and the sum limited in
the query cycle, and ``SAT_LIMIT x n`` is formed in its own multiply stage
next to the count. The result module compares it with ``clip_count x
1023``, a shift and a subtraction, in its saturation stage, and ORs in the
early flag. The unit test checks the counts, through ``clip_count`` and
``sat_mask``, against a reference that sums the clip flags over exactly
these samples.

The limits of 48 and 8 have no register field, and they apply to the wide
range. The default run of ``make clip-scan`` compares the early limit of
48 with 96, the limit of the three tests alone, in an otherwise unchanged
rule. Only with 48 is no draw received with another integer offset (see
below), and no other limit is tried. The limit of 8 counts the clips before the overdrive
boundary, because a few clipped samples taken more than ``H`` dB above
the final gain already bend the training symbol (interface specification,
section 3.6).

``make clip-scan`` measures in the float model what the saturation rule of
the interface specification (section 3.6) leaves. It places the four sets
of bursts below and searches every detected burst under each rule at the
same winner, with the same gain steps, clip flags and search mask. An
offset is wrong when ``EPS_INT + EPS_APPLIED`` misses the truth by more
than 0.05 spacings, and an integer miss when it misses by 0.5 spacings or
more. The default run covers all the bursts listed and takes about 2
minutes on 6 processes (130 s for the run quoted here).

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Set
     - Searches
     - Stimulus
   * - Flat
     - 1,200
     - 20 to 40 dB above ``TARGET`` at 30 dB SNR, a complex Gaussian gain
       per antenna, ``eps`` in -15..15 spacings. The gain is held before
       the burst, and a 32 dB attack step is placed from 300 samples before
       to 1,000 samples into the training symbol, followed by the loop's
       later steps up to the listen detector's candidate. Reset settings
       (``H`` = 12 dB)
   * - Multipath
     - 1,200
     - As the flat set, on the ``multipath4`` channel
   * - Strong
     - 480
     - 38 to 46 dB above ``TARGET`` at gain word 64 with noise of 16 LSB
       rms, ``eps`` in -15..15 spacings, a channel drawn for each antenna
       with 3 to 6 Rayleigh taps over a spread of 4 to 20 samples and the
       first tap holding 50 to 80 % of the power. ``MAX_STEP`` 1 and
       ``MAX_GAIN`` 64, so the loop takes its own attack step in the
       cyclic prefix and 1 dB steps after it. ``BACKOFF`` is 8 plus half
       the spread
   * - Draws
     - 12,800
     - 1,600 strong bursts drawn as for the ``clip_step1_mp_*`` cases
       (seed 40) and built by the case generator, with 3 to 6 taps over 4
       to 20 samples drawn for each antenna. Each is searched eight times,
       with the loop's first block starting 1,344 - k samples before the
       burst for k = 0, 8, .. 56. Levels, noise and settings as for the
       strong set

Four rules are compared, and the target names each by its parts. The rule
of section 3.6 (``a+b48+d*+f3``) counts the clips of ``d^ - BACKOFF ..
d^ + 1023`` against the early limit of 48 and the overdrive limit, takes
the dead reference over the search-mask antennas that are not saturated
and applies the one-antenna and the metric test. The second
(``a+d*+f3``) is the same rule with an early limit of 96. The third
(``a+b48+c+d*+f3``) is the same rule with the dead reference taken over
every search-mask antenna, saturated ones included. The fourth
(``previous``) takes the three saturation tests alone. It counts early
and overdrive clips in ``d^ + 1 .. d^ + 1023`` only, with an early limit
of 96, takes the dead reference over the unsaturated antennas and applies
neither the one-antenna nor the metric test. The rule of section 3.6 is
also run on samples not limited to 12 bits, with the detection and clip
flags of the 12-bit samples so that the tests see the same clips, and
with ``IFO_CHARGE`` 0. Two flat bursts were not detected, and the outcome
of every other search is given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 14 38 12 12 12 12

   * - Set
     - Rule
     - Rejected
     - Received
     - Wrong
     - Integer
   * - Flat
     - Three tests alone
     - 897
     - 301
     - 5
     - 5
   * - Flat
     - Section 3.6, early limit 96
     - 947
     - 251
     - 1
     - 1
   * - Flat
     - Section 3.6, wider dead reference
     - 955
     - 243
     - 0
     - 0
   * - Flat
     - Section 3.6
     - 947
     - 251
     - 1
     - 1
   * - Flat
     - Section 3.6, unlimited samples
     - 947
     - 251
     - 1
     - 1
   * - Flat
     - Section 3.6, ``IFO_CHARGE`` 0
     - 947
     - 251
     - 3
     - 3
   * - Multipath
     - Three tests alone
     - 904
     - 296
     - 3
     - 1
   * - Multipath
     - Section 3.6, early limit 96
     - 919
     - 281
     - 0
     - 0
   * - Multipath
     - Section 3.6, wider dead reference
     - 919
     - 281
     - 0
     - 0
   * - Multipath
     - Section 3.6
     - 919
     - 281
     - 0
     - 0
   * - Multipath
     - Section 3.6, unlimited samples
     - 919
     - 281
     - 0
     - 0
   * - Multipath
     - Section 3.6, ``IFO_CHARGE`` 0
     - 919
     - 281
     - 8
     - 8
   * - Strong
     - Three tests alone
     - 5
     - 475
     - 31
     - 11
   * - Strong
     - Section 3.6, early limit 96
     - 239
     - 241
     - 0
     - 0
   * - Strong
     - Section 3.6, wider dead reference
     - 318
     - 162
     - 0
     - 0
   * - Strong
     - Section 3.6
     - 318
     - 162
     - 0
     - 0
   * - Strong
     - Section 3.6, unlimited samples
     - 321
     - 159
     - 0
     - 0
   * - Strong
     - Section 3.6, ``IFO_CHARGE`` 0
     - 318
     - 162
     - 13
     - 13
   * - Draws
     - Three tests alone
     - 875
     - 11,925
     - 172
     - 82
   * - Draws
     - Section 3.6, early limit 96
     - 3,683
     - 9,117
     - 15
     - 8
   * - Draws
     - Section 3.6, wider dead reference
     - 6,239
     - 6,561
     - 7
     - 0
   * - Draws
     - Section 3.6
     - 6,239
     - 6,561
     - 7
     - 0
   * - Draws
     - Section 3.6, unlimited samples
     - 6,243
     - 6,557
     - 8
     - 8
   * - Draws
     - Section 3.6, ``IFO_CHARGE`` 0
     - 6,239
     - 6,561
     - 369
     - 369

The rule of section 3.6 leaves 8 wrong offsets, listed below with the
kind that the target gives them. The attack is counted in samples into
the training symbol, and the miss in spacings.

.. list-table::
   :header-rows: 1
   :widths: 18 12 10 10 10 12 12 16

   * - Search
     - Attack
     - Received
     - Saturated
     - Miss
     - Unlimited
     - ``IFO_CHARGE`` 0
     - Kind
   * - Flat 200
     - -84
     - 2
     - 1
     - 1.001
     - Wrong
     - Wrong
     - Integer, two antennas
   * - Draw 483, phases 0 and 16 to 56
     - -186 to -234
     - 4
     - 0
     - 0.050
     - Right
     - Wrong
     - Fraction, integer right

Flat burst 200 is the only integer miss. It is received on two antennas
after a third saturated, the weaker of the two 14.3 dB below the mean
channel power, and it is wrong on unlimited samples as well, so the
clipping does not cause the miss. The three tests alone receive it on the
same antennas with the same offset. Draw 483 is received on all four
antennas with none saturated, so the rule does not act on it, and the
three tests alone give the same offsets. On unlimited samples it is
right, and with ``IFO_CHARGE`` 0 it takes another integer offset.

With the early limit of 96 the rule also receives draw 245 at four phases
with the integer 1 or 2 off (misses of 0.967 and 1.967 spacings) and draw
1155 at four phases with the integer 2 off (2.008), besides flat burst
200. The three tests alone receive both draws on all four antennas with
none saturated, and both are right on unlimited samples, so the clipping
causes these misses. The limit of 48 rejects both draws at every phase.

On unlimited samples the rule leaves 8 integer misses, all of draw 52 at
its eight phases. It is received on four antennas and is right on the
12-bit samples. With ``IFO_CHARGE`` 0 every wrong offset that the rule
leaves is an integer miss.

The rule receives fewer bursts than the three tests alone. The bursts that
the three tests receive and the rule rejects are given below by the test
that rejects them, with those that the three tests receive right in
parentheses. The winner's metric and contrast rejected none of them.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Rejected by
     - Flat
     - Multipath
     - Strong
     - Draws
   * - Every antenna saturated or dead
     - 10 (9)
     - 7 (7)
     - 20 (13)
     - 2,717 (2,572)
   * - One-antenna test
     - 40 (37)
     - 1 (0)
     - 68 (57)
     - 1,111 (1,092)
   * - Metric test
     - 0 (0)
     - 7 (5)
     - 225 (212)
     - 1,536 (1,535)
   * - All
     - 50 (46)
     - 15 (12)
     - 313 (282)
     - 5,364 (5,199)

Most of the cost lies in the strong bursts on channels drawn for each
antenna. There the saturated antennas set ``d^``, and at that timing the
correlations of the antennas left in the burst mask need not hold their
own channel's peak, so their metric is low. The one-antenna and metric
tests reject such bursts whether or not their offset would have been
right. In the strong set they account for 293 of the 313 lost bursts and
for 24 of the 31 wrong offsets that the three tests leave there, and the
rule receives none of those 31. On flat channels the cost is mostly the
one-antenna test, for bursts left with one antenna after the others
saturated or were kept out of the search mask. Among the draws the early
limit of 48 adds most of the 2,717 bursts whose antennas are all
saturated or dead, against 219 with the limit of 96, which receives 9,117
draws at the price of the 8 integer misses above.

The wider dead reference gives the counts of the rule on the multipath,
strong and drawn sets. On the flat set it rejects 8 more bursts, 16 (15)
as saturated or dead and 42 (38) by the one-antenna test against 10 (9)
and 40 (37). They are flat burst 200 and 7 bursts that the three tests
receive right. It is not used, because an antenna far above the others
that clips would then set the reference and make the healthy antennas
dead, so a burst with one antenna saturated, a corner case that the
receiver must handle, would be lost although the other antennas hold it.
With the reference over the unsaturated antennas, flat burst 1136 is
received right on its two weak antennas, the weaker 21.8 dB below the mean
channel power, after its two strong antennas saturated. The three tests alone find those
two dead, because the strong antennas are then not saturated and set the
reference, and the wider reference leaves them dead as well.

The run fails when a burst crashes the model or leaves no whole result
line, and never on the measured rates. It also fails on any of these
checks, all of which held:

- the overdrive boundary that the float chain finds from the gain words is
  that of the burst's gain log, for every search;
- the 558 searches with no clip in ``d^ - BACKOFF .. d^ + 1023`` and every
  antenna in the search mask come out of every rule with the mask, outcome
  and offset of the three tests alone;
- the rule saturates every antenna that the three tests alone saturate,
  and otherwise only takes antennas out of their burst mask or rejects the
  burst. An antenna that the three tests find dead may stay in the burst
  mask once the rule has saturated another antenna, which happened for
  flat burst 1136 only. A burst that both receive on the same antennas has
  the same offset;
- the third test saturates no antenna with 8 or fewer clips before the
  overdrive boundary, and clears none that the first two saturate;
- 240 further bursts with the attack step 40 to 300 samples before the
  training symbol, 207 of them with clips in the cyclic prefix, leave no
  clip before the overdrive boundary, and the third test changes no mask
  of them.

The last check holds at the fixed seed of 29. With
``CLIP_SCAN_ARGS="--seed 31"`` three of its bursts, with the attack step
45 to 80 samples before the training symbol, clip 1 to 22 times before
the boundary and it fails, so it is a property of the draw rather than of
the rule. The tests are those of the float model's fine search, and the
design was not run on these bursts.

The masks are formed in three register stages once the clip counts are
known: the saturated mask, then ``R_ref``, then the dead mask, the powers
and ``fft_exp``. ``R_ref`` is the largest ``R`` of the burst mask whenever
that mask is not empty, because the antenna that holds it is never dead.

Two tests then decide ``mask_cleared``, both only after an antenna of the
job is lost to the burst. A loss is a saturated antenna, or an antenna of
the job's ``ANT_MASK`` (``job_ant_mask`` of the request) that is not in
the search mask. The one-antenna test holds when the burst mask holds
exactly one antenna and a loss occurred. The metric test holds when an
antenna of the search mask is saturated and

.. code-block:: text

   4 x sum_b |P1_a(d^)|^2  <  3 x sum_b R_a(d^)^2

with both sums over the burst mask, so equality passes. The saturated
antennas then set ``d^``, and the correlations of the others at that
timing need not hold their own channel's peak. The test takes the
per-antenna squares that the arg max holds after its replay (section
9.5.4). The first stage, once the dead mask and those squares are there,
adds the squares over the burst mask and forms the one-antenna test, the
second forms ``4 x sum`` by a shift and ``3 x sum`` by a shift and an add,
and the third compares. ``eps_frac`` and ``cp_used`` are formed over the
burst mask before these tests, and the response keeps the saturated and
dead masks as formed. The sequencer ANDs the inverted flag into its burst
mask, so a cleared mask raises ``ALL_EXCLUDED`` and ``ERROR`` and counts
in ``CNT_FALSE_ALARM`` exactly as an empty one does.

P1, R and P2, and with them the winner, the metric and the contrast test,
are formed from every sample of their spans as the conditioning delivers
it, the clipped samples before the step included, scaled by ``G(step_db)``
(section 9.3). An antenna that clipped there beyond the limits of section
5.5 is saturated, so it stays out of the burst mask, the fractional
offset and the reference of the dead test.

9.5.6 Word widths
~~~~~~~~~~~~~~~~~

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
   * - Burst-mask sums, ``4 x sum`` and ``3 x sum``
     - 85 unsigned
     - 4 x 2^82.2 < 2^84.2
   * - Early and overdrive base counts
     - 11 unsigned
     - 1,152 samples of the wide range
   * - Cross products
     - 168 unsigned
     - 84 x 84 bits
   * - ``sum conj(P1) P2``
     - 85 signed
     - 8 x 2^78 < 2^81
   * - Window sums of ``num`` and ``den``
     - 89 and 88 unsigned
     - 64 terms
   * - ``CONTRAST x sum num``
     - 93 unsigned
     - 15 x 2^88.2
   * - Gamma of the request
     - 17 signed
     - as delivered by the listen detector
   * - ``theta_cp``, ``d``
     - 16 signed
     - angles modulo one turn
   * - ``d x w + 8``
     - 22 signed
     - 2^15 x 16 + 8 < 2^20
   * - ``eps_applied``
     - 18 signed
     - 2^15 + 255 x 64 < 2^16

Multiplies wider than 16 x 16 go through ``pcn_fine_mult``, which splits
each operand into two (41 bits) or four (84 bits) chunks of at most 21 bits,
registers the partial products, then the row sums, then the total
(latency 3).

9.5.7 Contrast test
~~~~~~~~~~~~~~~~~~~

``pcn_fine_contrast`` adds ``num`` and ``den`` of every candidate as they
leave the metric stages. Each sum is split into a 44-bit low part and a
high part that takes the low carry one cycle later. Once the winner is
known the unit forms ``CONTRAST x sum num`` by shift and add, one bit of
``CONTRAST`` per cycle, reduces the two sums to the multiplier width and
passes them through the cross multipliers of the arg max with the winner's
``num`` and ``den``:

.. code-block:: text

   left  = num(d^) x floor(sum den / 2^sd)                x 2^(sd + 2)
   right = den(d^) x ceil(CONTRAST x sum num / 2^sn)      x 2^sn
   pass when left >= right

``sd`` is the smallest shift that leaves ``sum den`` in 84 bits and ``sn``
the smallest that leaves ``CONTRAST x sum num`` in 83 bits, so the rounded
value still fits 84 bits. The shifts are restored on the 168-bit products
before the comparison. When bits are dropped, each reduced operand keeps
at least 82 significant bits. The rounding therefore only makes the test
harder, by a relative amount below 2^-81, and the comparison is exact when
no set bit is dropped. ``CONTRAST = 0`` makes ``right`` zero, so the test
passes.

Because ``sum num / sum den`` is a weighted mean of M over the window, the
ratio ``M(d^) / (sum num / sum den)`` cannot exceed ``sum den / den(d^)``,
which is about ``SEARCH_WIN`` for a burst of even power. With ``SEARCH_WIN
= 2`` the default ``CONTRAST`` of 2.0 therefore rejects nearly every
burst.

The test takes 13 cycles from the end of the fold and runs while P2 is
read, so it adds no cycle to the search.

9.5.8 Cycle budget
~~~~~~~~~~~~~~~~~~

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
   * - P2 reads and sums (128 pairs on four ports), and meanwhile the
       antenna masks (done at 3,263) and the contrast test (done at 3,266)
     - 3,522
     - 269
   * - Products, normalization, CORDIC, response
     - 3,559
     - 37

The worst figure over every test case of ``make unit-fine`` is 3,561
cycles, against the limit of 3,650, and at the default latency the test
fails above 3,561. ``BACKOFF`` does not lengthen such a search, because the
clip sequence is read before the passes end at any ``BACKOFF`` up to 128
(3,554 to 3,560 cycles at 0, 8 and 128). With ``SEARCH_WIN <= 32`` one pass
is left out, and the clip sequence, read by ports 2 and 3 at one pair per
port slot, then ends after P2. Such a search takes 2,530 to 2,597 cycles
at ``BACKOFF = 8`` and 2,828 cycles in the case at ``BACKOFF = 128``, so
every ``BACKOFF`` sample adds about two cycles. The response latency adds
to the first window load and to P2 only. Runs of the unit
test at a latency of 1 and 27, made outside the make targets on the RTL
before release 1.0, gave 3,551 and 3,612 cycles.

The cyclic-prefix refinement of section 9.5.11 adds no cycle. The angle of
Gamma passes the CORDIC in cycles 2 to 25 of the search, and the
difference and the weighted sum fill the two cycles between the CORDIC
output and the response register that the search had before. In ``make
unit-fine`` the searches with ``SEARCH_WIN = 64`` take 3,554 to 3,561
cycles.

9.5.9 Abort and idle
~~~~~~~~~~~~~~~~~~~~

``abort_i`` returns the engine to idle in the next cycle, drops the request
registers and turns every tag in flight into a drop. No response follows.
``req_ready_o`` stays low and ``busy_o`` high until the responses already
accepted by the capture buffer have returned, so the engine clock must run
while ``busy_o`` is high. Between searches every control register holds
its reset value or a value that the next request overwrites.

9.5.10 Lost responses
~~~~~~~~~~~~~~~~~~~~~

A capture response flagged lost carries samples of a later pass of the
buffer. The engine keeps a flag that is set by any response of the search
with ``lost`` high, and cleared by the request. The response then reports
``lost`` with ``pass`` clear, so the sequencer takes the detection as a
false alarm, returns to LISTEN and counts it in ``CNT_FALSE_ALARM``, as for
a metric below the threshold. An assertion that no lost response reaches
the engine could not be proved. A detection kept behind a running search is
searched only when that search fails, and in LISTEN it waits while the
search mask is empty (section 9.17.5), so its samples can be older than the
buffer when the search starts. The other fields of a lost result are formed as usual and
are not used.

9.5.11 Cyclic-prefix refinement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The request carries the listen detector's correlation of the detection
being searched (``gamma_re``, ``gamma_im``, ``cp_clip``, section 9.4.6), the
listen antenna in use and the job's ``TRACK_CFG.CP_WEIGHT`` and
``CP_LIMIT``. A cyclic prefix and its copy pass the same channel, so the
angle of Gamma estimates the fractional offset without the multipath bias
of ``eps_frac``. For a carrier offset of eps spacings
``y[t] conj(y[t - 1024])`` turns by ``+2 pi eps``, the same sign as
``eps_frac``. The response carries both ``eps_frac`` and the applied value,
formed as below (all angles in 2^-16 turns, which equal 2^-16 subcarrier
spacings here).

.. code-block:: text

   theta_cp    = angle of (gamma_re, gamma_im),  0 when Gamma is zero
   d           = (theta_cp - eps_frac) mod 2^16, signed 16 bits
   use         = CP_WEIGHT != 0 and burst_mask[listen_ant] and not cp_clip
                 and Gamma != 0 and |d| <= CP_LIMIT x 64     (|-32768| = 32768)
   eps_applied = eps_frac + ((d x CP_WEIGHT + 8) >>> 4)      when use
   eps_applied = eps_frac                                    otherwise
   cp_used     = use

``theta_cp`` is formed with the normalization and CORDIC of ``eps_frac``
(section 9.5.5). Gamma has 17 bits, below the 22 that the normalization
keeps, so its shift is zero and it enters the CORDIC as it is. Bit-exact,
the CORDIC folds a vector with x < 0 by a quarter turn (to ``(y, -x)`` and
+1/4 when y >= 0, to ``(-y, x)`` and -1/4 otherwise), shifts x and y left
by 13 guard bits, runs 20 iterations that turn towards y = 0 (y >= 0 counts
as positive) with truncating shifts and arctangents rounded to 2^-23
turns, and rounds the angle to 16 bits half up. ``burst_mask`` is the
engine's own, the search mask less the dead and saturated antennas of this
search, so an excluded listen antenna, a clipped correlation window, a
zero Gamma, a weight of 0 and a difference beyond the limit each leave
``eps_applied = eps_frac``. ``>>>`` is an arithmetic shift, so the
correction rounds half up. With ``CP_LIMIT`` at most 255, ``|d|`` is at
most 16,320 when the estimate is used, and ``eps_applied`` lies within
about 0.75 spacings of zero. It can pass half a spacing, so the
integer-offset search and the status report one total, ``eps_int +
eps_applied``.

The angle of Gamma starts in the cycle after the request is accepted, from
the registered request, and the CORDIC is free then. Its result is kept
until the angle of the P1 and P2 sums arrives, which an assertion checks.
In the cycle of that angle ``d`` is registered, and in the next one the
limit test, the 16 x 5 product, the rounding and the 18-bit sum feed the
response register. A ``CP_WEIGHT`` above 16 is refused by the register
file, and the engine asserts that no request carries one.

9.6 CORDIC
----------

``pcn_cordic`` is a pipelined CORDIC. Input and output registers and one
stage per iteration give ``Latency = Iterations + 3`` (a localparam), with
one input per cycle. A quadrant fold before the first iteration turns a
rotation angle into the range -1/8 .. 1/8 turn, or a vector of the left
half-plane by a quarter turn. The gain 1/K is applied by a split constant
multiply, together with ``2^-OutShift``, and the outputs are rounded once
and saturated to ``Width`` bits. The arctangent table and the gain are
constants of the elaboration.
Internally x and y carry ``log2(Iterations) + 2`` fraction bits, and six
more when vectoring, and the angle carries ``log2(Iterations) + 2`` bits
below the 16-bit output. The pipeline registers load only behind a valid
input.

The accuracy below was measured by ``make unit-cordic`` on the release
RTL over 2,000 vectors per configuration against NumPy, including
full-scale corners. The unit test checks the bounds in the last column.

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
   * - Rotation, 16 bits, 16 iterations, ``OutShift = 1``
     - x, y
     - 0.86 LSB
     - as above, the ``|v|`` and truncation terms halved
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

9.7 Symbol reader
-----------------

9.7.1 Windows
~~~~~~~~~~~~~

``pcn_reader`` takes one burst descriptor when it is idle and reads the
training window and the data windows of that burst as section 5.7 gives
them. The first start, ``timing_index - BACKOFF``, is formed when the burst
is taken. Every later start, and the end ``start_m + 1024`` of the window,
is advanced by 1,280 with one add each, modulo 2^32. A window is read only
when ``written_count_i - (start_m + 1024)`` is not negative as a 32-bit
signed value.

``cond_o`` holds the conditioning coefficients of the burst from the cycle
after it is taken until the next burst is taken. ``busy_o`` is high from
the cycle after the burst is taken until the last transfer of window NSYM,
and again while a flush block is sent. ``burst_ready_o`` is its complement,
so a burst can be taken as soon as the last window has been sent.
``flushing_o`` is high from the last transfer of window NSYM until the
next burst is taken or the flush block has been sent.

9.7.2 Request pacing
~~~~~~~~~~~~~~~~~~~~

The capture buffer grants the reader slots 4 and 5 of every 8-cycle frame,
which is one sample per four cycles and therefore one output transfer per
cycle. Responses cannot be refused, so every request reserves an entry of
the response FIFO when it is raised and releases it when the fourth
transfer of its sample leaves. A request is raised only while fewer than
``FifoDepth`` entries are reserved. When ``out_ready_i`` stays low the FIFO
fills, the reservations run out and the reads stop. The FIFO is sized as
below.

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
       intervals in 4,092 cycles by a probe outside the make targets on
       the RTL before release 1.0. Above that the reads slow down

9.7.3 Descriptors and lost symbols
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every transfer carries the symbol descriptor, with the fields below.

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

The lost flag of a window cannot be known before its last read, so it is
cumulative. It is exact on the transfer with ``final_sample`` set, and units
downstream must take the lost state of a symbol from that transfer. The
samples of a lost window are still sent, so the transfer count stays exact.
``lost_event_o`` pulses once, in the cycle after the final transfer of a
lost window.

9.7.4 Flush
~~~~~~~~~~~

The FFT releases a block's output while the next block enters, so window
NSYM needs a block behind it. That block is the next burst's training
window or a flush block, which has the offset and antenna pattern of a
window, 4,096 zero transfers and no capture reads. After the final transfer
of window NSYM the reader checks every cycle, in the order below, which one
it sends.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Condition
     - Next block
   * - A burst is offered
     - Its training window
   * - ``next_due_valid_i`` is high and ``next_due_i`` is no later than
       ``hold_by``
     - None yet, check again
   * - Otherwise
     - Flush block

``hold_by`` is ``written_count_i + 1024`` at the final transfer of window
NSYM, so the reader never waits longer than one block. The sequencer
drives ``next_due_*`` for every search, so the reader waits for a false
alarm's search as for a burst's. ``next_due_valid_i`` falls in the cycle
that search fails, and the flush block starts then, up to one block after
window NSYM. The burst searched next is read 4,116 cycles after that start
at the latest. For NSYM = 1 it is
the earlier of that sample and ``timing_index + 4580``, the burst's own
reach at sample T0 + 3,557. The sequencer drives ``next_due_*`` while a
search runs and while a burst waits for the reader (section 9.17.2). A
burst offered while the flush block runs is taken when it ends.

The wait costs no LLR that the latency bound counts when NSYM >= 2,
because the first LLR belongs to data symbol 1, which data symbol 2 pushes
out. It only delays the last symbol by up to one block. A one-symbol
burst's first LLR waits for the block behind its data symbol, because the
FFT releases the last 17 transfers of a block only during the block after
next (section 9.9.5). The last bins of the training symbol leave with that
block, and the integer-offset search, the estimate and the data symbol all
wait for them. The first LLR comes at most 1,090 cycles after the first
transfer of that block (``IFO_RANGE = 512``), and that transfer comes 38
cycles after the search response that offers the next burst, which arrives
by sample ``next_due_i``. The reach therefore keeps the first LLR a few
cycles inside 15,360 cycles after T0 (4 x 3,557 + 38 + 1,090 = 15,356) when
the next search takes its whole bound of 3,650 cycles, and about 90 cycles
inside at the measured search length. A flush block sent at the reach
starts within a few cycles of it.

9.7.5 Back-to-back bursts
~~~~~~~~~~~~~~~~~~~~~~~~~

A burst with NSYM data symbols occupies the FFT for NSYM + 2 blocks of
4,096 cycles when a flush block follows it (training, data and flush),
against NSYM + 1 symbol periods of 5,120 cycles on the air, and its reading
starts when its search ends, about 3,720 cycles after T0. When the next
burst's cyclic prefix starts right after the burst, that burst's search
ends 5,120 (NSYM + 1) cycles later and would find the reader busy with the
flush block for

.. code-block:: text

   4,096 (NSYM + 2) - 5,120 (NSYM + 1) = 3,072 - 1,024 NSYM cycles

which is 2,048 for NSYM = 1, 1,024 for NSYM = 2 and nothing from NSYM = 3
on. The wait of section 9.7.4 takes the next burst's training window in
place of the flush block, so its reading starts on time when its search
began before the flush would have started. For NSYM = 1 the wait moves
the 2,048 cycles to the first burst, whose first LLR comes with the next
training window. The reach of section 9.7.4 allows this only while the
first burst keeps its own bound, which at ``HOLDOFF = 32`` holds for a next
cyclic prefix up to 47 samples after the burst. Beyond that the flush
block is sent and the next burst starts ``2,068 - 4g + 4 (H' + w' - H -
w) + F`` cycles late for a gap of g samples, with the hold-off and DC wait
of each burst's own job and ``F`` the wait for a search that then failed.
These delays add over one-symbol bursts in a row (interface specification,
section 3.4), but stay below 4,116 cycles, because a flush block is sent
only while the next burst has not been handed over. A one-symbol burst that waits
repays the delay it was read with, up to 2,048 + 4g cycles. One-symbol
bursts a cyclic prefix apart cannot wait, so three of them in a row leave
the next burst past the bound, and no order of whole blocks avoids that.

The figures below are the first LLR in cycles after each burst's T0, from
``make case-second_burst_n1_worst`` (``eps = 511.2``, ``IFO_RANGE = 512``,
``HOLDOFF = 32``, second cyclic prefix right after the first burst).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Rule after the one-symbol burst
     - First burst
     - Second burst
     - RTL
   * - Wait for the second burst's training window (the design)
     - 15,076
     - 13,035
     - Current
   * - Flush block at once
     - 13,029
     - 15,103
     - Release 1.1

With either rule a pair leaves one burst about 2,050 cycles behind a single
burst. Only the wait keeps the next burst on time, so a chain of bursts
does not carry the delay on past a one-symbol burst that waits.

9.8 NCO
-------

9.8.1 Phase arithmetic
~~~~~~~~~~~~~~~~~~~~~~

Phase is a 32-bit two's complement word in turns (2^-32 turns per LSB). For
every window m the NCO holds the window phase Phi_m and the rate w_m, formed
as below. The offset rate comes from the applied fraction ``eps_applied`` of
the burst context (section 9.5.5), not from ``eps_frac``.

.. code-block:: text

   w_off    = -eps_applied x 2^6                  (eps_applied in 2^-16 subcarriers)
   Phi_0    = 0,   f_loop = 0,   w_0 = w_off      at every training window
   Phi_m+1  = Phi_m + 1280 w_m + upd.phase        upd.phase = 0 without update
   w_m+1    = w_off + f_loop                      f_loop = upd.freq with update
   phase    = Phi_m + w_m x u                     sample offset u of window m

All sums wrap modulo 2^32. The product ``w_m x u`` (32 x 10 bits, low 32
bits kept) is formed by its own register stage from the sample's offset, so
the phase depends on the time index alone and not on the read order. The
product 1280 w is formed as ``(w << 10) + (w << 8)``.

``eps_applied`` is an 18-bit signed value, and its magnitude can exceed half
a subcarrier spacing. Sign-extended and shifted by 6 it stays below 2^24 in
magnitude, and every later step is a sum or a product modulo 2^32, so no
part of the NCO relies on a fraction of at most half a spacing.

The next window's Phi and w are computed during the current window, four
cycles after it starts, and as soon as its loop update is present. A window
switch therefore costs no cycle unless the NCO waits for an update.

9.8.2 Loop updates
~~~~~~~~~~~~~~~~~~

An update with ``apply_index`` k sets ``f_loop`` to ``upd.freq`` and adds
``upd.phase`` once at the start of window k. Updates are kept in a
four-entry queue. An update is stored only when its ``serial`` equals the
serial of the burst in progress and its ``apply_index`` is at most NSYM of
that burst and above the index of the current window. Late updates of a
finished burst are dropped that way, and the serial cannot repeat among the
bursts in flight (section 9.17), so no update of an earlier burst is ever
stored. The queue is cleared at every training window. Updates of one burst
arrive in window order, so the queue head always belongs to the next
window or a later one, and an assertion checks that. A data window with
index 4 or more is not accepted at the input until its update has been
applied. Windows 1 to 3 never have an update, because the first one is
measured on data symbol 1 and applies to window 4.

9.8.3 Rotation and flow control
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The phase is rounded to 16 bits and rotates the sample through
``pcn_cordic`` (rotation mode, width 16, 16 iterations, ``OutShift = 1``,
latency 19), which also halves it. A conditioned sample can reach 16 x 2,048
x sqrt(2), about 46,341, in magnitude once the input is close to full scale,
and a 16-bit word cannot hold that at every angle. The rotated word would
then saturate at about the angles a quarter turn apart, and the error lands
on the FFT of exactly the strongest antennas. Halved, the magnitude stays
below 23,171 and no rotation saturates. The FFT doubles its output
(section 9.9.3), so the halving costs only the rounding of the rotated
word, 1/32 of an input LSB. Flush blocks are sent through with angle 0, so
their zero samples stay zero. The
CORDIC cannot stall. Every accepted sample therefore holds a credit of the
32-entry output FIFO until it leaves, and ``in_ready_o`` is low while all
credits are taken. The descriptor is kept in two registers, one per window
in flight, and the FIFO entries carry only the sample, antenna, offset,
flags and the register index (48 bits). The figures of the rotation are
given below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Item
     - Value
   * - Gain
     - 1/2, rounded once
   * - Angle quantization at the CORDIC input
     - 2^-16 turns, error at most 4.8e-5 rad
   * - Worst error measured in the unit test (``make unit-reader``) on
       the release RTL
     - 4.5e-4 rad, 4.4e-4 in magnitude against half the input
   * - Latency, input to output
     - 23 cycles (three stages, the CORDIC and the FIFO)
   * - Throughput
     - One transfer per cycle

9.9 FFT
-------

9.9.1 Structure
~~~~~~~~~~~~~~~

``pcn_fft`` takes the four antennas of a window interleaved. Transfer p of a
block is antenna ``p mod 4`` of the sample at offset ``bitrev(p div 4)``,
and output transfer q is antenna ``q mod 4`` of bin ``q div 4``. A block is
4,096 transfers. Ten radix-2 stages in five pairs follow one input
register. Every pair but the first is preceded by a general twiddle
multiplier (``pcn_fft_mult``), and the second stage of every pair multiplies
its lower input by -j where needed, which costs only an operand swap.
Because the antennas are interleaved, every delay line is four times its
single-antenna length.

The stages are listed below. Widths are per real component. Stage s
combines samples whose positions differ in bit s - 1.

.. list-table::
   :header-rows: 1
   :widths: 10 14 14 14 14 34

   * - Stage
     - Line entries
     - Input width
     - Output width
     - Rotation
     - Line storage
   * - 1
     - 4
     - 16
     - 17
     - none
     - flops
   * - 2
     - 8
     - 17
     - 18
     - -j
     - flops
   * - 3
     - 16
     - 19
     - 20
     - twiddle ahead
     - flops
   * - 4
     - 32
     - 20
     - 21
     - -j
     - flops
   * - 5
     - 64
     - 21
     - 22
     - twiddle ahead
     - flops
   * - 6
     - 128
     - 22
     - 23
     - -j
     - flops
   * - 7
     - 256
     - 23
     - 24
     - twiddle ahead
     - 128 x 96 SRAM, two 128x64 macros
   * - 8
     - 512
     - 24
     - 25
     - -j
     - 256 x 100 SRAM, four 256x32 macros
   * - 9
     - 1,024
     - 25
     - 26
     - twiddle ahead
     - 512 x 104 SRAM, eight 256x32 macros
   * - 10
     - 2,048
     - 26
     - 27
     - -j
     - 1,024 x 108 SRAM, sixteen 256x32 macros

The flop lines hold 11,112 bits and are shift registers that move only on a
step.

9.9.2 Twiddles
~~~~~~~~~~~~~~

Ahead of odd stage s (s = 3, 5, 7, 9) the sample at position p within the
block (p = 0..1023 per antenna) is multiplied by the twiddle below, and
stage s + 1 multiplies its lower input by -j when bit s - 1 of its position
is set. This merges the twiddles of two radix-2 stages into one multiplier.

.. code-block:: text

   W = exp(-j 2 pi e / 1024),   e = i (2 b0 + b1) 2^(9 - s)
   i = p mod 2^(s-1),  b0 = bit s-1 of p,  b1 = bit s of p

The table ``pcn_fft_twiddle`` is generated by ``scripts/gen_fft_twiddle.py``
and holds ``floor(2^14 cos(2 pi r / 1024) + 1/2)`` and the same for sin, for
r = 0..255, as 16-bit words. The quadrant ``e[9:8]`` rotates the entry by a
power of -j. The twiddle path has three register stages (exponent, table,
quadrant), and its position counter runs three samples ahead of the data, so
the data waits for nothing.

9.9.3 Numerics
~~~~~~~~~~~~~~

Every butterfly output is one bit wider than its input, and the first
multiplier output is one bit wider than its input. The extra bit is needed
once, where the component bound ``2^(15+s)`` of the trivial stages turns into
the magnitude bound ``sqrt(2) 2^(15+s)`` that holds after any rotation. With
this growth no stage can overflow for any 16-bit input. ``pcn_fft_mult``
asserts in simulation that the rounded products fit.

The multiplier registers its four real products (at most 25 x 16 bits) and
then forms the rounded product below with an arithmetic shift, so rounding
is half up. Only the multipliers and the output scaling round.

.. code-block:: text

   re  = (x_re w_re - x_im w_im + 2^13) >> 14
   im  = (x_re w_im + x_im w_re + 2^13) >> 14
   y   = (2 Y + 2^(fft_exp - 1)) >> fft_exp    (y = 2 Y for fft_exp = 0)
   out = min(max(y, -32768), 32767),  sat = (out != y) for re or im

The doubling undoes the halving of the NCO (section 9.8.3). ``2 Y`` fits
the 28-bit scaling word for any 16-bit input. The quantization figures are
given in the table below. The reference is NumPy's FFT of the same integer
input, scaled by ``2^(1 - fft_exp)``.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - SQNR
   * - Pipeline before output scaling, Gaussian input at -12 dBFS, a
       probe outside the make targets on the RTL before release 1.0
     - 87.5 dB
   * - Output, Gaussian input at -12 dBFS, ``fft_exp = 6`` (rms near 2^13),
       worst of 12 antenna blocks (``make unit-fft`` on the release RTL)
     - 83.5 dB

9.9.4 Delay lines in SRAM
~~~~~~~~~~~~~~~~~~~~~~~~~

A line of D >= 256 entries is a single-port RAM of D/2 words of two
entries. Entries 2j and 2j + 1 share word ``j mod D/2``. With t the step
count of the stage, odd steps read word ``(t div 2) + 1``, which the next two
steps need, and even steps write the pair collected over the last two
steps to word ``(t div 2) - 1``. The single port therefore sees one access
per step. A word is read before it is written again, and the high half of a
read word is kept in a register because the read data is undefined after
the following write. The RAM is enabled only on steps, so a stall holds
its read data.

9.9.5 Flow control and latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pipeline moves one position per step. A step is an accepted input
transfer or one of the drain steps of section 9.9.6. ``in_ready_o`` is high
when the two-entry output buffer has room, no drain is running and no flush
output is being produced while a live sample would leave. It depends on
registers only, not on ``out_ready_i``. When the sink stops, the output
buffer fills and ``in_ready_o`` falls, which stalls every stage.

Counting steps from reset or from the last restart (section 9.9.6), output
transfer q of the block that started at step n is written into the output
buffer in step ``n + q + 4,113`` and is offered on the port from the next
cycle on. The latency of 4,113 steps is 4,092 for the delay lines, 10 for the
stage registers, 8 for the multipliers, 1 for the input register and 2 for
the descriptor and exponent stages. Output transfers 0..4,078 of a block
therefore leave while the next block enters, and the last 17 leave during
the first 17 transfers of the block after that.

9.9.6 Flush blocks
~~~~~~~~~~~~~~~~~~

After the last transfer of a flush block the FFT takes the 18 drain steps
of section 5.9. The count is even so that the SRAM lines of section 9.9.4
keep alternating read and write steps across the restart. The FFT then
restarts all position counters at 0, so the next block enters at once, and
produces the flush block's 4,096 output transfers, which are zero, from a
counter with the flush descriptor. These transfers use the output while the
pipeline refills and always leave before the first output of the next
block. Data that the restart cuts off belongs to the flush block only.

9.9.7 Descriptors and saturation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The descriptor of a training or data block is queued at its first input
transfer (up to three blocks are in flight) and attached to the block's
position 0 two stages before the output, where it also selects the
exponent. Every output transfer of the block carries it, with ``first`` on
position 0 and ``final_sample`` on position 4,095. A bin with ``sat`` set
had its real or imaginary part limited. ``sat_event_o`` is high for one
cycle after the output transfer of ``final_sample`` of a block that had at
least one saturated bin of an antenna in the burst mask.

9.10 Spectrum buffer
--------------------

9.10.1 Organization
~~~~~~~~~~~~~~~~~~~

``pcn_specbuf`` holds two slots of 1,024 bins x 4 antennas x 32 bits. Each
slot has a bank of its own, a single-port RAM of 1,024 words of 128 bits
built from sixteen 256x32 macros (four deep, four wide). The address within
the bank is the bin, and antenna a occupies bits ``32a + 31 .. 32a``, as in
``pcn_iq_vec_t``. Two banks let the estimator read the training slot while
the FFT writes the first data symbol into the other slot.

9.10.2 Writes and slots
~~~~~~~~~~~~~~~~~~~~~~~

Slots are used alternately, starting with slot 0 after reset. The first
transfer of a stored block is accepted only when its slot is free, and
``in_ready_o`` is low meanwhile. A flush block is accepted at once and
dropped, even while both slots are held. Antennas 0 to 2 of a bin wait in
registers and antenna 3 completes the word, which is written in the
following cycle.

The write of bin 0 queues the announcement ``{slot, desc}`` on ``sym_o``
(two entries, so it is never refused). ``progress_o[s]`` counts the bins of
slot s that are written and rises in the cycle after the write. It returns
to 0 when the slot is released. ``release_i`` frees ``release_slot_i`` from
the next cycle on.

9.10.3 Reads
~~~~~~~~~~~~

``rd_req_ready_o`` is low only in the cycle of a write into the slot that
the request names, so a read of the other slot is never refused. It is
formed from ``rd_req_i.slot`` in the same cycle, without a register.
Because a write comes at most once in four cycles, a reader that trails
the FFT in the slot being written loses at most one cycle in four. An
accepted request is answered in order exactly two cycles later (request in
cycle c, response valid in cycle c + 2). The reader must wait until
``progress_o`` of the slot exceeds the bin, and an assertion flags any read
of an unwritten bin or of a free slot.

9.11 Integer-offset search
--------------------------

9.11.1 Log energy
~~~~~~~~~~~~~~~~~

``pcn_ifo`` watches the FFT output and processes blocks of kind
``SYM_TRAINING`` only. The four antennas of a bin must arrive in order and
the bins in natural order. For each bin the energy over the antennas of
``ctx.ant_mask`` is formed as a 34-bit integer, and its logarithm is formed
in ``pcn_ifo_log`` in the format below. ``ctx.ifo_range``, ``ctx.ifo_charge``,
``ctx.tag`` and ``ctx.serial`` are latched with the first transfer of the
block.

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
   * - Largest L
     - 2,175 for the format, 2,112 for a full-scale bin on four antennas

The sums are sized for the largest L of the format and ``W = 15``, as the
table below gives.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Quantity
     - Word
     - Bound
   * - Lambda
     - 21 bits signed
     - 369 x 2,175 = 802,575
   * - Z
     - 19 bits unsigned
     - 142 x 2,175 = 308,850
   * - Q and ``peak_metric``
     - 25 bits signed, sign-extended to 28
     - 8 x 802,575 + 15 x 308,850 = 11,053,350
   * - Edge differences of Lambda and Z
     - 14 bits signed
     - 2 x 2,175 = 4,350
   * - Step Q(s+1) - Q(s)
     - 18 bits signed
     - 8 x 4,350 + 15 x 4,350 = 100,050

9.11.2 Shift schedule
~~~~~~~~~~~~~~~~~~~~~

While the block arrives, each L is packed into a word of four bins and
written to two copies of the store, and the first sums Lambda(-R) and Z(-R),
with R = min(IFO_RANGE, 512), are accumulated from the bins as they pass.
Bin 0 adds nothing to Z(-R) on arrival. L[1] is held, and with the last bin
``Lz[0] = min(L[1], L[1023])`` is formed, added to Z(-R) in the same cycle
when bin 0 lies in the zone of -R (1 <= R <= 71), and held for the scan.
The first metric ``Q(-R) = 8 Lambda(-R) - W Z(-R)`` follows in two cycles
after the last word, one for the product and one for the difference. Each
copy is split at bin 512 into two 128 x 48 memories. The edge pairs
(72, 584) and (441, 953) lie exactly 512 bins apart, so copy 0 serves the
first pair and copy 1 the second with one read per memory and cycle.

After the last word is written the search reads one word per edge and
cycle, keeps the previous word, and picks four consecutive L values per
edge at the fixed alignment of the start shift. The differences of
``Q`` need the edges below.

.. code-block:: text

   d(s)  = L[s+953] - L[s+584] - L[s+441] + L[s+72]          Lambda(s+1) - Lambda(s)
   z(s)  = Lz[s+72] - Lz[s+1] + Lz[s] - Lz[s+953]            Z(s+1) - Z(s)
   q(s)  = 8 d(s) - W z(s)                                    Q(s+1) - Q(s)
   Q(s+i+1) = Q(s) + q(s) + .. + q(s+i)                       i = 0..3

All indices are taken mod 1024. The lower zone edge ``s - 71`` is the
Lambda edge ``s + 953``, so it costs no read. The edges at ``s`` and
``s + 1`` need a fifth stream, which is taken from the
stream at ``s + 72`` through a delay line of 18 words (72 bins, 864 flops)
instead of a third store copy (two more 128 x 64 macros). Each read cycle
shifts the line by one word and enters the word read at ``s + 72``. That
edge starts 18 words ahead of ``s`` and never reads the first 18 words, so
the line takes them from the store writes while the block arrives. The
store keeps ``L`` unchanged for Lambda. Word 0 is marked in each of the
three streams that feed ``Z``, the delay line included, and its lane 0 is
replaced by the held ``Lz[0]`` in their windows.

The pipeline after the read forms the edge differences, then the four
products ``W z`` in a stage of their own, then the four running sums and the
next base ``Q`` in one stage of nine operands. The candidates s = -R ..
min(R, 511) compete in a two-level tree and a running maximum, with the tie
rule of section 5.11. ``rsp_o`` returns the winner as ``eps_int``, its ``Q``
as ``peak_metric``, the tag and serial of the block and ``valid`` clear when
any transfer of the block was marked lost.

9.11.3 Cycle counts
~~~~~~~~~~~~~~~~~~~

The response comes ``16 + ceil((min(R, 511) + R) / 4)`` cycles after the
last bin transfer of the training block, the same count as for the
ratio metric alone, because the products take the stage that the separate
running sums took before. The counts measured by ``make unit-ifo`` on the
release RTL, which checks every response against this formula, are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - ``IFO_RANGE``
     - Shifts
     - Cycles after the last bin
   * - 0
     - 1
     - 16
   * - 1
     - 3
     - 17
   * - 16
     - 33
     - 24
   * - 511
     - 1,023
     - 272
   * - 512
     - 1,024
     - 272

9.12 Channel estimator
----------------------

9.12.1 Structure
~~~~~~~~~~~~~~~~

``pcn_chest`` reads each stored symbol from the spectrum buffer and turns it
into a sequence of jobs, one per subcarrier. On the training symbol the jobs
form the least-squares estimate, smooth it and store it with its CSI. On a
data symbol they send one equalizer request per used subcarrier in LLR
order, with the stored estimate for the outer bins and an interpolated
estimate for the inner region ``|f| < 72``. Every estimate of a data
symbol is turned by the tracking loop's prediction for that symbol, and a
data subcarrier further by a running phase, which the estimator forms from
the symbol's own outer pilots as it walks the band. Two sequence
generators run side by side, one for the training symbol and one for the
data symbols, and share the read port, the pending queue and the estimate
memory. The estimator is built from the modules below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Function
   * - ``pcn_chest``
     - Symbol start conditions, integer-offset result, read issue, antenna
       beats, estimate memory, running phases of the symbol, output queue
   * - ``pcn_chest_order``
     - Job sequence of one symbol (cyclic walk of the outer subcarriers,
       taps and run ends of the training, pilot reads of the running
       phase, anchors, pilots, inner region)
   * - ``pcn_chest_ls``
     - Training least squares, smoothing filter, CSI, CSI_ref
   * - ``pcn_chest_inner``
     - Point store and four-tap inner-region interpolator
   * - ``pcn_chest_rotate``
     - Table rotator, 10-bit angle, 1.15 cosine and sine
   * - ``pcn_chest_predict``
     - Queue of the tracking loop's predictions
   * - ``pcn_chest_run``
     - Running phase: pilot product, leaky sum, prediction weight,
       normalization and vectoring CORDIC
   * - ``pcn_chest_pkg``
     - Job, context and memory word types of the estimator
   * - ``pcn_chest_tables``
     - Generated constants (``scripts/gen_chest_tables.py``)

9.12.2 Jobs
~~~~~~~~~~~

Each ``pcn_chest_order`` produces one job per cycle at most. A job that
needs a spectrum bin is issued only when the bin's slot progress shows it
written (``bin < progress``), when the pending queue has room and, for a
job that makes an output, when the output queue has a free entry that no
job in flight has reserved. A training job always goes first, and a data
job is issued only in a cycle in which the training generator has no job.
An outer, anchor or running-phase job also waits until the least squares
has written its estimate word. A data subcarrier that takes a running
phase waits until that phase is ready, and a running-phase job waits until
``CSI_ref`` of the burst is known, because its product is scaled by it
(section 9.12.9). The job carries its running phase from the issue on.
Jobs wait in an 8-entry pending queue and meet their spectrum responses in
an 8-entry response queue, so any fixed read latency up to eight cycles
keeps one read per cycle going.

Training jobs (``JOB_TRAIN``, ``JOB_TAP``, ``JOB_RUN_END``) enter the
least-squares pipeline at one per cycle. Data jobs are split into four
antenna beats and run through a 10-stage beat pipeline at one beat per
cycle, so a data symbol costs four cycles per job. An outer or anchor job
is not taken into the beat stage in a cycle whose next cycle holds a
least-squares write, because the estimate memory has a single port. The
first four words of the walk are also kept in registers, and an outer job
of rank 0 to 3 takes its word from there without waiting, because data
symbol 1 starts while the least squares still writes on every cycle. The
job kinds are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Kind
     - Reads
     - Work
   * - ``JOB_TRAIN``
     - spectrum
     - Least squares of one training bin
   * - ``JOB_TAP``
     - spectrum
     - Neighbour of the first or last training bin of the walk, for the
       filter only
   * - ``JOB_RUN_END``
     - none
     - Closes a run of training bins (unsmoothed last bin)
   * - ``JOB_OUTER``
     - both
     - Stored estimate turned by the prediction (and the running phase on a
       data subcarrier), output
   * - ``JOB_RUN``
     - both
     - Outer pilot for the running phase, no output
   * - ``JOB_ANCHOR``
     - memory
     - Trained point of the interpolator, into the point store
   * - ``JOB_PILOT``
     - spectrum
     - Pilot of the inner region, into the point store
   * - ``JOB_INNER``
     - spectrum
     - Interpolated estimate, output
   * - ``JOB_ZERO``
     - none
     - Output with zero values for a lost symbol

A slot is released when the join stage has taken the symbol's last job that
reads the spectrum and every bin of the slot is written. A lost symbol needs
no reads and can finish before the FFT has written all its bins, so its
release waits until the slot is complete.

9.12.3 Beat pipeline
~~~~~~~~~~~~~~~~~~~~

Every beat carries one antenna of one job. The stages that do work are
given below, and the others carry the beat.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Operation
   * - 0
     - Antenna sample from the held spectrum response, estimate memory
       word (read on beat 0, held for beats 1 to 3), interpolator read
   * - 1
     - Quarter-turn ``j^(-eps_int m)``, source (memory, pilot times
       ``p_j``), rate ``q`` of the rotation, added phase ``thp + c``. Both
       negations saturate, so -32768 turns into 32767
   * - 2
     - Rotation angle ``f x q`` modulo one turn, formed in 2^-20 turns and
       rounded half up to the 16-bit angle
   * - 3
     - Added phase joined to the angle, modulo one turn
   * - 5
     - Rotator input, interpolator output for inner jobs
   * - 8
     - Rotator output, anchor and pilot written to the point store
   * - 9
     - Antenna mask, CSI of an inner bin, entry assembled and queued on beat
       3, pilot of a running-phase job handed to ``pcn_chest_run``

The angle of stage 2 is ``angle_of(f, q) = (f x q + 8) >> 4`` modulo 2^16,
in 2^-16 turns, with ``q`` in 2^-20 turns per subcarrier. Stage 3 adds the
phase of the job modulo 2^16. The rates and phases of every kind are
listed below, with ``(thp, sgp)`` the symbol's prediction, ``c`` the
running phase of the subcarrier, ``c_f`` that of an anchor and ``turn =
(BACKOFF + 8) << 10``.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Job
     - Rate ``q``
     - Added phase
   * - Outer data subcarrier
     - ``sgp``
     - ``thp + c``
   * - Outer pilot, output or running phase
     - ``sgp``
     - ``thp``
   * - Anchor
     - ``sgp + turn``
     - ``thp + c_f``
   * - Inner pilot
     - ``turn``
     - 0
   * - Inner subcarrier
     - ``-turn``
     - 0

The rotator rounds the angle half up to ten bits, takes the cosine and sine from the quarter-sine table of
``pcn_chest_tables`` by quadrant, and forms the result as below, each part
saturated to 16 bits.

.. code-block:: text

   re = (x cos - y sin + 2^14) >> 15
   im = (x sin + y cos + 2^14) >> 15

9.12.4 Formats
~~~~~~~~~~~~~~

The stored estimate and the values sent to the equalizer use the formats
below. ``H`` is in spectrum units per unit of transmitted value, so
``Y = H X`` for data.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Quantity
     - Format
     - Definition
   * - ``h[a]``
     - 16-bit I/Q
     - ``H_a``, zero for antennas outside ``ant_mask``, saturated
   * - ``csi``
     - 32-bit unsigned
     - ``floor(sum_a |H_a|^2 / 4)`` of the 16-bit estimate. An outer bin
       sends the stored value, formed before any rotation, and an
       inner bin the value of its final estimate
   * - ``csi_ref``
     - 32-bit unsigned
     - Mean ``csi`` of the 738 trained bins
   * - Memory word
     - 160 bits
     - ``{csi, h[3], h[2], h[1], h[0]}`` per trained bin
   * - ``thp``
     - 16-bit
     - Predicted phase of the symbol, 2^-16 turns
   * - ``sgp``
     - 16-bit signed
     - Predicted slope of the symbol, 2^-20 turns per subcarrier
   * - ``c``
     - 16-bit
     - Running phase, 2^-16 turns

``CSI_ref`` is formed from the 42-bit sum of the 738 ``csi`` values,
accumulated as a 24-bit low part and an 18-bit high part with a registered
carry. The sum is shifted right by 10 and multiplied by ``round(2^26 /
738) = 90934`` in two 16-bit halves, then shifted right by 16. The relative
error is below 10^-5.

9.12.5 Training symbol
~~~~~~~~~~~~~~~~~~~~~~

With ``k = f mod 1024`` the training value is ``X = C exp(-j 3 pi k / 4)``,
so ``1/X`` turns by ``3k mod 8`` eighths of a turn. The even part of the
turn is a swap and negation. The odd eighth is ``(a - b, a + b)`` followed
by a constant multiply by ``23170 / 2^15`` (1/sqrt2). The sign ``c_k``
negates. The pipeline keeps ``2H``, which is ``4 c Y`` on the run
f = 72..440 (``C = c/2``) and ``c Y`` on the run f = -440..-72 (``C = 2c``).
The steps are exact in the order below, with ``(a, b)`` the value after
the quarter turns and the sign.

.. code-block:: text

   odd eighth   v = ((a - b) x 23170 + 2^14) >> 15,  ((a + b) x 23170 + 2^14) >> 15
   even eighth  v = (a, b)
   2H           4 v on the run f = 72..440, v on the run f = -440..-72
   h            (2H[f-1] + 2 x 2H[f] + 2H[f+1] + 4) >> 3 inside a run
   h            (2H[f] + 1) >> 1 at a run end
   h            saturated to 16 bits per part, zero outside ant_mask

Each run of 369 bins is smoothed with the taps ``[1 2 1] / 4``. The first
and last bin of a run keep their least-squares value, because a filter that
reaches past the run end would mix in a guard or inner bin that carries no
training energy. The filter passes a path at delay ``tau`` samples with
gain ``(1 + cos(2 pi tau / 1024)) / 2``, which is 0.990 at 32 samples
(24-sample channel plus the default backoff of 8). Its noise gain is 0.375
(-4.3 dB). At 30 dB SNR the training estimate has an error of about
-28 dB on the positive run (amplitude 1/2) and -40 dB on the negative run
(amplitude 2).

The training symbol starts when its integer-offset result (matched by
``serial``) is held and the beat pipeline is empty. Like every symbol, it is
taken only when the data sequence generator has issued every job of the
symbol before it, so its least squares never writes the estimate memory or
``CSI_ref`` while a data symbol of an earlier burst still has jobs to issue,
however long the output stalls (``make case-stall_estimate_handover``).

Its bins are walked in the order of the data symbols (section 9.12.7), from
``S`` upwards, so the walk enters a run at ``S`` and leaves it at
``S - 1``, and the run that holds ``S`` is split in two. The filter of
``S`` needs ``S - 1`` and the filter of ``S - 1`` needs ``S``, so the walk
starts with a tap job for ``S - 1`` and ends with a tap job for ``S``. A
tap only feeds the filter of its neighbour and is never written. Every
stored value is the same as in an unsplit run. The sequence below shows
``S`` in the positive run.

.. code-block:: text

   tap S-1, S .. +440, run end, -440 .. -72, run end, +72 .. S-1, tap S, run end

The 743 jobs (738 bins, two taps and three run ends) are issued at one per
read grant. The training slot sits in a bank of its own (section 9.10.1),
so the FFT's writes of the next symbol never take a grant from it and the
jobs are issued on consecutive cycles. The last memory write follows the
last job by eleven cycles, and ``CSI_ref`` is ready five cycles after that.
The counts measured by ``make unit-chest`` on the release RTL with the
write pattern of the spectrum buffer are listed below, for ``eps_int`` of
-72, 511 and -512.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycles after the integer-offset result
   * - ``CSI_ref`` ready
     - 762
   * - First equalizer request of data symbol 1
     - 766 to 767

The test fails when either count exceeds its bound of 765 or 768 cycles.

9.12.6 Inner region
~~~~~~~~~~~~~~~~~~~

The 142 subcarriers with ``|f| < 72`` carry no training energy. They are
estimated per symbol from 13 points, which are the nine inner pilots
(f = -64, -48, -32, -16, +1, +17, +33, +49, +65) and four trained anchors on
the same grid (f = -96, -80, +81, +97). A pilot point is the received value
times ``p_j``. An anchor point is the stored estimate turned by the
symbol's prediction and by the running phase right after that anchor was
taken as a pilot (section 9.12.9).

Before interpolation every point at frequency ``f`` is turned by ``exp(+j 2
pi f (BACKOFF + 8) / 1024)``, and the result at the target ``f`` is turned
back by the opposite angle. The ``BACKOFF`` part removes the known slope of
the early FFT window. The constant 8 moves the centre of the delays that
the interpolator covers, -4 to 20 samples after the window's slope is
removed, to zero. That range holds a flat channel at its middle and nearly
all the energy of a multipath channel, so a real, symmetric interpolator
covers both.

In the beat pipeline an anchor is turned once at the rate ``q = sgp +
(BACKOFF + 8) x 1024`` with the added phase ``thp + c_f``, and a pilot point
``y p_j`` at ``q = (BACKOFF + 8) x 1024``, with ``q`` in 2^-20 turns per
subcarrier. The
interpolated value is ``sat16((sum_i c_i point_i + 2^13) >> 14)`` per part
and is turned at ``q = -(BACKOFF + 8) x 1024``.

Every target uses the two points below and the two points above it. The
four coefficients minimize the mean squared error for a flat delay profile
over delays -12..+12 (after the turn) with a ridge of 0.001 against noise.
They are stored as 1.14 values in ``pcn_chest_tables``. The ridge is kept
small, because a larger ridge shrinks the taps and leaves a gain error on
the inner region. The errors of the estimate against
the channel, for a 25-tap exponential channel at 30 dB SNR, are given below
as ``make unit-chest`` measured them on the release RTL, the last row in
the model of its stimulus.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Estimate
     - Error against the channel
   * - Outer bins
     - -29.2 dB
   * - Inner region, this interpolator
     - -30.9 dB
   * - Inner region, linear between pilots, no slope removal
     - -11.8 dB

Anchors and pilots pass through the same beat pipeline as the outer bins
and are written to the point store at stage 8. The sequence stops after the
last pilot job until the pipeline is empty, and only then issues the inner
jobs, which read the point store at stage 0.

9.12.7 Data symbols
~~~~~~~~~~~~~~~~~~~

A data symbol issues 738 outer jobs, 4 anchor jobs, 9 pilot jobs and 142
inner jobs in increasing frequency, and 46 running-phase jobs among its
outer jobs unless ``RUN_LEAK`` is 0 (section 9.12.9). The outer jobs walk the outer
subcarriers from ``S = start_subcarrier(eps_int)`` upwards, from +440 to
-440 and from -72 to +72, pilots included, which is the LLR order of the
interface specification (section 5.2). The bins therefore leave the FFT
in walk order, apart from those below the bin of ``S``, which come last
and are written long before. Every output carries ``freq``, ``pilot`` and
``pilot_sign`` (set when ``p_j = -1``), ``first`` on the first subcarrier,
``final_bin`` on f = +71, ``start_sc``, ``csi_ref`` and the symbol's
descriptor.

An outer job uses its own bin, the stored estimate and a running phase
from outer pilots read about two pilot spacings ahead of it. Those pilots
leave the FFT before the bins that use them, or long before where the walk
wraps below the bin of ``S``, so an estimator that catches up with the FFT
trails it by about 32 bins. Where a data bin's lower inner pilot leaves the
FFT late (at ``eps_int = -72`` the subcarriers f = 72..80 sit at bins 0..8
and the pilot f = 65 at bin 1017, and likewise up to -66), the outer jobs
run on, and only the inner region, which is last, waits for the inner
pilots.

Data symbol 1 starts as soon as the training symbol has started. Its outer
job of rank ``r`` (position in the walk) is issued once the least squares
has written ``r + 1`` estimate words, and its anchor and running-phase
jobs once all 738 are written. Because training jobs keep every read grant, its first jobs are
issued right after the last training job, and its first request reaches
the output queue a few cycles after ``CSI_ref`` (section 9.12.5). A request
that is assembled before ``CSI_ref`` is known waits at the head of the
output queue and takes the value when it arrives.

A prediction ``(thp, sgp, weighted)`` with ``apply_index = m + 2`` is
queued (four entries) when its ``serial`` is the current burst's and its
index is within ``NSYM``. It is taken once the symbol before
``apply_index`` has started, and it replaces the prediction before it,
because the loop sends absolute values. Symbols 1 and 2 use ``(0, 0, 0)``.
A data symbol with index 3 or more waits before it starts until the
prediction for its own index has been taken, and it keeps that prediction
in its context. The memory itself is never rewritten.

A data symbol takes 939 jobs at four cycles, 3,756 cycles, plus the drain
before the inner region, the pipeline fill and the wait of its first
subcarriers for the running phase after ``q_1``. That wait is shorter when
the first run holds no pilot (``S`` = +434 or -79), because its subcarriers
take no running phase (section 9.12.9). With ``RUN_LEAK`` at 0 it takes 893
jobs and no wait. The budget is 4,096 cycles. The counts measured by
``make unit-chest`` on the release RTL, with the spectrum already written
and an equalizer that never stalls, are listed below. Data symbol 1 is counted from ``CSI_ref``.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Data symbol
     - Cycles
   * - Running phase on, symbol 1
     - 3,774 to 3,776
   * - Running phase on, symbols 2 and later
     - 3,816 to 3,845
   * - Running phase off, symbol 1
     - 3,591
   * - Running phase off, symbols 2 and later
     - 3,620

9.12.8 Lost symbols
~~~~~~~~~~~~~~~~~~~

A training symbol that was lost, or whose integer-offset result has
``valid = 0``, is released without estimation, and every data symbol of its
burst is sent as 880 ``JOB_ZERO`` outputs with ``desc.lost = 1``. A lost
data symbol of a good burst is sent the same way with its own lost flag.
Zero outputs read nothing, carry zero ``y``, ``h``, ``csi`` and ``csi_ref``,
and keep the pilot flags, so the equalizer and the tracking loop see the usual 880
subcarriers and 55 pilots.

9.12.9 Running phase
~~~~~~~~~~~~~~~~~~~~

The prediction leaves a residual phase, which the estimator measures on the
symbol's own outer pilots and follows across the band with a leaky sum.
The outer pilots ``q_1 .. q_46`` are numbered in the order in which the
walk of section 9.12.7 meets them, so ``q_46`` is the subcarrier ``S - 1``.
The walk jumps twice, at the band wrap from +440 to -440 and at the inner
gap from -72 to +72, and so falls into three runs. They are ``S .. +440``,
``-440 .. -72`` and ``+72 .. S - 1`` when ``S`` is in the positive half,
and ``S .. -72``, ``+72 .. +440`` and ``-440 .. S - 1`` otherwise. The
residual slope turns the channel by a different amount on either side of a
jump, so no run carries the sum of the run before it.

For outer pilot ``q_k`` at subcarrier ``f`` with polarity ``p_j``, ``y_a``
is its received value after the quarter turn and ``h_a`` its estimate
turned by the prediction alone, both exactly as in the pilot's own
equalizer request. The product is taken at full precision over the
antennas of ``ant_mask`` and scaled to the burst's ``CSI_ref``, so a pilot
of average strength (``|r|`` near ``4 CSI_ref``) gives ``|r'|`` in
[2^14, 2^15).

.. code-block:: text

   r    = p_j x sum_a conj(h_a) y_a
          re = sum h_re y_re + h_im y_im,  im = sum h_re y_im - h_im y_re
   E    = max(0, bitlength(CSI_ref) - 13)
   r'   = sat24(r >>> E) per part
   S    = sat24(S - (S >>> L) + r') per part
          S = (0, 0) before q_1 and before the first pilot of a run
   W    = (PRED_WEIGHT x CSI_ref) >> (E + 1) when weighted, else 0
   v    = (W + S_re, S_im)
   c_k  = 0 when v = (0, 0), else the angle of v

``L`` is ``RUN_LEAK`` (1 to 3) and ``PRED_WEIGHT`` the field of the same
name, both from the burst's context. ``W`` is one pilot of average strength
at ``PRED_WEIGHT = 8`` and counts only once the loop has measured two
symbols. The reset value of ``PRED_WEIGHT`` is 0, because a weighted
prediction cost EVM in every group that the float model was measured on
(verification specification, section 5.13), so the prediction then only
sets the turn that the running sum corrects. The angle is that of the tracking loop
(section 9.13.1): ``v`` is normalized to 18 bits by a truncating arithmetic
right shift that leaves the highest set bit of ``|v_re| | |v_im|`` at bit
17, and the vectoring CORDIC of section 9.6 with 16 iterations gives ``c_k``
in 2^-16 turns.

The sum starts from zero at ``q_1`` and again at the first pilot after each
jump, which is -432 after the band wrap and +81 after the inner gap. A data
subcarrier with ``u`` outer pilots before it in the walk takes ``c_k`` with
``k = u + 1``, the pilots it has passed and the next one, when ``q_(u+1)``
lies in its own run. The last subcarriers of a run, whose next pilot lies
across a jump, take ``k = u``, the last pilot before the jump. A first run
that holds no pilot (``S`` = +434 or -79) gives ``k = 0``, and its
subcarriers take ``c = 0``. In data symbol 1 the subcarriers before ``q_1``
also take ``c = 0``, so the first request is not held back. The subcarriers
next to the jumps take the phases below, for ``S`` in the positive half.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Subcarriers
     - Running phase
   * - +434 .. +440
     - ``c`` after +433
   * - -440 .. -433
     - ``c`` after -432, the first of a new sum
   * - -79 .. -72
     - ``c`` after -80
   * - +72 .. +80
     - ``c`` after +81, the first of a new sum

An anchor takes ``c_f``, the phase right after it was taken as ``q_k``,
from the sum of its own run. Outer pilots sent to the equalizer take no
running phase, so the tracking loop measures the residual against the
prediction alone. With ``RUN_LEAK = 0`` every ``c`` is 0 and no
running-phase job is issued.

Each ``q_k`` is read once more by a ``JOB_RUN``, which runs through the
beat pipeline like an outer job and hands its four antenna beats at stage 9
to ``pcn_chest_run``. The order generator issues ``q_1`` and ``q_2`` before
the first outer job (after the first four outer jobs in data symbol 1,
which take no phase) and ``q_(k+2)`` right after the outer job of ``q_k``.
The phase that a subcarrier needs is therefore started a whole pilot
spacing, about 64 cycles, before that subcarrier is issued, against about
45 cycles from issue to phase. Where the first pilot after a jump is
``q_3`` or later, the lead is longer, because that pilot is read at least
24 subcarriers ahead of the first subcarrier that takes it, and the
subcarriers before the jump take a phase formed earlier. The order
generator marks the reads of ``q_1``, -432 and +81, and ``pcn_chest_run``
clears the sum for them. It forms one antenna product per cycle on four
16 x 16 multipliers, sums the antennas, applies the polarity, scale and leak,
adds ``W``, normalizes and takes the angle on a 20-bit, 16-iteration
vectoring CORDIC. The phases of the symbol are kept in four slots, ``c_k``
in slot ``k mod 4``, and a data job takes its phase from its slot at issue.
``q_(k+4)`` is read only after the walk has passed ``q_(k+2)``, so no slot
is written while a job that needs its old value waits. The four anchor
phases are kept apart for the inner region. A symbol's running phases are
all formed before its last outer pilot, so the next symbol starts with an
idle path.

9.13 Tracking loop
------------------

9.13.1 Measurement
~~~~~~~~~~~~~~~~~~

For pilot ``j`` with value ``v_j`` (8 fraction bits) the loop forms ``w_j =
p_j v_j``. The equalizer scales a pilot by ``CSI_ref`` rather than by its
own CSI (section 9.14.3), so ``v_j`` is the pilot's combined value ``z``
over the mean CSI. A weak pilot therefore counts in
proportion to its CSI in both angles. Equal weights would let the estimate
noise of weak pilots steer both loops. Over the outer pilots of a symbol it
sums ``w_j`` and ``w_j conj(w_i)`` for every outer pilot ``i`` exactly 16
subcarriers below ``j``, which are 44 pairs (22 in each half). The sums are
exact (22 and 39 bits) and do not depend on the order of the pilots.

The outer pilots arrive in ascending frequency modulo 1024 from the first
one that the estimator sends (interface specification, section 5.2), so
every pair is adjacent in arrival but one. The pilot that arrives first is
the upper member of a pair whose lower member arrives last among the outer
pilots. A pair of adjacent pilots is multiplied when the upper one arrives.
The loop keeps the first outer pilot of the symbol, and when a later outer
pilot lies 16 subcarriers below it, the product of the two is formed in the
next cycle on the same four multipliers. Pilots arrive at least four cycles
apart, so that cycle is free, and an assertion checks it.

At the end of the symbol each sum is normalized on its own. ``t`` is the
index of the highest set bit of ``|re| | |im|`` (magnitudes of the two's
complement parts). When ``t > 17`` both parts are shifted right by ``t -
17`` places, arithmetically, so they truncate towards minus infinity, and
otherwise they are used as they are. The results enter the vectoring
CORDIC of section 9.6 as 20-bit values, with 16 iterations, which gives the
two angles below, each rounded to 16 bits.

* ``theta``, the common phase in 2^-16 turns.
* ``alpha``, the pair angle, which is 16 times the slope, so its value is the
  slope in 2^-20 turns per subcarrier.

A symbol ends with its 55th pilot. Its measurement is kept while the next
symbol's sums start.

9.13.2 Loop equations
~~~~~~~~~~~~~~~~~~~~~

The loop is an alpha-beta tracker of phase and slope whose innovation is
taken against its own state, so the updates in flight do not enter its
dynamics. Its state is held in 32-bit two's complement words and is listed
below.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - State
     - Unit
     - Meaning
   * - ``Psi``
     - 2^-32 turns
     - Common phase at symbol ``mb``
   * - ``Omega``
     - 2^-32 turns per symbol
     - Rate of the common phase
   * - ``Sl``
     - 2^-28 turns per subcarrier
     - Slope at symbol ``mb``
   * - ``R``
     - 2^-28 turns per subcarrier per symbol
     - Rate of the slope
   * - ``mb``
     - symbol index
     - Base of the state, the last measured symbol
   * - ``F``
     - 2^-32 turns per sample
     - NCO loop frequency sent last
   * - ``A(n)``
     - 2^-32 turns
     - Phase that the NCO loop frequency adds to window ``n``
   * - ``weighted``
     - 1 bit
     - Set by the second measured symbol since the restart
   * - ``thp_sent``, ``sgp_sent``
     - 16 bits each
     - Predictions sent for the two symbols in flight

Everything restarts from zero at a symbol ``m0`` that is data symbol 1 of
a burst or whose serial differs from that of the symbol before, because the
training symbol produces no pilots. ``F(n)`` and ``A(n)`` are then 0 for the
windows ``m0`` to ``m0 + 2``, and the predictions of symbols ``m0`` and
``m0 + 1`` count as zero. The predicted values at symbol ``n`` are
``th_cur(n) = Psi + (n - mb) Omega + A(n)`` and
``sg_cur(n) = Sl + (n - mb) R``, both modulo 2^32.

``A(n)`` follows the NCO of section 9.8.1. The loop frequency of window
``n - 1`` advances the window phase by 1,280 samples, and a new frequency
starts at sample 0 of window ``n``, whose pilots see the mean phase over
samples 0 to 1,023.

.. code-block:: text

   A(m0) = 0
   A(n)  = A(n-1) + 1280 F(n-1) + ((1023 (F(n) - F(n-1))) >>> 1)    mod 2^32

``F(n) - F(n-1)`` is taken exactly (33 bits) before the product. The exact
mean is ``511.5 F(n)`` above the phase at sample 0, so the floor of each
half step leaves ``A`` at most 2^-33 turns per window below the NCO. That
is the only difference, and the recurrence is used as written.

A measured symbol ``m`` updates the state as below, with ``Kp = 2^-KP_SHIFT``
and ``Ki = 2^-KI_SHIFT`` applied as arithmetic right shifts. The sum
``theta + thp_sent(m)`` wraps in 16 bits before the shift, and
``alpha + sgp_sent(m)`` is exact in 17 bits.

.. code-block:: text

   e      = ((theta + thp_sent(m)) << 16) - th_cur(m)           mod 2^32, signed
   ea     = ((alpha + sgp_sent(m)) << 8)  - sg_cur(m)           mod 2^32, signed
   Psi   <- Psi + (m - mb) Omega + (e >>> KP_SHIFT)
   Sl    <- Sl + (m - mb) R + (ea >>> KP_SHIFT)
   Omega <- Omega + (e >>> KI_SHIFT)                            only when m - mb = 1
   R     <- R + (ea >>> KI_SHIFT)                               only when m - mb = 1
   mb    <- m
   weighted <- 1                                                from the second measured symbol

The rates move only on a symbol measured right after its base. A symbol
measured after lost ones (``m - mb`` of 2 or more) updates ``Psi`` and
``Sl`` and leaves ``Omega`` and ``R`` as they were, because the gap would
multiply the rate gain by ``m - mb`` (section 9.13.3). This includes data
symbol 2 when symbol 1 was lost. Note that a restart at a serial change
past symbol 1 also sets ``mb`` to 0, so its first symbol holds the rates
(at zero) as well. ``weighted`` is set once two symbols have been measured
since the restart. The predictions that follow a single measurement are
sent with ``weighted`` 0, because one measurement gives the phase but not
the rate, and the estimator must not count such a prediction as a pilot.

After every data symbol ``m``, measured or lost, the loop sends the two
updates below. A lost symbol leaves the state alone, so it sends the current
``F`` and the prediction for its own ``m + 2`` from the unchanged state.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Update
     - Fields
   * - NCO (``nco_o``)
     - ``apply_index = m + 3``, ``freq = F = -((Omega x 52429) >>> 26)``,
       which is ``-Omega / 1280``, and ``phase = 0``
   * - Prediction (``pred_o``)
     - ``apply_index = m + 2``,
       ``phase = ((th_cur(m+2) + 2^15) >> 16) mod 2^16``,
       ``slope = sat16((sg_cur(m+2) + 2^7) >>> 8)`` with the sum exact in
       33 bits, and ``weighted``

The prediction is not sent when ``m + 2`` exceeds NSYM of the burst, and
the NCO update is sent for every symbol (the NCO keeps none past NSYM).
Both carry the serial of the symbol. The prediction sent is kept as
``thp_sent(m + 2)`` and ``sgp_sent(m + 2)``, because the estimator turns the
pilots of symbol ``m + 2`` by it and the measurement of that symbol is the
residual against it.

9.13.3 Stability
~~~~~~~~~~~~~~~~

The pilots of symbol ``m`` are turned by ``thp_sent(m)`` and by ``A(m)``
through the NCO, and the innovation adds both back. The error therefore
compares the true phase with ``Psi + (m - mb) Omega`` alone, whatever
updates are in flight. When every symbol is measured, the loop is the plain
alpha-beta tracker with the characteristic equation below.

.. code-block:: text

   z^2 - (2 - Kp - Ki) z + (1 - Kp) = 0

It is stable for ``0 < Kp < 2`` and ``0 < Ki < 4 - 2 Kp``, which every pair
of the two 4-bit fields satisfies. The slope loop has the same equation.
A drifting offset leaves a constant lag, given in the first table below.

``dv/unit/chest/loop_stability.py`` runs the loop symbol by symbol with the
predictions for ``m + 2``, the NCO frequency from window ``m + 3`` and its
window phase, against a residual of 0.014 subcarrier spacings and a
sampling offset of 20 ppm, with and without drift (2 x 10^-5 spacings and
0.02 ppm per symbol). A pair settles when both residuals of the step stay
inside 10^-3 turns within 1,300 symbols and the lag under drift is constant
over the last 200. ``make unit-chest`` runs it for the register defaults.
Every pair has its poles inside the unit circle. The step settles for
``KP_SHIFT`` 0 to 6 with ``KI_SHIFT`` up to 8, 9, 10, 11, 11, 12 and 13
respectively, and for ``KP_SHIFT`` 7 with ``KI_SHIFT`` up to 6. Some of the
pairs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Gains (KP_SHIFT, KI_SHIFT)
     - Pole radius
     - Settled from symbol
     - Lag under drift (turns)
   * - 0, 0
     - 0
     - 3
     - 7.5 x 10^-5
   * - 1, 2
     - 0.707
     - 13
     - 1.8 x 10^-4
   * - 2, 2
     - 0.866
     - 29
     - 1.5 x 10^-4
   * - 2, 5
     - 0.866
     - 38
     - 1.0 x 10^-3
   * - 3, 6
     - 0.935
     - 77
     - 1.8 x 10^-3

The residuals that a burst sees early on are listed below for some of the
pairs. The script prints them for ``KP_SHIFT`` 0 to 3 and ``KI_SHIFT`` 0
to 6. Phase is the common phase left on the symbol after its prediction for
the 0.014-spacing residual, band edge is the phase at subcarrier 440 for
20 ppm, and NCO is the carrier offset left in that window. Noise gain is the
rms phase left by the prediction per unit rms of measurement noise.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 12 12 12 12

   * - Gains
     - Phase 6 (rad)
     - Phase 24 (rad)
     - Edge 6 (rad)
     - Edge 24 (rad)
     - NCO 6 (spacings)
     - NCO 24 (spacings)
     - Noise gain
   * - 0, 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 3.60
   * - 0, 2
     - 0.070
     - 0.0004
     - 0.044
     - 0.0003
     - 0.0059
     - 0.00003
     - 1.51
   * - 1, 2
     - 0.038
     - -0.0002
     - 0.024
     - -0.0001
     - 0.0024
     - -0.00001
     - 1.16
   * - 1, 3
     - 0.150
     - -0.0002
     - 0.094
     - -0.0001
     - 0.0074
     - -0.00001
     - 0.89
   * - 2, 2
     - 0.031
     - -0.0023
     - 0.019
     - -0.0015
     - 0.0000
     - 0.0000
     - 1.21
   * - 2, 5
     - 0.375
     - 0.0084
     - 0.236
     - 0.0053
     - 0.0119
     - -0.00023
     - 0.53

With lost symbols, let ``p`` be the phase error at the base and ``r`` the
rate error. A symbol measured ``g = m - mb`` symbols after its base sees
``e = p + g r``. It leaves ``p' = (1 - Kp) e`` and, with the rate held,
``r' = r``. Had the rate moved by ``Ki e`` as well, a steady gap ``g``
would give the equation ``z^2 - (2 - Kp - g Ki) z + (1 - Kp) = 0``, which
has a pole at -2 for ``KP_SHIFT`` 0 and ``KI_SHIFT`` 0 with one symbol in
three measured. The script forms this error map over one period of a loss
pattern for every pair, with the rate held and with the rate gain
multiplied by the gap, and checks that its simulation with the predictions
in flight reproduces the innovations of the map within 10^-9 turns. The
number of pairs (of 256) whose spectral radius per period exceeds 1 is
given below.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Measured symbols
     - Diverge, rate held
     - Radius exactly 1, rate held
     - Diverge, gain multiplied
   * - 1 in 2
     - 0
     - 256
     - 0
   * - 2 in 3
     - 0
     - 0
     - 14
   * - 1 in 3
     - 0
     - 256
     - 1
   * - 1 in 13
     - 0
     - 256
     - 34

A radius of exactly 1 means that no two symbols in a row are measured, so
the rate keeps the value it had when the losses began. The loop is bounded
but leaves a constant lag of ``g r / Kp`` at the measured symbols, so the
burst is not tracked unless the rate was learnt before the losses began. A single run of lost symbols
is a finite disturbance. With symbols 3 to 10 lost, every pair that
settles without losses settles again within 2,800 symbols. The common
phase left by the prediction in these cases is listed below for the
0.014-spacing residual (rad).

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Gains
     - Run, symbol 13
     - Run, symbol 14
     - Run, symbol 13, gain multiplied
     - Run, symbol 14, gain multiplied
     - 1 in 2, symbol 23
     - 2 in 3, symbol 23
   * - 0, 2
     - 0.124
     - 0.093
     - -0.155
     - -0.116
     - 0.165
     - 0.033
   * - 1, 2
     - 0.347
     - 0.096
     - 0.096
     - -0.155
     - 0.330
     - -0.003
   * - 2, 2
     - 0.454
     - 0.186
     - 0.206
     - -0.093
     - 0.637
     - 0.025
   * - 2, 5
     - 0.987
     - 0.810
     - 0.921
     - 0.722
     - 0.821
     - 0.312

Holding the rate does not make every pair stable under every pattern.
With ``k`` measured symbols followed by ``g`` lost, repeated, for ``k`` up
to 16 and ``g`` up to 32, 113 pairs diverge with the rate held (119 with
the gain multiplied). The pairs that stay bounded for all of them are
``KP_SHIFT`` 0 with any ``KI_SHIFT``, and ``KI_SHIFT`` of at least 4, 6
and 7 for ``KP_SHIFT`` 1, 2 and 3, and at least 8 above. At gains (1, 2)
four measured symbols and eight lost diverge (radius 1.008 per period),
and at (2, 5) nine measured and 24 lost (radius 1.004).

The script fails when the pair given is unstable or does not settle,
diverges under one of the four periodic patterns above, or when the
simulation departs from the error map, or a pair that settles without
losses does not settle after the run. It reports the repeated runs and
does not fail on them.

9.13.4 Schedule
~~~~~~~~~~~~~~~

The measurement takes 24 cycles from the 55th pilot at the input to the
slope angle (four pilot stages, normalization and the two CORDIC passes).
The updates then take four steps of ``pcn_track_loop``: the innovation,
the state update (shift and add), the prediction sums with the products for
``F``, and the output registers. ``nco_valid_o`` and ``pred_valid_o`` rise
28 cycles after the 55th pilot (``make unit-track`` on the release RTL).
The estimator needs
the prediction for ``m + 2`` only when symbol ``m + 2`` starts, more than
a symbol of estimator time later.

The terms of the next innovation, ``Psi + (m - mb) Omega``,
``Sl + (m - mb) R`` and ``th_cur(m)``, the prediction that a lost symbol
would send, and ``A(m + 3)`` are formed in six more steps after the updates
leave. Two 32 x 12-bit multipliers (low 32 bits kept) form the products
with ``m + 1 - mb`` and then ``m + 3 - mb``, and two 16 x 17-bit
multipliers the halves of ``Omega x 52429``. Each multiply has a step of
its own. The back-end clock stops once the last LLR of a burst has left,
which can cut the preparation after the last symbol short. It resumes with
the next burst, well before that burst's first measurement, which restarts
the state anyway. The updates of the last symbol leave before the clock
stops because they are not behind the preparation. Symbols of one burst
reach the loop in index order, which an assertion checks, because the
window phases and the predictions in flight are kept by position.

9.14 Equalizer
--------------

9.14.1 Structure and combining schedule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``pcn_mrc`` combines the antennas of the burst mask on one complex
multiplier, divides by the CSI through the reciprocal unit ``pcn_recip``
and forms the CSI weight. Pilots leave to the tracking loop. Its storage is
an 8-entry result queue and an 8-entry attribute queue in flops, and
``pcn_recip`` holds 256 x 12 seed constants.

A request is taken into a hold register, and the four antennas pass the
multiplier on the next four cycles, one per cycle. ``eq_ready_o`` is high
when the hold register is idle or holds its fourth antenna, so one request
is taken every four cycles at most. An antenna outside
``desc.ctx.ant_mask`` is multiplied with a zero estimate, so the schedule
does not depend on the mask. The pipeline behind the hold register is given
below. Cycle 0 is the cycle in which the request is taken.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Step
   * - 1 to 4
     - Antenna ``a``, four 16 x 16 products ``Hr Yr``, ``Hi Yi``, ``Hr Yi``,
       ``Hi Yr``, registered
   * - 2 to 5
     - ``Re = Hr Yr + Hi Yi`` and ``Im = Hr Yi - Hi Yr`` (33 bits)
   * - 3 to 6
     - Accumulation over the antennas, ``z`` in 35 bits
   * - 7 to 13
     - Reciprocal of ``csi``, or of ``csi_ref`` for a pilot (section
       9.14.2), and the weight division
       (section 9.14.4) in parallel
   * - 14
     - Scaled reciprocal ``s = floor(r x K_m / 2^16)`` (18 x 16 product)
   * - 15
     - Pre-shift of ``z`` to 22 bits with saturation
   * - 16
     - Final products ``z' x s`` (22 x 19)
   * - 17
     - Rounding and saturation to 16 bits, result queued in cycle 18

9.14.2 Reciprocal
~~~~~~~~~~~~~~~~~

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
5.5 x 10^-6 (2^-17.5) after rounding. The unit has a fixed latency of seven
cycles, takes one input per cycle and carries a side-band word (type
parameter ``user_t``) alongside.

9.14.3 Equalized value
~~~~~~~~~~~~~~~~~~~~~~

Because ``csi`` is ``(sum_a |H_a|^2) >> 2``, the transmitted value is ``x =
z / (4 csi)``. Data subcarriers are sent in PAM units, ``value = x K_m``
with ``K_m = sqrt(2(M - 1)/3)``. Pilots are sent as ``z / (4 CSI_ref)`` in
transmitted units (``K = 1``), which is ``x csi / CSI_ref``, and the
reciprocal unit takes ``CSI_ref`` in place of ``csi`` for them. Both carry 8
fraction bits. Below, ``c`` is ``csi`` for data and ``CSI_ref`` for pilots.
Each ``K`` is held as a 16-bit mantissa and an exponent as listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Scale
     - ``K``
     - Mantissa
     - Exponent
   * - Pilots
     - 1
     - 32768
     - 15
   * - QPSK
     - sqrt(2)
     - 46341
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
forms ``z' = z >> (p + e - 24)`` (arithmetic, a negative count shifts left),
saturated to 22 bits, and the final value is ``(z' x s + 2^19) >> 20``. The result saturates to
-32768..32767. A saturated pre-shift only occurs when the result saturates
as well.

Against the exact ``z x K x 256 / (4 c)``, saturated to 16 bits, the error
is at most ``0.75 + 3.6 x 10^-5 |value|`` LSB. The relative part collects
the reciprocal, the truncation of ``s`` and the rounding of the mantissas
(2^-17.5, 2^-16 and 2^-16). The absolute part is the pre-shift truncation
(below 0.25 LSB) and the final rounding.

9.14.4 Weight
~~~~~~~~~~~~~

The weight is exact, ``weight = min(floor(16 csi / csi_ref), 255)``. It is
formed by a restoring division of ``16 csi`` by ``csi_ref`` in nine stages,
which are one saturation check (``16 csi >= 256 csi_ref``, true for a zero
reference) and one stage per quotient bit with a 41-bit subtraction. Two
further stages align it with the value.

9.14.5 Framing and flow control
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The equalizer counts the data subcarriers and the pilots of each symbol
from the request's ``first``. A data response carries ``first`` on the
first data subcarrier and ``final_bin`` on the 825th. A pilot carries them
on the first and the 55th pilot. An assertion checks that every symbol
ends with exactly 825 data subcarriers and 55 pilots.

A request's attributes, ``start_sc`` included, enter the attribute queue
when it is taken, and its value and weight enter the result queue 18
cycles later. The heads of both
leave together. A pilot leaves at once and is never held. A data
subcarrier waits for ``data_ready_i``. New requests are refused while eight
are in flight, which leaves the full rate of one per four cycles when the
demapper is ready. A lost symbol passes with its attributes. Its values are
whatever the estimator sent.

9.15 Demapper
-------------

9.15.1 LLR arithmetic
~~~~~~~~~~~~~~~~~~~~~

``pcn_demap`` forms the LLRs of each data subcarrier in registers and packs
them into beats. With ``y`` the value in 2^-8 PAM units, ``m`` bits per
axis, ``W`` the weight and ``S`` the LLR scale, the metrics and LLRs are
formed as below.

.. code-block:: text

   m0 = y
   mj = |m(j-1)| - 2^(m-j+8)                 j = 1 .. m-1
   P  = mj x W x S                            exact, 34 bits
   L  = sign(P) x min(floor((|P| + 2^16) / 2^17), 31)

This is ``sat6(round(mj x (W/16) x S / 32))`` with ``round`` taking halves
away from zero (2.5 to 3, -2.5 to -3). A lost symbol loads zero metrics and
a zero factor, so every LLR is zero.

9.15.2 Schedule
~~~~~~~~~~~~~~~

A subcarrier takes ``m`` cycles, one I and one Q metric per cycle, on two
17 x 17 multipliers. The factor ``W x S`` is formed when the subcarrier is
taken. The LLRs of a subcarrier are collected in an 8-lane group, I bits in
lanes ``0..m-1`` and Q bits in lanes ``m..2m-1``. Since a subcarrier brings
``2m`` LLRs in ``m`` cycles, at most one beat leaves per four cycles for
every modulation. The demapper stalls as a whole while its output register
is full.

9.15.3 Packing
~~~~~~~~~~~~~~

A packer keeps up to seven pending LLRs and appends each group behind them.
When eight or more are present a full beat leaves and the rest stays
pending. The symbol's last group closes the beat it fills, with ``keep``
marking the lanes in use and zero in the others, and clears the pending
count, so every symbol starts on a new beat. Because 824 subcarriers fill
whole beats for every modulation, the last group always fits its beat
(asserted), which gives 207, 413, 619 and 825 beats per symbol. The beat
attributes are set as listed below.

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
   * - ``start_sc``, ``lost``, ``tag``
     - Taken from the subcarrier's attributes

9.16 Stream port
----------------

9.16.1 Skid buffer
~~~~~~~~~~~~~~~~~~

The skid buffer of ``pcn_llr_out`` is an 825 x 64 single-port RAM
(``pcn_ram_sp``) between a 2-beat input queue and a 4-beat output queue, all
in order. One RAM access is made per cycle, chosen in the order below.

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

9.16.2 Stream and completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The port is driven from the head of the output queue. ``TDATA`` lane ``i``
is LLR ``i`` sign-extended to 8 bits, ``TLAST`` is ``job_last`` and
``TUSER`` is ``{start_sc[9:0], lost, sym_first, job_first, tag}``. ``TVALID`` is
low during reset because the queue counts reset to zero.

``job_done_valid_o`` is high in the cycle of the ``TLAST`` transfer and is
formed from it, not registered, so that no pulse is left standing when the
sequencer gates the back-end clock right after the job. ``job_done_o.lost``
is the OR of ``lost`` over the job's beats from its ``job_first`` beat.
``empty_o`` is high when no beat is held anywhere.

9.17 Sequencer
--------------

9.17.1 Burst serial
~~~~~~~~~~~~~~~~~~~

Every burst handed to the reader gets the next value of a 4-bit serial
(reset 0) in ``ctx.serial``, which every symbol descriptor carries. The
tracking loop tags its NCO updates and predictions with the serial of the
measured symbol, and the NCO and the estimator take an update only when its
serial is that of their burst. Job tags cannot serve here, because they
repeat every eight jobs.

The sequencer counts the bursts handed over and not yet finished by their
last beat (``job_done_valid_i``), and an assertion checks that the count
stays below 16, so no two bursts in flight share a serial. The count is
bounded by the receive chain. The reader takes a burst only after the last
window of the burst before, so every burst in flight but the one in the
reader has left the reader, and all of them except the oldest, whose beats
are leaving the stream port, lie wholly between the reader and the port.
A burst is at least two blocks (training and one data symbol) and at least
207 beats (825 QPSK subcarriers at eight LLRs per beat). The places below
can hold these whole bursts.

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Place
     - Capacity
     - Whole bursts at most
   * - NCO and FFT
     - 32 samples and two blocks
     - 1
   * - Spectrum buffer
     - Two blocks
     - 1
   * - Estimator, equalizer, demapper
     - One symbol at a time
     - 1
   * - Skid buffer
     - 825 beats
     - 3

A burst that is whole in none of the places spans one of the three
boundaries between them, and each boundary holds at most one such burst.
With the oldest burst and the one in the reader at most 1 + 6 + 3 + 1 = 11
bursts are in flight, so the 4-bit serial cannot repeat among them. Upstream
of the reader nothing adds to the count: a burst is handed over only when
the reader takes it, the acquisition side holds at most one accepted burst
meanwhile, and the capture buffer's 4,096 sample periods span less than two
bursts of two symbols. A late
update of a finished burst arrives within a few tens of cycles of that
burst's last pilot, while the reader takes at most one burst per two blocks
(8,192 cycles).

9.17.2 Next burst due
~~~~~~~~~~~~~~~~~~~~~

``next_due_valid_o`` is high in SEARCH and HANDOVER. ``next_due_o`` is the
sample count then in HANDOVER, and in SEARCH the sample count at which the
request was accepted plus 913 samples (3,650 cycles, the search bound of
section 5.5), or the current count plus 913 while the request waits. The
reader uses it to choose between a flush block and waiting for the burst
(section 9.7.4). A search that restarts on a stronger peak moves the value
later, and a search that fails drops it. Both outputs are registered and
follow the state by one cycle.

The enable of the receive side is the OR of bursts in flight, a burst
offered, an output that is not empty and ``reader_flushing_i``. The last
term keeps the reader clocked through a wait or a flush block that
outlasts the last LLR, as after a burst whose training symbol was lost
(interface specification, section 6).

9.17.3 DC history
~~~~~~~~~~~~~~~~~

``pcn_dc_history`` is instantiated in the sequencer. It chooses the DC
estimate of a burst by the rule of the interface specification (section
7.6), keeps the log of gain steps (section 9.17.4) and gives every gain
period of the burst its DC. The sequencer tells it when a search starts
(``latch_i``, the detection's ``T0`` on ``limit_peak_i``), when a stronger
peak restarts it (``restart_i``), when a burst is accepted (``accept_i``,
with the end of its air time) and when a detection ends without acceptance
(``reject_i``, with ``reject_end_i``). It takes from it the burst's
``pcn_cond_t``, ``log_ready_o``, the status of the log and
``pick_valid_o``, which tells whether the burst has an estimate from
before its cyclic prefix.

The estimates are kept in ``pcn_dc_store`` (instance ``u_store``), a ring
of eight slots with a head pointer on the newest. A slot holds the sample
count at which the estimate was taken, the estimates of the four antennas
and a 10-bit mark, the running sum of the logged steps modulo 2^10 at that
time. The steps since a slot was taken are the current mark less the
slot's, saturated to -32..31. Between two kept estimates the logged steps
add up to the change of the 7-bit gain word, except for restores saturated
in the log, so ten bits hold the sum.

A restart is the first PREROLL after reset, a gain step, the end of an
accepted burst's air time or the end of a rejection's period (below). It
arms a mark 272 samples after its start and
ends the marks of the restart before it. When the ring holds no slot at
the restart itself, it also arms short marks 8, 16, 32 and 64 samples
after its start, which a 7-bit lead register steps through. A step
restarts in the cycle in which the front end reports it, because the front
end restarts its estimators until the new gain reaches the antenna, and
its marks count from its ``STEP_INDEX``. A slot is written at every armed
mark and every 704 samples of a free-running count once the 272-sample mark
of the latest restart has passed. The 272-sample mark also disarms the
short marks, so that a sample count compared modulo 2^32 cannot leave them
armed behind it. Nothing is written in a restart cycle, in the cycle of
``accept_i``, while an accepted burst is on the air, from ``reject_i`` to
the end of its period, or when the newest slot
already holds the current
sample count, which the settling mark and a snap can both reach one cycle
apart. From a restart with an empty ring at most four short marks, one
settling mark and three snaps are written before a search that starts by
``T0 + 769``, so the ring still holds the 8-sample estimate then unless
gain steps add settling marks of their own.

A slot also carries a flag of its short mark and an aged flag. The 8, 16
and 32-sample slots serve rule 2 only. One slot per cycle is compared with
the sample count, and a slot 2^30 samples old or more is marked aged. An
aged slot counts as taken before every limit, so that one slot can serve
back-to-back bursts for longer than 2^31 samples, when its count would
otherwise compare modulo 2^32 as later than their limits.

In the cycle of ``latch_i`` every slot compares its sample count with
``T0 - 1343`` and with ``T0 - 1279``, two 32-bit subtractions each. A slot
of rule 1 must pass both tests and must not be a short slot, so that every
slot of rule 1 is a slot of rule 2 also for counts about 2^31 apart. The matches of each limit,
rotated by the head so that bit ``n`` is the slot ``n`` places behind it,
go to a priority encoder for the newest. The slot of rule 1 gives the
estimate and the steps since, else the slot of rule 2, and
``pick_valid_o`` is set when either exists. Without one the estimate is
zero and the pick is not valid. The steps since are looked up in ``G`` in
the same cycle. The DC history latches the pick and its validity with
``latch_i`` and keeps both when a stronger peak restarts the search.

The latch also records the limit for the discard, the later of
``T0 - 1343`` and the pick's sample count, or ``T0 - 1343`` for an aged
pick. ``accept_i`` and ``reject_i`` clear every slot taken
after that limit and move the head back to the newest slot left. A
detection dropped in LISTEN because its search mask is empty had no
search, so its ``reject_i`` clears every slot taken after its own
``T0 - 1343``, formed from ``limit_peak_i`` in the same cycle. Slots are
written in sample order, so the cleared slots are the newest ones and are
written again first, and the ring has no holes.

The chosen estimate ``dc`` is latched when the search starts. With
``dc_scaled`` set and steps since a chosen slot, the eight multipliers of
the period DCs (below) scale it first, with the products in the cycle after
the latch and the rounding and saturation into ``dc`` in the next. An
estimate with no step since is taken as it is, because ``G(0)`` is exact.
The scaling of ``AGC_CFG.DC_SCALED`` rests on the RFIC's
DC offset scaling with its gain, which the testbench's RFIC model does with
``dc_scales_with_gain``.

Every gain period before the final gain takes its own DC. With
``dc_scaled`` set the period that ends at log entry ``p`` takes ``dc`` times
``G(-D_p)`` (``G(31)`` for ``D_p = -32``), with ``D_p`` the saturated sum of
the steps from ``p`` to the final gain, rounded and saturated as above.
Eight multipliers, one per component, form one period per cycle from the
newest on, with the table lookup, the products and the rounding in three
stages. The search request waits for them (``log_ready_o``), so the search
ports read no sample before its period's DC is in place. With
``dc_scaled`` clear every period takes ``dc`` as it is. The wait of a
search request, in cycles after the latch, is given below for a log of
``K`` steps.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Estimate
     - Empty log
     - ``K`` steps
   * - ``dc_scaled`` clear
     - 0
     - 0
   * - ``dc_scaled`` set, taken as it is
     - 0
     - ``K + 2``
   * - ``dc_scaled`` set, scaled
     - 2
     - ``K + 3``

When a search passes, the sequencer records the end of the burst's air
time, ``timing_index + 1280 NSYM + 1024``. When the sample count reaches it,
the DC history's ``dc_restart_o`` pulses for one cycle and ``dc_track_o``
stays high up to 256 samples after that end, so the front end restarts its
estimators and runs them on samples after the burst, as after a gain step.
An end that has already passed when the search ends takes effect at once,
with a shorter window. The sequencer holds
``agc_freeze_o`` until the end of that window (``timing_index + 1280 (NSYM
+ 1)``), so no gain step can fall into it.

Every false alarm of the sequencer (section 9.17.5) and a kept detection
dropped at the timeout pulse ``reject_i`` with ``reject_end_i = T0 + 1 +
1280 NSYM``, where ``T0`` is that of the detection searched last, or of the
detection that was not searched. The store registers the end with the
strobe and in the next cycle sets the period of no writes, whose end is the
later of the new end and that of a period still running. When the sample
count reaches the end, or at once when a late response finds the end
already passed, ``dc_restart_o`` pulses and ``after_reject_o`` stays high
for the next 256 samples, so the estimators restart and track as after an
accepted burst, with the marks counted from that sample. The sequencer adds
``after_reject_o`` to ``dc_track_o`` and to the lane clock enable, and
``dc_restart_o`` to the enable as well, because the restart can fall
outside every job. It leaves ``lane_en_o`` low in this window, so the
lanes run their DC estimators but measure no power block, which could
outlast the window and clock the idle lanes in LISTEN. The AGC is not
frozen for this window.

Assertions check the order of the slots and that no two hold one sample
count, that nothing is written while a burst is on the air or a
rejection's period runs, that no slot after the limit survives
``accept_i`` or ``reject_i`` and every slot up to it does, that the picks
of rules 1 and 2 are the newest slots within their limits, that a valid
pick was taken no later than ``T0 - 1279`` or is aged, that a period keeps
the later end, that every slot is aged before its count could pass for a
later one and that the short marks follow only a restart with an empty
ring. The
sequencer's proof (``make formal``) covers the head, the blocked writes,
the discard limit, the valid pick and the count of slots that the short
marks may add to an empty ring.

Synthesized alone for the slow corner at 2,778 ps, ``pcn_dc_history`` has
8,081 registers, 1,384 of them in the eight slots, and 46,061 cells with a
worst setup slack of +563 ps (``make synth-unit-pcn_dc_history``). Most of
the rest hold the gain log (section 9.17.4).

9.17.4 Gain log
~~~~~~~~~~~~~~~

The DC history logs every new step that the front end reports
(``step_valid_i`` with a ``step_index_i`` other than the last one logged) in
a shift register of ``GainLogDepth = 21`` entries, newest first. An entry
holds the step's index, its size, ``reach = index + 1343`` (the latest
``T0`` of a burst whose span holds it) and the sum of its size and those of
every newer entry, which each new step adds to in the cycle it shifts in.
The entry pushed out at the end is remembered with its reach. One entry
per cycle is checked for age, and an entry more than 2^20 samples old is
cleared, so that the modulo-2^32 tests below never see an entry from
before the last wrap. An entry's index can be up to ``LATENCY + 1``
samples ahead of the count, which the age test accepts.

When the search of a detection at ``T0`` starts, every entry is latched
with its own test, one 32-bit subtraction each:

.. code-block:: text

   keep = valid and (reach - T0) mod 2^32 < 2^31

so the burst's log holds the steps at or after ``T0 - 1343``, 64 samples
before the cyclic prefix. No sample before that is read for the burst, so
dropping an older step changes no conditioned sample. The entries are in
time order, so the kept ones form a prefix of the register. Entry 0 goes to
``step_valid``, ``step_index``, ``step_db`` and ``dc_pre`` of the burst's
``pcn_cond_t``, entries 1 to 20 to ``earlier[0..19]`` with ``gain_db`` the
saturated sum. A stronger peak that restarts the search repeats the test
for its own ``T0`` in the first cycle of the new request, which already
takes the result, and the register holds it from the next cycle. The
search request (``step_valid``, ``step_index``), the search ports'
conditioning and the burst descriptor all take this one copy, which stays
unchanged from the response until the reader has taken the burst. The latch
also finds the overdrive boundary of the interface specification (section
3.6). Each valid entry adds the headroom ``H`` to its saturated sum, and a
priority select marks the newest entry with a negative result. ``H`` is
registered from ``TARGET`` of the job's shadow copy, so the latch adds one
9-bit addition per entry and no multiplication. The select does not wait
for the span test. The kept entries form a prefix, so the burst's log holds
a qualifying step exactly when it holds the marked one. The request's
``overdrive_valid`` is set while the marked entry is in the burst's log,
with its index in ``overdrive_index``, and a restart that drops the entry
drops the boundary with it. Assertions compare the boundary with the newest
qualifying entry of the burst's log, recomputed from the latched sums.

A detection kept behind a failed search with an empty search mask
(section 9.17.5) starts its search in the cycle in which the front end
reports the gain step that clears the lanes' block powers. The latch reads
the register as it will be after the current cycle, with a step of that
cycle already shifted in and added to every sum, and the ring of estimates
counts that step among the steps since its slots (section 9.17.3). The step
is therefore entry 0 of the burst's log, and an assertion checks that the latched log holds the
newest step reported up to the latch whenever that step is in the burst's
span (``make case-kept_search_step``).

The AGC changes the gain at most once in ``66 + LATENCY + SETTLE`` samples
(section 9.1.3), and it is frozen from the listen detector's candidate, so
a burst's span from ``T0 - 1343`` to ``T0 + LATENCY + 5`` holds at most
``floor((1348 + LATENCY) / (66 + LATENCY + SETTLE)) + 1`` steps: 21 at
``LATENCY = SETTLE = 0`` and 16 at the reset values. Only a detection kept
behind a failed search can see more, when the AGC ran between the searches.
The entry pushed out is then in the span, ``log_full`` is set, the oldest
kept period stands for the samples before it, and the status of the burst
carries the flag and the number of steps kept to ``SYNC_GAIN``. Assertions
check the order of the entries, that the burst's log is a prefix and that
no entry of a search lies before its ``T0 - 1343``. The wait of a search
request for the log is at most ``GainLogDepth + 3`` cycles, which the DC
history proves with the sequencer's job retirement (``make formal``), and
the retirement bound of the proof includes it.

The log is held in flip-flops: the step register, the burst's copy with a
DC per entry, and the reader's copy of ``pcn_cond_t``. Synthesized alone
for the slow corner at 2,778 ps, ``pcn_sequencer`` with the DC history has
57,221 cells, 10,329 registers and 8,437 um^2 with a worst setup slack of
+438 ps (``make synth-unit-pcn_sequencer``). The conditioning's figures
are in section 9.3, and the layout of both is in section 10.

9.17.5 Detections and the search mask
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A detection in LISTEN starts a search over the search mask of section 5.5.
When that mask is empty, the detection is dropped at once and counts as a
false alarm with ``ALL_EXCLUDED``, and the sequencer stays in LISTEN. A
detection kept behind a running search is different. After that search
fails, it waits in LISTEN while the search mask is empty and is searched
once an antenna is back in the mask. It is dropped when the window times
out or a PREROLL begins. Such a late search can find its samples
overwritten, and then fails as lost without ``ALL_EXCLUDED``.

A search result sets one event. A result with a lost response is a false
alarm, whatever its metric and masks. Otherwise a search whose pick found
no DC estimate from before its cyclic prefix (``pick_valid_o`` of the DC
history clear) is a false alarm, also without ``ALL_EXCLUDED``. The flag
is registered at the latch, so the response only adds it to the pass
condition and the state transition gains no path from the pick. Otherwise
a metric below ``FINE_THRESH`` or a failed contrast test is a false alarm,
and a result that passes with an empty burst mask is a false alarm with
``ALL_EXCLUDED``.

Every false alarm, whether a failed search or a detection dropped at once,
ends a detection without acceptance. The sequencer then pulses the
rejection of the DC history, which discards the estimates that can hold
the detection's samples and takes none until its implied air time has
passed (section 9.17.3). A kept
detection dropped at the timeout sends a rejection as well, with its own
``T0``. A search aborted by a stronger peak and a kept detection replaced
by a stronger one send none.

9.18 Register file
------------------

9.18.1 Access timing
~~~~~~~~~~~~~~~~~~~~

``pcn_csr`` runs on the ungated clock. Every transfer completes in its
access phase. ``pready_o`` is the released internal reset itself, which is
the output of a synchronizer flop, so a transfer may start in the first
cycle after release. ``prdata_o`` is the addressed register during a read
access phase and zero otherwise, and ``pslverr_o`` is raised in the access
phase of an access to an unmapped offset or of a write to a RO register.
Neither changes any state. Writes update the register at the end of the
access phase, byte by byte under ``pstrb_i``. The registers and their
fields are those of the interface specification (section 4), and
``sw/pcn_rx_regs.h`` gives them to software.

A write to ``RX_JOB`` raises ``job_push_o`` for one cycle after the access
phase, with ``job_o`` taken from ``JOB_START`` and the merged ``RX_JOB``
value and a zero tag. ``CNT_CLEAR`` acts in the write's access phase and
wins over an increment in that cycle. ``irq_o`` is
``|(IRQ_STATUS & IRQ_ENABLE)`` of the registers, without a further stage.
``QUEUE_STATUS.NEXT_TAG`` is read from ``live_i.next_tag``, the tag counter
of the job queue.

9.18.2 Sync status
~~~~~~~~~~~~~~~~~~

The sequencer writes the fine-timing fields of every burst (tag, serial,
timing index, fractional offset, fine metric, burst mask and powers) and
the status of its gain log (``STEPS`` and ``LOG_FULL``, taken when its
search passes) into a four-entry FIFO at the hand-over, where they wait
for the integer-offset result of the same burst. The next burst's search
can start before that result arrives, and the DC history then holds the
next burst's log, so ``SYNC_GAIN`` is never read from the DC history
itself (``make case-pair_n1_gain_status``). The result pops the head entry, and an
assertion checks that its tag and serial match that entry's. Another
checks that no hand-over finds the FIFO full. The status
is published in the cycle after the pop, with the head entry's fields and
``START_SC = start_subcarrier(eps_int)`` of ``pcn_pkg``.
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

9.18.3 Events and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~

``events_i`` sets ``IRQ_STATUS`` and ``ERR_STATUS`` bits and increments the
six counters in the cycle after the pulse. ``ERROR`` is set whenever an
event sets an ``ERR_STATUS`` bit, also if that bit was set already. An
event and a write-one-to-clear of the same bit in one cycle leave the bit
set. Counters saturate at 0xFFFF_FFFF.

10 Implementation
=================

10.1 Units and layout
---------------------

Every unit of the top level is synthesized on its own at full size for the
ASAP7 RVT cells at the slow corner with a 2,778 ps clock (``make
synth-unit-<unit>``), then placed and routed at both corners from one
configuration and one set of constraints. The four search-port instances of
``pcn_condition`` take pairs of samples over eight passes, while the
reader's instance takes single samples at the module's defaults. They are
therefore laid out as a unit of their own, ``pcn_condition_search``:
synthesis gives the module the parameters of those instances and names the
netlist's top after the unit (``UNIT_MODULE_<unit>`` and
``UNIT_PARAMS_<unit>`` in ``mk/impl.mk``), with no wrapper in the RTL.
``pcn_job_queue`` is laid out on its own and again inside
``pcn_sequencer``. ``make pnr`` lays out all 19 units, at most two at once,
and ``make pnr UNIT=<unit>`` lays out one.

Both judge each unit from the flow's final report, its timing and routing
metrics, the router's design-rule report and a summary of both corners
written at the finish. A unit fails on an unrouted net, a design-rule
violation, negative setup, hold, recovery or removal slack at either
corner, a clear or set driven by the reset that carries no recovery or no
removal check, a missing report or section, a line that cannot be read, or
a summary that disagrees with the flow's own figures. A clear or set is
taken as driven by the reset unless a cell without inputs (a tie cell)
drives it.

Every unit is placed in a square core at 40 % utilization inside a 2 um
margin, with a placement density of 0.60, and the five units built mostly
of macros get 30 %. The ports of ``pcn_condition``,
``pcn_condition_search``, ``pcn_reader`` and ``pcn_sequencer`` carry the
burst's gain log, which gives them 4,061, 4,289, 8,070 and 9,625 pins, more
than the edge of such a die holds. These four keep a compact core inside a
margin of 15, 24, 67 and 62 um, so that the die edge holds about 15 % more
pin positions than the unit has pins. The reader's core is at 30 %,
because all its port nets cross the core edge. A core that filled the
larger die would spread the registers, and the clock tree would grow with
them. Its latency then differs between the corners by more than the port
delays allow, since a single port clock serves both corners. The
sequencer's hold repair before routing keeps a margin of 30 ps instead of
10 ps, because its port paths lost up to 17 ps of hold slack in detailed
routing.

10.2 Constraints
----------------

The constraints of the units and of the whole block are one file. The core
clock has a period of 2,778 ps with an uncertainty of 60 ps for setup and
20 ps for hold. Port delays refer to a virtual clock of the same period.
During a unit's layout its source latency follows the unit's own clock
tree, so the unit's ports are timed against neighbours whose registers see
the clock when its own do. ``pcn_reader`` is timed in one mode per corner,
each with a port clock that follows the tree at that corner
(``PORT_CLOCK_CORNERS_<unit>`` in the layout configuration). Its tree is
about 110 ps longer at the slow corner than at the fast one, and with a
single port clock its inputs missed hold at the slow corner and its outputs
at the fast one. ``pcn_sequencer`` is timed in the same way, because its
live status passes from its inputs to its outputs without a register, and
with a single port clock those paths asked more hold buffers than hold
repair may insert in the unit (it ended 50 ps short at the fast corner).
The other units meet both corners with the single port clock.

The table gives the port budgets, as the share of the period outside the
unit or block (maximum) and the least delay outside it (minimum).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Ports
     - Maximum
     - Minimum
   * - Data inputs
     - 30 % (833 ps)
     - 20 ps
   * - Outputs
     - 30 % (833 ps)
     - 20 ps
   * - ``rst_ni`` of a unit
     - 40 % (1,111 ps)
     - 20 ps

The RFIC, APB and stream ports of the block are registered on both sides,
so 30 % covers the register and wires beyond them. A unit's ports get the
same budgets during its layout, but the paths between units are not all
registered on both sides. The spectrum buffer's ``sym_o``, for example,
runs through the start conditions of ``pcn_chest`` to ``sym_ready_o`` and
back into the buffer's pop and count, so the budgets of the three parts
allow some 180 % of the period. These paths are signed off by timing the
routed units together (section 10.3), where the budgets play no part.

Inside a unit, ``rst_ni`` is the output of the block's reset synchronizer.
It is timed as a retimed input: the synchronizer's clock-to-output and the
top level's reset wiring take 40 % of the period, and the unit's own reset
tree and its asynchronous clears get the rest. Recovery and removal are
checked at every clear and set that the reset drives, at both corners, and
``pcn_csr``'s use of the reset as data (``pready_o`` and the write
enables) is timed as data. Only the block's own pin ``rst_ni`` carries a
false path, since it enters the synchronizer alone, whose two stages retime
its release. To keep the exception to that path, ``test_mode_i`` is timed
at 0, which holds off the synchronizer's scan bypass. The test pin is low in
operation and the block has no scan chain, so no timed path is lost.

The flow's repair treats a recovery check like a setup check. When the
reset budget of ``pcn_job_queue`` was raised to 2,650 ps on its design
after clock tree synthesis, ``repair_timing`` took its ten clears as setup
violations and brought the worst from -46 ps to +25 ps.

10.3 Timing of the whole block
------------------------------

``make sta-top`` times the routed units together at both corners. The top
level's own logic (the reset synchronizer, the RFIC input registers, the
five clock gates and their enables) is synthesized with every unit kept as
a module with the ports of its text. Each unit instance is then replaced
by its routed netlist and its extracted parasitics, the four search-port
instances by ``pcn_condition_search``, and the whole is timed with the
block's constraints in one mode per corner. The run reports the worst
setup, hold, recovery and removal slack at each corner, the worst paths
that enter or leave a unit, the worst setup and hold path into the enable
of each of the five clock gates, and every clear or set driven by a
released reset that carries no check. It fails on negative slack of any
kind, a missing line, a gate that clocks a unit without both enable checks,
or an unchecked clear outside the synchronizer, whose own two stages sit
behind the false path of the reset pin.

The top level has no layout yet, so its clock tree and wires are modelled:

* The top-level clock tree balances the units' own trees. Each unit
  instance has a clock of its own at the cells that its clock port drives,
  with a source latency chosen so that the middle of its registers'
  latency meets that of the unit with the longest tree at the slow corner.
  The top level's registers and ports are clocked at that latency too. The
  tree is taken as a chain of buffers, so at the fast corner every latency
  of the top level is scaled by the ratio of the two corners' latencies in
  the longest tree. The skew within each unit's tree and the difference in
  its ratio between the corners remain in the analysis.
* A clock gate of the top level lies in the tree ahead of the units it
  drives, so its clock pin sees the edge before their clock ports do. Each
  gate has a clock of its own at its clock pin. Its source latency is that
  of a unit it drives less the gate's delay and the wires to that unit's
  clock cells at that corner, taken for the unit that needs the edge
  first. The branches behind the gate delay the other units. The enable of a gate is
  launched by registers at about the latency of the tree's leaves, so
  clocking the gate at that latency would have been optimistic for setup
  and pessimistic for hold by the tree of its unit and the gate's delay.
  The gate drives its units' clock cells directly in the netlist, and its
  delay is timed at that load. A root delay common to every clock keeps
  each branch at or after the block's clock pin, and it changes no slack.
* The top level's own wires have no parasitics. A net that crosses a
  unit's edge is timed with the wiring that the unit's extraction holds,
  where the timer can join it to the net's driver, and its other pins load
  it with their capacitance alone. The reset and clock wiring of the top
  level is therefore not in the figures. The reset's share of 40 % bounds
  the first, and the second is left to the model above.

10.4 Results
------------

The table gives the synthesis figures and the worst slack after routing, in
ps, of the units laid out with the constraints above by ``make pnr``, as
``make pnr-table`` judged them. The 17 units other than ``pcn_fine_sync``
and ``pcn_sequencer`` were laid out by one command, ``make pnr
PNR_UNITS="pcn_fft pcn_chest pcn_listen pcn_condition_search pcn_condition
pcn_mrc pcn_nco pcn_track pcn_ifo pcn_frontend pcn_reader pcn_capture
pcn_csr pcn_demap pcn_specbuf pcn_llr_out pcn_job_queue"``, on RTL whose
files of these units are the same as in the current design. The package
differed only in two fields of the search request, which none of them
uses. ``pcn_fine_sync`` and ``pcn_sequencer`` were laid out from the
current RTL by ``make pnr UNIT=<unit>``. Every net was routed,
the router reported no design-rule violation, and every clear or set driven
by the reset carried a recovery and a removal check at both corners. ``make
eq-<unit>`` proved each of these routed netlists equal to its RTL. All 19
units met at both corners.

.. list-table::
   :header-rows: 1
   :widths: 17 10 10 16 16 16 15

   * - Unit
     - Cells
     - Flip-flops
     - Slow corner setup / hold
     - Slow corner recovery / removal
     - Fast corner setup / hold
     - Fast corner recovery / removal
   * - ``pcn_fine_sync``
     - 420,075
     - 65,246
     - +704 / +34
     - +942 / +117
     - +1,076 / +7
     - +1,076 / +135
   * - ``pcn_fft``
     - 73,835
     - 14,633
     - +469 / +52
     - +949 / +142
     - +690 / +10
     - +1,140 / +115
   * - ``pcn_chest``
     - 80,775
     - 15,444
     - +327 / +24
     - +1,136 / +125
     - +632 / +8
     - +1,255 / +112
   * - ``pcn_sequencer``
     - 59,511
     - 10,309
     - +395 / +46
     - +718 / +160
     - +740 / +20
     - +1,177 / +77
   * - ``pcn_listen``
     - 39,012
     - 3,720
     - +1,010 / +24
     - +1,262 / +64
     - +1,353 / +11
     - +1,353 / +73
   * - ``pcn_mrc``
     - 21,268
     - 3,670
     - +1,272 / +31
     - +1,357 / +104
     - +1,414 / +9
     - +1,414 / +82
   * - ``pcn_nco``
     - 20,481
     - 3,801
     - +785 / +31
     - +1,279 / +63
     - +884 / +9
     - +1,379 / +62
   * - ``pcn_track``
     - 23,834
     - 2,797
     - +1,236 / +41
     - +1,295 / +77
     - +1,384 / +14
     - +1,384 / +78
   * - ``pcn_ifo``
     - 14,544
     - 2,335
     - +1,367 / +41
     - +1,367 / +60
     - +1,413 / +9
     - +1,413 / +60
   * - ``pcn_condition``
     - 22,414
     - 1,502
     - +829 / +30
     - +1,458 / +57
     - +1,309 / +13
     - +1,475 / +54
   * - ``pcn_reader``
     - 17,321
     - 5,097
     - +1,247 / +37
     - +1,383 / +159
     - +1,501 / +15
     - +1,501 / +71
   * - ``pcn_condition_search``
     - 17,242
     - 1,443
     - +763 / +3
     - +1,479 / +26
     - +1,271 / +12
     - +1,488 / +39
   * - ``pcn_frontend``
     - 10,779
     - 1,111
     - +1,152 / +27
     - +1,313 / +53
     - +1,385 / +14
     - +1,385 / +55
   * - ``pcn_capture``
     - 4,156
     - 658
     - +575 / +22
     - +1,086 / +115
     - +758 / +11
     - +1,244 / +100
   * - ``pcn_csr``
     - 4,204
     - 927
     - +492 / +28
     - +1,208 / +34
     - +600 / +12
     - +1,345 / +50
   * - ``pcn_demap``
     - 3,880
     - 364
     - +847 / +29
     - +1,485 / +47
     - +932 / +15
     - +1,503 / +46
   * - ``pcn_specbuf``
     - 3,259
     - 714
     - +516 / +31
     - +1,277 / +132
     - +725 / +6
     - +1,336 / +104
   * - ``pcn_llr_out``
     - 2,061
     - 485
     - +738 / +16
     - +1,360 / +95
     - +858 / +14
     - +1,409 / +82
   * - ``pcn_job_queue``
     - 1,814
     - 514
     - +812 / +19
     - +1,495 / +35
     - +910 / +13
     - +1,507 / +40

``pcn_specbuf`` keeps a hold margin of 20 ps in its repair before routing.
With the default 10 ps, one write-data path into a macro ended 0.5 ps short
of hold at the fast corner, and the second layout met it at +6 ps. The
longest proof of equivalence took 173 s (``pcn_frontend``).

``make sta-top`` timed the 21 unit instances together, with the top-level
clock tree and wires modelled as in section 10.3. The table gives the worst
slack in ps at each corner. Every clear or set that the reset releases
carried a recovery and a removal check (13,782 at each corner), except the
two stages of the synchronizer behind the false path of the reset pin.

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Corner
     - Setup
     - Hold
     - Recovery
     - Removal
     - Top-level latency
   * - Slow (WC)
     - +544
     - +14
     - +1,431
     - +227
     - 967
   * - Fast (BC)
     - +814
     - +4
     - +2,139
     - +84
     - 440

The worst setup path at the slow corner lies inside a unit. Among the
paths that enter or leave a unit, the worst setup slack is +565 ps at the
slow corner and +814 ps at the fast one, both on the APB read from
``paddr_i`` to ``prdata_o``, followed at the slow corner by the
sequencer's search register (``u_sequencer/searching_q``) into the held
step gain of the four search-port conditioning units (+586 ps). The worst
hold at both corners is the RFIC input into the top level's own input
registers (``rf_i_i`` to ``rf_sample_q``), which have no hold repair
before the top level is laid out. Among paths that enter or leave a
unit, the worst hold is +98 ps at the slow corner and +38 ps at the fast
one, both from the APB write data into ``pcn_csr``.

The next table gives each clock gate of the top level with the units it
drives, its source latency and delay as modelled, and the worst slack of
its enable, in ps.

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 14 14 14 14

   * - Gate
     - Units
     - Slow corner latency / delay
     - Slow corner setup
     - Slow corner hold
     - Fast corner setup
     - Fast corner hold
   * - ``u_gate_frontend``
     - 1
     - 719 / 54
     - +1,279
     - +488
     - +2,012
     - +236
   * - ``u_gate_listen``
     - 1
     - 665 / 70
     - +1,295
     - +625
     - +2,021
     - +304
   * - ``u_gate_fine``
     - 5
     - 0 / 445
     - +996
     - +1,146
     - +1,913
     - +529
   * - ``u_gate_receive``
     - 6
     - 201 / 377
     - +1,232
     - +1,092
     - +2,049
     - +507
   * - ``u_gate_backend``
     - 5
     - 358 / 261
     - +1,393
     - +929
     - +2,121
     - +435

With the constraints above, the whole design synthesizes to 697,703 cells,
136,020 of them flip-flops, and 154,911 um^2 with a worst slack of +194 ps
and no negative slack before layout (``make synth``).

The registers of ``pcn_fine_sync`` are mostly the windows (8,192 bits), the
lane accumulators (10,496 bits), the two stream queues (8,192 bits) and the
arg max pipeline. The stream queues stay in flops, because the macros are
single-port and each queue is written and read in the same cycle, and four
128 x 64 macros (1,445 um^2) would be larger than the 4,096 flops they
replace. Halving the stream depth to 8 would save 4.4 % of the engine's
cells but lengthen the search past 3,650 cycles at response latencies above
16, so it was not made. The estimate memory of ``pcn_chest`` is 738 words of
160 bits in 15 macros of 256 x 32, and its point store, queues and symbol
contexts are in flops.

