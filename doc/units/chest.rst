.. ============================================================================
.. chest.rst : channel estimator and tracking loop design notes
.. ============================================================================

==============================================
Pecan-RX channel estimator and tracking loop
==============================================

1 Design
========

The channel estimator (``pcn_chest``) reads each stored symbol from the
spectrum buffer and turns it into a sequence of jobs, one per subcarrier.
On the training symbol the jobs form the least-squares estimate, smooth it
and store it with its CSI. On a data symbol they send one equalizer request
per used subcarrier in LLR order, with the stored estimate for the outer
bins and an interpolated estimate for the inner region ``|f| < 72``. The
tracking loop (``pcn_track``) measures the common phase and the phase slope
on the pilots that the equalizer returns and sends one NCO update and one
slope update per data symbol.

The estimator is built from the modules below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Function
   * - ``pcn_chest``
     - Symbol start conditions, integer-offset result, slope updates,
       read issue, antenna beats, estimate memory, output queue
   * - ``pcn_chest_order``
     - Job sequence of one symbol (training runs, LLR order, anchors,
       pilots, inner region)
   * - ``pcn_chest_ls``
     - Training least squares, smoothing filter, CSI, CSI_ref
   * - ``pcn_chest_inner``
     - Point store and four-tap inner-region interpolator
   * - ``pcn_chest_rotate``
     - Table rotator, 10-bit angle, 1.15 cosine and sine
   * - ``pcn_chest_slope``
     - Queue and sum of the tracking slope updates
   * - ``pcn_chest_pkg``
     - Job, context and memory word types of the estimator
   * - ``pcn_chest_tables``
     - Generated constants (``scripts/gen_chest_tables.py``)

2 Data flow
===========

2.1 Jobs
--------

``pcn_chest_order`` produces one job per cycle at most. A job that needs a
spectrum bin is issued only when the bin's slot progress shows it written
(``bin < progress``), when the pending queue has room and, for a job that
makes an output, when the output queue has a free entry that no job in
flight has reserved. Jobs wait in an 8-entry pending queue and meet their
spectrum responses in an 8-entry response queue, so any fixed read latency
up to eight cycles keeps one read per cycle going.

Training jobs (``JOB_TRAIN``, ``JOB_RUN_END``) enter the least-squares
pipeline at one per cycle. Data jobs are split into four antenna beats and
run through a 10-stage beat pipeline at one beat per cycle, so a data
symbol costs four cycles per job. The job kinds are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Kind
     - Reads
     - Work
   * - ``JOB_TRAIN``
     - spectrum
     - Least squares of one training bin
   * - ``JOB_RUN_END``
     - none
     - Closes a run of training bins (unsmoothed last bin)
   * - ``JOB_OUTER``
     - both
     - Stored estimate turned by the tracking slope, output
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

Subcarrier ``f`` of symbol ``m`` is read at bin ``(f + eps_int) mod 1024``
and turned by ``j^(-eps_int m)``. A slot is released when the join stage
takes the symbol's last job that reads the spectrum.

2.2 Beat pipeline
-----------------

Every beat carries one antenna of one job. The stages are given below.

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
       ``p_j``), rate ``q`` of the rotation
   * - 2
     - Rotation angle ``f x q`` modulo one turn
   * - 5
     - Rotator input, interpolator output for inner jobs
   * - 8
     - Rotator output, anchor and pilot written to the point store
   * - 9
     - Antenna mask, CSI of an inner bin, entry assembled and queued on beat 3

3 Formats
=========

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
     - ``floor(sum_a |H_a|^2 / 4)`` of the 16-bit estimate
   * - ``csi_ref``
     - 32-bit unsigned
     - Mean ``csi`` of the 738 trained bins
   * - Memory word
     - 160 bits
     - ``{csi, h[3], h[2], h[1], h[0]}`` per trained bin
   * - Slope sum
     - 16-bit signed
     - Sum of applied slope updates, 2^-16 turns per subcarrier

``CSI_ref`` is formed from the 42-bit sum of the 738 ``csi`` values,
accumulated as a 24-bit low part and an 18-bit high part with a registered
carry. The sum is shifted right by 10 and multiplied by ``round(2^26 /
738) = 90934`` in two 16-bit halves, then shifted right by 16. The relative
error is below 10^-5.

4 Training symbol
=================

4.1 Least squares
-----------------

With ``k = f mod 1024`` the training value is ``X = C exp(-j 3 pi k /
4)``, so ``1/X`` turns by ``3k mod 8`` eighths of a turn. The even part of
the turn is a swap and negation. The odd eighth is ``(a - b, a + b)``
followed by a constant multiply by ``23170 / 2^15`` (1/sqrt2). The sign
``c_k`` negates. The pipeline keeps ``2H``: ``4 c Y`` on the run f = 72..440
(``C = c/2``) and ``c Y`` on the run f = -440..-72 (``C = 2c``).

4.2 Smoothing filter
--------------------

Each run of 369 bins is smoothed with the taps ``[1 2 1] / 4``. The first
and last bin of a run keep their least-squares value, because a filter that
reaches past the run end would mix in a guard or inner bin that carries no
training energy. The filter passes a path at delay ``tau`` samples with
gain ``(1 + cos(2 pi tau / 1024)) / 2``, which is 0.990 at 32 samples
(24-sample channel plus the default backoff of 8). Its noise gain is 0.375
(-4.3 dB). At 30 dB SNR the training estimate has an error of about
-28 dB on the positive run (amplitude 1/2) and -40 dB on the negative run
(amplitude 2).

4.3 Schedule
------------

The training symbol starts when its integer-offset result (matched by tag)
is held and the beat pipeline is empty. It issues 740 jobs (two runs of 369
bins and two run ends) at one per cycle while the read port grants. The
last memory write follows the last job by eight cycles, and ``CSI_ref`` is
ready four cycles after that. The first data subcarrier of the burst leaves
about 800 cycles after the integer-offset result when its bin is already
written, and 975 cycles were measured with a read grant of 80 %.

5 Inner region
==============

The 142 subcarriers with ``|f| < 72`` carry no training energy. They are
estimated per symbol from 13 points: the nine inner pilots (f = -64, -48,
-32, -16, +1, +17, +33, +49, +65) and four trained anchors on the same grid
(f = -96, -80, +81, +97). A pilot point is the received value times
``p_j``. An anchor point is the stored estimate turned by the current slope
sum.

Before interpolation every point at frequency ``f`` is turned by ``exp(+j 2
pi f (BACKOFF + 12) / 1024)``, and the result at the target ``f`` is turned
back by the opposite angle. The ``BACKOFF`` part removes the known slope of
the early FFT window. The constant 12 moves the centre of the expected
delay spread (0 to 24 samples) to zero, so that a real, symmetric
interpolator covers it.

Every target uses the two points below and the two points above it. The
four coefficients minimize the mean squared error for a flat delay profile
over delays -16..+16 (after the turn) with a ridge of 0.01 against noise.
They are stored as 1.14 values in ``pcn_chest_tables``. The design was
chosen from these results for a 25-tap exponential channel at 30 dB SNR.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Estimate
     - Error against the channel
   * - Outer bins, training estimate
     - -30.9 dB
   * - Inner region, this interpolator
     - -30.2 dB
   * - Inner region, linear between pilots, no slope removal
     - -10.1 dB

Anchors and pilots pass through the same beat pipeline as the outer bins
and are written to the point store at stage 8. The sequence stops after the
last pilot job until the pipeline is empty, and only then issues the inner
jobs, which read the point store at stage 0.

6 Data symbols
==============

6.1 Order and flags
-------------------

A data symbol issues 369 + 369 outer jobs in LLR order (``ORDER = eps_int <
0``), 4 anchor jobs, 9 pilot jobs and 142 inner jobs in increasing
frequency. Every output carries ``freq``, ``pilot`` and ``pilot_sign`` (set
when ``p_j = -1``), ``first`` on the first subcarrier, ``final_bin`` on f =
+71, ``order``, ``csi_ref`` and the symbol's descriptor.

6.2 Slope updates
-----------------

A slope update with ``apply_index = m + 2`` is queued (four entries) when
its tag is the current burst's and its index is within ``NSYM``. It is
added to the slope sum once the symbol before ``apply_index`` has started.
A data symbol with index 3 or more waits before it starts until the update
for its own index has been added. Stored estimates of the outer bins and the
anchors are turned by ``exp(j 2 pi S f)`` with ``S`` the slope sum of the
symbol, so the memory itself is never rewritten.

6.3 Cycle count
---------------

A data symbol takes 893 jobs at four cycles, 3,572 cycles, plus the drain
before the inner region and the pipeline fill, which is 3,621 cycles when
the spectrum is already written and the equalizer never stalls. The budget
is 4,096 cycles.

7 Lost symbols
==============

A training symbol that was lost, or whose integer-offset result has
``valid = 0``, is released without estimation, and every data symbol of its
burst is sent as 880 ``JOB_ZERO`` outputs with ``desc.lost = 1``. A lost
data symbol of a good burst is sent the same way with its own lost flag.
Zero outputs read nothing, carry zero ``y``, ``h`` and ``csi``, and keep the
pilot flags, so the equalizer and the tracking loop see the usual 880
subcarriers and 55 pilots.

8 Tracking loop
===============

8.1 Measurement
---------------

For pilot ``j`` with value ``v_j`` (``z / CSI``, 8 fraction bits) the loop
forms ``w_j = p_j v_j``. Over the 55 pilots of a symbol it sums ``w_j`` and
``w_j conj(w_i)`` for every pilot ``i`` exactly 16 subcarriers below ``j``
(the pair that spans DC is left out). Both sums are normalized to 18 bits
and passed through the vectoring CORDIC, which gives

* ``theta``, the common phase in 2^-16 turns, and
* ``alpha``, the pair angle, which is 16 times the slope, so its value is the
  slope in 2^-20 turns per subcarrier.

A symbol ends with its 55th pilot. Its measurement is kept while the next
symbol's sums start.

8.2 Loop equations
------------------

With ``Kp = 2^-KP_SHIFT`` and ``Ki = 2^-KI_SHIFT`` the loop updates its
state and sends its updates as follows (units in parentheses).

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Quantity
     - Update
   * - NCO frequency ``F`` (2^-32 turns per sample)
     - ``F += (theta x 52429) >> (10 + KI_SHIFT)``, which is
       ``Ki theta / 1280`` per sample
   * - NCO phase step (2^-32 turns)
     - ``(theta << 16) >> KP_SHIFT``, applied once
   * - Slope integrator ``I`` (2^-20 turns per subcarrier)
     - ``I += alpha >> KI_SHIFT``
   * - Slope update (2^-16 turns per subcarrier)
     - ``round((I + (alpha >> KP_SHIFT)) / 16)``, saturated

The NCO update carries ``apply_index = m + 3`` and the slope update ``m +
2``. A lost symbol sends the current ``F``, a zero phase step and a zero
slope, and leaves the state alone. The state restarts from zero at data
symbol 1 of a burst or when the tag changes, because the training symbol
itself produces no pilots.

8.3 Stability
-------------

The phase step measured on symbol ``m`` acts on window ``m + 3``. The new
frequency moves the mean phase of window ``m + 3`` by 511.5 of its 1,280
samples and adds a full symbol of phase from window ``m + 4`` on. The
slope update acts from symbol ``m + 2``. With ``e`` the error, the phase
loop obeys

.. code-block:: text

   (1 - z^-1)^2 + Ki z^-4 + Kp z^-3 (1 - z^-1) + 0.4 Ki z^-3 (1 - z^-1) = 0

and the slope loop the same equation with ``z^-2`` for both paths and no
window term. ``dv/unit/chest/loop_stability.py`` finds the roots and runs
the recurrence against a frequency offset with a drift. The results are
given below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Gains (KP_SHIFT, KI_SHIFT)
     - Phase loop pole radius
     - Slope loop pole radius
     - Result
   * - 2, 5 (default)
     - 0.871
     - 0.827
     - stable
   * - 1, 3
     - 1.059
     - 0.846
     - unstable
   * - 1, 2
     - 1.169
     - 1.000
     - unstable

A drifting offset leaves a constant lag of drift / Ki, as for any
second-order loop.

9 Implementation
================

Synthesis of each unit on its own at the ASAP7 slow corner with a
2,778 ps clock gives the estimates below. Both leave more than half of the
period as slack.

.. list-table::
   :header-rows: 1
   :widths: 25 20 20 35

   * - Unit
     - Cells
     - Registers
     - Estimated period
   * - ``pcn_chest``
     - 59,391
     - 11,646
     - 1,088 ps
   * - ``pcn_track``
     - 17,211
     - 1,993
     - 961 ps

The estimate memory is 738 words of 160 bits in 15 macros of 256 x 32.
The point store (13 points of four antennas), the queues and the symbol
contexts are in flops.

10 Verification
===============

``dv/unit/chest`` holds the unit test. ``gen.py`` builds six bursts of
training and data spectra through a 25-tap exponential multipath channel
per antenna, with the backoff phase slope, integer offsets 0, 5, -7, 2, 1
and -300, antenna masks 0xF, 0xB and 0x7, 30 dB SNR, a lost data symbol, a
lost training symbol, an invalid integer-offset result and two slope
updates. It also writes the expected outputs of a floating-point model of
the estimator and runs the stability script. The testbench emulates the
spectrum buffer (two slots, progress, three-cycle reads with a random
grant, release order), the integer-offset result and the slope updates,
takes the outputs with random backpressure, resets the estimator in
mid-traffic and runs the whole sequence again. A second part drives
``pcn_track`` with pilots from a plant model that applies its updates with
their delays. The checks and their limits are listed below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Check
     - Limit
   * - Order, count, pilot flags, first and final, descriptor, lost flag
     - Exact, against the model of interface section 5.2
   * - ``y`` of every subcarrier
     - Exact
   * - ``h`` against the model
     - Squared error below 10^-4 of ``sum |h|^2`` plus 400
   * - ``csi`` and ``csi_ref`` against the model
     - 2 % plus 64, and 0.5 % plus 4
   * - Error against the channel, outer bins
     - Below -27 dB (measured -30.7 dB)
   * - Error against the channel, inner region
     - Below -26 dB and within 3 dB of the outer bins (measured -30.1 dB)
   * - Cycles per data symbol, spectrum written, sink ready
     - 4,096 (measured 3,621)
   * - First subcarrier after its inputs
     - 1,500 cycles (measured 975)
   * - Reads only of written bins in held slots, release order
     - Exact
   * - Loop after 90 symbols with 0.01 turns per symbol of offset and a
       drifting slope
     - Phase within 0.003 turns, slope within 1 x 2^-16, frequency within
       2 x 10^-4 turns per symbol
   * - Loop updates
     - One of each per symbol, ``apply_index`` and tag, hold on a lost
       symbol, restart at a new burst
   * - ``loop_stability.py``
     - Stable at the default gains

Turning off the slope removal in the estimator raises the inner error to
-11.6 dB and fails the test.
