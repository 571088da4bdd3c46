.. ============================================================================
.. design_review.rst : review findings, fixes and covering tests
.. ============================================================================

==========================
Pecan-RX design review
==========================

1 Scope
=======

The architecture was reviewed twice before and during design, and once
more after the changes to the LLR order, the integer-offset search, burst
acceptance, the receive schedule and the DC estimates (rows 26 to 37), by
readers who had no part in it and who were given only the requirements and
the specification. Rows 38 to 52 and 61 were found by the tests and measurements
that followed (strong bursts, DC after gain steps, EVM over many bursts,
integer offsets next to the DC bin and the stated limits), and rows 53 to
60 by one more such review of the changes they brought. Rows 62 to 81 come
from a review of the interface and architecture specifications before
release, by a reader given only the requirements and the two
specifications, and rows 82 to 84 from the tests that followed. The
changes made for rows 62 to 84 have not had a review of their own. Rows 85
to 90 come from a review of the release 1.1 change to the receive side
(frequency from the cyclic prefix, phase on the symbol itself, loop with
prediction) against the requirements and the specification, and rows 91
to 97 from a second review of the same change, worked through the
specification of the estimator and the loop as written. Row 98 was found by
the level and DC cases. Rows 99 to 108 come from a review of the gain log
that fixes it (interface specification, section 7), by a reader given only
the requirements and the two specifications, and row 109 from the long
stress streams and row 110 from the layout of release 1.1. Rows 111 to 118
come from top-level tests written from the specification alone and from a
reading of the constraints and the sign-off scripts, and rows 119 to 126
from a review of the changes they brought, by a reader given only the
requirements and the two specifications. Rows 127 to 141 come from a review
of the later change to the DC pick and to the fine engine's clip test
against the requirements and the specification, and from probes of late
jobs and strong bursts that followed. Rows 142 to 148 come from a review
of the third saturation test (interface specification, section 3.6), made
for rows 138 and 140, by a reader given only the requirements and the two
specifications. Rows 149 to 151 come from top-level tests written from the
specification alone, and rows 152 to 164 from a review of the changes made
for them, by a reader given only the requirements and the two
specifications, and from the tests that followed. The changes made for
rows 152 to 164 have had no review of their own. Each finding below
was shown with a failing case. The table records
the case, its severity, the fix now in the specification or the reason for
none, and the test or run that covers it. A covering test named here is a
case of the top-level suite (``dv/tests/cases``) or a unit test
(``dv/unit``), run by ``make test``. Rows without a covering test are also
in the known-issues list.

2 Findings
==========

The findings are listed in the order they were raised.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - P1 summed as complex values over antennas cancels. With a flat
       channel h = (1, j, -1, -j) the sum of h^2 is zero and the burst is
       dropped as a false alarm.
     - serious
     - P1 and P2 are kept per antenna. M sums ``|P1_a|^2`` over antennas and
       the fractional offset uses ``sum conj(P1_a) P2_a`` (architecture
       specification, section 5.5).
     - ``unit-fine`` flat-channel case, case ``flat_h1jm1mj``,
       acquisition statistics
   * - 2
     - Capture and listening started at ``window_start``. A burst whose peak
       lies in the first 1,279 samples of the window correlates against
       stale samples, and stale detector sums fire at once.
     - serious
     - PREROLL starts 1,344 samples earlier, clears the detector and starts
       capture, the listen lane and the AGC. Detections count when T0 lies
       in the window.
     - cases ``t0_window_start``, ``t0_window_start_p1``,
       ``t0_window_last``, ``window_after_peak``
   * - 3
     - The flush block after a short job delays the next burst's training
       read, and samples of the training symbol are overwritten.
     - serious
     - The capture buffer holds 4,096 sample periods, so a flush that
       delays the next training read by up to about 2,200 cycles leaves
       margin. Suppressing the flush while a detection is pending was tried
       first and dropped, because it held a one-symbol burst's last symbol
       for the next burst's whole search (first LLR at 17,249 cycles).
     - cases ``second_burst_n1``, ``second_burst_n2``,
       ``flush_before_detection``, ``second_burst_n1_worst``
   * - 4
     - With LLRs in one fixed frequency order the first LLR misses 15,360
       cycles for integer offsets above 265.
     - serious
     - The outer half whose first bin leaves the FFT first goes first, and
       the order bit is reported in ``SYNC_FREQ`` and ``TUSER``.
     - cases ``latency_m512``, ``latency_m1``, ``latency_0``,
       ``latency_p1``, ``latency_p265``, ``latency_p439``, ``latency_p511``
   * - 5
     - A training symbol lost to overrun left a burst equalized against a
       channel estimate from overwritten samples, with no flag.
     - serious
     - Every LLR of such a job is zero with ``LOST`` set, ``EPS_INT_VALID``
       clear and ``OVERRUN`` raised. The LLR count stays exact.
     - case ``stall_training_lost``
   * - 6
     - A dead or stuck listen antenna meant no detection, and the AGC ran
       the shared gain to its limit.
     - serious
     - Listen-lane fault check with AGC hold, ``LISTEN_ANT_FAULT`` and
       optional failover (interface specification, section 7).
     - cases ``listen_dead_hold``, ``listen_dead_failover``,
       ``listen_stuck_hold``, ``listen_stuck_failover``
   * - 7
     - P2 at the winner needs 256 cycles, not 230.
     - minor
     - The acquisition budget is 3,650 cycles after T0 and the margins were
       recomputed.
     - ``unit-fine`` measures the search cycles
   * - 8
     - The tracking loop's delay is three symbols. A PI loop stable at two
       symbols is unstable at three.
     - minor
     - Default gains 2^-2 and 2^-5 are shown stable with the three-symbol
       delay, and the model uses the same delay.
     - ``unit-chest`` stability check, case ``long_burst_tracking``
   * - 9
     - A window ending during the hold-off of a real peak retired the job
       before the detection was confirmed.
     - minor
     - The job times out only after window end plus hold-off with no
       detection pending.
     - case ``window_edge_last``
   * - 10
     - In QPSK a beat could hold the end of a lost symbol and the start of a
       good one.
     - minor
     - Every symbol starts on a new beat, with ``TKEEP`` on its last beat
       and ``SYM_FIRST`` in ``TUSER``.
     - ``unit-demap``, cases ``mcs_qpsk_bp``, ``mcs_16qam_bp``,
       ``mcs_64qam_bp``, ``mcs_256qam_bp``
   * - 11
     - Reset in mid-job drops TVALID without TLAST and a sink can merge the
       truncated packet with the next job.
     - minor
     - ``JOB_FIRST`` in ``TUSER``, and the interface specification states
       that reset truncates the open packet.
     - case ``reset_mid_job``
   * - 12
     - The listen-antenna fault check froze the AGC at the wrong gain. After
       a strong burst a healthy antenna read as dead in noise at low gain,
       and after noise a strong burst clipped and read as saturated, so the
       gain could never recover.
     - serious
     - Dead is declared only at maximum gain and saturated only at minimum
       gain, each after settling. The AGC runs until then, and a declared
       fault restores the last gain at which a block was in range.
     - ``unit-capture`` AGC test, cases ``listen_dead_hold``,
       ``listen_stuck_hold``
   * - 13
     - Linear interpolation between pilots in ``|f| < 72`` loses 8 % of the
       gain midway under the backoff phase slope (45 degrees between
       pilots) and cancels an echo at 24 samples.
     - serious
     - The inner region goes last in every symbol and is estimated from the
       symbol's own pilots and the nearest trained bins with a
       band-limited interpolator, after the known backoff slope is removed.
     - ``unit-chest`` inner-region error bound, case ``evm_256qam_30db``
   * - 14
     - Three antennas had no valid DC estimate when a burst was acquired,
       because only the listen lane is clocked while listening. DC adds
       coherently to P1 and P2 and biases the fractional offset.
     - serious
     - All four DC estimators run in PREROLL and for 256 samples after
       every gain step, as growing averages restarted at each gain regime.
       A burst takes the newest estimate from a timestamped history that
       precedes its own cyclic prefix.
       The channel model adds gain-dependent DC per antenna.
     - case ``dc_gain_step``
   * - 15
     - A real burst whose peak falls inside a false-alarm search was lost
       and the job timed out.
     - serious
     - The detector keeps running in SEARCH. A stronger peak aborts and
       restarts the search, and a weaker one is kept and searched if the
       running search fails.
     - case ``false_alarm_overlap``
   * - 16
     - ``SYNC_STATUS`` takes several reads, and a status published between
       them gave a mix of two bursts with no error.
     - serious
     - All fields are published in one cycle. A read of ``SYNC_TIMING``
       consumes the status and snapshots the other fields, which later reads
       return.
     - ``unit-csr`` collision cases, case ``sync_snapshot``
   * - 17
     - With the order bit the first LLR could sit up to 583 bins into the
       FFT output block, and back-to-back one-symbol bursts missed the
       first-LLR bound.
     - serious
     - The outer data subcarriers go out in the cyclic order in which their
       bins leave the FFT, from the first outer pilot, which leaves within
       161 bins. The first subcarrier ``S`` is published as
       ``SYNC_METRIC.START_SC`` and in ``TUSER`` (interface specification,
       section 5.2).
     - model self-test (order of every ``eps_int``), cases
       ``latency_sweep_0`` to ``latency_sweep_5``, ``pair_n1_r16``,
       ``pair_n1_r512``, ``second_burst_n1_worst``
   * - 18
     - The ratio metric Lambda alone has an error floor. Neighbouring shifts
       differ only in their four run-edge terms, so a single burst can take
       a neighbouring shift at any SNR.
     - serious
     - Each shift is charged for the energy on the subcarriers that the
       training symbol leaves empty inside the used band (interface
       specification, section 3.5).
     - ``unit-ifo``, integer-offset statistics ``acq_ifo_*``, case
       ``mixed_queue_s2``
   * - 19
     - A continuous tone gives M = 1 at every candidate and was accepted as
       a burst.
     - serious
     - The winner must stand out from the window by ``ACQ_TUNE.CONTRAST``
       (interface specification, section 3.6).
     - ``unit-fine``, cases ``tone_alone``, ``tone_then_burst``,
       ``tone_under_burst``
   * - 20
     - The cyclic order alone still left a back-to-back pair over the bound,
       because of the least-squares floor before the first data symbol and
       the wait for the previous burst's flush.
     - serious
     - The least squares runs in the same cyclic order and data symbol 1
       starts with it, each outer job once its estimate word is written.
       The flush wait was shortened.
     - cases ``pair_n1_r16``, ``pair_n2_r16``, ``pair_n1_r512``,
       ``pair_n2_r512``, ``second_burst_n1_worst``, ``second_burst_n2``
   * - 21
     - A charge weight of 1 cancels the strong training term that the +1
       neighbour gains, and the receiver's DC bin biases the search towards
       0. A first rule that left the DC bin out of the charge gave the
       shifts next to DC one term fewer, and at ``eps_int = 0`` took +1 or
       -1 in 82 % of bursts.
     - serious
     - The weight was chosen from the float model's error rates (``make
       stats-ifo-charge``) and is ``ACQ_TUNE.IFO_CHARGE`` with reset value 4
       (1/2). The DC bin enters the charge through its smaller neighbour,
       so every shift has 142 terms. ``IFO_CHARGE = 0`` gives the ratio
       metric of the training-sequence reference.
     - model self-test, integer-offset statistics ``acq_ifo_*``,
       statistics ``acq_w0_*`` (``make test-stats-long``)
   * - 22
     - The charge needs edge reads that the log-energy store already serves,
       and for ``eps_int = -72 .. -66`` the lower pilot of some data bins
       leaves the FFT after them.
     - minor
     - The lower zone edge reuses a Lambda edge and the two edges near the
       shift come from a delay line on another stream, not from a third
       store copy (architecture specification, section 9.11). Outer jobs
       use only their own bin and the stored estimate and never wait for a
       pilot, and only the inner region, which is last, waits for the inner
       pilots (section 9.12).
     - ``unit-ifo``, ``unit-chest``, cases ``latency_sweep_0`` to
       ``latency_sweep_5`` (``eps_int`` -72 and -66)
   * - 23
     - Full-scale antennas were left out of the search by their last block
       power only, so an antenna that clips only while the burst is present
       stayed in the metric and in the combiner.
     - serious
     - An antenna is saturated when it clips more than ``SAT_LIMIT`` times
       over the winner's training symbol, and the dead-antenna reference
       is the largest R of the antennas that are not saturated (interface
       specification, section 3.6).
     - model self-test, cases ``clip_burst_only``, ``clip_burst_full``,
       ``antenna_dead_sat``
   * - 24
     - Job tags repeat every eight jobs. A late loop update for a burst
       eight jobs earlier would be taken by the NCO for the newer burst of
       the same tag.
     - minor
     - The receive context and every loop update carry a burst serial, and
       an update is taken only by the burst of its serial.
     - case ``tags_wrap_n1``
   * - 25
     - The DC estimators were restarted only after reset and gain steps. A
       job's PREROLL that overlapped a burst left that burst's samples in
       the leaky average, and a later burst subtracted them as DC, which
       cost up to 19 dB of EVM at the subcarrier on FFT bin 0 after a
       back-to-back pair.
     - serious
     - The estimators also restart when an accepted burst has left the
       air, and a burst without a valid estimate of its own takes the
       previous burst's (interface specification, section 7).
     - cases ``dc_carry_over``, ``pair_n1_r512``, ``pair_n2_r512``,
       ``tags_wrap_n1``
   * - 26
     - A second burst right after a two-symbol burst, with the LLR stream
       stalled for 16,000 cycles from the first beat. The second burst's
       integer-offset result is held while the first burst's last symbol
       still has jobs to issue, and its least squares could overwrite the
       estimate that symbol needs.
     - serious
     - No change. A symbol is taken only when the data sequence is idle and
       symbols arrive in order, so the training symbol waits for every job
       of the symbol before it (architecture specification, section
       9.12.5).
     - case ``stall_estimate_handover``, ``unit-chest``
   * - 27
     - A one-symbol burst followed at once by another, with ``HOLDOFF`` of
       97 or more: every hold-off cycle counts twice, and the second burst's
       first LLR passes 15,360 cycles.
     - serious
     - None in the design. The interface specification (section 3.4)
       states the limit and the known-issues list carries it.
     - cases ``pair_n1_holdoff96``, ``limit_pair_n1_holdoff`` (row 65)
   * - 28
     - ``SEARCH_WIN = 2`` with the reset ``CONTRAST`` rejects every burst,
       with no error, because the contrast sums include the winner.
     - serious
     - Fixed by rows 98 and 105. A job with ``CONTRAST`` at or above four
       times ``SEARCH_WIN`` is retired at PREROLL with ``BAD_JOB``
       (interface specification, sections 3.6 and 4.3).
     - ``unit-fine`` (contrast at the tie), cases
       ``limit_contrast_win2_reset``, ``bad_job_contrast``
   * - 29
     - At offsets of +-71 and +-72 the zone charge loses the only training
       bin it would see to the DC substitution, and residual DC enters
       ``Lambda`` at 71, 441, -72 and -440.
     - serious
     - None in the design. The statistics at these offsets measure it
       (row 51), and the known-issues list carries it.
     - ``make test-stats-ifodc-long``, shards ``acq_ifodc_*``
   * - 30
     - A gap of 80 to 255 samples between bursts: the DC estimate taken
       after the first burst may reach into the second burst's cyclic
       prefix and is used ahead of the first burst's clean estimate.
     - serious
     - A settling-window estimate that reaches into the cyclic prefix is
       used only after the first PREROLL or a gain step. After a burst end
       the next burst takes the previous burst's estimate (interface
       specification, section 7).
     - case ``dc_short_gap``, ``make test-streams``
   * - 31
     - The previous burst's DC estimate is reused after a gain step inside
       that burst's training symbol, or the live estimate averages the new
       cyclic prefix.
     - serious
     - Fixed by rows 47 and 57 (pre-step estimates per gain period).
     - cases ``dc_prev_step_burst``, ``dc_step_in_training``
   * - 32
     - A burst far above the listening level clips on every antenna while
       the AGC still steps, so every antenna exceeds ``SAT_LIMIT`` and the
       burst is lost as ``ALL_EXCLUDED``.
     - serious
     - Fixed by rows 38, 39 and 54 (clip rate at the final gain, attack
       step).
     - cases ``level_reset_*``
   * - 33
     - A weaker detection kept behind a false alarm is searched only after
       the false alarm's full search, and its first LLR can pass the bound.
     - serious
     - The interface specification (section 3.4) states the exception.
     - cases ``limit_kept_detection``, ``limit_kept_chain``
   * - 34
     - A burst accepted after its own air end: the burst-end DC restart and
       the AGC freeze act when the sample count reaches a time that has
       already passed.
     - minor
     - No change. Every such time is compared as a signed 32-bit
       difference, so a time already passed acts at once.
     - ``formal`` sequencer retirement proof
   * - 35
     - A lost training symbol left ``EPS_INT``, ``START_SC`` and the order
       of the zero outputs unspecified.
     - minor
     - The interface specification (section 5.3) states that ``START_SC``
       follows the meaningless ``EPS_INT`` of the lost samples and that
       every LLR is zero.
     - case ``stall_training_lost``
   * - 36
     - The interface and architecture specifications disagreed on the end
       of the AGC freeze after a burst and on the latest time of the
       settling-window DC estimate.
     - minor
     - Interface section 7 now states both as built (256 samples after the
       burst, ``T0 - 1087``).
     - cases ``dc_carry_over``, ``pair_n1_r512``
   * - 37
     - An antenna that clips only under a burst which starts after its
       job's PREROLL stays in the search mask, because only the listen lane
       measures in LISTEN, and its clipped correlations pulled the
       fractional offset off.
     - serious
     - The fractional offset is formed over the burst mask (interface
       specification, section 3.6).
     - case ``clip_after_preroll``, ``make test-streams``
   * - 38
     - A burst far above the listening level clips on every antenna while
       the AGC pulls the gain down, every antenna exceeds ``SAT_LIMIT`` and
       the burst ends as ``ALL_EXCLUDED`` (about 38 dB above at the reset
       settings, 24 dB with ``MAX_STEP = 4``).
     - serious
     - Only clips at the burst's final gain count (interface specification,
       section 3.6).
     - unit test ``fine``, cases ``level_reset_30``, ``level_reset_34``,
       ``level_step4_18``
   * - 39
     - The fine engine used a capture response flagged lost as it was.
     - minor
     - A lost response fails the search, which the sequencer takes as a
       false alarm (architecture specification, section 9.5.10).
     - unit test ``fine`` (lost-response search)
   * - 40
     - From 38 dB above the listening level the whole cyclic prefix clips
       at the listening gain, and the listen metric stays under its
       threshold (0.45 at 38 dB, 0.23 at 45 dB), in the float model as
       well.
     - serious
     - The gain loop takes a 32 dB attack step on a block read at the clip
       ceiling (architecture specification, section 9.1.3). Bursts up to 80
       dB above are detected at the reset settings (``level_reset_80`` in
       ``make test`` on the release RTL). A burst 85 dB above or at full
       scale at gain word 0 is still missed.
     - cases ``level_reset_38``, ``level_reset_45``, ``level_reset_80``,
       ``level_reset_85``, ``level_step4_38``, ``level_step4_45``.
       ``level_reset_fs`` and ``level_step4_fs`` check that full scale at
       gain word 0 is rejected (rows 142 and 147)
   * - 41
     - Only the last gain step inside a training symbol is compensated
       (``level_step4_20``: EPS_INT wrong before the clip rule, EVM 4.2 dB
       worse than float after it).
     - serious
     - Fixed by row 98, the gain log of every step in the burst's span.
     - cases ``level_step4_20``, ``clip_step_late``,
       ``dc_step_late_training``. ``dc_fixed_step`` fails on the DC
       rule's own loss and is listed
   * - 42
     - An antenna is dropped from the search mask by a block power measured
       before the burst's last gain step.
     - minor
     - Fixed by row 82.
     - cases ``clip_cp_in_preroll``, ``sat_listen_step``
   * - 43
     - The DC window after a gain step inside a training symbol averages
       the burst (``dc_step_in_training``: 2.2 dB worse than float over the
       burst, 15 dB near DC).
     - serious
     - The burst takes the estimate from before the step, scaled by the
       step, and samples before the step subtract it at the old gain
       (architecture specification, section 9.17.3).
     - case ``dc_step_in_training`` (whole burst)
   * - 44
     - A burst that reuses the previous burst's estimate inherits that
       burst's fault when a step fell inside its training symbol (0.7 dB
       over the burst, 10 dB near DC).
     - serious
     - As row 43. The scaled estimate is kept for the next burst.
     - case ``dc_prev_step_burst`` (whole burst)
   * - 45
     - The inner-band interpolator's ridge shrank its taps, and flat 256QAM
       bursts lost up to 0.39 dB against float on the 142 inner
       subcarriers.
     - serious
     - New interpolator centre, delay profile and ridge (architecture
       specification, section 9.12.6).
     - unit test ``chest`` (flat-channel check), ``make test-streams``,
       ``make test-evm-stats``
   * - 46
     - The tracking loop weighted every pilot equally, unlike the float
       model, and lost 0.63 dB on a 24-symbol burst.
     - serious
     - Pilots leave the equalizer divided by ``CSI_ref``, so the loop
       weights them by channel strength (sections 9.13.1 and 9.14.3).
     - unit test ``demap``, ``make test-streams``
   * - 47
     - The bit-true model did not saturate the estimator's quarter turn,
       and the back-end check mismatched on a clipping antenna.
     - minor
     - Saturation stated (section 9.12.3) and modelled.
     - model self-test
   * - 48
     - The demapper's beat read past its pending word in states the reset
       never reaches, so its equivalence proof ended without an answer.
     - minor
     - The beat reads a pending lane only below eight.
     - ``make eq-pcn_demap``, ``demap`` proof of ``make formal``
   * - 49
     - A burst kept behind a chain of two false alarms gets its first LLR
       1,019 cycles past the bound, more than the 900 cycles stated for one
       false alarm.
     - serious
     - None. The interface specification (section 3.4) states the chain.
     - case ``limit_kept_chain`` fails and is listed
   * - 50
     - A detection that arrives while a stronger one is kept is dropped,
       and its burst is lost.
     - minor
     - Stated in the interface specification (section 3.3).
     - case ``limit_kept_drop``
   * - 51
     - At ``eps_int = -72`` about 8 % of bursts at 10 dB are decided as
       -71, in the float model as well, and at +71 residual DC costs 2.5
       points.
     - minor
     - None. The design is within 2 points of float at every offset next to
       the DC bin.
     - ``make test-stats-ifodc-long``, shards ``acq_ifodc_*``
   * - 52
     - In four-antenna multipath the float model's fractional offset errs
       by about 0.014 spacings rms, and 256QAM at 30 dB reaches a median
       EVM of about -14 dB in both chains.
     - serious
     - Fixed by the receive-side change of rows 85 to 97. The fraction is
       refined by the listen detector's cyclic-prefix correlation, and the
       estimator's running phase and the loop with prediction remove the
       residual on each symbol (architecture specification, sections
       9.5.11, 9.12.9 and 9.13).
     - ``make test-evm-stats``, ``make test-evm-stats-long``, cases
       ``track_w0_residual``, ``frac_p049``, ``frac_m049``
   * - 53
     - The gain log never expired, so a burst after 2^31 samples without a
       step was scaled throughout and judged with no clip count.
     - serious
     - A burst keeps the logged step only when it falls on or after its
       first readable sample, ``T0 - 1343`` (interface specification,
       section 7).
     - cases ``gain_log_reach_in``, ``gain_log_reach_out``, sequencer
       assertions
   * - 54
     - The clip count covered a variable number of samples, so a step late
       in the training symbol left a strongly clipping antenna under
       ``SAT_LIMIT``.
     - serious
     - Saturation is judged as a clip rate over the samples at the final
       gain, at least 128 of them (section 3.6).
     - unit test ``fine``, case ``clip_step_late`` (burst mask)
   * - 55
     - The interface specification still kept an antenna that clipped only
       before the step out of the fractional offset.
     - minor
     - Reworded (section 3.6).
     - none, text
   * - 56
     - The empty search mask was described two ways, and a lost result had
       no place in the event order.
     - minor
     - Stated once (architecture specification, section 9.17.5) with an
       event order (interface specification, section 4.5).
     - none, text
   * - 57
     - The pre-step DC estimate was taken too late for a step late in the
       training symbol, and a step between T0 and the detection took the
       live estimate, which averages the next symbol's cyclic prefix.
     - serious
     - The sequencer keeps the estimates of the gain period that a step
       ends and takes the newest one no later than T0 - 1343. The AGC is
       frozen from the listen candidate, so no step reaches the antenna
       later than T0 + LATENCY + 5 (interface specification, section 7,
       and row 104).
     - case ``dc_step_gap_training``, model self-test. No case yet puts a
       step between T0 and the detection
   * - 58
     - The scaled pre-step estimate is worse than the old rule when the
       RFIC's DC does not scale with its gain (1.9 dB of burst EVM at -40
       dBFS of DC).
     - serious
     - ``AGC_CFG.DC_SCALED`` (reset 0) states whether the RFIC's DC scales
       with its gain. With it clear the pre-step estimate is used as it is
       (interface specification, section 7).
     - case ``dc_fixed_step_two``
   * - 59
     - The two specifications chose the DC estimate differently for a step
       just before the cyclic prefix.
     - minor
     - One rule in both, as a numbered list of ranks.
     - none, text
   * - 60
     - The inner-band ridge was argued with figures of an earlier delay
       profile.
     - minor
     - Figures removed.
     - none, text
   * - 61
     - A conditioned sample can reach about 46,341 in magnitude, but the
       NCO's rotated 16-bit word held 32,767 per axis, so samples near full
       scale saturated after rotation (a burst 2 dB above ``TARGET``: 0.35
       dB worse than float before the DC changes, up to 0.5 dB at the top
       of the sweep).
     - serious
     - The NCO halves the rotated sample and the FFT doubles its output
       (architecture specification, sections 9.8.3 and 9.9.3).
     - NCO monitor up to full scale, unit tests ``cordic`` and ``reader``,
       cases ``level_reset_02``, ``level_reset_34``
   * - 62
     - A search read was committed on a plain comparison of the written count
       with the sample index, so the pair at the 2^32 wrap would never be
       read and the search would wait forever.
     - blocker
     - The design already compares by the difference modulo 2^32. The
       specifications now say so for every comparison of indices
       (interface specification, section 3.2).
     - ``unit-fine`` (search windows and a gain step across 2^32)
   * - 63
     - The window comparisons of the interface specification read as
       unsigned, so a window pushed right after reset would wait 47.7 s,
       and no range of ``window_start`` was stated.
     - serious
     - Comparisons stated as differences modulo 2^32, with the range of
       2^31 samples firmware must keep (section 3.2).
     - none, text
   * - 64
     - The listen detector's step sum and the DC history's "no later than"
       were stated without wrap arithmetic.
     - minor
     - Stated as ages modulo 2^32, as the design computes them.
     - none, text
   * - 65
     - The hold-off limit of a pair behind a one-symbol burst was claimed
       wrong at ``IFO_RANGE = 512``.
     - serious
     - Measured: 4 cycles per sample of hold-off, 15,359 cycles at 96 and
       15,363 at 97 at the worst offset. The limit of 96 stands, and the
       text that counted hold-off twice was corrected (section 3.4).
     - case ``limit_pair_n1_holdoff``
   * - 66
     - A listen-antenna failover was undone at every PREROLL, so with a dead
       listen antenna each job listened blind for its first samples.
     - serious
     - The failed-over antenna and the record of failed antennas are kept
       across jobs while ``FAILOVER`` is set and ``LISTEN_ANT`` names the
       antenna that failed (section 7).
     - case ``listen_dead_failover_two``
   * - 67
     - A strong burst whose cyclic prefix begins while a false alarm is
       searched finds the AGC frozen.
     - serious
     - Limit stated with its figures (section 7): lost up to 700 samples
       after the false alarm's detection, received from 800.
     - case ``limit_search_strong``
   * - 68
     - The AGC frozen until 256 samples after a burst puts several gain
       steps inside the training symbol of a burst right behind a much
       stronger or weaker one.
     - serious
     - Limit stated (section 7). The steps are compensated by the gain log
       of row 98.
     - case ``limit_strong_neighbour``
   * - 69
     - ``INIT_GAIN`` was specified two ways.
     - minor
     - The architecture specification now states the load at the first
       PREROLL, as the design does.
     - none, text
   * - 70
     - The end of the AGC freeze was undefined for a detection that is never
       searched.
     - minor
     - Covered by the freeze rule of section 7 as the design applies it. Not
       changed.
     - none, listed
   * - 71
     - FFT windows are not re-timed during a burst, and no limit on the
       sampling offset was stated.
     - serious
     - Limit stated with its figures (section 3.4).
     - case ``limit_sampling_drift``
   * - 72
     - ``JOB_DONE_INFO`` holds only the last completed job, so the loss of an
       earlier one can be missed after a stall.
     - minor
     - Stated, with ``TUSER`` as the record of loss per job (section 6).
     - case ``limit_done_info_stall``
   * - 73
     - Two shadowed fields written in separate accesses can reach a job
       apart.
     - minor
     - Stated, with the rule to write dependent fields before pushing jobs
       (section 4.3).
     - none, text
   * - 74
     - The fate of an aborted detection was unspecified, and a chain of
       aborts could delay a kept detection past the capture margin.
     - minor
     - Stated (section 3.3). The aborted detection is discarded and the
       kept one stays kept.
     - cases ``limit_abort_search``, ``limit_kept_chain``
   * - 75
     - An LLR stall of about 2^32 samples could return samples of another
       period as good ones.
     - minor
     - Not changed. A stall of 47.7 s is outside any use of the block.
     - none, listed
   * - 76
     - The review record and the known-issues list disagreed on rows 31 to
       33.
     - minor
     - Rows corrected.
     - none, text
   * - 77
     - A short PREROLL left block powers of an earlier job in the search
       mask, and a late job listens blind at first.
     - minor
     - Only a block taken at the current gain counts (row 82). The late job's
       limit is stated with its figure (section 3.3).
     - cases ``limit_late_job``, ``sat_listen_step``
   * - 78
     - Tracking-loop gains outside the stable set are accepted.
     - minor
     - The stable set is stated (section 4.2, architecture specification
       section 9.13.3). The register file still accepts every pair.
     - ``dv/unit/chest/loop_stability.py``
   * - 79
     - A kept burst searched late could be aborted by the detection of its
       own first data symbol.
     - serious
     - A detection 1,024 or more samples after the searched peak never
       aborts the search (section 3.3).
     - case ``limit_kept_data_symbol``
   * - 80
     - The status of back-to-back bursts was thought to share one set of
       fine-timing fields.
     - serious
     - The design keeps a four-entry status queue matched by serial, now
       stated (architecture specification, section 9.18.2).
     - cases ``second_burst_*``, ``tags_wrap_n1``
   * - 81
     - Three collisions lacked an outcome in the interface specification.
     - minor
     - Rows added (section 4.4), from the design.
     - none, text
   * - 82
     - An antenna left the search mask by a block power taken before the
       burst's last gain step.
     - serious
     - Only a block taken at the current gain counts, and every lane
       measures one block after each step (section 3.6).
     - cases ``clip_cp_in_preroll``, ``sat_listen_step``
   * - 83
     - An antenna held at full scale passed its DC estimate, averaged over
       clipped samples, to a later burst in which it was good.
     - serious
     - A clipped sample stays out of the DC estimate (section 7).
     - case ``dc_after_saturation``, unit test ``capture``, ``make
       test-stress-long`` (streams 4, 10, 17 and 18)
   * - 84
     - The DC estimators average any burst on the air in PREROLL or after a
       gain step, and a burst that is not accepted brings no restart, so a
       later burst can take an estimate that holds it.
     - serious
     - Not changed. Listed.
     - case ``limit_strong_neighbour``, listed
   * - 85
     - A running estimate of the common phase alone leaves a sampling
       offset's phase slope two symbols late and unpredicted. At 10 ppm the
       band edge turns 0.035 rad per symbol, and a six-symbol 256QAM burst
       at 30 dB ends 7.6 dB worse than the genie chain (16QAM at 20 dB,
       2.1 dB).
     - serious
     - The running phase is a leaky sum over the outer pilots in walk
       order, so it follows the slope across the band, and the loop's
       prediction carries phase and slope over the symbols in flight
       (architecture specification, sections 9.12.9 and 9.13).
     - EVM statistics against the genie chain over sampling offsets within
       ±20 ppm, six and 24 symbols (verification specification, section
       5.13)
   * - 86
     - Pilots read one spacing ahead of the data that uses them leave less
       time than a pilot's path to its phase (about 30 cycles), so every
       outer interval stalls. A symbol takes about 4,820 cycles against
       4,096, and reusing the equalizer's pilot result would pass the
       5,120-cycle symbol period and lose symbols from about symbol 12 of
       a 24-symbol burst.
     - serious
     - Pilots are read at least two spacings ahead, the pilot-to-phase
       latency is bounded, the added multiplier and CORDIC are counted,
       and a symbol takes at most 4,096 estimator cycles.
     - cases ``track_pair_n24``, ``track_w0_residual`` (check
       ``backend_rate``)
   * - 87
     - Waiting for the first pilot phase of data symbol 1 moves the first
       LLR of a burst right after a one-symbol burst from 15,359 to about
       15,390 cycles, and the bound had been narrowed to single bursts.
     - serious
     - The first interval of data symbol 1 runs with the running phase at
       zero. The first-LLR bound holds for every burst, and the stated
       limits may not grow.
     - cases ``latency_*``, ``pair_n1_holdoff96``, ``second_burst_*``
   * - 88
     - The loop measured pilots already turned by the running phase and saw
       almost none of the residual. Its measurement of data symbol 1 is 0
       whatever the offset, and with ``CP_WEIGHT`` 0 the NCO update for
       data symbol 4 is zero, so the interference near -32 dB stays.
     - serious
     - The loop measures each symbol against the prediction alone, the
       prediction has no weight until a measured update reaches it, and
       the loop's stability is shown with the prediction inside it.
     - case ``track_w0_residual``, ``dv/unit/chest/loop_stability.py``
   * - 89
     - Near a fraction of ±0.5 the applied value can pass ±0.5, and a field
       that wraps it disagrees with ``EPS_INT`` by one (a burst at 5.505
       read as 6 + 0.49). The latched correlation could also be replaced by
       a later candidate's, or biased by a clipping or excluded listen
       antenna or by residual DC.
     - minor
     - The correlation travels in the detection record. Its weight is
       forced to 0 when the listen antenna is outside the burst mask or
       clipped in the correlation window, or when the wrapped difference
       exceeds ``CP_LIMIT``. ``SYNC_APPLIED`` reports the applied fraction
       in 18 bits, so ``EPS_INT`` and ``EPS_APPLIED`` form one total.
     - cases ``frac_p049``, ``frac_m049``, ``frac_p051``, ``frac_m051``,
       ``track_listen_clip``, ``track_listen_excluded``,
       ``track_listen_failover``, ``track_kept_detection``
   * - 90
     - Inner-region anchors turned by the prediction alone disagree with
       the inner pilots, and a lost symbol left the prediction one symbol
       short.
     - minor
     - Inner anchors take the symbol's full running phase, and a lost
       symbol sends the prediction for its own index plus two from the
       unchanged loop state.
     - cases ``track_lost_symbols``, ``stall_data_lost``, stress streams
       with lost symbols (``make test-stress``)
   * - 91
     - The running sum carried phase across the two jumps of the outer walk
       (+440 to -440 and -72 to +72), and the next-pilot rule took a pilot
       from across a jump. With a 20 ppm sampling offset and a six-symbol
       256QAM burst at 30 dB, the subcarriers -440 to -433 of data symbol
       2 were about 0.2 rad off, and symbols 1 and 2 lost about 2 dB.
     - serious
     - The walk is split into runs at its jumps. The running sum restarts
       at the first pilot after a jump, and a data subcarrier whose next
       pilot lies across a jump takes the last pilot it passed
       (architecture specification, section 9.12.9).
     - ``unit-chest`` (start subcarriers +434, -79, +210 and -191), EVM
       statistics against the genie chain
   * - 92
     - The prediction counted as one pilot in the running phase however
       far off it was. With ``CP_WEIGHT`` 0, a residual of 0.014 spacings
       and slow loop gains, the prediction stayed 0.3 rad off on data
       symbols 3 to 6 and the burst ended about 5 dB worse than the genie
       chain.
     - serious
     - The prediction is weighted only once two symbols have been
       measured, and the reset values of the loop gains and of
       ``PRED_WEIGHT`` are set by measurement in the float model.
     - case ``track_w0_residual``, EVM statistics against the genie chain
   * - 93
     - An NCO correction by data symbol 4 removes most of the residual only
       with fast integral gain. At ``KI_SHIFT`` 5 it removed 3 % of it.
     - minor
     - The case checks that the loop frequency is applied from window 4
       and judges the burst by its EVM. The gains are set by measurement.
     - case ``track_w0_residual``
   * - 94
     - A gap of g lost symbols multiplied the rate gain by g. At gains
       (0, 0) with two of every three symbols lost the loop diverged.
     - minor
     - The rate terms (Omega and R) are updated only when the symbol
       before the measured one was measured too (architecture
       specification, section 9.13). Periodic patterns of one in two, two
       in three, one in three and one in 13 measured symbols stay bounded
       for every pair, but some repeated runs of several measured and
       several lost symbols still diverge for most pairs, as section
       9.13.3 lists. This is in the known-issues list.
     - ``unit-track``, ``dv/unit/chest/loop_stability.py`` with loss
       patterns
   * - 95
     - The description of ``RX_TUNE`` still called most gain pairs
       unstable, which the new loop no longer is.
     - minor
     - The interface specification states that every pair is stable while
       symbols are measured, and points to the limits with lost symbols.
     - ``unit-track`` (gains 0 and random), ``unit-chest`` closed loop
   * - 96
     - The use of the cyclic-prefix estimate tests the listen antenna in
       use at the search, not the one that formed the correlation, so a
       failover between them would test the wrong antenna.
     - minor
     - Not changed. The listen-antenna fault check is held from the
       candidate peak through the search, so the antenna cannot change
       between the two.
     - case ``track_listen_failover``
   * - 97
     - The estimator's unit test bounded the first request of data symbol
       1 at 770 cycles, while the first-LLR pair after a one-symbol burst
       leaves no margin above 768.
     - minor
     - The bound is 768 cycles.
     - ``unit-chest``, case ``pair_n1_holdoff96``
   * - 98
     - Only the last gain step of a burst was compensated. A burst at the
       listening level right after one 30 dB stronger takes four upward
       steps inside its training symbol and decoded at -8.6 dB of EVM, and
       with ``MAX_STEP`` 4 a burst 20 dB above the listening level decoded
       4.7 dB worse than the float model.
     - serious
     - A gain log of every step in the burst's span (up to 21 entries)
       gives each sample the steps from its own gain period to the final
       gain and that period's DC estimate, on the search and reader ports
       alike. The DC history is a unit of its own. Every ``MAX_STEP``
       value is accepted, and ``CONTRAST`` at or above four times
       ``SEARCH_WIN`` retires the job with ``BAD_JOB``.
     - cases ``limit_strong_neighbour``, ``level_step4_*``,
       ``level_step6_*``, ``dc_ramp*``, ``level_attack_in_training``,
       ``gain_log_kept``, ``bad_job_contrast``,
       ``limit_contrast_win2_reset``
   * - 99
     - A detection kept behind a search that failed with an empty search
       mask is searched in the cycle after the gain step that clears the
       lanes' block powers, but the gain log shifted that step in only at
       the end of the latch cycle. The burst's log missed the step, every
       sample after it was conditioned 32 dB wrong (BER 0.47 in the case
       below) and ``SYNC_GAIN.STEPS`` read one short.
     - serious
     - The latch reads the step register as it will be after the current
       cycle, with a step of that cycle shifted in (architecture
       specification, section 9.17.4). An assertion checks that the latched
       log holds the newest step reported up to the latch.
     - cases ``kept_search_step``, ``gain_log_overflow``
   * - 100
     - With ``DC_SCALED`` set, the same kept search took a DC estimate at
       the old gain, because the pre-step entries of the new gain period
       were not yet scaled. The search failed as a false alarm and the
       burst was lost.
     - serious
     - Every kept estimate carries the sum of the steps since it was
       taken, and a search that starts in the cycle of a step counts that
       step, so it takes the estimate from before the step and scales it
       at once (architecture specification, section 9.17.3).
     - case ``kept_search_step_scaled``
   * - 101
     - ``SYNC_GAIN`` seemed to come from the live log, so the first burst of
       a pair would show the second burst's step count.
     - minor
     - Not a fault. The step count and ``LOG_FULL`` travel in the burst's
       own status entry (architecture specification, section 9.18.2), which
       the text now says.
     - case ``pair_n1_gain_status``
   * - 102
     - With ``DC_SCALED`` set, a search waits K + 2 cycles for a log of K
       steps, which delays the second burst of a pair one for one and can
       take the pair after a one-symbol burst at ``HOLDOFF`` 96 past 15,360
       cycles (15,363 with one or two steps, 15,367 with three or four).
     - minor
     - The interface specification (section 3.4) states the limit as
       ``HOLDOFF + ceil((K + 2) / 4) <= 96``. The target is unchanged.
     - none. Probes of ``pair_n1_holdoff96`` with steps, outside the make
       targets on the RTL of release 1.1 without its final change to the
       gain log's latch. Known-issues list
   * - 103
     - The DC history kept three periodic estimates 704 samples apart, so
       the newest estimate at or before ``T0 - 1343`` was already gone for a
       search that starts late (a kept detection, ``HOLDOFF`` 96), and the
       design fell back to an older one. A kept detection decoded 3.7 dB
       worse than the float model.
     - minor
     - Four periodic estimates, so the rule holds for a search that starts
       up to 769 samples after its ``T0`` (interface specification, section
       7.6, which states the limit).
     - case ``kept_search_late_dc``
   * - 104
     - The AGC freeze takes hold about 15 cycles after the candidate's
       strobe, so a step can reach the antenna at up to ``T0 + LATENCY +
       5``, not ``T0 + LATENCY + 1``.
     - minor
     - The bound, the span formula (``1348 + LATENCY``) and the overflow
       conditions of sections 7.1 and 7.3 of the interface specification
       follow it. The log of 21 entries still holds every burst searched at
       its detection.
     - case ``gain_log_overflow`` (22 steps in a kept burst's span)
   * - 105
     - The refusal of ``CONTRAST`` at or above four times ``SEARCH_WIN``
       rested on no burst being able to pass, which is false (``SEARCH_WIN``
       2, ``CONTRAST`` 8 and a spread of the denominators pass one).
     - minor
     - The rule stays, with its true reason: such a setting rejects nearly
       every burst and passes only on the spread of the denominators
       (interface specification, section 3.6).
     - case ``bad_job_contrast``
   * - 106
     - The overflow of the log needs more than the specification said: a
       kept detection is at least ``HOLDOFF + 1`` samples after the failed
       one, so the log overflows only at ``LATENCY = SETTLE = 0`` and
       ``HOLDOFF`` of 27 or less.
     - minor
     - Stated in the interface specification (section 7.3).
     - case ``gain_log_overflow``
   * - 107
     - The listen detector's step list was sized with one step per 65 +
       ``LATENCY`` + ``SETTLE`` samples, the gain loop with 66.
     - minor
     - 66 throughout. The 16-entry list still holds every step.
     - none, text
   * - 108
     - Five rules could be read two ways at the ports: a timeout against a
       kept search, the DC estimate and log wait of a restarted search, the
       PREROLL of a job refused at PREROLL, a step of 0 dB, and the age of
       the entry pushed out of the log.
     - minor
     - Each is written as the design follows it (interface specification,
       sections 3.3, 4.3, 7.1 and 7.3). None was a fault.
     - cases ``bad_job_contrast`` (refused job), ``kept_search_timeout``,
       ``restart_search_dc``, ``gain_log_zero_step`` and
       ``gain_log_pushed_out``. The age of the pushed-out entry has no
       case. Known-issues list
   * - 109
     - A listen antenna that reads zeros from after PREROLL leaves a constant
       after the DC removal, which correlates perfectly. Both models detect
       it and decode the burst on the other antennas at a wrong timing.
     - minor
     - Not fixed. The listen-antenna fault is declared only at
       ``MAX_GAIN``, after the gain has climbed (interface specification,
       section 7.5).
     - ``make test-stress-long`` (``stress-20``, failing). Known-issues list
   * - 110
     - The gain log widened the ports of the conditioning, the symbol reader
       and the sequencer past the pins that the die of their logic holds in
       the unit-by-unit layout (up to 9,625 pins).
     - minor
     - These three units get a die sized by their pins (architecture
       specification, section 10).
     - ``make pnr``
   * - 111
     - A burst 36 dB above the noise whose first 69 prefix samples clip on
       the listen antenna, with a gain step 206 samples before T0, peaked
       48 samples late. Its search window missed the timing and the burst
       was lost.
     - serious
     - A pair whose delayed sample clipped stays in Gamma and adds the
       product of magnitudes that never read low to Phi (architecture
       specification, section 9.4.2). Prefixes clipped by overdrive now
       peak on T0. Prefixes replaced by full-scale samples of random sign
       still peak late, and a burst whose training symbol clips on 662
       samples is now acquired with a wrong integer offset (known-issues
       list).
     - ``listen_prefix_clip`` and ``listen_prefix_clip_w8`` (failing),
       ``level_attack_in_training``, ``limit_search_strong`` (failing).
       Known-issues list
   * - 112
     - A burst's DC estimate could average its own cyclic prefix or
       training symbol: after a burst end followed by steps in the prefix,
       after a ramp and a late step, with a step in the training symbol
       right behind a burst, and for the first burst after PREROLL.
     - serious
     - One store of the eight newest estimates with their step sums, the
       estimates after an accepted burst's ``T0 - 1343`` discarded, and one
       choice rule (interface specification, section 7.6).
     - ``dc_rule3_after_burst_end``, ``dc_rule3_ramp_then_step``,
       ``dc_rule3_training_step_after_burst``,
       ``dc_first_preroll_own_prefix`` (failing on whole-burst EVM far
       above the target SNR, known-issues list), ``dc_attack_fixed``
   * - 113
     - The listen correlation took its samples without the firmware's I/Q
       correction, so ``EPS_APPLIED`` carried the image's angle and the
       bursts decoded 15 dB worse than with the correction.
     - serious
     - Both samples of every listen pair are I/Q corrected after DC
       removal (interface specification, section 3.5).
     - ``iq_listen_corrected``
   * - 114
     - A late job with a one-sample PREROLL detected noise within 300
       samples, because every missing delayed sample less the DC estimate
       was a constant, and its search read capture words never written.
     - serious
     - A delayed sample not written since the capture started is zero
       after DC removal, and a capture read from before the run is lost
       (interface specification, section 3.3).
     - ``limit_late_job_history``, ``make formal`` (capture task)
   * - 115
     - The search ports found the gain period once per sample pair, so at
       an odd ``STEP_INDEX`` the first sample at the new gain was
       corrected as one of the old period (``METRIC_PEAK`` 11 % low).
     - minor
     - Each sample of a pair takes its own period (architecture
       specification, section 9.3).
     - ``search_pair_gain_odd``, ``search_pair_gain_even``,
       ``unit-condition``
   * - 116
     - ``RX_STATE`` stayed FLUSH after the last packet had left, because
       the receive clock stopped while the reader held or flushed.
     - minor
     - The receive clock runs through the reader's wait and flush block
       (architecture specification, section 8).
     - ``rx_state_idle_after_stall``
   * - 117
     - Behind two one-symbol bursts one prefix apart the third burst's
       first LLR came 15,896 cycles after T0.
     - serious
     - A one-symbol burst waits for the next burst's training symbol
       while its own first LLR stays within the bound. Chains that still
       miss are stated (interface specification, section 3.4).
     - ``latency_chain_gap256``, ``latency_chain_four`` (failing,
       known-issues list)
   * - 118
     - The sign-off was weaker than claimed: unit resets were a false
       path with no recovery or removal check, paths between units were
       bounded by no budget, the search configuration of the conditioning
       was never laid out, and a listed failing test was accepted
       whatever check failed in it.
     - serious
     - Unit resets timed as a retimed input with recovery and removal at
       both corners, the routed units timed together, the search
       configuration laid out and proved as a unit of its own, and each
       listed test held to its named checks (architecture specification,
       section 10, and the known-issues list).
     - ``make pnr``, ``make sta-top``, ``make equivalence``, ``make test``
   * - 119
     - The reader waited for any running search, so a false alarm's
       failed search delayed the flush block and the next bursts. A third
       burst came 15,466 cycles after T0 where the table said 14,967.
     - serious
     - The wait ``F`` is in the delay table, and the chains that miss the
       bound are stated (interface specification, section 3.4). A search
       that will fail cannot be told from one that will pass.
     - ``alarm_in_wait_n1`` and ``alarm_in_wait_n2`` (failing,
       known-issues list)
   * - 120
     - Three one-symbol bursts at ``HOLDOFF`` 255 lost the third burst's
       training symbol with ``tready`` high.
     - serious
     - A job with ``HOLDOFF + BACKOFF`` above 128 is refused with
       ``BAD_JOB`` at PREROLL (interface specification, sections 3.4 and
       4.3). A burst kept behind a false alarm can still be read past the
       capture margin in a chain, by the schedule.
     - ``holdoff_chain_255``, ``holdoff_chain_120``, ``holdoff_limit``.
       Known-issues list
   * - 121
     - The listen energy of a clipped pair under-read the product of
       magnitudes by up to 5.5 %, which broke the bound of Gamma by Phi for
       a listen antenna stuck at full scale.
     - serious
     - A magnitude that never reads low, and an assertion of the bound
       (architecture specification, section 9.4.2).
     - ``unit-capture``, assertion ``gamma_bound_a`` in every case
   * - 122
     - An ``INIT_GAIN`` other than 64 moved the first PREROLL's 64-sample
       DC estimate into the prefix of a burst at ``T0 = window_start``.
     - minor
     - Stated as the design does it (interface specification, section
       7.6). Known-issues list.
     - none, text
   * - 123
     - The delay table used one ``HOLDOFF`` for two jobs.
     - minor
     - Every term takes its own burst's ``HOLDOFF``.
     - ``pair_n1_holdoff_mixed``
   * - 124
     - The block timing clocked the top-level clock gates at the units'
       leaf latency, which made the setup of their enables optimistic.
     - minor
     - Each gate is clocked at the latency of the unit it drives less that
       unit's tree and the gate (architecture specification, section 10).
     - ``make sta-top``
   * - 125
     - "Rule 3 only before the first estimate after reset" was false after
       a discard that emptied the DC store.
     - minor
     - Rule 3 applies while the store is empty (interface specification,
       section 7.6).
     - none, text
   * - 126
     - The delay of a detection kept behind a false alarm was understated
       (900 cycles, where it reaches 3,428).
     - minor
     - The figures are restated (interface specification, section 3.4).
     - ``limit_kept_chain`` (failing, known-issues list)
   * - 127
     - A late job whose PREROLL began 1,344 to 1,406 samples before T0
       at ``EPS_INT`` -100 took the longest estimate, about 1,000 burst
       samples, where the oldest (64 samples, ending before the prefix)
       held none. Near DC -15.59 dB against -41.70 dB on the rest, where
       the earlier rule reached -37.05 dB.
     - serious
     - A rule ahead of the longest takes the newest kept estimate taken
       no later than T0 - 1279 (interface specification, section 7.6).
       Near DC -37.05 dB against -42.12 dB on the rest.
     - ``probe_late_dc_eps100`` (failing ``evm_dc`` by 0.9 dB against
       the float model at 40 dB SNR, as the earlier RTL did,
       known-issues list)
   * - 128
     - A search that begins between a gain word change and its
       ``STEP_INDEX`` (``HOLDOFF`` below about ``LATENCY - 1``) could take
       the current estimate, which restarts on every sample then, with
       the length of the run before the change.
     - serious
     - The length is 0 from the word change up to ``STEP_INDEX``
       (interface specification, section 7.6).
     - none, text
   * - 129
     - At ``LATENCY = 0`` a gain step did not restart the DC estimators.
       After a -8 dB step the estimate held 78 % of the average at the
       old gain, a DC 90 to 93 LSB off with a scaled DC of 200 LSB.
     - serious
     - The estimators restart after every step at any ``LATENCY``, as the
       interface specification (section 7.6) states.
     - ``dc_step_latency0``
   * - 130
     - With ``DC_SCALED`` clear, the longest estimate can be one from
       before a step down, whose burst mean was taken at the higher gain.
     - minor
     - Stated as a limit of rule 3 (interface specification, section
       7.6).
     - none, text
   * - 131
     - A late job at ``EPS_INT`` 70, PREROLL from T0 - 1382, took the
       longest estimate with a trained subcarrier 2.4 spacings from the
       sampler's DC and was received with ``EPS_INT`` 74 (bit error rate
       0.50). The earlier rule received it.
     - serious
     - The estimate taken no later than T0 - 1279 is taken ahead of the
       longest (interface specification, section 7.6), and the burst is
       received with ``EPS_INT`` 70.
     - ``probe_late_dc_ifo70`` (failing ``evm_dc`` by 1.2 dB against
       the float model at 40 dB SNR, as the earlier RTL did,
       known-issues list)
   * - 132
     - The length of an estimate counts clipped samples and is one count
       for all four antennas.
     - minor
     - Stated as a limit of rule 3 (interface specification, section
       7.6).
     - none, text
   * - 133
     - A late job whose PREROLL lies inside the burst (T0 - 1170 to T0 -
       597) leaves only estimates of 573 burst samples. Near DC -26.19 dB
       against -42.24 dB on the rest at ``EPS_INT`` -2, and 11 to 16 dB
       apart where gain steps follow T0 - 1343.
     - serious
     - None in the design. Known-issues list.
     - ``probe_late_dc_short`` (failing)
   * - 134
     - A saturation test on any clip of the span before the final gain
       rejected bursts that were received with the right integer offset
       (``level_step4_20``, ``level_step4_80``, ``level_attack_in_training``
       and others, 1 to 91 such clips per antenna).
     - serious
     - The early test saturates an antenna only above 96 clips, above
       every case that passed (interface specification, section 3.6).
     - ``level_step4_80``, ``unit-fine``
   * - 135
     - The ``BACKOFF`` samples before ``d^`` enter the training FFT but
       neither clip test. A multipath burst with its step at ``d^ + 1``,
       no early clip and 9 clipped samples there was received with
       ``EPS_INT`` -1 against -3.
     - serious
     - Stated (interface specification, section 3.6). Known-issues list.
     - ``probe_clip_edge_mp`` job 5 (failing)
   * - 136
     - With the last step after ``d^ + 1023`` every span sample counts as
       early, although the whole span lies in one gain period.
     - minor
     - Stated (interface specification, section 3.6).
     - none, text
   * - 137
     - A burst rejected by the early test on every antenna raises
       ``ALL_EXCLUDED`` and ``ERROR``, which the text on strong bursts did
       not say.
     - minor
     - Stated (interface specification, sections 3.6 and 7.3).
     - none, text
   * - 138
     - Multipath bursts with the attack step in the first 100 samples of
       the training symbol, 18 to 96 early clips per antenna, were
       received with a wrong integer offset in 10 of 115 packets.
     - serious
     - The third saturation test (interface specification, section 3.6)
       saturates an antenna with more than 8 clips before the overdrive
       boundary. Job 4 and three more bursts of the case are rejected.
     - ``probe_clip_edge_mp`` (job 5 failing, row 145)
   * - 139
     - The first burst after reset, while the reset AGC climbs from gain
       64 to 127 on raw samples that read zero, was detected 966 samples
       early and passed the fine search with ``METRIC_PEAK`` 0xFFFF at
       timing error -944. It left with ``EPS_INT`` 6 against 1 (bit error
       rate 0.50), in 7 of 30 seeds. The bit-true fine engine agrees.
     - serious
     - None in the design. Known-issues list.
     - ``probe_first_burst_gain_climb`` (failing)
   * - 140
     - A multipath burst with 96, 96, 97 and 96 clips before the final
       gain lost antenna 2 to the early test and was received on the
       other three with ``EPS_INT`` -3 against -4. At a limit of 0, two
       bursts that were right on all four antennas went wrong on the one
       or two left.
     - serious
     - The third saturation test (interface specification, section 3.6)
       takes every antenna of these bursts, which are rejected as false
       alarms.
     - ``probe_clip_partial_mask``
   * - 141
     - A late job whose PREROLL began at T0 - 1200, too late for any
       estimate to end before the prefix, at an offset of 67.2 spacings
       took the longest estimate, which holds most of the training
       symbol, and was received with ``EPS_INT`` 73 against 67 (bit error
       rate 0.50). Offsets of 67 to 70 went wrong in 4 of 15 such runs,
       and 10 of the other 11 were 11 to 21 dB worse next to DC than on
       the rest. The earlier RTL gave ``EPS_INT`` 80.
     - serious
     - None in the design. Rule 3 is stated to keep a trained subcarrier
       near the sampler's DC (interface specification, section 7.6).
       Known-issues list.
     - ``probe_late_dc_rule3_ifo`` (failing)
   * - 142
     - With ``MAX_STEP`` 4 and no attack step, a burst 27 dB above the
       listening level steps down by 4 dB at a time. When a step whose
       earlier period lay 15 dB above the final gain falls 40 samples into
       the training symbol, about 20 samples clip before it on every
       antenna, and the burst is lost where the first two tests kept it.
     - serious
     - Kept. A period more than ``H`` dB above the final gain lies above
       the search mask's saturation level, and in ``make clip-scan`` the
       first two tests left wrong offsets in 4 of the 44 bursts received
       whose highest period lay 13 to 24 dB above the final gain. ``make
       level-sweep`` passed all 60 points with every antenna kept, so no
       point of the sweep reaches the case.
     - ``make level-sweep``, ``make clip-scan``, ``level_step4_*``
   * - 143
     - The figures of the float run quoted in architecture section 9.5.5
       gave only some bins of the tables, and a reader could derive from
       them that fewer bursts were received under three tests than the
       first two tests allow.
     - serious
     - The section gives the full tables of ``make clip-scan``, whose rows
       add up to the received totals.
     - ``make clip-scan``
   * - 144
     - The architecture specification gave no design for the third count:
       the base counts, the map boundary of ``overdrive_index``, the pair
       rule at the boundary, the cycle of the count and the derivation of
       the boundary in the sequencer on a restart.
     - serious
     - Sections 9.5.5 and 9.17.4 of the architecture specification give
       them.
     - ``unit-fine`` (19 sets of the third test), assertions
       ``a_overdrive_in_log`` and ``a_overdrive_newest``, ``make formal``
       (``dch_overdrive_*``)
   * - 145
     - With ``BACKOFF`` 8 and the attack step at ``d^ + 1``, the FFT window
       of the training symbol takes in about 9 samples clipped 32 dB above
       the final gain that no test counts. A burst with one antenna 25 dB
       weaker than the others is received on that antenna alone after the
       others are saturated, against the sentences that every antenna is
       lost.
     - serious
     - Not mended. The fine engine does not read the samples before
       ``d^ + 1``. ``probe_clip_edge_mp`` job 5 leaves with a wrong
       integer offset in this way and is listed. In ``make clip-scan`` the
       wrong offsets of bursts received on one or two antennas stay wrong
       with unlimited samples, so clipping does not cause them. The
       sentences now say that the antennas that clipped are lost.
     - ``probe_clip_edge_mp`` (failing), known-issues list
   * - 146
     - ``D`` is saturated at -32, so at a ``TARGET`` of 92 or lower, where
       ``H`` is 32 or more, no step qualifies and the third test never
       holds.
     - minor
     - Stated in interface section 3.6. At such a ``TARGET`` the burst at
       the final gain lies 32 dB or more below the search mask's
       saturation level.
     - ``make test-model`` (``TARGET`` 92 and 93)
   * - 147
     - Full scale at gain word 0 was stated as expected to be lost
       without a run, and the change turns cases that passed into losses.
     - minor
     - Measured. ``level_reset_fs`` and ``level_step4_fs`` take their last
       attack step 75 and 59 samples into the training symbol and are
       rejected, and the 732-sample burst of ``limit_search_strong`` is
       rejected with its step 12 samples in. The cases check these
       outcomes, and the known-issues list gives the strong-burst target
       as not met at full scale.
     - ``level_reset_fs``, ``level_step4_fs``, ``limit_search_strong``
   * - 148
     - Architecture section 9.5.5 quoted figures of a float run outside
       the make targets.
     - minor
     - ``make clip-scan`` measures the same comparisons (unlimited
       samples, ``IFO_CHARGE`` 0), and the section quotes only its figures.
     - ``make clip-scan``
   * - 149
     - A first job after reset whose latest restart falls less than 64
       samples before the cyclic prefix (a late job, or a job pushed in
       time whose PREROLL loads ``INIT_GAIN``) took an estimate that
       averaged its own prefix and training symbol. At ``|EPS_INT|`` of
       about 60 or more the trained subcarriers next to the sampler's DC
       stayed in it, and the packet left with ``EPS_INT`` 76 against 74
       or with bit errors next to DC.
     - serious
     - Estimates are also taken 8, 16 and 32 samples after a restart with
       no estimate kept, and a burst takes only an estimate that ends
       before its cyclic prefix. A burst without one fails its search as a
       false alarm (interface specification, sections 3.3, 4.5 and 7.6.1).
     - ``dc_init_gain_p7432``, ``_p7039``, ``_m7184``,
       ``dc_late_from1300_p7172``, ``dc_late_from1284_p7203``,
       ``dc_late_from1264_m7319``, ``probe_late_dc_rule3_ifo``,
       ``unit-dcunit``
   * - 150
     - A burst right behind a strong burst whose search failed with
       ``ALL_EXCLUDED`` took an estimate taken while that burst was on the
       air, and subtracted a DC 23 to 29 LSB off, with 133 half-errors in
       240 bits next to DC.
     - serious
     - Every detection that ends without acceptance, and a kept detection
       dropped at the timeout, discards the estimates after its
       ``T0 - 1343`` and stops the takes until the air time that its T0
       implies has ended, where the estimators restart (interface
       specification, section 7.6.2).
     - ``dc_after_excluded_burst``, ``dc_after_excluded_step1``,
       ``dc_after_noise_alarm``, ``kept_search_timeout``, ``unit-dcunit``
   * - 151
     - Strong multipath bursts whose training symbol clipped within the
       saturation limits, or on the ``BACKOFF`` samples before ``d^``, were
       received on the antennas left with a wrong integer offset.
     - serious
     - The ``BACKOFF`` samples count in the second and third tests, the
       early limit is 48, a burst left on one antenna while another is
       saturated or out of the search mask is rejected, and with a
       saturated antenna the burst mask's own metric at ``d^`` must be at
       least 3/4 (interface specification, section 3.6). The float model
       leaves one wrong integer offset in 7,255 received searches of
       ``make clip-scan``.
     - ``clip_step1_mp_s17``, ``clip_step1_mp_s20``,
       ``clip_backoff_span_edge``, ``probe_clip_edge_mp``,
       ``level_step1_45``, ``clip_training_multipath``, ``unit-fine``,
       ``make clip-scan``
   * - 152
     - With the short estimates, rule 1 took a 16-sample estimate taken
       before ``T0 - 1343`` where a 64-sample estimate of the same restart
       ended before the prefix, 4 dB worse next to DC in the float model.
     - minor
     - The 8, 16 and 32-sample estimates serve rule 2 only.
     - ``make test-model``, ``dc_late_rule2_pick``
   * - 153
     - With the saturated antennas in the dead test's reference, an antenna
       14 dB above the others that clipped made them dead, and a burst of
       the corner case with one antenna saturated was lost.
     - serious
     - The reference is again the largest ``R`` of the antennas that are
       not saturated.
     - ``clip_burst_only``, ``clip_after_preroll``, ``unit-fine``
   * - 154
     - The burst-metric test rejects a burst with a saturated antenna when
       the others have less than about 8 dB of SNR, and most strong
       multipath bursts with a saturated antenna.
     - serious
     - Stated (interface specification, section 3.6), with the cost of the
       rule measured (architecture specification, section 9.5.5).
     - ``make clip-scan``, known-issues list
   * - 155
     - With the ``BACKOFF`` samples counted, the bound "about 8 samples
       into the training symbol" for the loss of a clipped antenna was
       stale.
     - minor
     - Restated as ``8 - BACKOFF`` samples after ``d^``.
     - ``clip_backoff_span_edge``, ``limit_search_strong``
   * - 156
     - The T0 whose ``T0 - 1343`` limits the discard after a search
       restarted on a stronger peak was not stated.
     - minor
     - That of the detection whose search began in LISTEN.
     - ``make test-model``
   * - 157
     - Marks of an earlier restart still pending at a later one, and the
       settling marks of gain steps after the short marks, were not
       stated, nor counted in the budget of eight estimates.
     - minor
     - A restart ends the marks of the restart before it, and the budget
       counts the steps' marks.
     - ``unit-dcunit``
   * - 158
     - The steps since an estimate are the saturated sum of logged steps,
       and a restore of more than 31 dB after a listen-antenna fault is
       logged saturated, so with ``DC_SCALED`` set an estimate from before
       it is scaled by up to 31 dB too much.
     - serious
     - Not mended. Listed in the known-issues list.
     - none
   * - 159
     - The end of an air time that has already passed when a kept burst is
       accepted late was stated only for rejections.
     - minor
     - It takes effect at once, with its marks counted from that sample.
     - ``unit-dcunit``
   * - 160
     - A kept detection dropped at the timeout sent no rejection, so its
       burst's samples could enter a later estimate.
     - serious
     - It sends one, with its own T0.
     - ``kept_search_timeout``
   * - 161
     - A slot kept through 2^31 samples of back-to-back bursts would compare
       as later than every limit, and every burst would end as a false
       alarm.
     - serious
     - A slot 2^30 samples old counts as taken before every limit.
     - ``unit-dcunit``
   * - 162
     - Wording: the late-job bound held only for the first job after reset,
       and the energy of clipped samples was described two ways.
     - minor
     - Reworded.
     - none
   * - 163
     - The restart at the end of a rejection's period can fall inside a
       later burst and move the listen antenna's DC estimate under that
       burst's detection. Three long job streams were 0.3 to 2 dB behind
       the float model. Without the restart, bursts after a tone took
       estimates that held the tone, with bit error rates up to 1e-2.
     - serious
     - The restart is kept, because its loss is the smaller. Listed in the
       known-issues list.
     - ``make test-streams-long``
   * - 164
     - The float model's listen detector takes no new candidate in a run
       above the threshold, where the design's does, so in the tone cases
       the two see different failed searches, and their DC estimates
       differ.
     - minor
     - Not mended in the model. Listed in the known-issues list.
     - ``dc_ramp2_scaled``, ``dc_ramp6_scaled``
