.. ============================================================================
.. known_issues.rst : open faults, failing tests and unmet targets
.. ============================================================================

==========================
Pecan-RX known issues
==========================

1 Failing tests
===============

The tests below fail on the current design. Each stays in the suite, and
``make test`` reports it as a known issue and does not fail on it. The
figures are from ``make test``, except for the stress streams and the long
EVM statistics, whose figures are from ``make test-stress-long`` and ``make
test-evm-stats-long``. Those two runs used the RTL of release 1.1 without
its final change to the gain log's latch and the DC history (architecture
specification, sections 9.17.3 and 9.17.4), and that change was not rerun
through them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``test:case-dc_fixed_step``
     - Three gain steps with a DC that does not follow the gain
       (``DC_SCALED`` clear). The bit error rate is 1.01e-3 (40 errors in
       39,600 bits) against a bound of 1e-3. The burst is within 0.04 dB
       of the float model (-31.78 against -31.82 dB), also within eight
       bins of DC (-26.00 against -25.96 dB), where the DC rule's own loss
       leaves the errors.
   * - ``test:case-dc_ramp6_scaled``
     - Six upward gain steps inside the training symbol. The bit error rate
       is 1.64e-3 against 1e-3. The burst is equal to the float model to
       0.01 dB (-31.48 against -31.49 dB), and to 0.02 dB within eight
       bins of DC (-21.40 against -21.38 dB). The errors sit next to DC,
       where the estimates of the rule carry the DC of six gain periods.
   * - ``test:case-level_reset_85``, ``test:case-level_reset_fs``,
       ``test:case-level_step4_fs``
     - A burst 85 dB above the listening level needs a third attack step,
       and one at full scale at gain word 0 needs four. The cyclic prefix
       clips until the last attack, and the listen detector misses the
       burst (float listen metric 0.40 at 85 dB). Bursts up to 80 dB above
       the listening level are detected at the reset settings. A design
       with longer attack steps (32 dB, then 64 dB, then straight to
       ``MIN_GAIN``) and a listen detector that pairs clipped delayed
       samples by their quadrant detected full scale, but decoded bursts
       52 to 64 dB above the listening level 10 to 17 dB worse than the
       float model, because the 64 dB step overshoots there. It was not
       taken.
   * - ``test:case-limit_kept_chain``
     - A burst kept behind a false alarm that was itself searched after an
       earlier one gets its first LLR 1,019 cycles past 15,360, beyond the
       900 cycles that the interface specification (section 3.4) gives for
       one false alarm.
   * - ``test:evm_stats_long``
     - One burst of 400 is 0.31 dB worse in the design than in the float
       model (``evm_stats_s10`` job 1, 256QAM, 30 dB, six symbols, 18 ppm:
       -30.70 against -31.01 dB), against a bound of 0.3 dB. The design's
       listen peak lies three samples from the float model's, where the two
       metrics differ by 3 x 10^-6, so the applied fractions differ (-19,953
       against -19,869). Given the design's fraction, the float model is
       within 0.04 dB of the design. Every other criterion of the run
       passes. The run is outside ``make test``.
   * - ``test:stress-12``
     - A stress stream of ``make test-stress-long``, which runs outside
       ``make test``. Job 3, a two-symbol 64QAM burst and the first job
       after a reset, makes 24 errors in 9,900 bits (2.42e-3) against a
       bound of 2e-3, every one on FFT bins -15 to +14 about the DC bin,
       with timing, integer offset and mask exact. Its PREROLL begins while
       the previous burst is still on the air, and the float model with
       the DC rule (rule 1) makes 19 errors (1.92e-3, just within the
       bound) and none with the true DC. The loss is the DC rule's own, and
       the design is 0.12 dB behind the float model (-24.15 against
       -24.27 dB in symbol 1).
   * - ``test:stress-16``
     - A stress stream of ``make test-stress-long``, which runs outside
       ``make test``. Job 20, a one-symbol 256QAM burst, makes 18 errors in
       6,600 bits (2.73e-3) against a bound of 2e-3, on bins -14 to 0. The
       float model with the DC rule (rule 5, the estimate of the previous
       burst) makes the same 18 errors at -27.42 dB against the design's
       -27.40 dB, and none with the true DC (-35.81 dB). The loss is the
       DC rule's own.
   * - ``test:stress-20``
     - A stress stream of ``make test-stress-long``, which runs outside
       ``make test``. In job 2, a one-symbol 64QAM burst, listen antenna 0
       goes dead (exact zeros) after PREROLL has begun, and the testbench
       expects no LLR. The zeros less the lane's DC estimate are a
       constant, which correlates perfectly, so the listen detector fires
       with metric 65535, the fine search passes 791 samples early with
       mask 0xE and an integer offset of 270 against 265, and a closed
       packet of 4,950 LLRs is delivered. The float model with the same DC
       rule accepts the job too. The interface specification (section 7.5)
       does not state the outcome for a listen antenna that goes dead after
       PREROLL, and the verification specification (section 6.12) starts
       every fault 64 samples before PREROLL, which this draw does not.


2 Unmet targets and open work
=============================

The items below are targets or deliverables of the requirements not yet met
or not yet run on the current design.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Power
     - The listen dynamic power is 17.2 % of the 256QAM receive power
       (8.06 against 46.99 mW, ``make power``), against a target of at
       most 15 %. The 9,048 registers of the sequencer's DC history are
       clocked in every mode and draw 3.29 mW of it in LISTEN (architecture
       specification, section 8). Every unit active in LISTEN belongs to
       the LISTEN set, so the run fails on the ratio alone.
   * - Layout of ``pcn_reader``
     - The reader routes with no design-rule violation and meets setup, but
       misses hold at its ports by 50 ps at the slow corner and 37 ps at the
       fast one (3,617 endpoints, ``make pnr UNIT=pcn_reader``). Two
       layouts with different floorplans missed, and hold repair reached
       its limit on buffers in both. The gain log gave the reader 8,070
       port pins, and the single port clock of the unit-by-unit layout has
       a latency that differs between the corners by about 115 ps on each
       of their paths (architecture specification, section 10). A port
       clock per corner would remove the gap. Its routed netlist is proved
       equal to its RTL.
   * - Top-level clock tree
     - Every unit but the reader was laid out and met timing at both
       corners (``make pnr``), with its ports timed against a virtual
       clock that follows the unit's own clock tree. The top-level clock
       tree must reach neighbouring units with the same latency, which no
       top-level layout has yet shown.

3 Weaknesses found by reasoning and probes
==========================================

The weaknesses below were found by reading the design, by probes or by the
long runs. Only the listen antenna that goes dead after PREROLL has a
failing test (``test:stress-20`` in section 1).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Effect
   * - DC of the first burst after PREROLL
     - A burst whose cyclic prefix starts soon after its PREROLL takes the
       PREROLL estimate, which can average up to 192 samples of its own
       cyclic prefix. The float model follows the same rule, and
       ``dc_early_t0`` is within 0.1 dB of it over the burst and 0.3 dB
       near DC. Against the exact DC the rule loses 0.3 dB over the burst
       and 6.5 dB near DC there. The first jobs of ``stream-18`` and
       ``stream-28`` lose -0.03 and +0.02 dB against the float model.
   * - Stale estimates
     - The interface specification (section 7) calls only estimates from
       before the latest restart stale, which leaves its rule 2
       unreachable. The design and the models treat estimates taken before
       the 272-sample settling window ends as stale.
   * - Setting of ``AGC_CFG.DC_SCALED``
     - The field must state whether the RFIC's DC follows its gain. A wrong
       setting leaves ``|1 - 10^(s/20)|`` of the DC after a gain step of
       ``s`` dB inside a burst.
   * - Gain step between T0 and the detection
     - The AGC freeze takes hold 15 cycles after the strobe of the listen
       candidate, so no step of the loop reaches the antenna later than
       ``T0 + LATENCY + 4``, and no restore of a listen-antenna fault later
       than ``T0 + LATENCY + 5`` (interface specification, section 7). No
       case produces such a step, so this is shown by reasoning only.
   * - Back-to-back bursts with a long listen hold-off
     - A one-symbol burst costs the FFT three blocks for two symbol periods
       on the air, so the next burst's training read waits about 2,070
       cycles and every cycle of hold-off counts twice. The bound holds at
       ``HOLDOFF = 96`` (15,359 cycles in ``pair_n1_holdoff96``) and is
       missed above it. With ``DC_SCALED`` set, the wait of the first
       burst's search for its gain log lowers that limit by
       ``ceil((K + 2) / 4)`` for a log of ``K`` steps, to 90 for a full
       log (interface specification, section 3.4).
   * - Rules of the gain log without a case
     - A timeout against a kept search, the DC estimate and log wait of a
       restarted search, a step of 0 dB and the ageing of the entry pushed
       out of the log are stated as the design follows them (interface
       specification, sections 3.3, 7.1 and 7.3), but no case exercises
       them.
   * - One kept detection
     - A detection that arrives while a stronger one is kept is dropped,
       and its burst is lost (``limit_kept_drop``).
   * - Tones near a burst's level
     - A continuous tone within about 8 dB of a burst saturates its FFT bin
       and raises ``FFT_SAT`` and ``ERROR``, although the decoded LLRs stay
       as good as the float model's (``limit_tone_fft_sat``).
   * - Zone charge next to the DC bin
     - At ``eps_int = -72`` about 8 % of bursts at 10 dB are decided as
       -71, in the design and in the float model alike (91.5 % both),
       because the only training bin that the zone charge would see falls
       on FFT bin 0, which the charge replaces by its smaller neighbour.
       At +71 the residual DC costs 2.5 points against a known DC
       (``make test-stats-ifodc-long``).
   * - Clipping antenna after a late gain step
     - A gain step after the training symbol leaves no sample at the final
       gain to judge, so an antenna that clips at that gain stays in the
       burst mask.
   * - Abort of a running search
     - On ``abort_i`` the fine engine drops a pending capture request
       without a transfer, an exception to the valid/ready rule that the
       capture buffer tolerates because its ports are slot-scheduled.
   * - Dead listen antenna inside the AGC dead band
     - A listen antenna is declared dead only while the gain is at
       ``MAX_GAIN`` (interface specification, section 7). When the AGC
       error of the dead lane stays within ``DEADBAND``, for example at
       ``TARGET`` 30 and ``DEADBAND`` 15, the gain never steps, no fault is
       raised, no failover happens and the job times out
       (``listen_dead_in_deadband``).
   * - A listen antenna that goes dead after PREROLL
     - The zeros of a dead listen antenna less the lane's DC estimate are a
       constant, which the listen detector correlates perfectly (a metric
       of full scale). The fine search can then pass at a wrong timing on
       the other antennas, and the design and the float model
       both accept such a job, which ``stress-20`` shows (791 and 512
       samples early). The interface specification (section 7.5) declares
       the antenna dead only at ``MAX_GAIN`` after settling, and does not
       say what happens when it goes dead after PREROLL while the gain is
       elsewhere.
   * - Loop gains with repeated lost symbols
     - The loop holds its rates after a gap, and periodic patterns of one
       in two, two in three, one in three and one in 13 measured symbols
       stay bounded, but repeated runs of several measured and several
       lost symbols diverge for most gain pairs, the reset pair (1, 2)
       included at four measured and eight lost (architecture
       specification, section 9.13.3). Such a stream already loses most of
       its symbols to capture overrun.
   * - Running phase in flat channels
     - The running phase adds the noise of a few pilots to every data
       subcarrier. In the flat channel of ``dc_carry_over`` (64QAM, 30 dB,
       two symbols) the design reached -32.03 dB at the reset settings and
       -32.57 dB with ``RUN_LEAK`` 0, in one probe run. The float model of
       the current estimator has the same loss. ``RUN_LEAK`` 0 removes it
       where the channel and the sampling clock allow, and costs more than
       10 dB at a 13 ppm sampling offset in multipath.
   * - Sampling offset and the fractional estimates
     - Because the training symbol carries 16 times more power on its
       negative subcarriers, a sampling offset biases both fractional
       estimates by about 0.0002 subcarrier spacings per ppm (``make
       test-evm-stats``, float offset error). The running phase and the
       loop remove the resulting common phase, but not the interference
       it leaves.
   * - Clip flag of the listen correlation
     - The listen detector sees the current listen sample after DC
       removal, so it also counts as clipped a sample within the DC
       estimate of full scale. The cyclic-prefix estimate is then left out
       of ``EPS_APPLIED`` for a burst whose listen antenna came close to
       clipping without clipping.
   * - Loop steps after a burst's last symbol
     - The loop prepares the terms of the next update for six cycles after
       it sends the updates of a symbol. After a burst's last symbol the
       back-end clock can stop inside those steps, which then finish when
       the clock starts again. The next burst restarts the loop at its
       first data symbol, so no value of the old burst reaches it, which
       is shown by reasoning only.
   * - Overflow of the gain log
     - A burst's gain log can overflow only for a detection kept behind a
       failed search that ended with an empty search mask. With one such
       search this needs ``LATENCY`` and ``SETTLE`` of 0, ``HOLDOFF`` of at
       most 27 and the failed detection at most 28 samples before the kept
       burst's T0 (interface specification, section 7.3). The case
       ``gain_log_overflow`` reaches it. The model of the log limit is also
       checked by the model's self-test.
   * - Small gain steps and strong bursts
     - ``make level-sweep`` covers ``MAX_STEP`` 4, 6 and 8. In a probe
       outside the make targets, ``MAX_STEP`` 1 failed at 40 and 45 dB
       above the listening level (antenna exclusion and once the integer
       offset), because with 1 dB steps the AGC is still far from the
       burst's gain when it arrives and the antennas clip. ``MAX_STEP`` 2
       and 3 passed there. The register file accepts every value.
