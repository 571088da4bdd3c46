.. ============================================================================
.. known_issues.rst : open faults, failing tests and unmet targets
.. ============================================================================

==========================
Pecan-RX known issues
==========================

1 Failing tests
===============

The tests below fail on the current design and stay in the suite. ``make
test`` reports them as known issues and does not fail on them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``test:case-dc_carry_over``
     - Job 3 (eps = -433.8, 64QAM, flat, 30 dB, no DC in the stimulus) has
       EVM -28.1 dB against the float model's -32.7 dB and 9 bit errors,
       concentrated at the subcarriers around FFT bin 0 (f = +434). The
       subtracted DC estimate is wrong. The DC estimators are not restarted
       at PREROLL, and with T0 in the middle of the window every PREROLL
       overlaps the first 255 samples of its burst's cyclic prefix, so the
       leaky average carries burst samples into the next job's estimates
       (a 1,024-sample average of a -15 dBFS burst holds about one data
       subcarrier's amplitude). The first job after reset is clean.
   * - ``test:case-pair_n1_r512``
     - Bit errors in jobs 1 and 2 (2 and 4) from the residual DC described
       for ``dc_carry_over``, larger after a back-to-back pair because the
       second job's PREROLL lies inside the first burst. Every first-LLR
       latency is met (at most 15,109 cycles).
   * - ``test:case-pair_n2_r512``
     - As ``pair_n1_r512``: bit errors in jobs 1 to 5 (1 to 9 per job) from
       the residual DC, every first-LLR latency met.
   * - ``test:case-tags_wrap_n1``
     - One bit error each in jobs 2 (16QAM) and 6 (64QAM), at the
       subcarriers around FFT bin 0, from the residual DC described for
       ``dc_carry_over``. Every job's status, framing, LLR values against
       the equalizer and first-LLR latency (at most 14,983 cycles) pass.

2 Unmet targets and open work
=============================

The items below are targets or deliverables of the requirements not yet met
or not yet run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Layout
     - Only the job queue has been placed and routed (``make
       pnr-pcn_job_queue``). The full design and the other units have not,
       and no routed netlist has been checked for equivalence with its RTL.
       The full-design timing figure is a synthesis estimate before layout.
   * - Power target
     - Not established. ``make power`` first gave 35.1 % (listen 8.27 mW,
       receive 23.57 mW dynamic), with the SRAM macros clocked every cycle
       in LISTEN taking 5.41 mW of the listen figure. The macros are now
       clocked only in the cycles that access them, and the run that
       followed prints 11.3 % (listen 5.88 mW, receive 51.84 mW). The
       receive figure is not trusted: the macros' internal power in the
       receive window rose from 6.3 mW to 33.1 mW although nothing in the
       change should raise it, and the cause is not yet found. The target
       is therefore not claimed.
   * - Gate-level checks
     - The synthesized netlist has not run a top-level test, and reset from
       an unknown state has not been checked on it.

3 Weaknesses found by reasoning
===============================

The weaknesses below were found by reading the design. None has a failing
test yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Effect
   * - DC of a burst right after a gain step inside its training symbol
     - The post-step DC window then averages part of the burst itself, so
       the subtracted DC carries some of the signal. The AGC case with a
       step inside the training symbol passes, but its inner subcarriers
       near DC are the weakest.
   * - Fine engine and lost samples
     - The fine engine uses a response flagged lost as it is. A search can
       only meet overwritten samples when it starts more than about 3,000
       sample periods late, which the sequencer never does.
   * - Abort of a running search
     - On ``abort_i`` the fine engine drops a pending capture request
       without a transfer, an exception to the valid/ready rule that the
       capture buffer tolerates because its ports are slot-scheduled.
