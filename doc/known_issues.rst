.. ============================================================================
.. known_issues.rst : open faults, failing tests and unmet targets
.. ============================================================================

==========================
Pecan-RX known issues
==========================

1 Failing tests
===============

The tests below fail on the current design and stay in the suite. Each
entry ends with one ``fails: <check>`` for every check that is expected to
fail, naming a ``FAIL`` line of the test's checker by its label before the
colon, a failed testbench check of the simulator log by ``testbench`` and
the start of its message, or a verdict of the EVM statistics by its group
and the start of its criterion. ``make test`` and ``make coverage`` accept
a listed test only when its simulation ran to its end without an assertion
and it failed on named checks alone, and fail on any other failure. The
figures are from ``make test`` on the current RTL with the current
reference model. Those of the stress streams and of the long EVM
statistics come from ``make test-stress-long`` and ``make
test-evm-stats-long`` on the current RTL. The float-model analyses in
those entries were made on the first RTL of release 1.1, which gave the
same figures in both targets.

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

       ``fails: ber job 0``
   * - ``test:case-dc_ramp2_scaled``, ``test:case-dc_ramp6_scaled``
     - An upward ramp of gain steps after a tone that pulls the gain down,
       with two and six steps inside the training symbol. The tone brings
       listen detections whose searches fail, and each rejection discards
       estimates and restarts the estimators where its air time ends
       (interface specification, section 7.6.2). The float model's listen
       detector takes no new candidate in a run above the threshold, where
       the design's does (section 3), so the two see different failed
       searches and subtract different estimates. Within eight bins of DC
       the design reaches -23.27 dB against -31.41 dB for the float model
       in ``dc_ramp2_scaled`` (bit error rate 1.04e-3 against 1e-3, and the
       whole burst 0.60 dB behind), and -19.38 against -20.04 dB in
       ``dc_ramp6_scaled`` (1.87e-3). Fed the design's detections, the float
       model takes the design's estimate and reaches its EVM. The errors of
       ``dc_ramp6_scaled`` also come from the rule, whose estimates carry
       the DC of six gain periods (12.9 dB of loss within eight bins of DC
       against the exact DC in the float model).

       ``fails: ber job 1``, ``fails: evm job 1 vs float``
       (``dc_ramp2_scaled``), ``fails: evm_dc job 1``
   * - ``test:case-dc_first_preroll_own_prefix``
     - The first burst after reset takes the estimate of the first 64
       samples of its PREROLL, as the float model does (``SYNC_POWERx`` fit
       the model's estimate within 0.3 LSB on every antenna), and within
       eight bins of DC it is within 0.19 dB of the float model (-40.33
       against -40.52 dB). Over the whole burst, at about 42 dB SNR, the
       design reaches -42.96 dB against -43.31 dB for the float model, 0.35
       dB against the 0.3 dB that the case allows. The EVM target of the
       requirements is set at 30 dB SNR, and this case runs far above it,
       where the word widths of the receive side show.

       ``fails: evm job 0 vs float``
   * - ``test:case-dc_attack_fixed``
     - With ``DC_SCALED`` clear, the estimate taken at the listening gain
       keeps noise of about 16 LSB per component, which is subtracted at
       full size after the attack step of 32 dB. The bit error rate is
       5.48e-3 against 1e-3, and the design equals the float model that
       follows the rule (-11.75 against -11.74 dB within eight bins of DC,
       -26.90 dB over the burst). With the exact DC the float model
       reaches -33.19 and -32.03 dB. The loss is the DC rule's own
       (interface specification, section 7.6).

       ``fails: ber job 0``
   * - ``test:case-limit_kept_chain``
     - A burst kept behind a false alarm that was itself searched after an
       earlier one gets its first LLR 1,019 cycles past 15,360. Such a
       burst waits up to one search, 3,560 cycles, from its own detection,
       and its first LLR can come by about 16,600 cycles (interface
       specification, section 3.4). The case checks the bound of the
       requirements.

       ``fails: latency job 0``
   * - ``test:case-latency_chain_four``
     - In ``make case-latency_chain_four`` on the current RTL, three
       one-symbol bursts one cyclic prefix apart (``IFO_RANGE = 16``,
       ``HOLDOFF = 32``) leave the fourth one-symbol burst its first LLR
       15,916 cycles after its T0, against 15,360. Each of the three sends
       a flush block, which costs the next burst 1,044 cycles, because a
       wait for a burst 256 samples behind would put its own first LLR at
       about 15,860 cycles. No order of whole FFT blocks meets the bound
       for this run (interface specification, section 3.4). Every other
       burst of the case meets it.

       ``fails: latency job 3``
       ``fails: latency job 8``
   * - ``test:case-alarm_in_wait_n1``, ``test:case-alarm_in_wait_n2``
     - The first burst's reader waits for the decoy's search, because a
       running search may bring the next burst, and the flush block starts
       only when that search fails. The second burst is then read about
       500 cycles late, and the third burst's first LLR comes 15,466 cycles
       after its T0 in both cases, against the 15,360 of the requirements.
       The delay table of the interface specification (section 3.4), with
       the wait ``F`` for the failed search, gives about 15,471 cycles.
       Every other burst meets the bound.

       ``fails: latency job 2``
   * - ``test:case-dc_late_prefix_m1467``, ``test:case-dc_late_prefix_m015``,
       ``test:case-dc_late_prefix_p1444``
     - Late jobs that take the model's 16-sample estimate by rule 2
       (``SYNC_POWERx`` equal to the model's) and decode without bit error.
       At about 45 dB SNR the design is 0.32 and 0.30 dB behind the float
       model over the burst in the first two (-44.45 against -44.77 dB and
       -44.69 against -44.99 dB), and 1.03 dB within eight bins of DC in
       the third (-43.75 against -44.78 dB, 16 values), against 0.3 dB
       allowed. The EVM target of the requirements is set at 30 dB SNR, and
       these cases run far above it, where the word widths of the receive
       side show.

       ``fails: evm job 0 vs float`` (``dc_late_prefix_m1467``,
       ``dc_late_prefix_m015``), ``fails: evm_dc job 0``
       (``dc_late_prefix_p1444``)
   * - ``test:case-dc_late_from1300_p6381``
     - A first job after reset pushed late, PREROLL from T0 - 1300, at an
       offset of 63.81 spacings. The burst takes the 16-sample estimate by
       rule 2 and decodes without bit error, but within eight bins of DC it
       is 12.47 dB worse than the other data subcarriers (-33.28 against
       -45.75 dB at about 42 dB SNR), against 10 dB allowed. The design is
       within 0.3 dB of the float model there, so the loss is the noise of
       the short estimate, which the rule takes because no longer estimate
       free of the burst exists (interface specification, section 7.6.1).

       ``fails: dc_band job 0``
   * - ``test:case-probe_late_dc_ifo70``, ``test:case-probe_late_dc_eps100``
     - Late jobs at offsets of 69.55 and -99.77 spacings whose 64-sample
       estimate ends before the cyclic prefix and is taken by rule 2. Both
       are received with the right integer offset and within 0.12 dB of
       the float model over the burst. Within eight bins of DC, at 40 dB
       SNR with a fixed DC of up to 200 LSB, the design is 1.16 and 0.88
       dB behind the float model (-42.46 against -43.62 dB and -37.05
       against -37.93 dB, 48 values), against 0.3 dB allowed, with the
       same estimate. The RTL of the previous landing gives the same
       figures.

       ``fails: evm_dc job 0``
   * - ``test:case-dc_late_rule2``
     - The stimulus of ``probe_late_dc_eps100`` at 30 dB SNR. The burst
       takes the model's estimate by rule 2 (``SYNC_POWERx`` equal to the
       model's) and is within 0.06 dB of the float model over the burst,
       but 0.48 dB behind it within eight bins of DC (-27.83 against
       -28.31 dB, 48 values), against 0.3 dB allowed. Four other seeds of
       the same stimulus, run outside the suite, gave +0.27, +0.27, -0.20
       and +0.40 dB, so the receive side is a few tenths of a dB behind the
       float model next to DC with the same estimate, more at higher SNR
       (``probe_late_dc_ifo70``). ``dc_late_rule2_pick`` runs the same
       stimulus without this comparison and passes.

       ``fails: evm_dc job 0``
   * - ``test:case-probe_first_burst_gain_climb``
     - The first job after reset with the reset AGC, where the raw samples
       read zero at gain 64, so the loop climbs to 127 in PREROLL. The
       listen detector fires 966 samples before the burst's T0 and the fine
       search passes at a timing error of -944 with ``METRIC_PEAK`` 0xFFFF,
       as the bit-true fine engine does. The packet leaves with an integer
       offset of 6 against 1 and a bit error rate of 0.50, where the float
       model receives the burst. The same happened in 7 of 30 seeds of a
       probe of strong bursts. The packet carries wrong data.

       ``fails: sync job 0 timing_index``, ``fails: sync job 0 eps_int``,
       ``fails: sync job 0 eps_frac``, ``fails: sync job 0 total offset``,
       ``fails: ber job 0``, ``fails: evm job 0 vs float``
   * - ``test:case-gain_log_overflow_data``
     - Every gain step restarts the DC estimators, so while the gain climbs
       the listen metric can be shaped to the overflow of the gain log only
       by clipped samples inside the kept burst's own training symbol. The
       listen antenna's channel estimate carries those samples and the
       combiner still uses it, and the burst's second data symbol has 1
       error in 1,650 bits against a bound of 0.

       ``fails: ber job 0``
   * - ``test:evm_stats_long``
     - One burst of 400 is 0.31 dB worse in the design than in the float
       model (``evm_stats_s10`` job 1, 256QAM, 30 dB, six symbols, 18 ppm:
       -30.70 against -31.01 dB), against a bound of 0.3 dB. The design's
       listen peak lies three samples before the float model's, where the
       float metric is 8 x 10^-6 higher. The applied fraction follows the
       correlation at the peak, so the fractions differ (-19,953 against
       -19,874). Given the design's fraction, the float model is within
       0.04 dB of the design. Every other criterion of the run passes. The
       run is outside ``make test``.

       ``fails: 256QAM 30 dB NSYM 6: design against float``
   * - ``test:stress-12``
     - A stress stream of ``make test-stress-long``, which runs outside
       ``make test``. Job 3, a two-symbol 64QAM burst and the first job
       after a reset, makes 24 errors in 9,900 bits (2.42e-3) against a
       bound of 2e-3, every one on FFT bins -15 to +14 about the DC bin,
       with timing, integer offset and mask exact. Its PREROLL begins while
       the previous burst is still on the air, and the float model with
       the DC rule of release 1.1 makes 19 errors (1.92e-3, just within the
       bound) and none with the true DC. The loss is the DC rule's own, and
       the design is 0.12 dB behind the float model (-24.15 against
       -24.27 dB in symbol 1).

       ``fails: ber job 3 (burst, decode)``
   * - ``test:stress-16``
     - A stress stream of ``make test-stress-long``, which runs outside
       ``make test``. Job 20, a one-symbol 256QAM burst without fault and
       with no symbol lost, makes 30 errors in 6,600 bits (4.55e-3) against
       a bound of 2e-3 on the current RTL. On the first RTL of release 1.1
       it made 18 errors on bins -14 to 0, the same as the float model with
       that DC rule (the estimate of the previous burst, -27.42 dB against
       the design's -27.40 dB), and none with the true DC (-35.81 dB). The
       current figure has not been compared with the float model.

       ``fails: ber job 20 (burst, lossy)``
   * - ``test:stress-14``
     - A stress stream of ``make test-stress-long``, which runs outside
       ``make test``. Job 17, a three-symbol 256QAM burst, ``lossy``
       because it follows the stall of job 15, with no symbol lost, makes
       43 errors in 19,800 bits (2.17e-3) against a bound of 2e-3, every
       one on FFT bins -5 to +2 about the receiver's DC bin. It is the
       first job after the reset at sample 217,978, which cut off job 16,
       so burst 16 stays on the air until sample 224,046 and its antenna 3
       stays saturated until 224,109. Job 17's PREROLL begins at 222,441,
       inside burst 16. The listen detector fires on the end of burst 16
       (T0 224,045), and that search fails. Its rejection discards every
       estimate after its own pick, the 64-sample mark at 222,505, so job
       17's burst (T0 225,615) takes that 64-sample estimate of burst 16
       by rule 1. The design takes the same estimate as the float model.
       The block searches on antennas 0 to 2, because antenna 3 was still
       saturated in the last PREROLL block (interface specification,
       section 3.6), while the float model's search mask judges the 64
       samples before the search and keeps antenna 3. With the burst mask
       of the design, 0x7, the float model with the DC rule makes 41 errors
       (2.07e-3) at -27.77 dB against the design's -27.74 dB, and none with
       the true DC (-35.97 dB). The loss is the DC rule's own.

       ``fails: ber job 17 (burst, lossy)``
   * - ``test:stress-26``
     - A stress stream of ``make test-stress-long``, which runs outside
       ``make test``. Jobs 19 and 20, two-symbol 16QAM bursts without
       fault, make 96 errors (1.45e-2) and 44 errors (6.67e-3) in 6,600
       bits against a bound of 2e-3, on bins -16 to +21 and -8 to +16 about
       the receiver's DC bin, with timing, integer offset and mask exact.
       They are the first jobs after the reset at sample 114,651, which cut
       off job 18, so its 20-symbol burst stays on the air until sample
       144,254. Job 19's PREROLL begins at 142,856, inside that burst. The
       listen detector fires on the end of burst 18 (T0 144,253) and on the
       end of burst 19 (T0 148,407), and both searches fail. Each rejection
       discards the estimates taken after the 64-sample mark at 142,920,
       so both bursts take that 64-sample estimate of burst 18 by rule 1.
       The design takes the same estimate as the float model. The float
       model with the DC rule makes 96 errors at -10.17 dB for job 19
       (design -10.24 dB) and 34 errors (5.15e-3) at -17.62 dB for job 20
       (design -17.58 dB), and none with the true DC (-28.75 and
       -29.22 dB). The loss is the DC rule's own.

       ``fails: ber job 19 (burst, decode)``, ``fails: ber job 20 (burst,
       decode)``
   * - ``test:stream-10``, ``test:stream-13``, ``test:stream-21``
     - Job streams of ``make test-streams-long``, which runs outside ``make
       test``. In each, a detection about 1,560 samples before a one-symbol
       256QAM burst's T0 fails its search, and the air time that it
       implies ends inside that burst, where the estimators restart
       (interface specification, section 7.6.2). The restart moves the
       listen antenna's DC estimate under the burst's own detection, which
       the float model's listen detector does not follow, and the design
       is 1.96, 0.33 and 0.46 dB behind the float model (stream 10 job 3,
       -35.87 against -37.83 dB; stream 13 job 20; stream 21 job 15)
       against 0.3 dB allowed, at about 34 dB SNR. The bursts decode, and
       every other job of the 40 streams is within the bound (section 3,
       ``Restart at the end of a rejection's period``).

       ``fails: evm float job 3`` (``stream-10``), ``fails: evm float job
       20`` (``stream-13``), ``fails: evm float job 15`` (``stream-21``)
   * - ``test:stress-20``
     - A stress stream of ``make test-stress-long``, which runs outside
       ``make test``. In job 2, a one-symbol 64QAM burst, listen antenna 0
       goes dead (exact zeros) after PREROLL has begun, and the testbench
       expects no LLR. The zeros less the lane's DC estimate are a
       constant, which correlates perfectly, so the listen detector fires
       with metric 65535, the fine search passes 791 samples early with
       mask 0xE and an integer offset of 270 against 265, and a closed
       packet of 4,950 LLRs is delivered. The float model with the same DC
       rule accepts the job too, at the same timing, integer offset and
       mask. The interface specification (section 7.5) does not state the
       outcome for a listen antenna that goes dead after PREROLL, and the
       verification specification (section 6.12) starts every fault 64
       samples before PREROLL, which this draw does not.

       ``fails: testbench STRESS: job 2 (burst) should end without LLRs, seen
       decode``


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
     - The listen dynamic power is 16.6 % of the 256QAM receive power
       (16.64 %, 7.77 against 46.70 mW, ``make power`` on the current RTL),
       against a target of at most 15 %. The first RTL of release 1.1 gave
       17.2 %, and the RTL before the present DC rules 16.62 %.
       The sequencer draws 3.69 mW of it in LISTEN, almost all in the
       registers of its DC history (8,081), which are clocked in every
       mode. Every unit active in LISTEN belongs to the LISTEN set, so the
       run fails on the ratio alone. A clock gate in front of the DC
       history, enabled only on the cycles that write it, is the remedy.
       It has not been built.
   * - No known data corruption
     - The requirements allow a release no known data corruption. These
       packets can still leave with wrong data: a burst whose listen
       antenna went dead after PREROLL (``stress-20``), the first burst
       after reset on samples that read zero
       (``probe_first_burst_gain_climb``), and, in the float model of ``make
       clip-scan``, one flat burst in 7,255 received searches after a gain
       step, received on two antennas with one saturated, whose integer
       offset is wrong on samples not limited to 12 bits as well
       (architecture specification, section 9.5.5). An estimate kept with
       ``DC_SCALED`` set from before a listen-antenna fault restore of more
       than 31 dB is scaled by the saturated sum of the logged steps, so its
       DC can be wrong by up to 31 dB (section 3). Section 1 gives each
       failing test.
   * - Full scale at gain word 0
     - A burst at 12-bit full scale at gain word 0 takes its last attack
       step 59 to 75 samples into its training symbol and is rejected by
       the third saturation test, so the README's strong-burst target (up
       to full scale at the final gain) is not met at that level (``make
       case-level_reset_fs``, ``case-level_step4_fs``). Up to 85 dB above
       the listening level the bursts are decoded.
   * - Top-level layout
     - The block has no top-level layout. ``make sta-top`` times the routed
       units together with a top-level clock tree that balances the units'
       own trees and with top-level wires that have no parasitics
       (architecture specification, section 10.3). A top-level layout must
       reach that balance at both corners, with each of the five clock
       gates placed ahead of its units by their own tree latency as the
       timing assumes, and its reset wiring must stay within the 40 % of
       the period that the units leave it. The worst hold slack of the
       block timing, +4.1 ps at the fast corner, lies on an RFIC input
       into the top level's own registers, which get no hold repair until
       the top level is laid out.

3 Weaknesses found by reasoning and probes
==========================================

The weaknesses below were found by reading the design, by probes or by the
long runs. Several of them have failing tests in section 1, named in their
entries.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Effect
   * - Clipped prefix followed by a gain step up
     - A clipped pair weighs on the listen metric by the product of its
       magnitudes. When the gain steps up between a clipped delayed sample
       and its partner, the scaled delayed sample can saturate again and
       outweigh its partner, and such pairs hold the metric below that of
       the matched pairs. In a probe of the capture unit test with 48
       clipped prefix samples and a step of +8 dB between them and their
       partners, the listen peak lay 23 samples after T0. The AGC steps
       down after a clipped block, so the test keeps the clipped prefix
       under two steps down, where the peak lies on T0.
   * - DC estimate after a short PREROLL
     - A job whose PREROLL lasts a few samples leaves the listen antenna's
       DC estimate the mean of those samples until a gain step. Its error
       is common to both samples of every listen pair, and once the
       detector holds 256 written pairs noise can cross ``THRESH``
       (interface specification, section 3.3). In ``make
       case-limit_late_job_history`` four of eight noise-only jobs with a
       one-cycle PREROLL ended with one to three false alarms each.
   * - DC of the first burst after PREROLL
     - The first burst after reset whose latest restart lies less than 272
       samples before its ``T0 - 1343`` takes a short estimate of 8 to 64
       samples (interface specification, section 7.6.1). It holds none of
       the burst's samples but keeps more noise than an estimate of 272
       samples, and the noise falls on the data subcarriers next to the
       sampler's DC. In ``make case-dc_late_from1300_p6381`` the 16-sample
       estimate leaves the band within eight bins of DC 12.5 dB worse than
       the rest of the burst at about 42 dB SNR, as in the float model
       (section 1). In ``make case-dc_settle_snapshot`` the 64-sample
       estimate leaves -30.29 dB within eight bins of DC against -33.41 dB
       for the float model with the exact DC.
   * - Eight kept DC estimates
     - The estimate of rule 1 is lost when eight estimates are taken
       between a burst's ``T0 - 1343`` and the start of its search, which
       needs five restarts 272 samples or more apart in the burst's span
       for a search that starts by ``T0 + 769`` (interface specification,
       section 7.6.2). The burst then takes the estimate of rule 2 or, with
       none, ends as a false alarm. This is shown by reasoning only.
   * - Steps since an estimate after a large restore
     - The steps since a kept estimate are the saturated sum of the logged
       steps, and a restore of the listen-antenna fault of more than 31 dB
       is logged saturated (interface specification, sections 7.1 and
       7.5). With ``DC_SCALED`` set, an estimate taken before such a climb
       and restore is scaled by up to 31 dB where the gain is unchanged.
       This was found by reasoning, and no case covers it.
   * - Setting of ``AGC_CFG.DC_SCALED``
     - The field must state whether the RFIC's DC follows its gain. A wrong
       setting leaves ``|1 - 10^(s/20)|`` of the DC after gain steps of
       ``s`` dB in total inside a burst. With the bit set for a fixed DC and
       two steps of -3 dB, about half the DC stays at the final gain, the
       FFT saturates on seven blocks and the burst reaches -13.69 dB,
       against -32.08 dB for the float model with the exact DC. The design
       is within 0.3 dB of the float model that makes the same error, also
       within eight bins of DC (``make test``,
       ``case-dc_fixed_set_scaled``).
   * - Gain step between T0 and the detection
     - The AGC freeze takes hold 15 cycles after the strobe of the listen
       candidate, so no step of the loop reaches the antenna later than
       ``T0 + LATENCY + 4``, and no restore of a listen-antenna fault later
       than ``T0 + LATENCY + 5`` (interface specification, section 7).
       ``t0_step_last`` and ``t0_restore_last`` take a step and a restore
       at exactly these samples into the burst's gain log, and
       ``t0_step_frozen`` and ``t0_restore_frozen`` show that neither is
       taken one sample later (verification specification, section 5.9).
       The cases run with the candidate at T0 and ``LATENCY`` 4. Other
       latencies and a candidate before T0 move both limits with them,
       which is shown by reasoning only.
   * - Back-to-back bursts with a long listen hold-off
     - A one-symbol burst costs the FFT three blocks for two symbol periods
       on the air unless it waits for the next burst's training symbol,
       which it does only while its own first LLR stays within the bound,
       for a next T0 up to ``2,639 - H - w`` samples after its own, with
       the hold-off and DC wait of the next burst (interface specification,
       section 3.4). Beyond that it sends a flush block and the next burst
       starts ``2,068 - 4g + 4 (H' + w' - H - w) + F`` cycles late for a
       gap of ``g`` samples, so a pair right after each other keeps the
       bound up to ``HOLDOFF = 96`` (15,359 cycles in
       ``limit_pair_n1_holdoff``) and misses it above. Jobs with
       ``HOLDOFF + BACKOFF`` above 128 are refused, because a flush block
       could then cost the training symbol.
   * - Chains of one-symbol bursts
     - The delays of one-symbol bursts that send flush blocks add up. Two
       of them in a row with gaps ``g1`` and ``g2`` of 48 to 516 samples at
       ``HOLDOFF = 32`` leave the next burst past the bound when ``g1 + g2
       < 453`` at ``IFO_RANGE = 512``, and three a cyclic prefix apart
       always do (``test:case-latency_chain_four``, section 1). In a probe
       outside the make targets on the current RTL, gaps of 100 and 100
       samples gave the third burst its first LLR 16,363 cycles after T0.
       No order of whole FFT blocks avoids this, because the one-symbol
       burst that would wait instead misses the bound itself. A run of
       one-symbol bursts right after each other at ``HOLDOFF`` above 79
       grows its delay by about 20 cycles per pair of bursts, and the
       fourth of four took 15,360 cycles at ``HOLDOFF = 90`` in a probe.
   * - Rules of the gain log without a case
     - Two parts of the rules of sections 3.3 and 7.3 of the interface
       specification have no case. The step pushed out of the log is aged
       like the steps in it, which shows at the ports only for a burst 2^31
       samples after that step, beyond any simulation, so
       ``gain_log_pushed_out`` covers only its test against the span. A
       gain step that makes the search mask of a kept detection non-empty
       in the very cycle in which the timeout would fire needs a step placed
       to the cycle against the timeout, which no case does.
   * - One kept detection
     - A detection that arrives while a stronger one is kept is dropped,
       and its burst is lost (``limit_kept_drop``). A kept detection is
       searched only after the stronger one fails, and its burst is read
       up to 3,428 cycles late behind one false alarm and up to 3,560
       cycles late in a chain, first LLR by about 16,460 and 16,600
       cycles at ``IFO_RANGE = 512`` (interface specification, section
       3.4, ``test:case-limit_kept_chain``).
   * - Wait for a false alarm's search
     - The receive side waits after a burst's last data symbol for any
       running search, a false alarm's included, and sends its flush block
       only when that search fails. The next burst is then read up to the
       wait ``F`` later (interface specification, section 3.4). By the
       schedule, at ``HOLDOFF = 40`` a noise false alarm searched across
       the wait of a one-symbol burst leaves the burst behind it about 500
       cycles late, where a flush block at once would have left it on
       time. This is shown by reasoning only.
   * - Training symbol of a burst searched late
     - The limit on ``HOLDOFF + BACKOFF`` keeps the training read within
       the capture buffer's margin for every burst searched at its own
       detection. A burst kept behind a false alarm starts its search up
       to 3,560 cycles late. When the burst before it has one data symbol,
       was itself read about 2,600 cycles or more late and sends its flush
       block during that search, the training read can start past the
       margin and the training symbol is lost (interface specification,
       sections 3.4 and 6). This is shown by reasoning only.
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
     - A gain step after the training symbol leaves every sample of the
       span before the final gain. An antenna that clipped there on more
       than 96 samples leaves the burst mask by the early test, and one
       with more than 8 clips before an overdrive boundary by the third
       test (interface specification, section 3.6). One that clips only at
       the final gain stays in it, because the rate test has no sample to
       judge. In ``make test`` (``case-clip_step_after_t0``) the last step
       reaches the antenna at T0 + 8, antenna 2 clips on 524 samples of the
       span and leaves the mask (0xB), and the burst is decoded at -31.20
       dB, equal to the float model. Its steps of 2 dB at ``TARGET`` 98,
       where ``H`` is 29 dB, leave no overdrive boundary. With the step
       after the span and no such boundary, up to 48 clipped samples keep
       an antenna where the rate test would allow 16.
   * - Abort of a running search
     - On ``abort_i`` the fine engine drops a pending capture request
       without a transfer, an exception to the valid/ready rule that the
       capture buffer tolerates because its ports are slot-scheduled. In
       ``make test`` ``unit-fine`` aborts two searches, in the first pass
       and in P2, each with a capture request not yet taken, and checks
       that the request is gone in the next cycle, that no transfer and no
       response follow and that the next search is exact.
       ``case-limit_abort_search`` aborts a search at the top level, and
       the burst is then acquired without a false alarm and decoded without
       bit error.
   * - Restart at the end of a rejection's period
     - The estimators restart where the air time of a rejected detection
       ends (interface specification, section 7.6.2). When that sample lies
       inside a later burst, the listen antenna's DC estimate changes under
       that burst's own detection. In ``make test-streams-long`` streams 10,
       13 and 21 lost 0.3 to 2.0 dB against the float model, whose listen
       detector does not follow the restart. Without the restart, bursts
       after a tone took estimates that held the tone (bit error rates up
       to 1e-2 in the ``dc_ramp`` cases), so the restart stays.
   * - First job after a reset that cut off a burst
     - After a reset the first PREROLL can begin while a burst of the
       interrupted job is still on the air. Its 8 to 64-sample estimates
       then hold that burst, and a detection on the burst's end fails and
       discards every later estimate, so the next burst takes such an
       estimate by rule 1. ``stress-14`` and ``stress-26`` lose 2.2e-3 to
       1.45e-2 of their bits next to DC in this way, as the float model
       does (section 1).
   * - Listen detector of the float model in long runs
     - The float listen detector takes no new candidate in a run of the
       metric above the threshold, where the design's takes a greater one
       (architecture specification, section 9.4.5). In the tone cases
       ``dc_ramp2_scaled`` and ``dc_ramp6_scaled`` the two then see
       different failed searches, discard different estimates and subtract
       DC estimates that differ next to DC (section 1). Fed the design's
       detections, the float model takes the design's estimate.
   * - Search mask of the float model
     - The float model judges a non-listen antenna's block power on the 64
       samples before the search, where the interface specification
       (section 3.6) judges the last block of PREROLL when the gain has not
       changed. In ``clip_after_preroll`` the model drops an antenna from
       the search mask that the design keeps, and both reach the same
       burst mask by different routes.
   * - End of the AGC freeze without a search
     - The freeze of a detection that is never searched ends by the freeze
       rule of the interface specification (section 7) as the design
       applies it. No case checks it, so this is shown by reasoning only.
   * - LLR stall of about 2^32 samples
     - A stall of the LLR stream for about 2^32 samples (47.7 s) could
       return samples of another capture period as good ones. This is
       outside any use of the block, and no test covers it.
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
       the other antennas, and the design and the float model both accept
       such a job, which ``stress-20`` shows (both 791 samples early). The
       interface specification (section 7.5) declares the antenna dead only
       at ``MAX_GAIN`` after settling, and does not say what happens when
       it goes dead after PREROLL while the gain is elsewhere.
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
       two symbols) the second burst reaches -32.03 dB at the reset
       settings and -32.57 dB with ``RUN_LEAK`` 0, and the four bursts gain
       0.24 dB on average (``make test``, ``case-dc_carry_over`` and
       ``case-track_run_leak0_flat``). The float model has the same loss.
       ``RUN_LEAK`` 0 removes it where the channel and the sampling clock
       allow, and costs 8.4 dB in ``multipath4`` at a 13 ppm sampling offset
       (``case-track_mp13_reset`` and ``case-track_mp13_run_leak0``, -31.89
       against -23.53 dB).
   * - Sampling offset and the fractional estimates
     - Because the training symbol carries 16 times more power on its
       negative subcarriers, a sampling offset biases the fractional
       estimates by about 0.0002 subcarrier spacings per ppm. In ``make
       test-evm-stats`` on the release RTL the residual of ``EPS_APPLIED``
       lies between -0.0036 and -0.0044 spacings on every burst of
       ``evm_stats_s00`` (+20 ppm). The running phase and the loop remove
       the resulting common phase, but not the interference it leaves.
   * - Clip flag of the listen correlation
     - The listen detector sees the current listen sample after DC
       removal, so it also counts as clipped a sample within the DC
       estimate of full scale. The cyclic-prefix estimate is then left out
       of ``EPS_APPLIED`` for a burst whose listen antenna came close to
       clipping without clipping. In ``make test``
       (``case-track_listen_near_clip``) one current sample of 1,981 LSB
       with a DC of -150 LSB sets the flag, and ``CP_USED`` is 0. The float
       model follows the same rule, and in that flat channel it reaches
       -30.49 dB with the prefix and without it (design -30.43 dB).
   * - Loop steps after a burst's last symbol
     - The loop prepares the terms of the next update for six cycles after
       it sends the updates of a symbol. After a burst's last symbol the
       back-end clock can stop inside those steps, which then finish when
       the clock starts again. The next burst restarts the loop at its
       first data symbol, so no value of the old burst reaches it. In
       ``make test`` (``case-latency_sweep_0``) the track clock stops two
       edges after the last loop update of each of the eight bursts, inside
       those steps, and the bit-true back end matches all 28 loop updates
       of the seven bursts that follow.
   * - Overflow of the gain log
     - A burst's gain log can overflow only for a detection kept behind a
       failed search that ended with an empty search mask. With one such
       search this needs ``LATENCY`` and ``SETTLE`` of 0, ``HOLDOFF`` of at
       most 27 and the failed detection at most 28 samples before the kept
       burst's T0 (interface specification, section 7.3). Every gain step
       restarts the DC estimators, so while the gain climbs the listen
       metric can be shaped only by clipped samples inside the kept burst's
       own training symbol. ``gain_log_overflow`` and
       ``gain_log_pushed_out`` of ``make test`` reach the overflow this way
       with the listen peaks 0.03 to 0.05 above ``THRESH`` (0.447 and
       0.527) and other samples of the window within 0.02 of it, and
       ``gain_log_overflow_data`` fails its bound (section 1). In trials
       of the stimulus with other clipped samples the integer offset of
       the burst was wrong in two of six sets on four antennas. The model
       of the log limit is also checked by the model's self-test.
   * - Strong bursts with a saturated antenna
     - With an antenna saturated, a burst is rejected when its burst mask
       holds one antenna or its own metric at the winner lies below 3/4
       (interface specification, section 3.6). Most strong multipath
       bursts with a saturated antenna are rejected this way, also where
       their offsets would have been right. With ``MAX_STEP`` 1 the AGC
       climbs slowly and a burst 40 or 45 dB above the listening level
       takes its last steps inside the training symbol, and
       ``case-level_step1_40`` and ``case-level_step1_45`` are rejected. In
       ``make clip-scan`` the rule rejects 50 flat, 15 multipath, 313 strong
       and 5,364 draw bursts that the three tests alone received, 46, 12,
       282 and 5,199 of them with the right offset (architecture
       specification, section 9.5.5).
   * - Window backoff in the float model
     - The float model removes the phase slope of ``BACKOFF`` before its
       frequency smoothing of the outer runs, and the design smooths the
       estimates as they are, with the gain that the interface
       specification (section 3.4) states for a path ``BACKOFF + d``
       samples after the window start. Up to ``BACKOFF + d`` of 24 the two
       agree within the EVM target (``make case-backoff_24_flat``). At
       ``BACKOFF`` 32 on a flat channel the design is 0.56 dB behind the
       float model (-31.81 against -32.37 dB, ``make
       case-limit_backoff_32``), which prints the figure and does not judge
       it, because the setting lies outside the stated reach.
   * - Integer offset after clipped training samples
     - An antenna stays in the burst mask with up to 8 clipped samples of
       the training symbol's FFT window and span before the overdrive
       boundary and up to 48 before the final gain (interface
       specification, section 3.6). A clipped sample brought to the final
       gain keeps about -20 dB of its energy. In the float model of ``make
       clip-scan`` the rule leaves one wrong integer offset (a flat burst on
       two antennas that is wrong on unlimited samples as well) and seven
       fractional misses of 0.050 spacings of one draw received on four
       antennas. The clipped samples also enter the channel estimate, so a
       256QAM burst kept with clips decodes worse than its level allows.
   * - Late first jobs
     - A first job after reset whose latest restart falls less than 8
       samples before its burst's cyclic prefix, or inside it, has no
       estimate free of the burst's samples, and the burst is dropped as a
       false alarm, so the job can time out (``probe_late_dc_rule3_ifo``,
       ``dc_late_from1284_p7203``, ``dc_late_from1264_m7319``). A job
       pushed in time always has one. With 8 to 63 clean samples the short
       estimate's noise falls next to DC (``DC of the first burst after
       PREROLL`` above).
   * - DC window of the AGC while the front end is stopped
     - The DC estimators run for 256 samples after a gain step. The AGC
       counts that window in strobes of the front end's clock, which is
       stopped in IDLE and WAIT outside the AGC freeze, while the DC store
       and the interface specification (section 7.6) count it in samples.
       The two differ when a job ends within ``LATENCY + 256`` samples after
       a step, and the estimators then run the rest of the window in the
       next job. The reference model has no such gating. No case shows it.
   * - Listen detector of the reference model
     - The float listen detector does not saturate the current sample and
       the delayed sample brought to the current gain to 16 bits, as the
       architecture specification (section 9.4.2) does. After a climb of
       ``s`` dB a delayed sample above about ``2048 / G(s)`` LSB reads larger
       in the model than in the design. In a trial of the overflow stimulus
       the model's metric read 0.256 where the design's read 0.438, and with
       the saturation added they agreed within 0.003 at every detection.
       Checks that use the float listen peaks or the float acquisition near
       such samples are affected.
   * - Gain-step latency in the checker's copy of a case
     - The case generator programs ``AGC_LIMITS.LATENCY`` with the case's
       ``rf_latency`` when the case sets no ``LATENCY`` of its own, but the
       copy of the configuration that it writes for the checker
       (``case.json`` in the case's build folder) holds the field's reset
       value of 4. The five cases with ``rf_latency`` 0
       (``dc_step_latency0``, ``gain_log_kept``, ``gain_log_overflow``,
       ``gain_log_overflow_data`` and ``gain_log_pushed_out``) therefore
       run the design and the testbench's RFIC model at a latency of 0,
       while the checker works at 4. The checker takes the latency from
       that copy for the float model's DC estimators, which restart
       ``LATENCY + 1`` samples before a step's ``STEP_INDEX``, for the
       bit-true DC replay of the fine-engine check, for the window in which
       the float acquisition looks for the frozen gain, and for the bound
       on the last step of a gain log, which none of the five cases checks.
       This was found by reading ``Program.config`` and ``generate`` in
       ``dv/model/gen_case.py``, ``field_values`` in
       ``dv/model/registers.py`` and the readers of the field in
       ``dv/model/check.py``, ``dc_float.py``, ``dc_select.py`` and
       ``rx_float.py``. With the checker's copy set to a latency of 0 by
       hand, the records of the five cases gave the same verdicts, and the
       only figure that moved was the float EVM of ``gain_log_kept``
       (-31.89 to -32.00 dB).
   * - ``TARGET`` of the float model
     - The float model takes ``AGC_CFG.TARGET``, and with it ``H`` of the
       third saturation test, from the case's configuration, not from a
       program that writes the register later. ``gain_log_overflow``,
       ``gain_log_overflow_data`` and ``gain_log_pushed_out`` configure 178
       and write 144, and ``restart_search_dc`` configures 68 and writes 80.
       The bit-true fine-engine check takes it from the same copy. The four
       cases pass, and whether any of their checks could tell the two
       values apart was not examined.
