.. ============================================================================
.. known_issues.rst : open faults, failing tests and unmet targets
.. ============================================================================

==========================
Pecan-RX known issues
==========================

1 Failing tests
===============

The tests below fail on the current design and stay in the suite. ``make
test`` reports them as known issues and does not fail on them. Each line
names the test and the reason as far as it is understood.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``test:case-evm_256qam_30db``
     - EVM at 30 dB SNR and 256QAM is -30.2 dB against -33.3 dB for the
       floating-point model, 3 dB worse than the 0.3 dB allowed, and the bit
       error rate is 2.1e-3. The loss has not yet been located.
   * - ``test:case-long_burst_tracking``
     - With residual carrier and sampling offset over 40 symbols the loop
       converges, but EVM is -25.5 dB against -31.5 dB for the model.
   * - ``test:case-flat_h1jm1mj``
     - A few bit errors at high SNR (6 in 6,600), likely the same loss as
       the EVM case.
   * - ``test:case-latency_p1``
     - One bit error in 3,300 at high SNR. Latency itself passes.
   * - ``test:case-latency_p265``
     - Seven bit errors in 3,300 at high SNR. Latency itself passes.
   * - ``test:case-mcs_64qam_bp``
     - One bit error in 9,900 at high SNR.

2 Unmet targets and open work
=============================

The items below are targets of the requirements not yet met or not yet
measured, and work not yet done.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Implementation loss
     - Not met, see the failing EVM cases above.

3 Weaknesses found by reasoning
===============================

The weaknesses below were found by reading the design. None has a failing
test yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Effect
   * - First LLR of a one-symbol burst
     - When a burst has one data symbol and the next burst's detection is
       pending as its reading ends, the flush is owed and the symbol leaves
       the FFT only when the next training symbol is read, about 3,650
       cycles after that burst's T0. With the next T0 more than about 2,900
       samples after the first, the first burst's first LLR comes later
       than 15,360 cycles after its T0. The case with one cyclic prefix
       between the bursts measures 15,072 cycles.
   * - Continuous-wave interferer
     - A pure tone gives M = 1 at every candidate, so a strong tone in the
       window is accepted as a burst.
   * - Antenna saturated only during a burst
     - Full-scale lanes are left out of the search by their last PREROLL
       block power. An antenna that clips only while the burst is present
       stays in the metric.
   * - Job tags repeat every eight jobs
     - A late loop update for a burst eight jobs earlier with apply index 4
       would be taken by the NCO for the newer burst of the same tag.
