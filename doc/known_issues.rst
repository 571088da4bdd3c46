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
     - Every unit of the top level is placed and routed at both corners
       (``make -j2 pnr-all``), the fine timing engine whole at 409,904
       cells. The full design is not, so its timing figure is a synthesis
       estimate before layout. The ports of a unit are timed against
       neighbouring registers on a clock tree like the unit's own, which the
       top-level tree has yet to provide. The conditioning was laid out with
       its default parameters, as the reader's instance; the eight-pass
       search instance was not laid out on its own. The routed netlist of
       every unit but the demapper is proved equal to its RTL (``make
       equivalence``). The demapper's check ended without an answer within
       its 30-minute budget, so its routed netlist is not proved.
   * - Clocking in LISTEN
     - The three front-end lanes other than the listen lane take the edges
       of the shared front-end clock gate in LISTEN (0.11 mW, their data
       hold still), against section 8 of the architecture. ``make power``
       fails its unit check on this, although the power ratio is met.
   * - Power run
     - The power figures of section 8 of the architecture come from the
       steps of ``make power`` run one by one on the same netlist. The
       receive dump then covered cycles 23,000 to 41,775 and was cut to its
       window, and in the listen dump the five pins of one input register
       were left to the power tool's defaults. ``make power`` has not yet
       run as one command.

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
   * - Back-to-back bursts with a long listen hold-off
     - A one-symbol burst costs the FFT three blocks for two symbol periods
       on the air, so the next burst's training read waits about 2,070
       cycles and every cycle of hold-off counts twice. By the schedule the
       pair misses 15,360 cycles from ``HOLDOFF`` of about 97 with no gap
       between the bursts. The pairs are measured at the reset value of 32
       only (interface specification, section 3.4).
   * - Detection kept behind a false alarm
     - A weaker detection that arrives during the search of a stronger false
       alarm (for example a tone that the contrast test rejects only after a
       full search) is searched only after that search fails. Its first LLR
       can come about 900 cycles past the bound when the two are less than
       about 310 samples apart.
   * - Contrast test with a small search window
     - The contrast sums include the winner, so no burst passes when
       ``CONTRAST / 4`` reaches ``SEARCH_WIN``, and windows below 8 pass only
       bursts whose other candidates are weak. Firmware must clear
       ``CONTRAST`` for such windows. The design does not refuse the
       combination with ``BAD_JOB``.
   * - Zone charge next to the DC bin
     - At shifts of +-71 and +-72 the only training bin that the zone charge
       would see falls on FFT bin 0, which the charge replaces by its
       smaller neighbour, so the decision between those two shifts rests on
       the ratio metric alone. Residual DC also enters ``Lambda`` through
       bin 0 for offsets 71, 441, -72 and -440. The integer-offset
       statistics draw random offsets and do not measure these four.
   * - EVM of job streams against the float model
     - The job streams check every LLR against the bit-true model but not
       the EVM against the float model. With such a check added by hand,
       job 18 of ``stream-1`` (a clipping antenna, ``eps_int = -448``) is
       0.65 dB worse than float and a few jobs without a fault are 0.33 to
       0.46 dB worse. The cause is not found.
   * - DC of the previous burst after a gain step inside it
     - A burst with no clean DC estimate of its own takes the previous
       burst's, unless a gain step came between. When the step fell inside
       the previous burst's training symbol the estimate belongs to the old
       gain, and the alternative, the live estimate, averages the new
       burst's own cyclic prefix.
   * - Strong burst while the AGC is still stepping
     - A burst far above the listening level clips on every antenna during
       the first part of its training symbol while the AGC pulls the gain
       down (about 38 dB above at the reset settings, about 24 dB with
       ``MAX_STEP = 4``). Every antenna then exceeds ``SAT_LIMIT`` and the
       burst ends as ``ALL_EXCLUDED``. Clips before a recorded gain step are
       not told apart from clips of a saturated antenna.
   * - Fine engine and lost samples
     - The fine engine uses a response flagged lost as it is. A search can
       only meet overwritten samples when it starts more than about 3,000
       sample periods late, which the sequencer never does.
   * - Abort of a running search
     - On ``abort_i`` the fine engine drops a pending capture request
       without a transfer, an exception to the valid/ready rule that the
       capture buffer tolerates because its ports are slot-scheduled.
