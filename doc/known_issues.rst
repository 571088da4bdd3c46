.. ============================================================================
.. known_issues.rst : open faults, failing tests and unmet targets
.. ============================================================================

==========================
Pecan-RX known issues
==========================

1 Failing tests
===============

No test of ``make test`` fails on the current design. A test that fails
stays in the suite and is listed here with its reason as
``test:<name>``, and ``make test`` then reports it as a known issue and
does not fail on it.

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
