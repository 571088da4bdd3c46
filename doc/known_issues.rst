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
   * - ``test:case-mixed_queue_s2``
     - Job 3 (flat channel, 30 dB, eps = -2.3) reports ``eps_int = -3``
       instead of -2, and its LLRs are wrong. The floating-point model makes
       the same choice (Lambda(-3) = 1475.1 against Lambda(-2) = 1474.9).
       Because the training bins are contiguous, neighbouring shifts of the
       integer-offset metric differ only in their four run-edge terms, which
       compare noise-only bins. The margin is therefore about 4 log2 units
       whatever the SNR. The acquisition statistics meet their target, but
       single bursts can still take a neighbouring shift.
   * - ``test:case-second_burst_n1_worst``
     - First-LLR latency is not met for back-to-back one-symbol bursts at
       the integer offset that puts the first LLR bin last (eps = 511.2):
       the second burst's first LLR leaves 16,422 cycles after its T0,
       against 15,360. The FFT needs a whole block behind a burst's last
       symbol, so either the first burst's last symbol waits for the second
       burst's search, or the second burst's training read waits for the
       first burst's flush. Two rules were tried: suppressing the flush
       while a detection is pending (first burst at 17,249 cycles for a
       400-sample gap) and always flushing (the figure above, and every
       other spacing and offset tested meets the bound). Best figure:
       16,422 cycles.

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
   * - Continuous-wave interferer
     - A pure tone gives M = 1 at every candidate, so a strong tone in the
       window is accepted as a burst.
   * - Antenna saturated only during a burst
     - Full-scale lanes are left out of the search by their last block
       power. An antenna that clips only while the burst is present stays
       in the metric.
   * - Job tags repeat every eight jobs
     - A late loop update for a burst eight jobs earlier with apply index 4
       would be taken by the NCO for the newer burst of the same tag.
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
   * - Push acceptance in the testbench
     - The APB host decides whether a job push was accepted from the
       sequencer's own queue count. A design that wrongly accepted a push
       into a full queue would be followed by the testbench and caught only
       by the case expectations of the model's checks.
   * - ``SAMPLE_COUNT`` in the register-map case
     - The read is masked to zero, so it checks only that the access
       completes without an error.
