.. ============================================================================
.. acqfront.rst : front end, capture buffer, conditioning and listen detector
.. ============================================================================

=============================================
Pecan-RX acquisition front
=============================================

1 Front end
===========

1.1 Lanes
---------

``pcn_frontend`` holds one ``pcn_fe_lane`` per antenna, the gain loop
``pcn_agc`` and the listen-antenna check ``pcn_listen_fault``. Every lane
has a DC estimator, a block power meter and a clip counter. The gain word is
shared by all antennas.

The DC estimator is a leaky average with a time constant of 64 samples. Its
22-bit accumulator ``acc`` is updated on a strobe while the estimator runs,
and the estimate is the accumulator's upper 16 bits, in raw x 16 units.

.. code-block:: text

   acc = acc + 16 r - dc,    dc = floor(acc / 64)        (re and im alike)

The power meter squares the raw sample of every measured strobe, sums
``re^2 + im^2`` over a block of 64 measured samples into a 30-bit energy E,
and counts the samples with a component at -2048 or +2047. The block power
is the base-2 logarithm of the mean in 2^-3 units.

.. code-block:: text

   power = 0                                      for E < 64
   power = 8 (e - 6) + #{k : m >= T_k}             otherwise
   e = floor(log2 E),  m = floor(E 2^(7 - e))      (8-bit mantissa, 128..255)
   T_k = ceil(128 x 2^(k/8)),  k = 1..7  =  140, 153, 166, 182, 198, 216, 235

The largest power is 191. ``power_o`` and the clip count of a lane change
four cycles after the strobe of the block's last sample.

1.2 Activity and blocks
-----------------------

A lane is active while its ``lane_en_i`` bit is set. The lane of
``listen_ant_o`` is also active while ``agc_run_i``, ``agc_freeze_i`` or
``dc_track_i`` is high, so the listen detector is fed through a search. Only active lanes measure. All four DC estimators run on every strobe
while ``dc_track_i`` is high, and during the DC window after a gain change
(section 1.3), whatever ``lane_en_i`` is.

A lane discards its partial block (a restart) when it becomes active and on
every gain change. The listen lane also restarts in the cycle after
``preroll_i`` or a fault, and when the loop resumes (``agc_run_i`` high,
``agc_freeze_i`` low and no fault hold, after any of them was not). A block
that the loop acts on was therefore measured entirely at one gain and while
the loop ran. Samples in the settle blanking of section 1.3 are not
measured by any lane.

1.3 Gain loop
-------------

The loop acts on the listen lane's block that ends with sample n. Its
decision is taken in the strobe cycle of sample n + 1, only if the loop runs
in that cycle, and a resulting gain change is applied on the clock edge that
ends the strobe cycle of sample a = n + 2.

.. code-block:: text

   error = TARGET - power                         (2^-3 log2 units)
   db    = floor((1541 error + 2048) / 4096)      (3.0098 dB per log2 unit, round half up)
   no step while |db| <= DEADBAND
   step  = min(max(db, -MAX_STEP), MAX_STEP)
   new   = min(max(gain + step, MIN_GAIN), MAX_GAIN);   a change only if new != gain

A pending step is dropped when the loop stops before sample a, and it is
not applied when the loop does not run in the strobe cycle of a. The change
and its timing are given in the table below, with ``L = LATENCY`` and
``S = SETTLE``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Sample
   * - Last sample seen with the old word on ``rf_gain_o``
     - a
   * - First sample taken at the new gain (``step_index_o``)
     - a + 1 + L
   * - Samples not measured (settle blanking)
     - a .. a + L + S
   * - First sample of the next block
     - a + L + S + 1
   * - Samples on which every DC estimator runs
     - a + 1 .. a + L + 256

With no change the next block follows the last one without a gap. A step
therefore takes 64 + L + S + 2 samples, 86 at the reset values. The gain
word is 64 after reset and keeps its value across jobs. ``preroll_i`` does
not load it.

The gain word, the pending word and the restore gain are stored as their
XOR with 64, so every register of the front end resets to zero. The front
end runs from a clock that is stopped until the first job, and the internal
reset has no falling edge at power-up. A two-state simulator therefore never
runs the reset branch of these registers and leaves them at zero, which is
then still the reset state.

The gain log keeps the last change, a restore of section 1.4 included.
``step_valid_o`` is set by the first change after reset, ``step_index_o`` is
``a + 1 + LATENCY`` and ``step_db_o`` is the new word minus the old one,
saturated to -32..31. A restore can move the gain by more than 31 dB, and
then its logged size is saturated. This cannot happen inside a burst,
because the fault check is held with the loop.

1.4 Listen-antenna fault
------------------------

The check runs on the same decisions as the loop, only while the loop runs,
and also when ``AGC_CFG.EN`` is clear. A block is classified as below, with
``gain`` the word at which the whole block was measured.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Class
     - Condition
   * - dead
     - ``gain = MAX_GAIN`` and ``power < FLOOR``
   * - saturated
     - ``gain = MIN_GAIN`` and more than ``CLIP_LIMIT`` clipped samples
   * - in range
     - ``power >= FLOOR`` and at most ``CLIP_LIMIT`` clipped samples

An in-range block records its gain as the restore gain (64 after reset). A
dead or saturated block raises ``fault_event_o`` for one cycle, five cycles
after the strobe of the block's last sample, takes no gain step, and sets
the gain word back to the restore gain at sample n + 2 as in section 1.3.

With ``FAILOVER`` set, ``listen_ant_o`` moves to the first antenna of
``ANT_MASK`` after the faulty one in increasing order with wrap, and the
loop goes on there. An antenna that failed since the last ``preroll_i`` ends
the tour. When there is no such antenna, or ``FAILOVER`` is clear, the
fault hold is set instead. ``fault_o`` shows the hold, which stops the loop
and the check but not a restore already decided. ``preroll_i`` clears the
hold and the record of failed antennas and loads ``listen_ant_o`` from
``cfg_i.listen_ant``.

1.5 Listen output
-----------------

``listen_valid_o`` follows every strobe by one cycle while the listen lane
is active. ``listen_sample_o`` is ``16 r - dc`` of the listen antenna,
saturated to 16 bits, with the DC estimate of the strobe cycle (before its
update by this sample), and ``listen_index_o`` is ``sample_index_i`` of the
strobe. ``listen_dc_o`` and ``dc_o`` show the registered estimates.

2 Capture buffer
================

2.1 Storage
-----------

``pcn_capture`` keeps 4,096 sample periods in a 2,048 x 192 single-port RAM
(``pcn_ram_sp``, five 2048x39 macros side by side). Sample t of all four
antennas is stored in word ``t[11:1]``, bits 95:0 for even t and 191:96 for
odd t, each half a ``pcn_raw_vec_t``.

2.2 Schedule
------------

The RAM makes one access per cycle on an 8-cycle frame. Phase 0 is the
cycle after the strobe of an odd sample, and even or odd is bit 0 of the
sample count. With strobes every fourth cycle the even strobe falls in
phase 3 and the odd strobe in phase 7. The phase counter runs freely from
reset and is set back to 0 after every odd strobe, so a restart of the
strobes realigns it. The owners of the phases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Phase
     - Owner
     - Access
   * - 0
     - write
     - Word of the pair whose odd strobe was in the cycle before
   * - 1
     - listen
     - Word of ``written_count_o - 1024``, only after a write in phase 0
   * - 2, 3
     - search ports 0, 1
     - Word of the requested even index
   * - 4, 5
     - reader
     - Word holding the requested index
   * - 6, 7
     - search ports 2, 3
     - Word of the requested even index

2.3 Writes and counts
---------------------

``sample_count_o`` counts strobes since reset, so a sample's index is the
count in its strobe cycle. A pair is written in phase 0 when ``write_en_i``
was high at both of its strobes. ``written_count_o`` becomes the odd index
plus one at the end of that phase, so it is W in phases 1..7 of the frame.
``written_count_o`` counts whole words only. The counter needs every
strobe, so the top level must keep ``u_capture``'s clock running while
strobes arrive. Its data registers load only on use.

2.4 Read ports
--------------

``search_req_ready_o[p]`` is high in the phase of port p and
``reader_req_ready_o`` in phases 4 and 5, unless ``sleep_i`` is high. Ready
depends on the phase alone. A request is served in the cycle it is accepted
and its response is valid exactly two cycles later. Responses of a port come
in request order. A search request must have an even index, and every
request must have ``index < written_count_o``. Both are asserted.

``lost`` is decided in the acceptance cycle.

.. code-block:: text

   lost = (written_count_o - index) mod 2^32 > 4096

The write of a frame comes before every read of that frame, and
``written_count_o`` in phases 2..7 already counts it, so the rule has no
slack. Word ``t[11:1]`` is overwritten by the write that makes
``written_count_o = t + 4097`` or ``t + 4098``, which is exactly where
``lost`` begins. Indices in a stretch where ``write_en_i`` was low were
never written and must not be requested.

Both margins are checked by assertions against a record, kept only in
simulation, of the pair last written to each word. A read not flagged
``lost`` must find its own pair in the word, not an older one (the sample
was never written) and not a newer one (it was overwritten), and a read that
finds a newer pair must be flagged ``lost``. The listen read must find the
pair of ``W - 1024`` once the run is 1,024 samples long.

A search response carries both samples of the word (``sample[0]`` is the
requested even index), a reader response the requested sample. All ports
share one response register, so ``search_rsp_o`` and ``reader_rsp_o`` are
valid only with their own valid bits.

2.5 Delayed listen samples
--------------------------

After a write in phase 0 of a frame with ``W = written_count_o``, phase 1
reads the word of ``W - 1024``. ``listen_old_valid_o`` is high in phase 3
with ``y[W - 1024]`` and in phase 7 with ``y[W - 1023]``, both of
``listen_ant_i`` as it is in phase 2, and ``listen_old_index_o`` gives the
index. With regular strobes these are the strobe cycles of samples W and
W + 1, so the delayed sample arrives in the strobe cycle of its partner.

The run of a write starts with the first pair written after
``write_en_i`` rose. ``listen_old_o`` is zero for an index below the first
sample of the run, that is for the first 1,024 samples written in the run.
A cycle with ``write_en_i`` low ends the run.

3 Conditioning
==============

``pcn_condition`` applies the correction of architecture section 5.3 to
every antenna of every sample of a capture response, with ``cond_i`` taken
in the input cycle. Every rounding is round half up, ``floor(x + 1/2)`` of
the scaled value, done as ``(x + 2^13) >> 14`` with an arithmetic shift.

The parameter ``Passes`` sets how many cycles one input takes. The datapath
is built for ``lanes / Passes`` antenna samples (lanes), four for a single
response and eight for a pair. The first pass is taken from the input and
the others from a copy of the input and of ``cond_i`` held in the input
cycle, so the results do not depend on ``Passes``. The options are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - Instance
     - ``Passes``
     - Input spacing
     - Latency (cycles)
   * - ``u_cond_reader``
     - 1
     - 1
     - 5
   * - ``u_cond_search[0..3]``
     - 8
     - 8
     - 12

The latency is ``4 + Passes`` from ``in_valid_i`` to ``out_valid_o``. Inputs
closer than ``Passes`` cycles are not allowed, which is asserted. A search
port delivers one pair per 8-cycle frame, so ``Passes = 8`` keeps up with it
and needs one lane of multipliers instead of eight.

.. code-block:: text

   d        = 16 r - dc                                   (17 bits)
   im1      = (GAIN d.im + PHASE d.re + 2^13) >> 14       (20 bits)
   g        = G(step_db) if step_valid and (index - step_index) mod 2^32 >= 2^31
              else 2^14
   re2, im2 = (d.re g + 2^13) >> 14, (im1 g + 2^13) >> 14
   out      = min(max(re2 or im2, -32768), 32767)

``G`` is the 20-bit table ``pcn_gain_table``, written by
``scripts/gen_gain_table.py`` as ``floor(2^14 x 10^(s/20) + 1/2)`` for
s = -32..31. With g = 2^14 the step stage passes its input unchanged. The
pipeline is listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - ``d``, clip flags, coefficients and g of the pass registered
   * - 2
     - ``GAIN d.im`` and ``PHASE d.re``, 16 x 17 bits
   * - 3
     - ``im1``
   * - 4
     - ``re1`` and ``im1`` times the low and the high 10 bits of g
   * - 5
     - Partial products joined, rounded and saturated

4 Listen detector
=================

4.1 Pairing
-----------

``pcn_listen`` holds the last current and the last delayed sample it
received. When their indices differ by exactly 1,024 the pair enters the
pipeline. When they differ otherwise, the one behind in index is dropped,
because its partner can no longer arrive. Inputs are taken only while
``enable_i`` is high, ``sleep_i`` low and ``clear_i`` low. In the top level
a pair enters two cycles after the strobe of its current sample, at most
once every four cycles, which is asserted.

4.2 Correlation
---------------

With ``a = y[t]`` from the front end and ``b = sat16(16 r_old - dc)``, where
r_old is ``old_sample_i`` and dc is ``old_dc_i`` in the pairing cycle, each
pair gives one history entry of three 32-bit words.

.. code-block:: text

   p.re = sat32(a.re b.re + a.im b.im),   p.im = sat32(a.im b.re - a.re b.im)
   e    = floor((|a|^2 + |b|^2) / 2)
   Gamma += p - p_expired,   Phi += e - e_expired       (40 bits each)

The history is a 256 x 96 single-port RAM (three 256x32 macros) on one
pointer. It is read in the pairing cycle and written three cycles later,
before the next pair can arrive. A fill counter counts entries written since
the last clear. The entry read is subtracted only while the counter is 256,
so ``clear_i`` takes one cycle. The sums and the pipeline are cleared with
it, and a pair of a sample strobed before the clear never enters the sums.
Only samples whose sums cover 256 pairs are tested.

4.3 Metric tests
----------------

Each tested sample is reduced to a 15-bit Phi by one shift for Gamma and
Phi. ``|Gamma| <= Phi + 128`` keeps the shifted Gamma within 17 bits, which
is asserted.

.. code-block:: text

   s = max(0, bitlength(Phi) - 15),   Gn = Gamma >> s,   Pn = Phi >> s
   A = Gn.re^2 + Gn.im^2,   B = Pn^2
   above threshold:   A x 2^32 > THRESH^2 x B
   greater than peak: A x B_peak > A_peak x B

Products wider than 17 x 16 bits are formed from partial products in one
stage and summed in the next.

4.4 Peaks
---------

The peak search has three states. In IDLE a sample above threshold becomes
the candidate and ``pending_o`` rises. In CANDIDATE a greater sample
replaces the candidate, and any other sample counts towards the hold-off.
When ``HOLDOFF`` samples have followed the candidate without replacing it,
the candidate is confirmed (with ``HOLDOFF = 0`` at once) and the state
becomes CONFIRMED. There a sample below threshold returns to IDLE and a
greater one starts a new candidate in the same run.

``detect_o.peak_index`` is the candidate's index (T0) and
``detect_o.peak_metric`` is

.. code-block:: text

   metric = 0xFFFF                                  if A_peak >= B_peak
   metric = floor(sqrt(floor(A_peak 2^32 / B_peak)))  otherwise

which is ``floor(2^16 |Gn| / Pn)``. A restoring division (32 cycles) and a
digit-by-digit square root (16 cycles) start when a candidate is taken and
restart with every replacement. ``detect_valid_o`` is high for one cycle 13
cycles after the strobe of sample T0 + HOLDOFF when the metric is ready,
which it is for ``HOLDOFF >= 13``, and otherwise in the cycle after it is.
Until then no new candidate is taken. With ``HOLDOFF = 32`` the detection
comes 141 cycles after the strobe of T0. ``pending_o`` is high from the
candidate until the cycle of ``detect_valid_o``, that cycle included.

5 Verification
==============

``dv/unit/capture`` tests the four units together. ``gen.py`` writes the
stimulus and the expected values from Python models of the rules above, and
``tb_capture`` checks the RTL against them in the simulator and in Verilator. The
results are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Check
     - Result
   * - Capture, 10,000 sample periods, random reads on all five ports,
       a write gap with sleep and one with odd edges
     - 27,700 reads exact, 3,500 of them lost, margin assertions quiet
   * - Conditioning, single and pair, random and saturation cases
     - 2,008 + 2,008 vectors bit-exact
   * - Conditioning of pairs with ``Passes`` = 8 and 2, inputs at the
       closest spacing or up to 3 cycles later, coefficients changing
       between inputs
     - 2,008 + 2,008 vectors bit-exact, latency 12 and 6
   * - Listen, 12 symbols at 10 dB SNR, noise stretches, two clears,
       a noise-free constant stretch, the last three symbols with the loop
       stopped and the gain frozen as in a search
     - Peaks as the model, all within 0..-2 samples of T0
   * - Listen detection after T0 (``HOLDOFF = 32``)
     - 141 cycles, budget 150
   * - Gain loop, a 20 dB step with the default settings
     - Settled in 2 steps, 151 samples
   * - Dead and stuck listen antennas, failover and hold
     - Faults at ``MAX_GAIN`` and ``MIN_GAIN`` only, as the model
   * - Slow-corner synthesis (ASAP7 SS, 2,778 ps)
     - At least 900 ps slack in every unit
   * - Pair conditioning alone, ``Passes`` = 1 and 8
     - 43,700 and 9,900 cells, slack 1,190 ps and 1,230 ps
