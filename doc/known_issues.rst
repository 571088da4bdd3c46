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
figures are from ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``test:case-dc_step_in_training``, ``test:case-dc_step_gap_training``
     - The whole burst is within 0.1 dB of the float model, which removes
       the DC estimates of the interface rule (interface specification,
       section 7) as the design does, but the data subcarriers within
       eight bins of the DC bin are 0.6 and 0.7 dB worse than it. The
       float model given the estimate of the bit-true sequencer model
       reaches the same near-DC EVM to 0.01 dB, so the excess does not
       come from the estimate, and its cause is not established. The
       rule's own loss against the exact DC, 1.0 dB there, is printed by
       the case and stated in the interface specification.
   * - ``test:case-dc_fixed_step_two``
     - A DC that does not scale with the gain, two gain steps and
       ``DC_SCALED`` clear. The whole burst is within 0.1 dB of the float
       model, and the subcarriers near DC are 0.5 dB worse than it. Of the
       4.4 dB against the exact DC, 3.9 dB is the rule's own loss.
   * - ``test:case-level_step4_20``, ``test:case-level_step4_55``,
       ``test:case-level_step4_80``, ``test:case-level_step6_25``,
       ``test:case-level_step6_27_late``, ``test:case-dc_fixed_step``,
       ``test:case-dc_step_late_training``
     - Several gain steps fall inside the training symbol, and only the
       last one is compensated (interface specification, section 7). The
       training symbol is then distorted by the earlier steps. With
       ``MAX_STEP = 4`` the EVM is 4.7 dB worse than the float model at
       20 dB above the listening level and 10.4 dB worse at 55 dB, and at
       80 dB (three steps) the integer offset is 6 instead of 0. With
       ``MAX_STEP = 6`` it is 5.6 dB worse at 25 dB and 9.2 dB worse at
       27 dB. The DC cases are 11 dB worse with three steps, and with four
       the integer offset is wrong. The interface specification requires
       ``MAX_STEP`` of 8 or more, at which no burst of the level sweep
       takes more than one step there.
   * - ``test:case-clip_step_late``
     - The last of five gain steps has ``STEP_INDEX`` 22 samples before
       T0, and antenna 2 leaves the burst mask by its clip rate as
       required, but the BER is 1.5e-3 against 1e-3 (5 errors in 3,300
       bits). Four steps fall inside the training symbol and only the last
       one is compensated.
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
   * - ``test:case-limit_strong_neighbour``
     - The 256QAM burst at the end of the case decodes with a bit error
       rate of 1.2e-3 against a bound of 1e-3, at -32.21 dB of EVM against
       -32.19 dB for the float model, whose own symbols give 1.3e-3. The
       burst at the listening level right after one 30 dB stronger takes
       four gain steps inside its training symbol and decodes at -8.6 dB
       (interface specification, section 7).
   * - ``test:case-dc_step_after_ramp``
     - The whole bursts are within 0.3 dB of the float model, but on the
       burst after the ramp the data subcarriers within eight bins of DC
       are 0.51 dB worse than it (-28.81 dB against -29.32 dB), as in the
       other cases of the loss next to the DC bin (section 3).
   * - ``test:case-limit_kept_chain``
     - A burst kept behind a false alarm that was itself searched after an
       earlier one gets its first LLR 1,019 cycles past 15,360, beyond the
       900 cycles that the interface specification (section 3.4) gives for
       one false alarm.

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
     - ``make power`` ran as one command on the released RTL and took 101
       minutes. The listen dynamic power is 13.1 % of the receive power,
       within the target of 15 %, but the run fails its own unit check:
       front-end lanes 1 to 3 take no clock edge and no register power in
       LISTEN, yet their combinational gates draw 0.03 mW because the
       input samples of every antenna change at each strobe. Gating the
       lane inputs with the lane's enable would remove it. The power
       analysis takes about 46 minutes of one processor per mode.
   * - Top-level clock tree
     - Every unit was laid out and met timing at both corners on the
       released RTL (``make pnr``), with its ports timed against a virtual
       clock that follows the unit's own clock tree. The top-level clock
       tree must reach neighbouring units with the same latency, which no
       top-level layout has yet shown.
   * - Long job streams
     - ``make test-streams-long`` on the released RTL passes 38 of 40
       streams, with no fault of count, order, status or hang.
       ``stream-17`` loses +0.48 dB against the float model on a 20-symbol
       256QAM job at 32.6 dB without fault, from the design's timing
       tracking, whose phase slope departs from the float loop's in
       symbols 9 to 17. ``stream-29`` loses +1.22 dB on the one symbol
       after 15 lost ones, because the design's loop keeps its state across
       lost symbols and the float loop does not. The EVM target is
       therefore missed on one target job.
   * - 256QAM in multipath
     - In the four-antenna multipath model at 30 dB SNR the float model
       itself reaches only -33 to -3 dB of EVM (median about -14 dB over
       100 bursts), mostly from a fractional-offset error of about 0.014
       subcarrier spacings rms that the tracking loop does not remove
       within six symbols. The design follows the float model there
       (``make test-evm-stats-long``), so the implementation loss is met,
       but 256QAM bursts in such channels are not decoded.

3 Weaknesses found by reasoning and probes
==========================================

The weaknesses below were found by reading the design or by probes. None
has a failing test.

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
   * - Loss next to the DC bin
     - In cases without a near-DC check the design is 0.3 to 1.2 dB worse
       than the float model on the data subcarriers within eight bins of
       the DC bin (``dc_static``, ``dc_carry_over``, ``evm_256qam_30db``),
       and within 0.1 dB over the whole burst. The float model uses the
       design's own DC rule. The cause is not established.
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
     - The AGC is frozen from the listen candidate, so no step reaches the
       antenna later than ``T0 + LATENCY + 1``. No case produces such a
       step, so this is shown by reasoning only.
   * - Back-to-back bursts with a long listen hold-off
     - A one-symbol burst costs the FFT three blocks for two symbol periods
       on the air, so the next burst's training read waits about 2,070
       cycles and every cycle of hold-off counts twice. The bound holds at
       ``HOLDOFF = 96`` (15,359 cycles in ``pair_n1_holdoff96``) and is
       missed above it.
   * - Contrast test with a small search window
     - No burst passes when ``CONTRAST / 4`` reaches ``SEARCH_WIN``. The
       design does not refuse the combination with ``BAD_JOB``. Windows of
       2 and 4 are measured by the ``limit_contrast_*`` cases.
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
