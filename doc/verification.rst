.. ============================================================================
.. verification.rst : testbenches, reference model, checks and sign-off
.. ============================================================================

=====================================
Pecan-RX verification specification
=====================================

1 Structure
===========

The top-level testbench (``tb_top``, SystemVerilog) drives ``pcn_rx_top``
with an RFIC model, an APB host and an LLR sink. A NumPy reference model
(``dv/model``) builds every test case, transmits the bursts through the
channel, and afterwards processes the samples that the testbench recorded.
The two sides exchange plain text files in one case folder. The units with
the hardest datapaths also have testbenches of their own in
``dv/unit/<unit>``. Most of them have a ``gen.py`` that writes the vectors
and the expected values into the output folder given to it, and the
testbench reads them through ``+outdir``.

A case is defined by ``dv/tests/cases/<case>.json``. The test flow of one
case, run from the repository root, is shown below.

.. code-block:: text

   python3 dv/model/gen_case.py dv/tests/cases/<case>.json <outdir>
   simulator: tb_top +outdir=<outdir> +seed=<n>
   python3 dv/model/check.py <outdir>

Each step fails the case when it exits non-zero. ``check.py`` prints its
checks and closes with the line ``N passed, M failed``. The acquisition
target is evaluated after all statistics shards have run, as below.

.. code-block:: text

   python3 dv/model/acq_stats.py <outdir of acq_e07_s00> ... <outdir of acq_e57_s09>

The make targets below run the verification. The simulator and its command
lines are named in the flow-tool notes in ``tools/``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - Runs
   * - ``make test``
     - Every unit test, the model self-test, every case, three job
       streams, two stress streams and the acquisition and EVM statistics.
       A test of the known-issues list does not fail it when it fails on
       the checks that its entry names and no other
   * - ``make unit-<unit>``
     - One unit test (section 7)
   * - ``make case-<case>``
     - One case of ``dv/tests/cases``
   * - ``make test-stats``
     - The statistics shards and ``acq_stats.py`` (section 5.6)
   * - ``make test-evm-stats``
     - Four EVM statistics shards of each group and ``evm_report.py``
       (section 5.13)
   * - ``make test-evm-stats-long``
     - Every EVM statistics shard, outside ``make test`` (section 5.13)
   * - ``make stream-<seed>``
     - One random job stream (section 6.11)
   * - ``make stress-<seed>``
     - One stress stream (section 6.12)
   * - ``make test-stats-ifodc-long``
     - The long statistics at integer offsets next to the DC bin (section
       5.6), outside ``make test``
   * - ``make coverage``
     - Line and branch coverage (section 8)
   * - ``make formal``, ``make formal-sva``
     - Formal proofs and their checkers in simulation (section 9)
   * - ``make mutants``
     - Deliberate test bugs against their tests (section 10)

2 Files written by the model
============================

2.1 channel.txt
---------------

The transmitted bursts and the channel settings of the case, which the
testbench's RFIC model applies (section 6.3). Signal values are in ADC LSB
units at gain word 64 (0 dB). The lines are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Line
     - Meaning
   * - ``length n``
     - Samples with signal and noise. Later samples are zero
   * - ``seed n``
     - Seed of the noise and of the saturated antennas' signs
   * - ``noise_rms x``
     - RMS of the complex noise on every antenna
   * - ``ppm x``, ``ref n``
     - Sampling-clock offset and the sample at which it is zero
   * - ``fault dead a``, ``fault saturated a``, ``fault stuck a re im``
     - Antenna faults over the whole record
   * - ``span dead a from to``, ``span saturated a from to``
     - Antenna faults over samples ``from`` to ``to - 1``
   * - ``iq a alpha beta``
     - Quadrature imbalance of antenna ``a``, whose quadrature part becomes
       ``alpha q + beta i`` after the noise is added
   * - ``boost a from to db``
     - Antenna ``a`` taken ``db`` decibels above the gain word over samples
       ``from`` to ``to - 1``, unseen by the recorded gain
   * - ``noise start stop rms``
     - Further complex noise of ``rms`` on every antenna from sample
       ``start`` to ``stop``, which comes with a burst that sets its own SNR
   * - ``tone freq rms start stop p0 p1 p2 p3``
     - Tone of ``freq`` subcarrier spacings from ``start`` to ``stop``,
       with its phase on each antenna
   * - ``burst start length eps taps``
     - A burst placed at ``start`` with its carrier offset, followed by
       ``taps`` lines ``tap delay re0 im0 .. re3 im3`` and ``length`` lines
       ``re im`` of the transmitted signal
   * - ``library index length taps mcs nsym``
     - A burst of a random job stream, laid out as ``burst`` but placed by
       the testbench (section 6.11)

2.2 case.json
-------------

A copy of the case with derived values. The testbench reads the keys below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Key
     - Meaning
   * - ``dc``
     - Per-antenna DC offset ``[[re, im] x 4]`` in LSB at gain word 64
   * - ``dc_scales_with_gain``
     - When true, the DC offset is multiplied by the RFIC gain like the
       signal
   * - ``rf_latency``
     - Samples from a gain word change to its effect (default 4)
   * - ``max_cycles``
     - Cycle watchdog of the case
   * - ``rec_fft``
     - 1 when the testbench records ``rec_fft.txt``

The testbench reads ``case.json`` through a flat companion file
``tb_args.txt`` written by the model, one ``key value`` per line, so that the
SystemVerilog side needs no JSON parser. Vectors are written as several
values on one line.

2.3 prog.txt
------------

The APB program has one operation per line, with numbers in hexadecimal
unless stated. The APB host runs the operations below in order.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Operation
     - Meaning
   * - ``W addr data``
     - Write with all byte strobes set
   * - ``R addr expect mask``
     - Read, check ``(prdata & mask) == expect`` and ``pslverr == 0``
   * - ``E addr write data``
     - Access that must end with ``PSLVERR`` (``write`` is 0 or 1)
   * - ``RD addr``
     - Read and record
   * - ``WAIT n``
     - Wait ``n`` cycles (decimal)
   * - ``WAITS n``
     - Wait until ``n`` strobes have been driven (decimal)
   * - ``IRQ mask timeout``
     - Wait for ``irq_o`` with ``IRQ_STATUS & mask`` non-zero, record
       ``IRQ_STATUS``, then clear the recorded bits under ``mask`` by a
       write. ``timeout`` in cycles (decimal) fails the case
   * - ``SYNC``
     - Read ``SYNC_TIMING``, ``SYNC_FREQ``, ``SYNC_METRIC``,
       ``SYNC_POWER01``, ``SYNC_POWER23`` and ``SYNC_APPLIED`` in this
       order and record them. ``SYNC_APPLIED.TAG`` must equal
       ``SYNC_FREQ.TAG``
   * - ``BP percent``
     - The sink holds ``TREADY`` low with this probability (decimal) per
       cycle from now on
   * - ``STALL n``
     - The sink holds ``TREADY`` low for ``n`` cycles (decimal) from now
   * - ``RESET n``
     - Drive ``rst_ni`` low for ``n`` cycles (decimal). The next operation
       starts in the first cycle after the internal reset is released
   * - ``DONE tag timeout``
     - Wait until the sink has taken the ``TLAST`` beat of the job with
       this tag. ``timeout`` in cycles (hexadecimal) fails the case
   * - ``STRB``
     - Write every RW register but ``RX_CTRL`` and ``RX_JOB`` with each
       single byte strobe, the strobes 0x5 and 0xA and no strobe, check
       each read-back against the register's fields, then restore it. A
       write that would leave ``TRACK_CFG.CP_WEIGHT`` above 16 must end
       with ``PSLVERR`` and keep the register, and every other write must
       complete without it
   * - ``COUNT n``
     - Read ``SAMPLE_COUNT`` ``n`` times (decimal), ``k mod 4`` cycles apart
       after read ``k``
   * - ``STREAM n``
     - Run a random job stream of ``n`` jobs (decimal) drawn from
       ``+seed`` (section 6.11)
   * - ``STRESS n``
     - Run a stress stream of ``n`` jobs (decimal) drawn from ``+seed``
       (section 6.12)
   * - ``END``
     - End of the program. The test ends when the watchdog has not fired
       and every check passed

2.4 truth.json
--------------

``truth.json`` holds per burst its index, T0, timing index, offsets,
``eps_frac`` in register units, order, tag, job, largest path delay and the
data bits of each symbol (in-phase bits first, data subcarriers in
increasing frequency). It also holds ``dut_base``, the estimated stimulus
index of the block's sample 0 after a reset. In a job stream every burst
also carries its level relative to the library level, its antenna fault and
its SNR (section 5.12).

3 Files written by the testbench
================================

Every record line starts with the cycle count since the start of the
simulation (decimal). Numbers are decimal unless stated. The records are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - File
     - Line
   * - ``rec_rf.txt``
     - ``cycle sample gain i0 q0 i1 q1 i2 q2 i3 q3`` per strobe, with the
       gain word in force at the antenna for that sample
   * - ``rec_gain.txt``
     - ``cycle sample gain`` at every change of ``rf_gain_o``
   * - ``rec_llr.txt``
     - ``cycle tdata tkeep tuser tlast`` per transfer (``tdata``, ``tkeep``
       and ``tuser`` in hexadecimal)
   * - ``rec_apb.txt``
     - ``cycle RD addr data``, ``cycle SYNC timing freq metric p01 p23
       applied`` and ``cycle IRQ status`` (register values in hexadecimal)
   * - ``rec_eq.txt``
     - ``cycle tag index freq re im weight lost start_sc`` per transfer on
       the equalizer's data output (``u_mrc``)
   * - ``rec_fft.txt``
     - ``cycle I ant offset re im`` per FFT input transfer, ``cycle O ant
       bin re im exp sat`` per output transfer and ``cycle S tag index
       kind`` at the first transfer of each block, when ``+rec_fft`` is set
   * - ``rec_reset.txt``
     - ``cycle low`` or ``cycle high`` at every change of ``rst_ni``
   * - ``rec_backend.txt``
     - ``cycle B tag index kind lost serial`` per FFT output block, ``cycle
       Q tag index lost freq pilot pilot_sign first final_bin ant_mask y0re
       y0im .. y3im h0re .. h3im csi csi_ref`` per estimator request,
       ``cycle P tag index lost freq re im pilot_sign first`` per pilot,
       ``cycle N apply_index freq phase serial`` per NCO update and ``cycle
       L apply_index phase slope weighted serial`` per prediction (phase and
       slope signed), when ``+rec_fft`` is set
   * - ``rec_acq.txt``
     - ``cycle D peak_index peak_metric gamma_re gamma_im cp_clip`` per
       detection of ``u_listen``, ``cycle S centre ant_mask listen_ant
       cp_weight cp_limit gamma_re gamma_im cp_clip`` per search request
       taken by ``u_fine`` and ``cycle F pass timing_index eps_frac
       eps_applied cp_used dead_mask sat_mask`` per search result
       (section 6.14)
   * - ``rec_nco.txt``
     - ``cycle W tag serial window freq`` at the first sample of every
       window of a burst through ``u_nco``, with the loop frequency in
       force for it (2^-32 turns per sample, 0 until the first update)
   * - ``rec_stream.txt``
     - The schedule of a random job stream (section 6.11). It has no cycle
       column
   * - ``rec_stress.txt``
     - The schedule, the events and the outcome of every job of a stress
       stream (section 6.12)

4 Reference model
=================

4.1 Files
---------

The reference model is plain Python 3 with NumPy in ``dv/model``. Its files are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Content
   * - ``numerology.py``
     - Constants, PN sequence, training spectrum, pilots, Gray PAM and QAM,
       LLR order
   * - ``transmitter.py``
     - Training and data symbols with cyclic prefix
   * - ``channel.py``
     - Multipath taps, fractional resampling
   * - ``registers.py``
     - Register map, fields and reset values of every register, access
       types, field packing, ``SYNC_*`` decoding
   * - ``gen_case.py``
     - Case generator (stimulus, APB program, truth)
   * - ``records.py``
     - Readers of the record files
   * - ``rx_float.py``
     - Floating-point receiver chain
   * - ``bittrue.py``
     - Bit-true models at the specified unit boundaries
   * - ``fft_bittrue.py``
     - Bit-true model of the FFT flow graph
   * - ``check.py``
     - Checks of one case
   * - ``eq_report.py``
     - Equalizer error by subcarrier region and by symbol, RTL against the
       float model, for locating a loss
   * - ``acq_stats.py``
     - Acquisition statistics over the statistics shards
   * - ``evm_report.py``
     - EVM loss against the float model, worst job of a stream, and the
       genie, float and design EVM of the EVM statistics shards
   * - ``tune_tracking.py``
     - Tracking settings of the float model measured against the genie
       chain on recorded samples, outside CI
   * - ``ifo_charge.py``
     - Integer-offset errors of the float model for every charge weight
   * - ``clip_scan.py``
     - Offset errors and rejections of the float model after attack steps
       inside the training symbol, on strong multipath bursts and on the
       draws of ``clip_draws.py``, under the saturation rule and the rules
       it is compared with, on 12-bit and on unlimited samples and with
       ``IFO_CHARGE`` 0
   * - ``clip_draws.py``
     - Strong bursts on sparse multipath channels under 1 dB gain steps from
       gain 64, drawn and acquired by the float model, and the outcome of
       every burst job of a case built from them
   * - ``synthetic.py``
     - Model-made records, used only by the self-test
   * - ``test_model.py``
     - Self-test of the model

4.2 Transmitter
---------------

A burst is the training symbol followed by ``NSYM`` data symbols, each with
a 256-sample cyclic prefix. Training bins carry amplitude 1/2 and 2, pilots
carry amplitude 1 and data subcarriers carry Gray QAM at unit mean energy.
The time-domain scale gives data symbols unit mean power, so the training
symbol is 2.5 dB stronger. Data bits are drawn from the case seed and kept
as truth.

The signal level of a case (``level_dbfs``) is the rms of the complex data
signal relative to a full-scale amplitude of 2,048 LSB, at gain word 64.

4.3 Channel model
-----------------

The channel is applied by the testbench's RFIC model (section 6.3). The
model draws every burst's taps and writes them with the transmitted signal
to ``channel.txt``, and the testbench adds the noise from its own generator.
The model keeps a NumPy copy of the same channel for the AGC targets of
section 5.5, so those targets come from a different noise draw than the
run. Every burst gets its own channel realization. The received signal of
antenna ``a`` is the burst through the taps of antenna ``a``, resampled for
the sampling-clock offset, rotated by the carrier offset, and summed with
noise. The parameters are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Parameter
     - Model
   * - ``flat``
     - One tap per antenna with the complex gains of the case (default 1)
   * - ``multipath4``
     - Taps at delays 0..32 samples with an exponential power-delay profile
       (decay 4 samples), independent Rayleigh per tap and antenna, unit mean
       power per antenna
   * - ``taps``
     - The case's own ``delays`` and complex ``gains`` (one row of
       ``[re, im]`` per antenna and delay)
   * - ``eps``
     - Carrier offset in subcarrier spacings, of the case or of each burst.
       A burst's offset holds from 64 samples before its start until the
       next burst's, and the phase is accumulated over the record
   * - ``ppm``
     - Sampling-clock offset, by windowed-sinc interpolation (32 taps).
       Receiver sample ``n`` sees transmitter time
       ``ref + (n - ref)(1 + ppm 10^-6)``, with ``ref`` the first burst's
       start, so that burst keeps its nominal position
   * - ``snr_db``
     - Complex AWGN on every antenna and every sample, with power equal to
       the mean received data power of the case divided by the SNR
   * - ``noise_dbfs``
     - Noise level of cases without a burst
   * - burst ``snr_db``
     - Noise added over the burst's own samples, so that the burst has this
       SNR whatever its level. The case noise counts towards it
   * - ``noise_seed``
     - Seed of the testbench's noise, default the case seed
   * - ``tones``
     - Continuous tones ``{freq, level_dbfs, start, stop}`` on every antenna
       with a random phase per antenna, added after the carrier offset, so
       they are not rotated by it
   * - ``dc``, ``dc_scales_with_gain``
     - Passed to the testbench, which adds the offset
   * - ``dead``
     - Antennas driven with zero
   * - ``saturated``
     - Antennas driven with random signs at 10^5 LSB, so every component
       clips
   * - ``stuck``
     - Antennas driven with a constant value
   * - ``spans``
     - Antennas dead or saturated over samples ``from`` to ``to`` only,
       each ``{ant, kind, from, to}`` with ``kind`` ``dead`` or
       ``saturated``
   * - ``level_step``
     - Burst gain step of ``db`` decibels from training sample ``at`` on
   * - decoy burst
     - One QPSK data symbol with its cyclic prefix and no training symbol,
       which the listen detector takes for a burst

T0 of a burst is the stimulus index of its training symbol's last sample
plus the first path's delay, and the true timing index is ``T0 - 1023``. The
true offsets are ``eps_int = floor(eps + 1/2)``, wrapped to -512..511, and
``eps_frac = eps - eps_int``.

4.4 Floating-point receiver
---------------------------

``rx_float.py`` takes ``rec_rf.txt``, removes the recorded gain and the DC
estimates of the interface specification (section 7), and runs the chain of
the architecture specification in floating point. The DC removal is a unit
of the chain, so the float model follows the rule that the design follows
and knows no more of the DC than the design does. It compensates every
gain step of a training symbol with the gain word recorded for each sample.
A case with ``"float_clips": "final_gain"`` also has the float model count
a clip only when the gain 1,023 samples later is the same, so that only
clips at the gain a burst is received with exclude an antenna. The rule
applies to the fine search alone: the listen detector's clipped pairs and
its ``cp_clip`` flag take every raw clip, as in the architecture
specification (sections 9.4.2 and 9.4.6). By default
every clip of the training symbol counts, as in interface specification
section 3.6. Its listen detector starts its sums at the job's PREROLL, or
at the previous burst's peak if that is later. A delayed sample from
before the start of capture counts as zero, and capture starts with the
sums unless the previous burst was still on the air then, when the receive
side has kept it running. A search that would read a sample from before
the start of capture is a false alarm. A sample is tested once the sums hold
256 pairs. A pair whose delayed raw sample has a part at -2048 or +2047
adds the product of the two magnitudes to Phi in place of the mean of
their squares, with the magnitude ``max(L + ceil(S / 4), ceil((27 L + 19 S)
/ 32))`` of the larger ``L`` and the smaller ``S`` of ``|re|`` and
``|im|``. Every pair is weighted by the power of its current sample's gain
word, because the design's sums carry each pair at that gain, and both
samples of every pair take the listen antenna's ``IQ_CORRa`` correction
(interface specification, sections 3.3 and 3.5, architecture
specification, section 9.4.2). The samples of the fine search and
the receiver take every antenna's correction. For every peak it also gives
the first sample above threshold of the peak's run, the candidate at which
the design freezes the AGC.

``dc_float.py`` forms the DC estimates. It runs the growing average of every
antenna in floating point on the recorded raw samples, over each job's
PREROLL, over the 256 samples after each gain change in the record and over
the 256 samples after each burst that the float model accepted, from that
burst's ``timing_index + 1280 NSYM + 1024``. A sample with a component at
-2048 or +2047 is left out of its antenna's estimate and sample count, as in
the design. The estimators restart at the first PREROLL, at each gain change
and at each such burst end, keep the estimates on the 704-sample grid and at
the end of each settling window, and a burst's estimate is chosen at its
detection (``HOLDOFF + 5`` samples after T0) with the choice of
``dc_select.py`` in floating point (section 4.5). A detection that the
design would take as a restart of a running search keeps the estimate of
the first search of that chain, with the gain log of its own T0 (interface
specification, section 3.3). The float model treats a detection as such
when its listen metric is higher than that of a float search that failed,
its T0 lies less than 1,024 samples after that search's T0, and it comes
before that search would have ended, 913 samples (3,650 cycles) after its
detection. It has no abort of a search that would pass, and it searches a
kept detection at its own detection. The listen detector
removes the live estimate from the current sample of each pair and the
estimate of the pairing cycle from its delayed sample, as the design does
(architecture specification, section 9.4.2). The fine search and the
receiver take the burst's chosen estimate for the final gain. The burst's
gain log holds the gain changes of the record from T0 - 1343 up to the
detection, at most the 21 nearest the final gain (interface specification,
section 7.1). Each sample of an earlier gain period loses the chosen
estimate scaled back by the saturated sum of the steps after its period
when ``AGC_CFG.DC_SCALED`` is set, and the estimate as it is when the bit
is clear (section 7.2). A job's PREROLL starts at
``window_start - 1344``, at the previous burst's peak or at the end of the
previous job's window and hold-off, whichever is latest. The float model
with the known DC of the case (``to_float``) is kept for two reported
figures: the loss of the DC rule itself in the ``evm_dc`` check (section
5.9) and the ``known`` row of the acquisition statistics (section 5.6).

The fine search, ``eps_frac``, the applied fraction from the listen
detector's correlation at the peak (with a current sample taken as clipped
when it leaves the detector's 16-bit range once the live DC estimate of
``dc_float.py`` is removed), derotation by the NCO law, FFT windows
with ``BACKOFF``, the IFO search and the bin selection with
``j^(-eps_int m)`` follow the specification. The estimator, running phase
and tracking loop follow architecture specification sections 9.12 and 9.13
in floating point, with the same structure as the design and the settings
of the case's ``TRACK_CFG`` and ``RX_TUNE``. Choices that the specification
leaves open, and the points where floating point replaces the design's
arithmetic, are listed below. An RTL that differs in them can differ in
EVM.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Float model
   * - Smoothing
     - Taps ``[1 2 1] / 4`` within each run of training bins, after the
       ``BACKOFF`` slope is removed, with the two end bins of a run
       unsmoothed, as in the channel estimator
   * - Applied fraction
     - The angle of the complex correlation Gamma, weighted by
       ``CP_WEIGHT / 16`` and limited by ``CP_LIMIT`` as in the interface
       specification (section 3.5), without the 2^-16 quantization
   * - Inner region
     - The design's four-tap interpolator (``scripts/gen_chest_tables.py``)
       over the anchors and the nine inner pilots, after the turn at
       ``BACKOFF + 8`` samples, with the anchors turned by the prediction
       and their own running phase
   * - Running phase
     - Leaky sum of the outer pilots, each turned by the prediction alone,
       in walk order with leak ``2^-RUN_LEAK``. The sum restarts at the
       first pilot after each of the walk's two jumps, and a data
       subcarrier takes the phase after the next pilot of its own run, or
       after the last pilot before the jump (architecture specification,
       section 9.12.9). The prediction enters with weight
       ``PRED_WEIGHT / 8`` times the mean over the trained bins of
       ``sum_a |H_a|^2``
   * - Loop error
     - Phase of the sum of ``z`` over the 46 outer pilots (common phase) and
       phase of adjacent pilot products divided by 16 (slope), both against
       the prediction that the pilots were turned by
   * - Loop
     - Alpha-beta tracker of phase and slope with ``Kp = 2^-KP_SHIFT`` and
       ``Ki = 2^-KI_SHIFT`` (architecture specification, section 9.13.2).
       The rates are updated only from a symbol measured right after the
       one before, and the prediction is weighted once two symbols have
       been measured. The prediction applies to symbol ``m + 2``, the NCO
       frequency ``-Omega / 1280`` from window ``m + 3``, and a lost symbol
       leaves the state alone
   * - Search mask
     - The front-end block power of an antenna is taken over the 64 raw
       samples that end at T0 plus ``HOLDOFF``, where the search starts.
       The front end's block boundaries are not modelled, nor that the
       design judges an antenna idle in LISTEN by its block after the last
       gain step, or by the last one of PREROLL, and keeps an antenna that
       has no block at the current gain
   * - DC estimate
     - An estimate kept within the 272 samples after a restart is stale,
       as in the architecture specification (section 9.17.3). The interface
       specification (section 7) calls only estimates from before the
       restart stale, under which rule 2 would never be reached. For the
       pairing cycle, two cycles after the strobe of the pair's current
       sample, the listen detector takes the estimate that includes that
       sample's own update, because the estimator's registers change at
       the strobe (architecture specification, sections 9.1.5, 9.1.6 and
       9.4.1)

4.5 Bit-true models
-------------------

``bittrue.py`` holds the conditioning of any number of gain steps and the
burst's gain log (interface specification, sections 7.1 and 7.2), the fine
engine's integer sums, winner, metric, powers, clip counts,
masks and ``fft_exp`` (section 5.5, angle in floating point), the NCO phase
law (section 5.8), the IFO metric ``Q(s) = 8 Lambda(s) - W Z(s)`` with the
DC bin of ``Z`` taken from its smaller neighbour and a floating-point
logarithm (interface specification, section 3.5), and the demapper and beat
packing of the interface specification. The fine engine model also applies
the contrast test and the antenna exclusion of interface section 3.6
exactly, in integers, and forms the angle over the burst mask (over the
search mask when the burst mask is empty). The float model applies the same
rules in floating point, with the search mask taken from the block power of
the raw samples. Its clip count starts at the first sample of the last run
of constant recorded gain that reaches 16 samples past T0 plus
``HOLDOFF`` plus ``LATENCY``, which is the gain frozen for the burst. Its
overdrive boundary is the newest change of the recorded gain word, among
the last 21 from ``T0 - 1343`` on, whose earlier period lay more than ``H``
dB above that gain, each change saturated to -32..31 dB before the sum. The
bit-true fine engine takes the boundary from the burst's gain log.
``round`` is half up by default. The demapper check also accepts half away
from zero on exact ties and reports their number. ``fft_bittrue.py``
computes the flow graph of the FFT (architecture specification, section
9.9) on integers.

``applied_fraction`` forms the fine engine's applied fraction and
``CP_USED`` from ``eps_frac``, the correlation ``Gamma`` of the detection
record, its clip flag, the listen antenna, the burst mask and the
``CP_WEIGHT`` and ``CP_LIMIT`` fields of ``TRACK_CFG``, exactly as the
specification gives them once the angle of ``Gamma`` is known.
``cp_angle`` takes that angle in floating point and rounds it to 16 bits,
as the model of ``eps_frac`` does, so neither angle is bit-exact. The
design's 24-bit CORDIC of 20 iterations stays within 1 LSB of it for a
``Gamma`` whose larger part is at least 2^12 (architecture specification,
section 9.6), and the same CORDIC modelled in integers also stayed within
1 LSB for 3,000 random vectors of 16 to 4,096 in magnitude.
``applied_fraction_outcomes`` therefore gives every result that an angle
within 1 LSB can give, and a comparison with ``SYNC_APPLIED`` must accept
any of them. Next to the limit on ``|d|`` the set holds results with
``CP_USED`` both set and clear.

``dc_select.py`` replays the DC estimators and the choice of a burst's
estimate (interface specification, section 7.6) on the recorded raw samples
and gain words, bit-true or in floating point, and gives every gain period
of the burst's log its own estimate. The rank 3 entries are scaled by the
sum of the steps since they were kept, saturated to -32..31 as each step is
added (architecture specification, section 9.17.3). The float model takes
its choice in floating point (section 4.4). Every step in the record
restarts the regime ``LATENCY + 1`` samples
after the gain word changed at the antenna, detection is taken 37 samples
after T0, and each job's PREROLL starts at ``window_start - 1344``, so a job
that starts late is not modelled. No case compares it with the design yet,
because the testbench records no DC estimate. The cases of section 5.9
compare the EVM near DC instead.

4.6 Self-test
-------------

``python3 dv/model/test_model.py`` checks the model alone. It covers the PN
sequence, the training symbol's symmetries and 4:1 structure, pilot
positions, Gray mapping and LLR signs for every MCS, beat counts, the LLR
order of every ``eps_int`` against the order in which the FFT bins leave
(with the two examples of interface section 5.2), the gain table,
conditioning and NCO continuity, the fine metric peak in float and
bit-true, acquisition with h = (1, j, -1, -j), ``eps = 0.7``, the IFO
search at +-16 and -512, the IFO metric (``W = 0`` equal to the ratio
metric, the DC rule and 142 terms for every shift, a neighbouring shift
that wins the ratio metric and loses with the charge, the tie rule), the
contrast test on a tone in float and bit-true, the exclusion of an antenna
that clips only in the training symbol, clips before a gain step left out
of the count in float and bit-true (and counted when the step lies before
the window), ``H`` for ``TARGET`` from 0 to 255, the overdrive boundary of
hand-built logs (``D`` at and one below ``-H``, the newest qualifying step,
sums saturated once, indices across 2^32), 8 and 9 clips before the
boundary in float and bit-true, clips of a milder period not counted and
those of a milder period before the boundary counted, the dead-antenna
reference without
the saturated antenna, the front-end power law, the listen rules (the
angle of Gamma on I/Q corrected samples of an imbalanced burst within 0.002
spacings of the offset, where the raw samples miss it by more than 0.005, a
peak kept on T0 after a clipped prefix and a step of 3 dB down late in the
training symbol, where the mean of squares moves it 44 samples late, a
metric of at most 1 on a stretch stuck at full scale, no peak within
1,024 samples of the start of capture, the noise metric of a DC error
common to both samples, and a burst detected with capture started 1,150
samples before T0 but not 1,090, and a search that reaches before the
start of capture failing), the float chain's EVM at 30
dB in 256QAM, the checks themselves on model-made records, with injected
faults that must fail, and the self-test of the bit-true back end. The
model-made records carry ``SYNC_APPLIED`` and ``rec_acq.txt``, with the
correlation of the float model's listen peak scaled to its metric at 2^15
and the applied fraction of ``bittrue.applied_fraction`` on the recorded
values. The rule of section 5.7 must take a reported ``EPS_INT`` one step
off only with a total within 0.05 spacings of the truth. The float model's
running phase must take, for every ``eps_int``,
the pilot that the bit-true model takes for each outer data subcarrier,
and the examples at the walk's jumps of architecture specification section
9.12.9. Its loop must weight the prediction only after two measured
symbols and keep its rates across a gap. The genie chain on the receiver's
clock must equal the resampled one at 0 ppm, and at 20 ppm and 60 dB reach
-37 dB while staying more than 10 dB above the resampled chain, whose
interference it keeps. The DC
tests replay a noise-free RFIC whose DC scales with its gain. A burst with
gain steps in its cyclic prefix and training symbol must take the scaled
pre-step estimate within 1.5 units (raw x 16) of the DC at the new gain,
and the burst right behind it must inherit that estimate. Without a settled
estimate before the steps only the live estimate is left, and without a
step a periodic estimate is taken. A run of full-scale samples on two
antennas inside PREROLL must leave the bit-true estimates unchanged and the
float ones within 1e-9 of those of the same record without it. After a ramp
of three steps that has settled, and a DC that moved during the ramp, a step
late in the training symbol must take the entries of the ramp's last gain
within 1.5 units, in bit-true and float, and not those kept before the ramp.
The pre-step scaling, the estimate for the samples before the step and
their use in the conditioning are checked against the gain table. On the same record the float receiver's DC replay
must take the estimates of the floating-point sequencer model for both
bursts, and its samples must keep less than one unit of DC before and after
the recorded step, which fails when the estimate at the old gain is not
removed before the step. A search restarted on a later peak must keep the
estimate and period DCs chosen for the first peak, with the gain log of its
own T0, also where its own T0 would take another estimate.

4.7 Bit-true back end
---------------------

``bt_backend.py`` models the channel estimator, the tracking loop and the
equalizer bit by bit (architecture specification, sections 9.12 to 9.14),
and ``bt_backend_check.py`` compares a case with it. The model starts from
the FFT output of each burst in ``rec_fft.txt``, which is itself compared
with the FFT model, from the burst's ``EPS_INT``, ``EPS_INT_VALID`` and
``BURST_MASK`` in its ``SYNC`` record, from the job's MCS and NSYM, and from
``RX_TUNE`` and the ``RUN_LEAK`` and ``PRED_WEIGHT`` fields of
``TRACK_CFG``. It forms the least-squares estimate, CSI and ``CSI_ref`` of
the training symbol and, for every data symbol, the requests of all 880
subcarriers, the equalized values, weights and pilots, the loop's NCO
updates and predictions, and the LLRs through the demapper of
``bittrue.py``. Values are formed per subcarrier and the LLRs are then put
in the order of interface specification section 5.2
(``numerology.llr_order``), so the model does not depend on the order in
which the estimator works. A lost symbol, and every symbol of a burst whose
training symbol was lost or whose integer offset is not valid, gives zero
values and zero LLRs.

Each data symbol is estimated with the prediction that the loop sent for
it, which is zero and unweighted for data symbols 1 and 2. Every outer
estimate is turned by the predicted phase and slope. The outer pilots, as
sent to the equalizer, give the pilot observations, and these are summed
with the leak in the walk order (``walk_order``, the LLR order of the outer
subcarriers with their 46 pilots in place). The walk jumps twice, from +440
to -440 and from -72 to +72, which splits it into three runs
(``walk_runs``). The sum starts at zero in every run, so the first pilot
after a jump sees its own observation alone. The running phase after each
pilot is the angle of that sum plus the prediction's weight, from the
loop's normalization and CORDIC. A data subcarrier takes the running phase
after the next pilot of its own run, or, where its run has no further
pilot, after the last pilot before the jump. In data symbol 1 the
subcarriers before the first pilot take zero. An anchor takes the running
phase right after its own pilot. With ``RUN_LEAK = 0`` every running phase
is zero, so the prediction alone turns the estimates.

The loop restarts at data symbol 1 of every burst. It takes each measured
symbol's innovation against the prediction that the symbol's pilots were
turned by, and after every data symbol it sends the NCO update for
``m + 3`` and the prediction for ``m + 2``, which includes the phase
``A(n)`` that its own NCO frequencies add to window ``n``. ``Omega`` and
``R`` are updated only when the symbol follows the last measured one
(``m - mb = 1``). After a lost symbol, or when symbol 1 was lost, only
``Psi`` and ``Sl`` move. The predictions are weighted once two symbols of
the burst have been measured, so in a burst without losses the first
weighted prediction is the one for data symbol 4. A lost symbol leaves the
state alone and still sends both updates, so the prediction advances by the
symbol index. The specification leaves the points below open, and the
model reads them as listed.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Point
     - Reading of the model
   * - Turn of an outer data estimate
     - One rotation by ``angle_of(f, sgp) + thp + c`` modulo 2^16, so the
       10-bit rotator rounds the sum once
   * - Pilot observation of ``p_j = -1``
     - The full-precision sum is negated before the shift by ``E``
   * - Inner region
     - Interpolated and turned back as before, with no further turn by the
       prediction or the running phase
   * - Slope innovation ``ea``
     - ``alpha + sgp_sent`` in full precision, ``ea`` wrapped to 32 bits
   * - ``F(n)`` in ``A(n)``
     - The frequency sent with ``apply_index = n``, 0 for windows 1 to 3
   * - Prediction for ``m + 2 > NSYM``
     - Not sent by the loop
   * - First run without a pilot (``S`` = +434 or -79)
     - Its data subcarriers take zero in every symbol, the angle of the
       empty sum
   * - Base index after an update across a gap
     - Set to ``m``, as after any update

The arithmetic follows the rounding steps that the architecture
specification gives in sections 9.12.3 to 9.12.6, 9.13.1 and 9.14.3. The
CORDIC of section 9.6 is modelled with arctangent constants rounded to
nearest, a turn towards the x axis chosen by the sign of ``y`` (``y >= 0``
turns clockwise) and the angle rounded half up to 16 bits. Section 9.6 does
not state these three points. They are the usual choices, and the loop
updates of the release RTL agree with them in every case of ``make test``
that runs the back-end check. Zero
outputs carry a zero ``CSI_ref`` (section 9.12.8), so their weight is 255.

The check needs the FFT record, so each case that uses it sets
``"rec_fft": true``. ``pcn_tb_backend_monitor`` then also writes
``rec_backend.txt`` with the lines listed below, and the check reads the
block descriptors and the lost flags from it. A line with another number of
words fails the check. A burst's records are those with its tag from its
training block up to the next training block with the same tag. Its loop
updates are those with its serial from its training block up to the next
training block with the same serial, so repeated tags and a reset in the
middle of a job are handled.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Kind
     - Line
   * - ``B``
     - ``cycle B tag index kind lost serial`` at the first output of every
       FFT block
   * - ``Q``
     - ``cycle Q tag index lost freq pilot pilot_sign first final_bin
       ant_mask`` followed by ``y`` and ``h`` of the four antennas (re, im)
       and ``csi csi_ref``, per estimator request
   * - ``P``
     - ``cycle P tag index lost freq re im pilot_sign first`` per pilot
   * - ``N``
     - ``cycle N apply_index freq phase serial`` per NCO update
   * - ``L``
     - ``cycle L apply_index phase slope weighted serial`` per prediction,
       phase and slope signed

The ``backend`` check reports the results below for every job that
produces LLRs. A job whose snapshot, training block or data blocks are
missing fails. A lost data block may end before the job does, because a
lost symbol needs no bins.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Result
     - Pass criterion
   * - ``backend job N requests``
     - Every estimator request of the job in ``rec_backend.txt`` has exactly
       the model's ``y``, ``h``, ``csi`` and ``CSI_ref``, which tells an
       estimator fault from an equalizer fault
   * - ``backend job N eq``
     - Every equalizer output of ``rec_eq.txt`` has exactly the model's
       value and weight for its subcarrier and its symbol's lost flag, and
       every symbol has the 825 data subcarriers in the LLR order
   * - ``backend job N llr``
     - Every beat of the job equals the model's beat in lanes, ``TKEEP``
       and ``LOST``
   * - ``backend job N loop``
     - Every pilot of the burst equals the model's, and the NCO updates and
       predictions of the burst equal the model's in number, order and
       every field

The cases whose description sets ``"backend": true`` use the check. They
are listed below.

.. code-block:: text

   smoke                    evm_256qam_30db          long_burst_tracking
   mcs_qpsk_bp              mcs_16qam_bp             mcs_64qam_bp
   mcs_256qam_bp            stall_data_lost          stall_training_lost
   stall_estimate_handover  clip_after_preroll       clip_burst_only
   latency_sweep_0          latency_sweep_3          limit_done_info_stall
   limit_pair_n1_holdoff    limit_stall_next_job     pair_n1_holdoff96
   pair_n1_r512             pair_n2_r512             tags_wrap_n1

``dv/model/test_bt_backend.py`` tests the model on values derived by hand
from the specification, and ``make test-model`` runs it. It checks ``2H``
at three training bins, the smoothing of an impulse and an unsmoothed run
end, a flat channel through the least squares within 3 LSB, ``csi``,
``CSI_ref`` and the antenna mask, rotations by 0, 1/8, 1/4 and 1/2 turn and
500 random ones, the slope angle, the inner region of a flat channel (below
-30 dB), the quarter turn of ``y`` and the rotation by a prediction, the
reciprocal over every power of two and 20,000 random inputs (within
2^-17.6 + 2^-18), equalized values against ``z K 256 / (4 csi)`` within the
bound of section 9.14.3 for every scale, the weights, and CORDIC angles
within 1 LSB.

The running phase is tested on synthetic spectra of four antennas. The walk
must be the LLR order with the 46 outer pilots for seven values of
``eps_int``, and a reference pilot's observation must lie in [2^14, 2^15),
with the sign, the mask and the 24-bit saturation checked by hand. The leaky
sum, the choice of the next pilot, the zero vector and the saturation of the
sum are also worked by hand. The runs of the walk must be the three
stretches from ``S`` for every ``eps_int``, and the restart of the sum and
the choice of pilot are worked by hand at both jumps. On the whole walk with
``S`` at +82, -431, +434 and -79, the data subcarriers next to a jump must
take a pilot of their own run (for ``S = +82``, +434 to +440 take +433, -440
to -433 take -432, -79 to -72 take -80 and +72 to +80 take +81), and the
first pilot of each run must see its own observation and the weight alone.
For 151 values of ``eps_int`` in data symbols 1 and 2, every data subcarrier
must take the next pilot of its own run, or the last one before the jump. A
common phase must come out within 3 LSB after every pilot and leave the
outer bins below -45 dB (above -10 dB with ``RUN_LEAK = 0``), and the
anchors must bring the inner region below -45 dB (above -35 dB without). For
four phase ramps and slopes, at leaks of 1 to 3, the running phase must stay
within 3 LSB of the same leaky sum in floating point, restarted where the
pilots change sign, and a ramp must leave the outer bins below -28 dB (above
-18 dB without). On a ramp of 10^-4 turns per subcarrier the running phase
of the data subcarriers next to a jump must be within the distance to their
pilot, plus four pilot spacings of lag before a jump, and 4 LSB. The test
also checks the zero phase before the first pilot of data symbol 1, the
pilots turned by the prediction alone, a weighted prediction of one
reference pilot that halves the first pilot's angle, and estimates turned by
the prediction alone at ``RUN_LEAK = 0``.

The loop is checked against ``A(n)``, the state, the NCO update and the
prediction after a first update, a lost symbol and an innovation, all worked
by hand, and against the weighted flag and the predictions up to NSYM. Also
by hand, an update across a gap and a burst whose symbol 1 is lost must
leave ``Omega`` and ``R`` alone and weight the predictions only after the
second measurement. Driven by pilots of a residual of 0.014 spacings and a
slope of 2 x 10^-5 turns per subcarrier, its frequency must come within
0.1 % of the residual, its slope within 2 x 10^-7 turns per subcarrier and
its prediction within 10^-4 turns from symbol 61 on, with and without three
lost symbols. At ``KP_SHIFT = 1`` and ``KI_SHIFT = 3`` the prediction must
be within 10^-4 turns from symbol 41 on. At ``KP_SHIFT = 1`` and
``KI_SHIFT = 2`` it must also be within 10^-4 turns from symbol 41 on after
one run of 8 lost symbols, and from symbol 101 on with one symbol in three
lost. Two patterns diverge when the rate gain is scaled by the gap, and both
must settle. With two symbols in three lost at ``KP_SHIFT = 0`` and
``KI_SHIFT = 0`` the prediction must be within 10^-4 turns from symbol 101
on. With one symbol in 13 measured at ``KP_SHIFT = 1`` and ``KI_SHIFT = 2``,
``Omega`` must keep its value from symbol 1, and for a residual of 10^-3
turns per symbol every prediction error must stay within 13 residuals over
``Kp``. A noise-free 16QAM burst with a lost symbol and a QPSK burst with a
phase ramp on every data symbol must decode without error. The comparisons
of the check are run on model-made records and must fail on a changed
estimate, ``csi``, value, weight, lane, lost flag, pilot, NCO frequency,
prediction phase, slope and weighted flag, an extra prediction and a changed
subcarrier order, and the former ``L`` line must be refused.

5 Test cases
============

5.1 Case schema
---------------

A case is one JSON file in ``dv/tests/cases``. Its top-level keys are given
below. Keys not listed are copied to the derived ``case.json`` unchanged.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Key
     - Meaning
   * - ``name``, ``description``
     - Case name and one line of purpose
   * - ``group``
     - ``regress`` or ``stats``. Statistics shards are long and may run in
       parallel
   * - ``seed``
     - Seed of bits, channel and noise
   * - ``level_dbfs``, ``snr_db``, ``channel``, ``eps``, ``ppm``
     - Sections 4.2 and 4.3
   * - ``bursts``
     - List of bursts with ``t0`` or ``gap`` (samples of silence after the
       previous burst), ``mcs``, ``nsym``, optional ``eps``, ``level_db``,
       ``channel``, ``kind`` (``decoy``). A burst's ``eps`` holds from 64
       samples before its cyclic prefix to the next burst's
   * - ``tones``
     - Continuous tones added at the receiver on all four antennas, each
       with ``freq`` (subcarrier spacings), ``level_dbfs`` and optional
       ``start`` and ``stop`` samples
   * - ``jobs``
     - List of jobs (section 5.2)
   * - ``series``
     - ``count`` equal bursts, one job each, ``spacing`` samples apart, T0 at
       a random position of a ``window_len`` window. With ``eps_int_range``
       every burst draws its integer offset from that range and its
       fractional part from +-``eps_frac_max`` (default 0.4)
   * - ``mix``
     - ``count`` jobs drawn from the seed. A share ``empty_share`` are
       noise-only windows, the others bursts of random MCS (from ``mcs``)
       and 1..``max_nsym`` symbols, with windows of 1,024..2,048 samples and
       at least ``gap`` samples of silence between bursts
   * - burst ``snr_db``, ``peak_at_gain``
     - SNR of the burst at any level (section 4.3), and a level at which the
       largest magnitude of the strongest antenna, without noise, is 2,047
       LSB at that gain word. ``truth.json`` gives each burst's resulting
       ``level_db``
   * - ``float_clips``
     - ``all`` (default) or ``final_gain``, the clip rule of the float
       model (section 4.4)
   * - ``listen_fault``
     - The default sequence waits for ``LISTEN_ANT_FAULT`` after ``ARM``
   * - ``iq_imbalance``
     - ``[alpha, beta]`` per antenna, the RFIC's quadrature imbalance
       (``iq`` lines of ``channel.txt``)
   * - ``boosts``
     - Stretches of one antenna taken at a higher RFIC gain, each ``{ant,
       from, to, db}`` (``boost`` lines of ``channel.txt``)
   * - ``config``
     - Register fields by register, for example
       ``{"RX_CFG": {"IFO_RANGE": 512}}``. ``AGC_CFG.TARGET`` may be
       ``noise`` or ``auto`` (section 5.5)
   * - ``program``
     - APB program in steps (section 5.3). Without it the default firmware
       sequence runs
   * - ``bp``
     - Sink backpressure in percent from the start
   * - ``rf_latency``
     - RFIC gain latency in samples, also written to ``AGC_LIMITS.LATENCY``
   * - ``irq_enable``
     - ``IRQ_ENABLE`` value (default 0x1F)
   * - ``stats``, ``stats_group``
     - Statistics shard and the group it is merged into
   * - ``stats_min_bursts``, ``stats_ifo_exact``
     - Bursts the group needs (default 500), and whether every integer
       offset of the group must be right
   * - ``stats_known_dc``
     - The group also prints the figures of the float model with the DC of
       the case removed, which are not checked (section 5.6)
   * - ``stats_ifo_paired``
     - Every burst that the float model decides right must also be right in
       the RTL
   * - ``rec_fft``
     - Written to ``tb_args.txt`` as ``rec_fft``, which turns on
       ``rec_fft.txt``. A case with the ``fft`` check sets it as well
   * - ``checks``
     - Checks to run (section 5.7)
   * - ``max_cycles``, ``extra_cycles``
     - Watchdog, or cycles added to the estimated one

``AGC_CFG.EN`` is written as 0 unless the case sets it, because the reset
target drives the gain to its limit on a noise-only PREROLL.

5.2 Jobs
--------

A job names its burst (``burst``) or has none (a noise-only window). Its
window is ``window_start`` and ``window_len`` (default 2,048), or is placed
so that T0 lies ``t0_offset`` samples after the window start (default half
the window). ``mcs`` and ``nsym`` default to the burst's. The key
``expect`` says what the job must produce, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - ``expect``
     - Outcome
   * - ``burst``
     - Default with a burst. Status and an exact LLR packet, no lost symbol
   * - ``timeout``
     - Default without a burst. No status and no beats
   * - ``lost_some``
     - At least one lost data symbol
   * - ``lossy``
     - Lost symbols allowed
   * - ``training_lost``
     - Every symbol lost and ``EPS_INT_VALID`` clear
   * - ``truncated``
     - Packet cut by a reset, no count or ``TLAST`` check
   * - ``bad_job``, ``dropped``
     - No beats. A dropped push gets no tag
   * - ``either``
     - A burst that a limit may lose. The job counts as ``burst`` when a
       packet opens with its tag and as ``timeout`` otherwise, and is
       checked as such. Its tag must be unique in the case

``burst_mask`` overrides the expected burst mask, and ``after_reset`` marks
a job pushed after a ``RESET`` step, whose window is given in stimulus
indices and converted to the block's sample count. ``latency_max`` sets the
first-LLR bound of one job, and ``sync`` or ``ber`` set to false leave the
job out of that check. ``ber_symbols`` limits the ``ber`` check of one job
to the data symbols it lists (1 to NSYM), each of which must be delivered
without the lost flag. ``listen_ant`` is the listen antenna expected in the
job's search (default ``RX_CFG.LISTEN_ANT``, another one after failover),
and ``cp_used`` overrides the ``sync`` check's option of that name. ``preroll_from`` is the sample at which a job pushed
late begins its PREROLL, and the float model's listen history starts there.

5.3 Program steps
-----------------

Each step of ``program`` expands into operations of ``prog.txt``. Register
names may replace addresses in ``W``, ``R``, ``E`` and ``RD``, and every
other operation is copied unchanged. The steps are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Step
     - Operations
   * - ``CONFIG``
     - Writes of every configuration register and ``IRQ_ENABLE``
   * - ``PUSH j``
     - ``JOB_START`` and ``RX_JOB`` of job ``j``, and its tag
   * - ``ARM``, ``DISARM``
     - ``RX_CTRL`` write
   * - ``SYNC_WAIT``
     - ``IRQ 1`` and ``SYNC``
   * - ``SYNC_OR_TIMEOUT``
     - ``IRQ 5`` and ``SYNC``, for statistics shards
   * - ``JOB_DONE j``
     - ``DONE`` with the job's tag and ``IRQ 2``
   * - ``DONE_WAIT j``
     - ``DONE`` with the job's tag only
   * - ``JOB_TIMEOUT``
     - ``IRQ 4``
   * - ``IRQ_WAIT name ..``
     - ``IRQ`` on the named ``IRQ_STATUS`` bits
   * - ``REGMAP``
     - Reset value of every register, then every access type while the
       block is idle (section 5.4)
   * - ``ERR bits``
     - Read check of ``ERR_STATUS``, its clear and ``IRQ 10``
   * - ``COUNTERS``
     - ``RD`` of the counters and status registers
   * - ``RESET n``
     - Reset, tag counter back to 0. The preceding ``WAITS`` gives the
       stimulus index of the block's new sample 0

The default sequence is ``CONFIG``, backpressure, up to eight pushes,
``ARM``, one ``SYNC_WAIT`` or ``JOB_TIMEOUT`` per job after its expected
outcome (pushing the ninth job and later ones as the queue drains), one
``DONE_WAIT`` per job with LLRs and ``JOB_DONE`` for the last, then
``COUNTERS``. ``JOB_DONE`` is a single sticky bit, so only the last wait
reads and clears it. Every wait has the case watchdog as its timeout.

Tags wrap after eight pushes. The checks match the n-th job that carries a
tag with the n-th snapshot, packet and equalizer run of that tag.

5.4 Register map step
---------------------

``REGMAP`` reads every register and compares it with its reset value
(``SAMPLE_COUNT`` only for a clean response). Every RW register but
``RX_CTRL``, ``RX_JOB`` and ``TRACK_CFG`` is written with all ones, read
back as its field mask, written with zero and restored. ``TRACK_CFG`` takes
all ones with ``PSLVERR`` and keeps its reset value, takes every field at
its largest value with ``CP_WEIGHT`` at 16, and then refuses, with
``PSLVERR`` and no change, the same word with ``CP_WEIGHT`` at 17 and a
word holding only ``CP_WEIGHT = 17``. It is then written with zero and
restored. A write to every RO register must end
with ``PSLVERR`` and leave the value. A write of all ones to a W1C register
that holds no event must read back zero. ``RX_CTRL`` is checked with ``ARM``
on an empty queue and with ``CNT_CLEAR``, which reads as zero. A push of all
ones while disarmed is queued, and a push of zero is dropped with
``BAD_JOB`` and ``ERROR``, which are then cleared. Reads and writes at ten
offsets outside the map must end with ``PSLVERR``. ``GAIN_STATUS.GAIN`` is
expected at 64 after reset, the gain word on ``rf_gain_o``.

5.5 AGC targets
---------------

``TARGET = noise`` sets the target to the median noise power of the
antennas before the first burst. ``TARGET = auto`` with
``agc_target_offset_db`` sets it to the listen antenna's power over the
first training symbol plus the offset, and with ``agc_noise_offset_db`` to
the noise power minus the offset. Powers are taken at gain word 64 and
converted to ``log2`` in 2^-3 units.

5.6 Acquisition statistics
--------------------------

The shards ``acq_e07_s00`` to ``acq_e07_s09`` and ``acq_e57_s00`` to
``acq_e57_s09`` hold 50 bursts each (NSYM 1, QPSK, 10 dB, ``multipath4``,
``FINE_CFG.THRESH`` 0x2000), one job per burst. ``acq_stats.py`` pairs the
n-th snapshot of a shard with its n-th job. A snapshot counts only with the
job's tag and T0 in its window. The float model runs on the same recorded
samples. The figures below are defined alike for both sides.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Figure
     - Definition
   * - Timing correct
     - ``max_delay + BACKOFF - 256 <= timing_index - true <= BACKOFF``, so
       the training window is free of inter-symbol interference
       (-216..8 for ``multipath4``)
   * - IFO correct
     - Timing correct and ``eps_int`` exact
   * - Fractional MSE
     - Mean of the squared circular ``eps_frac`` error over timing-correct
       bursts, in dB

The target passes when the RTL's probabilities are no more than 2 points
below the float model's and its MSE no more than 1 dB above, with at least
500 bursts per offset.

The same twenty shards run again with ``ACQ_TUNE.IFO_CHARGE = 0`` as
``acq_w0_e07_s00`` to ``acq_w0_e57_s09``, with the float model in the same
setting. They run in ``make test-stats-long``, not in ``make test``.

On the current RTL with the current float model, ``make
test-stats-long`` passed all twenty shards and the judgement, with
the figures below as RTL / float model on the same recorded samples.

.. list-table::
   :header-rows: 1
   :widths: 28 10 18 18 26

   * - Group
     - Bursts
     - Timing correct (%)
     - IFO correct (%)
     - Fractional MSE (dB)
   * - ``acq_w0_e07`` (eps = 0.7)
     - 500
     - 100.0 / 100.0
     - 98.8 / 98.8
     - -37.12 / -37.12
   * - ``acq_w0_e57`` (eps = 5.7)
     - 500
     - 100.0 / 100.0
     - 97.4 / 97.6
     - -37.08 / -37.08

At the default charge the same bursts give 100.0 % and 99.6 % IFO correct.
The RTL and the float model decide every burst alike but one. In burst 17
of ``acq_w0_e57_s04`` (``eps_int`` 6, ``eps_frac`` -0.300) both sides take
the same timing and search mask and apply the same fraction within
3 x 10^-6 (-19972/65536 in the design, -0.304751 in the float model). The
float model's metric is a near tie there, 8118.137 for shift 5 and
8118.147 for shift 6. That difference is far below the 1/64 step of the
design's logarithm, and the float model decides 6 where the design
decides 5.

The integer-offset statistics ``acq_ifo_flat10`` to ``acq_ifo_mp30`` hold
200 bursts per group at 10 and 20 dB and 500 at 30 dB, for the flat channel
of the regression cases and for ``multipath4``. Every burst draws
``eps_int`` from -16..16 and ``eps_frac`` from -0.4..0.4, so the reported
fraction never wraps. The groups pass as above against the float model,
and at 30 dB every integer offset of the RTL and of the float model must be
right.

The run of ``make test`` (``test-stats``, default ``ACQ_TUNE``) on the
release RTL passed every group with the figures below, each as RTL / float
model on the same recorded samples. At 30 dB neither side decided a burst
wrong.

.. list-table::
   :header-rows: 1
   :widths: 28 10 18 18 26

   * - Group
     - Bursts
     - Timing correct (%)
     - IFO correct (%)
     - Fractional MSE (dB)
   * - ``acq_e07`` (eps = 0.7, multipath, 10 dB)
     - 500
     - 100.0 / 100.0
     - 100.0 / 100.0
     - -37.12 / -37.12
   * - ``acq_e57`` (eps = 5.7, multipath, 10 dB)
     - 500
     - 100.0 / 100.0
     - 99.6 / 99.6
     - -37.08 / -37.08
   * - ``acq_ifo_flat10`` (Flat, 10 dB)
     - 200
     - 100.0 / 100.0
     - 99.5 / 99.0
     - -52.27 / -52.27
   * - ``acq_ifo_flat20`` (Flat, 20 dB)
     - 200
     - 100.0 / 100.0
     - 100.0 / 100.0
     - -61.89 / -61.89
   * - ``acq_ifo_flat30`` (Flat, 30 dB)
     - 500
     - 100.0 / 100.0
     - 100.0 / 100.0
     - -72.24 / -72.24
   * - ``acq_ifo_mp10`` (Multipath, 10 dB)
     - 200
     - 100.0 / 100.0
     - 99.5 / 99.5
     - -36.98 / -36.98
   * - ``acq_ifo_mp20`` (Multipath, 20 dB)
     - 200
     - 100.0 / 100.0
     - 100.0 / 100.0
     - -38.11 / -38.11
   * - ``acq_ifo_mp30`` (Multipath, 30 dB)
     - 500
     - 100.0 / 100.0
     - 100.0 / 100.0
     - -37.36 / -37.36

The charge weight was chosen from the float model's error rates, measured
by ``make stats-ifo-charge`` (``dv/model/ifo_charge.py``). Each row holds
1,000 bursts with the fine search at the true T0, ``IFO_RANGE`` 16 and
``eps_int`` uniform over the range. A decision is wrong when ``eps_int``
plus the reported ``eps_frac`` misses ``eps`` by half a spacing or more.
The flat rows draw a complex Gaussian gain per antenna, the multipath rows
use ``multipath4``, and the edge-fade rows are ``multipath4`` channels drawn
until the summed
channel power of the four antennas at a training run edge (f = +-72 or
+-440) is at least 6 dB below its mean. The wrong-decision rates in percent
are given below.

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 12 12 12 12

   * - Channel
     - SNR dB
     - W = 0
     - W = 2
     - W = 4
     - W = 6
     - W = 8
   * - Flat
     - 10
     - 0.50
     - 0.10
     - 0.10
     - 0.30
     - 0.40
   * - Flat
     - 20
     - 0.30
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - Flat
     - 30
     - 0.20
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - Multipath
     - 10
     - 2.30
     - 1.00
     - 0.60
     - 0.70
     - 0.70
   * - Multipath
     - 20
     - 2.20
     - 0.40
     - 0.20
     - 0.20
     - 0.20
   * - Multipath
     - 30
     - 3.90
     - 0.20
     - 0.10
     - 0.00
     - 0.00
   * - Edge fade
     - 10
     - 11.10
     - 5.00
     - 2.60
     - 1.60
     - 1.70
   * - Edge fade
     - 20
     - 8.00
     - 1.10
     - 0.30
     - 0.00
     - 0.00
   * - Edge fade
     - 30
     - 16.30
     - 2.00
     - 0.50
     - 0.10
     - 0.10

Every weight from 2 up lowers the error rate several times against
``W = 0``, the ratio metric of the training-sequence reference. Weights 4
and 6 differ by less than the spread of 1,000 bursts except in the
edge-fade rows, where 6 is lower. The reset value is 4 (1/2).

The shards ``acq_ifodc_<offset>`` and ``acq_ifodc_long_<offset>_s00`` to
``_s03`` hold one integer offset each, at which a training bin or the empty
bin next to a training run falls on FFT bin 0. The offsets and what they
measure are listed below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - ``eps_int``
     - On FFT bin 0 and the shift it concerns
   * - +72
     - The strong bin f = -72, which the zone charge of shift 71 replaces by
       its smaller neighbour, so 71 against 72 rests on ``Lambda``
   * - -72
     - The weak bin f = +72, the same for shift -71. ``Lambda(-72)``
       subtracts bin 0
   * - +71, -71
     - The empty bin f = -71 or f = +71, which the strong term of
       ``Lambda(72)`` or the weak term of ``Lambda(-72)`` takes in
   * - +441
     - The empty bin f = -441, which the strong term of ``Lambda(440)``
       takes in
   * - -440
     - The weak bin f = +440, which ``Lambda(-440)`` subtracts

Every burst has 10 dB SNR in ``multipath4``, ``eps_frac`` from -0.4..0.4,
T0 at a random place of its 2,048-sample window, ``IFO_RANGE`` 512 and
``ACQ_TUNE`` at its reset value (``IFO_CHARGE`` 4). Every antenna carries a
raw DC of 38 - 22j, -41 + 15j, 19 + 44j and -29 - 35j LSB at gain word 64,
about 45 LSB or -33 dBFS. That is up to 2 % of full scale per component,
of the order that the offset calibration of a direct-conversion RFIC can
leave, and the front end must remove it. Left in the samples, it would
put 22 dB more power than the noise into FFT bin 0, 5 dB above a strong
training bin. What the front end's estimate leaves is the estimate's own
noise, because the estimate averages about 400 to 1,600 noise samples. The
float model's estimates on these records leave 3.0 LSB per antenna at the
median, 7.1 LSB at the 95th percentile and 15.3 LSB at most. At the
median that puts about two thirds of a noise bin's power into bin 0.

As in every case, the float model subtracts the DC estimates of the
interface specification (section 7) that it forms itself (section 4.4).
These groups set ``stats_known_dc``, so ``acq_stats.py`` prints the float
figure with the case's DC removed as well, which is not checked.

``make test-stats-ifodc-long`` runs four shards of 50 bursts per offset and
passes as the other groups, at 200 bursts per offset. ``make test`` runs
one shard of 10 bursts per offset as its own group. At 10 bursts the
2-point limit allows no net loss against the float model, and such a group
must in addition decide right every burst that the float model decides
right (``stats_ifo_paired``). The table below gives the integer-offset
correct detection and the fractional MSE of ``make test-stats-ifodc-long``
on the current RTL with the current float model, and the detection of the
short shards from the last run of ``make test-stats``. The
long target passed all 24 shards and the judgement, and the RTL and the
float model with its own DC estimate decided every burst alike.

.. list-table::
   :header-rows: 1
   :widths: 10 9 11 13 13 24 20

   * - ``eps_int``
     - Bursts
     - RTL (%)
     - Float, estimated DC (%)
     - Float, known DC (%)
     - Fractional MSE, RTL / float (dB)
     - Short shard, RTL / float
   * - +71
     - 200
     - 97.5
     - 97.5
     - 100.0
     - -37.12 / -37.12
     - 10 / 10 of 10
   * - +72
     - 200
     - 99.0
     - 99.0
     - 99.0
     - -36.82 / -36.82 (known DC -36.76)
     - 9 / 9 of 10
   * - -71
     - 200
     - 99.5
     - 99.5
     - 99.5
     - -37.37 / -37.37
     - 10 / 10 of 10
   * - -72
     - 200
     - 91.5
     - 91.5
     - 93.5
     - -37.81 / -37.81
     - 9 / 9 of 10
   * - +441
     - 200
     - 99.0
     - 99.0
     - 99.0
     - -37.33 / -37.33
     - 10 / 10 of 10
   * - -440
     - 200
     - 100.0
     - 100.0
     - 99.5
     - -37.43 / -37.43
     - 10 / 10 of 10

Every group passes. Because both sides decide alike, the errors are those
of the metric next to the DC bin and of the residual DC, not of the fixed
point. At -72 the known DC recovers only 2 of the 8.5 points lost, because
the zone charge of shift -71 sees the training bin on bin 0 only through
its neighbour, so the metric itself decides poorly there. At +71 the
residual DC of bin 0, which ``Lambda(72)`` takes in, costs 2.5 points, and
with the known DC every burst is decided right. At -440 the known DC loses
one burst that both sides decide right with the estimate.

5.7 Checks
----------

``check.py`` runs the checks that the case names, prints one line per check
and closes with ``N passed, M failed``. A missing or unparsable record file
fails every check that needs it. The checks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Key
     - Pass criterion
   * - ``sync``
     - The first snapshot with the job's tag has its timing index within
       ``timing_tol`` (a number or ``[low, high]``) of the truth, ``eps_int``
       as decided below, ``eps_frac`` within ``eps_frac_tol`` spacings
       (circular), and
       the expected ``EPS_INT_VALID``, ``START_SC`` (from the true
       ``eps_int`` and from the reported one) and ``BURST_MASK``
       (``ANT_MASK`` less dead and saturated antennas), with
       ``METRIC_PEAK`` at or above ``FINE_CFG.THRESH``. A job that must
       time out may leave no snapshot of its own. The applied fraction is
       checked as in section 5.7.1
   * - ``nco_loop``
     - Every data window of the burst from ``from_window`` (default 4) to
       NSYM runs in ``rec_nco.txt`` with a non-zero loop frequency. The
       frequencies of all windows are printed in subcarrier spacings
   * - ``backend_rate``
     - Back-end cycles per data symbol at most ``max_cycles`` (default
       4,096) plus ``slack`` (default 8), from ``rec_backend.txt``, and no
       symbol lost (section 5.7.2)
   * - ``irq``
     - Bits of ``expect`` seen and bits of ``absent`` never seen, in the IRQ
       records and the ``IRQ_STATUS`` reads
   * - ``err``
     - The same on the ``ERR_STATUS`` reads
   * - ``reads``
     - Last read of a register (or a ``field``) against ``eq``, ``min``,
       ``max``. ``read`` picks another read by its position, and a list of
       such bounds judges several reads of one register
   * - ``snapshot``
     - ``SYNC_FREQ`` read after a lone ``SYNC_TIMING`` read belongs to the
       same burst, and the next status is kept for the next ``SYNC``
   * - ``framing``
     - One packet per job with LLRs, split at ``JOB_FIRST``. Exact LLR and
       beat count, ``SYM_FIRST`` and ``TKEEP`` per symbol, zero unused lanes,
       ``TLAST`` only on the last beat, tag, ``START_SC`` on every beat
       equal to the truth's and to the snapshot's, lost flags per whole
       symbol with zero LLRs, LLRs in -31..31
   * - ``ber``
     - Hard decisions of the LLR signs against the bits (zero counts as an
       error), lost symbols left out, bit error rate at most ``max``. A
       job's ``ber_symbols`` restricts the count to those data symbols
   * - ``evm``
     - EVM of the equalizer values (``rec_eq.txt``, 2^-8 PAM units) against
       the transmitted symbols, at most ``max_db``, and at most
       ``vs_float_db`` above the float model's EVM on ``rec_rf.txt``. A case
       that measures a stated impairment sets ``min_db``, which the EVM must
       reach. The subcarrier order of each symbol is checked too. With
       ``known_dc`` the figures of ``evm_dc``'s report are printed as well
   * - ``evm_dc``
     - EVM of the equalizer values of the data subcarriers whose FFT bin
       lies within ``half_width`` bins of bin 0 (``|f + eps_int| <=
       half_width``, default 8, true ``eps_int``), at most ``vs_float_db``
       above the float model's EVM on the same subcarriers and symbols.
       An ``INFO`` line, which is not judged, gives the EVM near DC and
       over the burst of the design, of the float model and of the float
       model with the known DC of the case, and the loss of the DC rule
   * - ``dc_band``
     - EVM of the equalizer values of the data subcarriers within
       ``half_width`` bins of bin 0 (as for ``evm_dc``), at most
       ``max_gap_db`` (default 10) above the EVM of the other data
       subcarriers of the same symbols. No model takes part
   * - ``dc_true``
     - For each job of ``jobs``, ``SYNC_POWERx`` against the training
       energy that the case's own DC leaves, formed as for ``dc_power``
       (section 5.9) with the float model's gain log only. The bound is the
       change of that energy for a DC error of ``dc_tol`` LSB (default 4)
       at the final gain plus one count, so it holds whatever estimate the
       model takes
   * - ``demap``
     - LLRs of ``rec_llr.txt`` equal to the bit-true demapper on the values
       and weights of ``rec_eq.txt``
   * - ``latency``
     - First beat of the job minus the cycle of T0's strobe, at most ``max``
       (default 15,360)
   * - ``kept``
     - The float model's listen detector finds a peak that is stronger than
       the burst's, fails the float fine search and lies at most
       ``apart_max`` samples before T0. A polled ``ACQ_STATE`` of SEARCH
       comes before T0's strobe, the search is still running with
       ``CNT_FALSE_ALARM`` at 0 at least ``HOLDOFF`` + 64 samples after T0,
       and the count then rises
   * - ``gain_log``
     - For each job of ``jobs``, the gain log of the interface specification
       (section 7.1), formed from the gain changes in ``rec_rf.txt`` before
       the job's status and the T0 of the search that passed (its request's
       centre plus 1,023). The first ``SYNC_GAIN`` read after the status
       must give that log's step count, ``LOG_FULL`` and the job's tag. For
       a job of ``overflow`` the span must hold more steps than the log, or
       the check fails with ``gain log overflow not reached``. For a job of
       ``pushed_out`` the span must hold exactly 21 steps with an older
       step before it, which the log has pushed out. With
       ``last``, one entry per job, the log's last step must lie at
       ``index`` and no later than ``LATENCY`` + 4 samples after the float
       model's listen candidate (``LATENCY`` + 5 with ``restore``), and
       that candidate must lie ``candidate`` samples (default 0) before T0
   * - ``restart_dc``
     - For each job of ``jobs``, the float model must take the burst's
       search as a restart (section 4.4), and its EVM within eight bins of
       DC with the estimate that the burst's own T0 would choose must be at
       least ``min_gap_db`` (default 3) worse than with the estimate of the
       first T0. The ``evm_dc`` check then tells the two rules apart
   * - ``log_wait``
     - For each job of ``jobs``, run with ``AGC_CFG.DC_SCALED`` set, the
       passing search must be a restart of a search that did not end. The
       delay from each request's detection (``rec_acq.txt``) to the request
       is taken, and the first request's must exceed the restarted one's by
       exactly the wait ``W`` of the interface specification, section 3.4.
       With ``K`` steps in the first T0's gain log, ``W`` is ``K + 3`` when
       the float model's first estimate is scaled and ``K + 2`` when it is
       taken as it is, and 2 and 0 with an empty log. The restarted T0's log
       must hold a step, so that a second wait would show
   * - ``abort``
     - The float model finds a weaker peak before the burst's. A polled
       ``ACQ_STATE`` of SEARCH comes before T0's strobe and holds for the
       3,650 cycles of a search (architecture specification, section 5.5),
       and every polled ``CNT_FALSE_ALARM`` is 0
   * - ``fft``
     - Every block of ``rec_fft.txt`` has each offset once per antenna, bins
       in natural order and one exponent, and an SQNR against NumPy's FFT
       scaled by ``2^(1 - exp)`` of at least ``sqnr_db`` over unsaturated
       bins
   * - ``fft_sat``
     - The bit-true FFT of each recorded training and data block, at the
       block's exponent, saturates exactly the bins that the record flags.
       The ``ERR_STATUS``, ``IRQ_STATUS`` and ``CNT_FFT_SAT`` reads that the
       program makes after each job show ``FFT_SAT`` and ``ERROR`` set
       exactly when one of its blocks saturated on an antenna of the burst
       mask, and a count step equal to the number of such blocks
   * - ``acq``
     - One IRQ record and one snapshot per job of a statistics shard
   * - ``backend``
     - Every equalizer output, LLR beat, pilot and loop update of the job
       equal to the bit-true back-end model of section 4.7
   * - ``evm_float``
     - EVM loss of every job with LLRs against the float model on the same
       recorded samples, judged by the job's kind (section 5.12). Writes
       ``evm_float.json``
   * - ``outcomes``
     - The last ``CNT_JOB_DONE`` and ``CNT_TIMEOUT`` reads equal the number of
       jobs that the stream shows received and timed out. The outcome of
       every ``either`` job is printed
   * - ``model_outcome``
     - Every ``either`` job, or every job of ``jobs``, is received (a packet
       opens with its tag) exactly when the float model with the DC
       estimates of the rule accepts a burst in its window, and times out
       otherwise. The job's tag must be unique in the case
   * - ``received_or_rejected``
     - Every job with a burst, or every job of ``jobs``, is judged by the
       n-th IRQ record of the program, which must wait once per job. A job
       received there needs its own snapshot with ``EPS_INT_VALID``, the
       reported total offset as decided below, a timing error within
       ``timing_tol`` (default ``[-40, 8]``) and a packet. A job that timed
       out needs ``ERROR`` in that record, ``ALL_EXCLUDED`` in the first
       ``ERR_STATUS`` read after it and no packet. With ``model`` the float
       model must end the job the same way, with the right offset where it
       receives the burst
   * - ``figures``
     - Prints the figures of a limit case as ``FIGURE`` lines, which are not
       judged: per job the gain steps over the cyclic prefix and training
       symbol, whether the float model finds the burst, the status against
       the truth, the first-LLR latency, and the EVM of the design and the
       float model over all symbols and over the first and last
       ``evm_span``, then every read of the registers in ``reads``. A
       figure that cannot be formed fails
   * - ``fine_bittrue``
     - For each job of ``jobs``, ``METRIC_PEAK`` and the ``SYNC_POWERx`` of
       the search mask within ``metric_tol`` and ``power_tol`` (relative,
       default 0.02) of the bit-true fine engine (section 4.5). The engine
       runs on the recorded samples conditioned as the interface
       specification (section 7.2) gives, with the DC estimate that
       ``dc_select.py`` chooses bit-true and the gain log of the searched
       T0
   * - ``late_history``
     - Jobs pushed late, one per reset, each with ``preroll_from``. No
       detection of ``rec_acq.txt`` may lie within 1,024 samples of the
       start of capture (interface specification, section 3.3), no search
       may pass, and the last ``CNT_FALSE_ALARM`` read of the job must equal
       its failed search results
   * - ``search_fails``
     - For each job of ``jobs``, a search request of ``rec_acq.txt`` whose
       peak (its centre plus 1,023) lies within ``peak_tol`` samples
       (default ``[-8, 24]``) of the burst's T0 ends with a result, and the
       block accepts no search of the case: no ``SYNC_DONE`` or status is
       seen, and a ``CNT_FALSE_ALARM`` read after the last result counts
       every result. The result's pass bit is not judged, because the
       sequencer's test of the DC estimate (architecture specification,
       section 9.17.5) is not part of it

The burst's offset is the total ``EPS_INT + EPS_APPLIED`` (interface
specification, section 3.5), and a fraction within about 0.01 of one half
can be applied past it, with ``EPS_INT`` one step from the truth's and the
opposite fraction. The ``sync``, ``framing``, ``ber`` and ``evm`` checks
therefore take the reported ``EPS_INT`` as the burst's when it is within one
step of the truth's and the reported total is within 0.05 spacings of the
truth, and the truth's otherwise. The ``evm_float`` check applies the same
rule to the float model's ``eps_int`` and applied fraction.

5.7.1 Applied fraction
~~~~~~~~~~~~~~~~~~~~~~

For every snapshot that the ``sync`` check takes, the search result in
``rec_acq.txt`` that passed at the snapshot's timing index and
``EPS_FRAC`` before it is found, then the search request before that
result, and the listen detection whose peak index is the request's centre
plus 1,023. The results below are reported per job.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Result
     - Pass criterion
   * - ``searched correlation``
     - The request's ``gamma_re``, ``gamma_im`` and ``cp_clip`` equal the
       detection's, so a kept detection is searched with its own
       correlation
   * - ``search settings``
     - The request's listen antenna equals the job's ``listen_ant``, and
       its ``cp_weight`` and ``cp_limit`` equal the case's ``TRACK_CFG``
   * - ``SYNC_APPLIED of the search``
     - ``EPS_APPLIED`` and ``CP_USED`` equal the search result's, and
       ``SYNC_APPLIED.TAG`` the snapshot's tag
   * - ``CP_USED as the case sets``
     - Only with the option ``cp_used`` (``true`` or ``false``, or the
       job's key): ``CP_USED`` equals it
   * - ``total offset``
     - ``EPS_INT + EPS_APPLIED x 2^-16`` within ``eps_total_tol`` (default
       0.05) spacings of the truth, modulo 1,024, when ``EPS_INT_VALID`` is
       set
   * - ``EPS_APPLIED and CP_USED``
     - The pair is one that ``bittrue.applied_fraction_outcomes`` (section
       4) gives for ``EPS_FRAC``, the detection's correlation and clip
       flag, the listen antenna, ``BURST_MASK``, ``CP_WEIGHT`` and
       ``CP_LIMIT``. The model takes the angle of the correlation in
       floating point, so the outcomes cover the angles within the fine
       engine's CORDIC tolerance. The value of ``bittrue.applied_fraction``
       is printed beside it

An ``INFO`` line gives the residuals of ``EPS_FRAC`` and ``EPS_APPLIED``
against the true fraction in spacings.

5.7.2 Back-end rate
~~~~~~~~~~~~~~~~~~~

A data symbol's FFT block is emitted while the next window is read, so a
block either waits for its window to arrive or, in a backlog, follows the
block before it. The ``backend_rate`` check measures the back end only
where it could be the limit, in two ways.

1. Where two neighbouring blocks of a burst left the FFT at full rate
   (at most 4,096 plus ``slack`` cycles from one block record to the next),
   the interval between the last estimator requests of their symbols.
2. Each block's start is taken against the strobe of the last sample of the
   next window (``T0 + 1280 (m + 1)``). The smallest difference over the
   burst is the block paced by arrival. A block that starts more than
   ``slack`` cycles later than that is in a backlog, and its interval from
   the block before it is taken.

The worst of these intervals must be at most ``max_cycles`` plus ``slack``,
and a burst in which none is found fails. The last block of a burst is
pushed out by a flush or by the next burst and is left out of the second
measure. ``FIGURE`` lines give every block's lag after its window and the
span from the first to the last request of each symbol, which is not judged
because the requests follow the FFT's output. A lost block, a lost beat of
the job or a non-zero last ``CNT_LOST_SYMBOL`` read fails.

5.8 Latency, interference and exclusion cases
---------------------------------------------

The cases below hold several bursts each, so that one simulation covers
many offsets. Bursts of the latency sweep lie 12,000 samples apart, which
lets every job finish before the next PREROLL. Every burst of these cases
is checked for its status, its exact LLRs and bit errors, and for its
first-LLR latency of at most 15,360 cycles where it carries data. In the run
of ``make test`` on the release RTL every burst of the sweep took 13,035
cycles to its first LLR whatever the offset. The pairs' worst second burst
took 15,103 cycles (``case-pair_n1_r512``) and 15,359 cycles at ``HOLDOFF``
96 (``case-pair_n1_holdoff96``).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Cases
     - Content
   * - ``latency_sweep_0`` .. ``latency_sweep_5``
     - 46 single bursts at ``IFO_RANGE`` 512 and ``eps = eps_int + 0.2``,
       for ``eps_int`` from -512 to 480 in steps of 32 and -441, -440,
       -439, -434, -72, -66, -1, 0, 1, 78, 79, 439, 440, 441 and 511
   * - ``pair_n1_r16``, ``pair_n2_r16``, ``pair_n1_r512``,
       ``pair_n2_r512``
     - Three back-to-back pairs each, the second burst's cyclic prefix
       right after the first burst, first burst of NSYM 1 or 2. At
       ``IFO_RANGE`` 16 the offsets are 16, 15 and -16, at 512 they are
       79 and -434 (first outer pilot latest out of the FFT) and -72.
       The sweep showed no dependence of the latency on the offset, so
       these are the offsets that the order makes hardest
   * - ``pair_n1_holdoff96``
     - The pairs of ``pair_n1_r512`` with ``HOLDOFF`` at 96, the largest
       value for which the interface specification (section 3.4) states
       the bound for a burst right after a one-symbol burst. The second
       burst of each pair took 15,359 cycles in ``make test`` on the
       release RTL
   * - ``tags_wrap_n1``
     - Ten back-to-back one-symbol bursts with 4 ppm sampling offset and a
       residual carrier offset, so the tags wrap while loop updates flow
   * - ``latency_chain_gap256``
     - Three chains of a one-symbol burst, 256 samples of silence, a
       second one-symbol burst and a two-symbol burst whose cyclic prefix
       starts right after it, at ``IFO_RANGE`` 16 and ``HOLDOFF`` 32. The
       first LLR of every burst is held to 15,360 cycles
   * - ``latency_chain_four``
     - Two chains of four one-symbol bursts 256 samples apart and a
       two-symbol burst right after the fourth, judged as
       ``latency_chain_gap256``
   * - ``tone_alone``, ``tone_then_burst``
     - A tone at -10 dBFS, 200.3 spacings, alone in a window. The job must
       time out without a status, with at least one false alarm, and a
       burst after the tone must then be acquired
   * - ``tone_under_burst``
     - A burst at 10 dB SNR under a tone 10 dB below it at 123.37
       spacings, acquired and decoded, EVM within 0.5 dB of the float model
   * - ``clip_burst_only``
     - Antenna 0 about 14 dB (gain 4) above the others, clipping only while
       the burst is present. It stays in the search mask and is saturated
       by its clips (254 in the span). A saturated antenna is no dead
       reference, so the other three antennas are not dead, and their own
       metric at the winner is above 3/4 (interface specification, section
       3.6). Antenna 0 must count in ``CNT_EXCLUDED``, and the burst must be
       decoded from the other three antennas, as the float model receives it
   * - ``clip_burst_full``
     - Antenna 0 about 24 dB (gain 12) above the others, clipping only
       while the burst is present. It must leave the search mask by block
       power, count in ``CNT_EXCLUDED``, and the burst must be decoded from
       the other three antennas
   * - ``clip_after_preroll``
     - Three bursts. The second has antenna 2 about 22 dB above the others
       and starts 421 samples after its job's PREROLL has ended, so the
       antenna's last block power is still that of noise and it stays in
       the search mask. It is saturated by its clips and is no dead
       reference (interface specification, section 3.6), so the burst
       mask must be 0xB, the fractional offset must be formed
       without it (``eps_frac`` within its tolerance), and the burst must
       be decoded with EVM within 0.5 dB of the float model, as must the
       first and third, and the third job's PREROLL overlaps the second
       burst
   * - ``sat_listen_step``
     - Antenna 3 at full scale at every gain, and the burst of
       ``level_reset_30``, whose gain steps all fall in LISTEN. The block
       that antenna 3 measures after each step must keep it out of the
       search, and the burst must be decoded from the other three antennas
       with EVM within 0.3 dB of the float model. A design that keeps the
       antenna in the search fails the burst's search as a false alarm,
       and the job times out
   * - ``gain_log_reach_in``, ``gain_log_reach_out``
     - A tone 20 dB above the noise-level target ends before the burst,
       and the AGC steps the gain back up with ``STEP_INDEX`` 4403. The
       burst is placed so that this is sample ``T0 - 1343`` (kept in the
       burst's gain log) or ``T0 - 1344`` (dropped). Both bursts must be
       acquired and decoded with every antenna. The sequencer's assertion
       on the gain log of every search request fails in the second case
       when the older step is not dropped
   * - ``gain_log_kept``
     - The tone and burst of ``limit_kept_detection`` with the AGC on
       (``INIT_GAIN`` 30, ``TARGET`` 60, ``MAX_STEP`` 1, ``DEADBAND`` 0,
       ``SETTLE`` 0, ``LATENCY`` 0), so the gain climbs by 1 dB every 66
       samples from the start of PREROLL until the tone holds the listen
       antenna at ``TARGET``, about 300 samples before the tone's correlation
       window. A gain that climbed through that window would restart the
       listen antenna's DC estimate at every step and hold the tone's metric
       near 0.3, below the threshold of 0.375. The tone's search fails, and
       the burst detected during it is kept. Its ``SYNC_GAIN`` must match the
       log that the ``gain_log`` check forms from the steps at the antenna
       for the burst's own T0, which holds fewer steps than the tone's span.
       It must be decoded from the other three antennas without bit error
       and within 0.5 dB of the float model. In ``make case-gain_log_kept``
       the last steps fell at 3,435 and 3,565, the log held 9 steps against
       13 in the tone's span, and the burst was decoded at -31.96 dB against
       -31.89 dB for the float model. ``gain_log_overflow`` fills the log
       beyond its 21 steps
   * - ``gain_log_overflow``
     - The overflow of the interface specification (section 7.3). With
       ``MAX_STEP`` 1, ``DEADBAND`` 0, ``LATENCY`` 0, ``SETTLE`` 0 and
       ``TARGET`` 178, above every block, the gain climbs by 1 dB every 66
       samples from ``INIT_GAIN`` 40, and every step restarts the listen
       antenna's DC estimate. ``ANT_MASK`` holds all four antennas,
       ``HOLDOFF`` is 0, ``LISTEN_CFG.THRESH`` 0.447 and ``SEARCH_WIN`` 16.
       Marker tones of one or two samples at 40 dBFS clip, so they stay out
       of the DC estimate, and enter the listen sums as current samples at
       5,724, 5,744, 5,982 and 6,001 (T0 is 6,000). Each lowers the metric of
       the 256 windows that hold it. The markers are zeroed on the other
       three antennas. The first candidate comes 19 samples before T0, two
       samples after the 21st step of the burst's span, and the window of its
       search misses the burst, so the search fails. The burst's own peak at
       T0 is weaker and is kept, because the metric stays below the threshold
       between the two. The listen antenna is saturated from T0 + 200 to
       T0 + 1,000 and the other antennas from T0 + 1, which fills 42 samples
       of the block that each of them measures after the 21st step. Every
       antenna's last block then reads at least 176, the search mask is
       empty when the first search fails, and the attack step that follows
       is the 22nd step of the span, the bound of section 7.3 at ``d`` = 19.
       The ``gain_log`` check counts the 22 steps at the antenna and expects
       ``LOG_FULL`` with 21 steps. The burst must keep its status and exact
       LLR count with one false alarm and all four antennas in its mask. The
       markers distort the listen antenna's training symbol, and the
       saturation covers the first data symbol, which sets ``FFT_SAT`` (not
       judged), so the burst's bit errors are not judged. Its integer offset
       depends on the phases of the markers, so a change of the markers must
       be checked against it again. A second job, pushed after the status
       with the listen and AGC settings at their reset values and all four
       antennas, must be decoded without bit error. The design reported the
       first peak at 0.475 and the burst's at 0.460
       (``make case-gain_log_overflow``)
   * - ``gain_log_overflow_data``
     - The stimulus and checks of ``gain_log_overflow``, with the bit
       errors of the burst's second data symbol, which is clean on the air,
       counted against a bound of 0 (``ber_symbols``). The markers that
       place the two peaks lie inside the burst's training symbol and spoil
       the listen antenna's channel estimate, which the combiner still uses,
       so the bound no longer judges the overflow alone. The design had 1
       error in 1,650 bits in ``make case-gain_log_overflow_data``, and 149
       with the listen antenna alone in ``ANT_MASK`` (known-issues list)
   * - ``clip_step_late``
     - A burst 14 dB above the noise-level target with ``MAX_STEP`` 2,
       ``SETTLE`` 228 and ``LISTEN_CFG.THRESH`` 0.92. The AGC is frozen
       from the listen candidate, which at the reset threshold comes about
       150 samples before ``T0`` for this burst. The raised threshold
       delays it to about 17 samples before ``T0``, so the fifth gain step
       of 2 dB, the fourth inside the training symbol, has ``STEP_INDEX``
       22 samples before ``T0`` (checked within ``T0 - 40 .. T0 - 1``).
       Antenna 2 is 13 dB above the listen antenna and clips often at the
       final gain. It must leave the burst mask by its clip rate, and with
       the plain count against ``SAT_LIMIT`` it would stay in the mask.
       Antenna 0 clips on 51 samples before the final gain among ``d^ -
       BACKOFF .. d^ + 1023``, above the limit of 48 of the second
       saturation test, and must leave it too. The burst must be received
       on antennas 1 and 3 (0xA, ``CNT_EXCLUDED`` 1), whose metric at the
       winner is above 3/4, and decoded with a BER of at most 0.001
   * - ``clip_step_after_t0``
     - The burst and AGC settings of ``t0_step_last`` (section 5.9), whose
       fifth gain step reaches the antenna at T0 + 8, after the training
       symbol, with antenna 2 at a channel gain of 10.5, 21 to 23 dB above
       the others, and ``DEAD_SHIFT`` 8 so that the others are not taken as
       dead. No sample of the training symbol is at the final gain, and
       antenna 2 clips on 524 of the span's samples before it, so the
       antenna must leave the burst mask (0xB, ``CNT_EXCLUDED`` 1) with
       ``STEP_INDEX`` 6,006, five steps in the log and ``GAIN`` 54. The EVM
       must be within 0.3 dB of the float model, which leaves the antenna
       out as well
   * - ``stall_estimate_handover``
     - Burst A (256QAM, two data symbols) and burst B right after it on
       another flat channel, with an LLR stall of 16,000 cycles from A's
       first beat. B's integer-offset result is held while A's second
       symbol still has jobs to issue, and that symbol must still be
       equalized with A's estimate (bit-true back-end check, BER at most
       0.001, no lost symbol)
   * - ``dc_short_gap``
     - Three pairs of bursts with gaps of 100, 200 and 300 samples between
       the end of one burst and the cyclic prefix of the next, no DC in the
       stimulus, offsets that put FFT bin 0 on a data subcarrier. Every
       burst's EVM must be within 0.5 dB of the float model
   * - ``dc_carry_over``
     - Four bursts 12,000 samples apart with no DC in the stimulus, at
       offsets that put FFT bin 0 on a data subcarrier. Every burst's EVM
       must be within 0.5 dB of the float model
   * - ``dc_settle_snapshot``
     - PREROLL starts at sample 2,806, so the periodic estimate taken at
       sample 2,816 has averaged ten samples. The 256QAM burst (two data
       symbols, 30 dB, ``eps`` 15.3) has T0 4,389, so ``T0 - 1343`` (3,046)
       lies between that estimate and the end of the settling window at
       3,078, before the burst's cyclic prefix at 3,110. The burst must take
       the estimate at the end of the settling window (rule 4 of the
       interface specification, section 7.6), as the float model does, and
       both EVM figures must be within 0.3 dB of the float model. The
       design reached -34.04 dB next to DC against -34.00 dB for the float
       model. A float model that takes the ten-sample estimate as valid
       reaches -23.06 dB there (-31.51 dB over the burst, against -32.15
       dB), so a design that did the same would fail ``evm_dc``
   * - ``alarm_in_wait_n1``, ``alarm_in_wait_n2``
     - ``HOLDOFF`` 40, ``IFO_RANGE`` 512, no DC wait. A first burst of NSYM
       1 (or 2) at T0 4,000, then a decoy on the listen antenna alone with
       its peak 2,300 samples later (1,280 more behind the two-symbol
       burst), which the fine search rejects. The decoy is searched while
       the first burst's reader waits for the next burst. A one-symbol
       burst follows with T0 899 samples after the decoy, detected after
       that search has failed, and a one-symbol burst with its prefix 42
       samples behind it, too far for a wait. The listen antenna is 20 dB
       down on the bursts and leaves every burst mask. Every burst must be
       received with one false alarm, and every first LLR must come within
       15,360 cycles, which the delay table of the interface specification
       (section 3.4) gives for this chain
   * - ``holdoff_chain_255``
     - Three one-symbol bursts with gaps of 9 and 30 samples at ``HOLDOFF``
       255 and ``IFO_RANGE`` 512. By the delay table the third burst's
       training read starts about 8,620 cycles after its T0, past the
       capture margin, so its symbols would be lost with ``tready`` high.
       ``HOLDOFF`` 255 lies above the limit of ``LISTEN_CFG.HOLDOFF``, and
       every job must be retired with ``BAD_JOB`` at PREROLL, with no LLR,
       no ``OVERRUN`` and ``CNT_LOST_SYMBOL`` at 0
   * - ``holdoff_chain_120``
     - The bursts of ``holdoff_chain_255`` at ``HOLDOFF`` 120 and
       ``BACKOFF`` 8, the largest sum that is accepted. Each burst sends a
       flush block, and by the delay table the second and third bursts
       start 2,032 and 3,980 cycles late, with first LLRs 15,419 and 17,367
       cycles after their T0, past 15,360 as the interface specification
       (section 3.4) states for such a chain. The third training read
       starts about 8,085 cycles after its T0, within the capture margin,
       so no symbol may be lost, ``CNT_LOST_SYMBOL`` must stay 0 and
       ``OVERRUN`` clear. Each first LLR is held to the table's figure
       plus 8 cycles of slot phase per burst of the chain
   * - ``holdoff_limit``
     - A job at ``HOLDOFF`` 121 with ``BACKOFF`` 8 and a job at
       ``HOLDOFF`` 0 with ``BACKOFF`` 129 must each be retired at PREROLL
       with ``BAD_JOB``, which is read and cleared after each, with no LLR
       and no time-out. A third job at ``HOLDOFF`` 120 with ``BACKOFF`` 8,
       a sum of exactly 128, must be received without bit error
   * - ``pair_n1_holdoff_mixed``
     - A one-symbol burst of a job at ``HOLDOFF`` 120, the largest accepted
       with ``BACKOFF`` 8, then a two-symbol burst of a job at ``HOLDOFF`` 0
       whose prefix starts 90 samples after it. The configuration is
       changed after the first job's PREROLL. The first burst sends a flush
       block, and with each term of the delay taken at the ``HOLDOFF`` of
       its own burst (``D`` = 2,068 - 360 + 480 = 2,188) the second burst's
       first LLR comes 15,095 cycles after its T0. The case allows 16
       cycles of slot phase on top

5.9 DC after gain steps
-----------------------

The cases below have a per-antenna DC six times the vector of
``dc_gain_step`` (up to 283 LSB at gain word 64, about 2 dB under the data
level of -15 dBFS). It scales with the gain and ``AGC_CFG.DC_SCALED`` is
set, unless the table says that the DC is fixed, in which case the bit is
clear. The AGC runs with ``TARGET`` 127, ``MAX_STEP`` 3, ``DEADBAND`` 2 and
``SETTLE`` 255. In PREROLL the listen antenna's power is that of its DC, 1.3
dB above the target, so the gain stays at 64. A burst 7 dB above the target
then draws one step of -3 dB in its cyclic prefix and, after ``SETTLE``, a
second one inside its training symbol. ``STEP_INDEX`` must lie in the
training symbol, and where the table gives a final ``GAIN`` it is checked
too, so a change of the AGC that moves the steps fails the case rather than
passing it untested. Every case runs 256QAM at 30 dB SNR on the flat
channel of the other DC cases, with offsets that put FFT bin 0 on a data
subcarrier.

Every burst is checked for its status, events, framing, BER (at most
0.001) and demapping, and for two EVM figures against the float model on
the same recorded samples, each at most 0.3 dB worse: the whole burst
(``evm``) and the data subcarriers within eight bins of the DC bin
(``evm_dc``). The float model removes the DC estimates of the interface
specification (section 7) as the design does (section 4.4). The ``evm_dc``
check also prints, without judging them, both EVM figures of the float model
with the exact DC of the stimulus removed. The difference is the loss of the
DC rule itself, which the interface specification (section 7) states. The
cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Content
   * - ``dc_step_in_training``
     - One burst (six data symbols, ``eps`` 15.3) whose second gain step
       falls inside its training symbol, so that the DC window after the
       step averages part of the burst. ``GAIN`` 58
   * - ``dc_prev_step_burst``
     - Burst A as above (two data symbols), then burst B 200 samples after
       A has left the air (six data symbols, ``eps`` -46.8, ``IFO_RANGE``
       512). B has no DC estimate of its own and no gain step comes
       between, so it takes A's estimate, which belongs to the gain before
       A's last step. ``GAIN`` 58
   * - ``dc_step_gap_training``
     - As ``dc_step_in_training`` at -17.5 dBFS. A block after the first
       step stays inside the deadband, so the second step comes 581
       samples after the first (``STEP_INDEX`` 3300 to 4000), after the
       regime between them has settled. ``GAIN`` 58
   * - ``dc_fixed_step_two``
     - As ``dc_step_in_training`` with a fixed DC and ``DEADBAND`` 3, so the
       same two steps fall in the cyclic prefix and the training symbol
   * - ``dc_fixed_step``
     - As ``dc_step_in_training`` with a fixed DC. The DC does not fall with
       the gain, so the AGC takes a third step inside the training symbol
   * - ``dc_fixed_set_scaled``
     - As ``dc_fixed_step_two`` with ``DC_SCALED`` set, the wrong setting
       for its fixed DC. The EVM over the burst must also be -20 dB or
       worse (``min_db``), so that a design that ignored the bit fails. Bit
       errors and ``FFT_SAT`` are not judged
   * - ``dc_step_late_training``
     - As ``dc_step_in_training`` at -9 dBFS (``seed`` 98). The fourth step
       falls in the last 320 samples of the training symbol (``STEP_INDEX``
       3680 to 4000)

The run of ``make test`` on the release RTL (``case-NAME``) gave the
results below in dB, as RTL / float model / float model with the exact DC.
The float model follows the gain-log rule.

.. list-table::
   :header-rows: 1
   :widths: 30 24 24 22

   * - Burst
     - EVM
     - EVM within 8 bins of DC
     - Result
   * - ``dc_step_in_training``
     - -32.00 / -32.03 / -32.07
     - -30.82 / -30.79 / -32.06
     - Passes
   * - ``dc_prev_step_burst``, A
     - -32.11 / -32.16 / -32.19
     - -32.51 / -32.39 / -33.46
     - Passes
   * - ``dc_prev_step_burst``, B
     - -32.13 / -32.19 / -32.19
     - -32.87 / -32.87 / -33.42
     - Passes
   * - ``dc_step_gap_training``
     - -32.01 / -32.04 / -32.07
     - -30.71 / -30.76 / -32.09
     - Passes
   * - ``dc_fixed_step_two``
     - -31.94 / -31.95 / -32.08
     - -28.14 / -28.11 / -32.14
     - Passes
   * - ``dc_fixed_step``
     - -31.78 / -31.82 / -32.08
     - -26.00 / -25.96 / -32.03
     - Fails ``ber``, 1.01e-3
   * - ``dc_step_late_training``
     - -31.86 / -31.82 / -32.11
     - -31.67 / -31.65 / -32.35
     - Passes

Every burst is within 0.06 dB of the float model, also within eight bins
of DC. What the bursts lose against the exact DC is the loss of the rule
itself, 0.5 to 1.3 dB next to DC with a DC that follows the gain and 4.0
and 6.1 dB with a fixed one. With the gain log of the interface
specification (section 7.2) every gain period takes its own estimate, so
the three and four steps of the last two cases are all compensated.
``dc_fixed_step`` has a fixed DC and ``DC_SCALED`` clear, so every period
takes the same estimate, and it fails on 40 bit errors in 39,600 bits
against the bound of 1e-3. No case places a single step late in the
training symbol, because the AGC's blocks put a step either within 70 +
``SETTLE`` samples of the burst's start or after a chain of steps. Only the
freeze cases at the end of this section take the last step of such a chain
after T0. The model's own test (``make test-model``) covers a single step
300 samples before T0 and two steps 900 samples apart in one burst.

In ``dc_fixed_set_scaled`` the estimate taken before the two steps of -3
dB is scaled to the final gain, although the RFIC's DC did not change, so
the samples at the final gain keep ``1 - 10^(-6/20)`` (about half) of the
DC, up to 141 LSB, and those between the two steps 0.29 of it. ``make
case-dc_fixed_set_scaled`` gave the figures below as RTL / float model /
float model with the exact DC. The design follows the float model that
makes the same error, and the DC on FFT bin 0 saturates the FFT on seven
blocks (``CNT_FFT_SAT``), which raises ``ERROR``.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Burst
     - EVM
     - EVM within 8 bins of DC
   * - ``dc_fixed_set_scaled``
     - -13.69 / -13.25 / -32.08
     - +1.27 / +2.04 / -32.14

The ramp cases below take their steps upward, inside one training symbol.
A tone at 200.3 spacings covers a first job, which times out, and the
PREROLL of the burst's job, and it ends where the burst's cyclic prefix
begins. The AGC (``TARGET`` at the training power, ``MAX_STEP`` 1,
``DEADBAND`` 1, ``SETTLE`` 40) has pulled the gain down by the tone's level
and climbs back in steps of 1 dB, one every 110 samples from 50 samples
after the tone's end. Two steps fall in the cyclic prefix and the others
inside the training symbol. The burst's window starts 300 samples into its
cyclic prefix, so that no listen sum of the window holds the tone. The DC
is that of the other cases, scaling with the gain with ``DC_SCALED`` set or
fixed with the bit clear. Each case checks the burst as above, the tone's
time-out, ``STEP_INDEX`` inside the training symbol, and ``SYNC_GAIN`` read
after the status, which must count every step of the burst's span with
``LOG_FULL`` clear.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Case
     - Tone at gain word 64
     - Steps inside the training symbol
   * - ``dc_ramp2_scaled``, ``dc_ramp2_fixed``
     - -7 and -6.5 dBFS
     - Two, at 14 and 508 samples into it (``dc_ramp2_scaled``) and at 14
       and 188 (``dc_ramp2_fixed``, T0 9,032, 32 samples later than the
       others, because at T0 9,000 the fixed DC gave one or three)
   * - ``dc_ramp4_scaled``, ``dc_ramp4_fixed``
     - -4 dBFS
     - Four, 14 to 344 samples into it
   * - ``dc_ramp6_scaled``, ``dc_ramp6_fixed``
     - -3 dBFS
     - Six, 14 to 884 samples into it (``dc_ramp6_scaled``) and 14 to
       948 (``dc_ramp6_fixed``)

The run of ``make test`` on the release RTL (``case-NAME``) gave the
figures below, as RTL / float model / float model with the exact DC in dB.
Every case passes but ``dc_ramp6_scaled``, whose bit error rate is 1.64e-3
(65 errors in 39,600 bits) against the bound of 1e-3.

.. list-table::
   :header-rows: 1
   :widths: 26 26 26 22

   * - Case
     - EVM
     - EVM within 8 bins of DC
     - Rule loss near DC
   * - ``dc_ramp2_scaled``
     - -32.14 / -32.16 / -32.42
     - -26.67 / -26.56 / -32.93
     - 6.4
   * - ``dc_ramp2_fixed``
     - -32.18 / -32.16 / -32.18
     - -31.59 / -31.58 / -32.89
     - 1.3
   * - ``dc_ramp4_scaled``
     - -32.04 / -32.06 / -32.44
     - -25.26 / -25.40 / -32.92
     - 7.5
   * - ``dc_ramp4_fixed``
     - -32.15 / -32.21 / -32.43
     - -27.23 / -27.12 / -33.08
     - 6.0
   * - ``dc_ramp6_scaled``
     - -31.48 / -31.49 / -32.42
     - -21.40 / -21.38 / -32.93
     - 11.5
   * - ``dc_ramp6_fixed``
     - -32.30 / -32.33 / -32.42
     - -30.35 / -30.38 / -32.92
     - 2.5

The design is at most 0.14 dB worse than the float model in every case.
The rule loses more next to DC here than in the cases above. Every burst
takes rank 3, the estimates kept before the ramp at its lowest gain while
the tone was present. With ``DC_SCALED`` set the scaling raises their
error with the steps of the ramp, and that error falls on the DC bin. Over
the whole burst the float model stays within 0.93 dB of the exact DC
(``dc_ramp6_scaled``). The float model's gain log counts the same steps as
``SYNC_GAIN`` must.

The freeze cases below place the last gain change of a burst at the latest
sample that the interface specification (section 7) allows. A 64QAM burst
of two data symbols at -15 dBFS, on the flat channel of the DC cases and
without DC, reads a block power of 139 on the listen antenna, 15 dB above
``TARGET`` 98. ``MAX_GAIN`` is 64, so the noise before the burst cannot
raise the gain, and ``FAULT_CFG.FLOOR`` is 0, so that no noise block at
``MAX_GAIN`` is taken as a dead antenna. With ``MAX_STEP`` 2, ``DEADBAND``
2, ``SETTLE`` 235 and ``LATENCY`` 4, the AGC blocks run without a gap from
the start of PREROLL at sample 1,196 (window start 2,540), and the first
block that holds the cyclic prefix (4,716 to 4,779) steps the gain down by
2 dB. The blocks after it read 137, 132, 127 and 119, each more than 2
dB above the target, so each step follows the one before by ``66 + LATENCY
+ SETTLE`` = 305 samples. A block that ends with sample ``n`` moves the gain
word on the strobe of ``n + 2``, so the steps reach the antenna
(``STEP_INDEX``) at 4,786, 5,091, 5,396, 5,701 and 6,006, the fifth decided
on the block from 5,936 to 5,999.

``LISTEN_CFG.THRESH`` is 65,408 (0.998), between the float listen metric at
T0 - 1 and at T0, so the candidate that freezes the AGC is T0 itself. The
loop then changes the gain word on the strobes of samples up to T0 + 3, so a
step decided on the block that ends at T0 + 1 is the latest one, at T0 +
``LATENCY`` + 4, and a restore found in the block that ends at T0 + 2 is
the latest restore, at T0 + ``LATENCY`` + 5. Each pair of cases moves the
burst by one sample against these blocks, so together the cases place the
freeze between the strobes of T0 + 3 and T0 + 4. Every case checks the
burst's status, events, framing, BER (at most 0.001), demapping and EVM
within 0.3 dB of the float model, which takes the same gain log. It reads
``STEP_INDEX``, ``SYNC_GAIN.STEPS`` and the final ``GAIN``, and its
``gain_log`` check requires the last step at the antenna at the same index
and the float model's candidate at T0. The cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Content
   * - ``t0_step_last``
     - T0 5,998. The fifth step is decided on the block that ends at T0 +
       1 and must reach the antenna at 6,006 (T0 + ``LATENCY`` + 4), with
       five steps in the log and ``GAIN`` 54. A freeze that takes hold
       before the strobe of T0 + 3 drops this step and fails the case
       with ``STEP_INDEX`` 5,701 and four steps
   * - ``t0_step_frozen``
     - T0 5,997. The fifth step would reach the antenna at T0 +
       ``LATENCY`` + 5, so the freeze must drop it, leaving four steps,
       ``STEP_INDEX`` 5,701 and ``GAIN`` 56. A loop that still moves the
       gain word on the strobe of T0 + 4 applies the step at 6,006, past
       T0 + ``LATENCY`` + 4, and fails the index, the step count and the
       gain
   * - ``t0_restore_last``
     - T0 5,997, ``MIN_GAIN`` 56, ``CLIP_LIMIT`` 0, and the listen antenna
       at full scale on samples 5,998 and 5,999 (T0 + 1 and T0 + 2). The
       fifth block is taken at ``MIN_GAIN``, ends at T0 + 2 and is
       saturated, so the gain word returns to 58, the gain of the last
       block in range. The restore must reach the antenna at 6,006 (T0 +
       ``LATENCY`` + 5) with ``LISTEN_ANT_FAULT``, five entries in the log
       and ``GAIN`` 58. A restore that needs the loop to run on the strobe
       at which it is applied, as a step does, is dropped, and the case
       fails with ``STEP_INDEX`` 5,701, four steps and no fault
   * - ``t0_restore_frozen``
     - T0 5,996 with the full-scale samples of ``t0_restore_last``, now
       T0 + 2 and T0 + 3. The saturated block ends at T0 + 3, so its check
       falls after the freeze, and the case expects no restore, no
       ``LISTEN_ANT_FAULT``, four steps and ``GAIN`` 56. A fault check
       that still runs on the strobe of T0 + 4 restores the gain at 6,006,
       T0 + ``LATENCY`` + 6, and fails the index, the step count and the
       event

The four cases pass on the release RTL, each in 15 to 20 s of ``make
case-NAME`` like their neighbours. The design's ``STEP_INDEX`` and the
first sample at the new gain in ``rec_rf.txt`` agree in every case, and
``SYNC_GAIN`` counts the step or the restore after T0.

The cases below exercise four rules of the gain log that the interface
specification states for particular sequences (sections 3.3, 7.1 and 7.3).
Each is checked for its status, events, counters, framing and bit errors
as well, and each closes with the result that fails when the rule is
broken.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Content
   * - ``kept_search_timeout``
     - The tone, burst and saturated spans of ``kept_search_step`` with the
       AGC off and a window of 1,400 samples, so that the job's timeout time
       (``window_start + 1432``) passes while the tone's search runs. That
       search fails with an empty search mask, because antennas 1 to 3
       ended PREROLL saturated and the listen antenna is saturated from
       T0 + 185 to T0 + 420, and no gain step can end the wait of the kept
       detection. The job must then end with ``JOB_TIMEOUT``, with
       ``CNT_TIMEOUT`` 1, one false alarm, no status of its own and neither
       ``ALL_EXCLUDED`` nor ``ERROR``. The ``kept`` check shows
       that the burst was detected during the tone's search. A second burst
       7,100 samples later must be received without bit error. A design
       whose timeout did not end the wait would search the kept detection
       once the listen antenna's next block is clear, and would then either
       publish a status with the first job's tag or count a second false
       alarm. The other outcome of the rule, a kept detection searched after
       the timeout time with a search mask that is not empty, is
       ``limit_kept_detection``, whose tone search fails about 270 samples
       after its timeout time
   * - ``restart_search_dc``
     - The decoy and burst of ``limit_abort_search`` (T0 3,500 and 4,300,
       the burst's listen metric about twice the decoy's) at ``eps`` 15.3,
       with the AGC on (``INIT_GAIN`` and ``MAX_GAIN`` 64, ``TARGET`` 68,
       ``MAX_STEP`` 15, ``DEADBAND`` 10) and ``DC_SCALED`` set. The decoy
       draws one step of -14 dB at sample 2,320, inside its own span and
       701 samples before the burst's cyclic prefix. By rule 1 the decoy's
       T0 then takes the estimate from before the step, and the burst's own
       T0 would take one after it. A DC of -54.5 dBFS at gain word
       64 on every antenna, from sample 2,250 to 2,750, enters only the
       estimates after the step. The burst restarts the decoy's search and
       must keep the decoy's estimate, with EVM over the burst and within
       eight bins of DC at most 0.3 dB worse than the float model, which
       follows the restart (section 4.4). ``SYNC_GAIN.STEPS`` must read 0, because the step lies
       in the decoy's span and not in the burst's. A second job repeats the
       pair 10,000 samples later with ``TARGET`` 80, ``MAX_STEP`` 8 and
       ``DEADBAND`` 6, written before its push, so that a step falls in the
       decoy's cyclic prefix and one in the burst's. The decoy's log holds
       two steps and the burst's one (``SYNC_GAIN.STEPS`` 1), and the
       ``log_wait`` check requires the first request to wait four cycles for
       its log and the restarted one none. A design that chose the estimate
       again for the burst's T0 would take the added DC and lose about 12 dB
       next to DC against the float model (``restart_dc``), one that kept
       the decoy's log would read one step too many in both jobs, and one
       whose restarted request waited again would show a difference of one
       cycle instead of four
   * - ``gain_log_zero_step``
     - One 16QAM burst of two data symbols with T0 at the first sample of
       its window, and the AGC on with ``INIT_GAIN`` 64, the word that
       ``rf_gain_o`` holds from reset, ``MAX_GAIN`` 64 and ``TARGET`` 200,
       above any input. The load of ``INIT_GAIN`` at the first PREROLL
       reaches the antenna about T0 - 1340, inside the burst's span, and
       every decision of the loop asks for a step up that ``MAX_GAIN``
       holds at 0 dB. No gain word changes, so ``SYNC_GAIN`` must read 0,
       and ``GAIN_STATUS`` (64) and ``STEP_INDEX`` (0) must keep their reset
       values. The burst must be decoded without bit error and within 0.3 dB
       of the float model. A design that logged a step of 0 dB would count
       at least the load in ``SYNC_GAIN.STEPS`` and show its index in
       ``STEP_INDEX``
   * - ``gain_log_pushed_out``
     - ``gain_log_overflow`` with the first job's window, and with it
       PREROLL and the gain climb, three samples earlier. The steps then
       restart the DC estimate at other samples of the burst, so the tones
       keep their places but take their own frequencies, and
       ``LISTEN_CFG.THRESH`` is 0.527. Of the 22 steps of the climb and the
       attack step, the oldest falls at sample 4,656, one sample before the
       burst's T0 - 1343, and is pushed out of the log when the attack step
       shifts in. The ``gain_log`` check confirms the 21 steps in the span
       and the older step before it, and ``SYNC_GAIN`` must read 21 steps
       with ``LOG_FULL`` clear. The second job is checked as in
       ``gain_log_overflow``. A design that set ``LOG_FULL``
       whenever a step left the log, or judged the pushed-out step one
       sample off, would set the flag. The age limit of that step (2^20
       samples) shows at the ports only after the sample count has wrapped,
       2^31 samples after the step, which no simulation reaches

Each case was also run with a deliberately wrong expectation in a copy of
the checks (the kept burst received, the load of ``INIT_GAIN`` counted as a
step, the log tested for the decoy's T0, a second wait of the restarted
request, ``LOG_FULL`` for any step pushed out), and each failed. The last
run of each case with ``make case-<case>`` gave the results below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Result
   * - ``kept_search_timeout``
     - The tone's search failed at sample 4,731, 199 samples after the
       timeout time, and ``JOB_TIMEOUT`` was seen 6 cycles later, with
       ``CNT_FALSE_ALARM`` 1, ``CNT_TIMEOUT`` 1, ``ERR_STATUS`` 0 and no
       status of the first job. The second burst was decoded without bit
       error
   * - ``restart_search_dc``
     - In the first job the decoy drew one step of -14 dB (64 to 50) at
       sample 2,320, and its search was restarted by the burst's detection
       without a false alarm. ``SYNC_GAIN`` read 0, the EVM was -31.15 dB
       against -31.15 dB for the float model, and within eight bins of DC
       -33.14 dB against -32.93 dB, where the float model with the burst's
       own estimate in place of the decoy's reached -20.29 dB. In the
       second job the steps were -8 dB at 12,306 and -7 dB at 13,288,
       ``SYNC_GAIN`` read 0x2000_0001, the first request came 5 cycles after
       its detection and the restarted one 1 cycle after its own, and the
       EVM was -31.65 dB against -31.68 dB. Neither burst had a bit error
   * - ``gain_log_zero_step``
     - No gain change in ``rec_rf.txt``, ``SYNC_GAIN`` 0, ``GAIN_STATUS``
       0x40 and ``STEP_INDEX`` 0. No bit error, EVM -33.99 dB against
       -34.04 dB for the float model
   * - ``gain_log_pushed_out``
     - The first peak came at 5,981 (0.581) and the burst's at 6,000
       (0.546). The steps from 4,722 to 5,976, 66 samples apart, and the
       attack step at 6,697 were the 21 of the span, and the step at 4,656
       (T0 - 1344) was pushed out. ``SYNC_GAIN`` 0x15, 21 steps with
       ``LOG_FULL`` clear. The second job read 5 steps and was decoded
       without bit error

The cases below place a burst where the store of DC estimates of the
interface specification (section 7.6) must reach back to an estimate taken
no later than its ``T0 - 1343``. Each checks the burst's status, events,
framing, bit errors, demapping, and EVM over the burst and within eight
bins of DC against the float model (at most 0.3 dB worse). The
``dc_power`` check compares ``SYNC_POWERx`` with the training energy that
the model's estimate leaves, over the 383 samples after the design's own
``timing_index`` and conditioned as section 7.2 states. Its bound is the
largest change of that energy for a DC error of 2 LSB at the final gain in
any direction, plus one count, and it prints the DC error that fits the
reported power. The sample at a step index is accepted at either gain,
because the fine engine of release 1.1 scales it with the period before
the step.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Content
   * - ``dc_rule3_after_burst_end``
     - AGC at reset values with ``MAX_GAIN`` 80 and ``IFO_RANGE`` 400, no
       DC, noise 15 dB under ``TARGET`` at gain 80. QPSK burst A (three
       data symbols, 21 dB above the noise, ``eps`` -165.26) takes one step
       in its prefix. Job B starts its PREROLL 380 samples before A leaves
       the air, and burst B (25 dB above the noise, ``eps`` 92.53) starts
       its prefix 360 samples after. B's steps of +6, -8 and -3 dB reach
       the antenna at ``T0 - 1313``, ``T0 - 1227`` and ``T0 - 1141``
       (``STEP_INDEX`` 10,339, ``GAIN`` 69). B must take the estimate
       taken 272 samples after A's end, at ``T0 - 1367``
   * - ``dc_rule3_ramp_then_step``
     - Three 64QAM bursts of one data symbol, about 30 dB above noise at
       ``TARGET``, one every 3,700 samples, with a DC of 400 LSB per
       component at gain word 64 that scales with the gain and
       ``DC_SCALED`` set. The second climbs in four steps to ``T0 - 1835``
       and takes -8, -32 (attack) and +8 dB in its prefix and +3 dB at
       ``T0 - 147``. It must take the estimate of ``T0 - 1563`` scaled by
       the exact sum of the steps since, -29 dB (``dc_power`` on job 1)
   * - ``dc_rule3_training_step_after_burst``
     - The AGC and DC of ``dc_prev_step_burst`` with 35 dB SNR. Two pairs
       of 256QAM bursts, the second of each starting its prefix where the
       first has left the air, 5 dB weaker in the first pair and 5 dB
       stronger in the second. Each second burst takes one step of 3 dB in
       its training symbol (+3 at ``T0 - 505``, -3 at ``T0 - 953``) and
       must take the estimate that the burst before it took, scaled by the
       step
   * - ``dc_first_preroll_own_prefix``
     - The first job after reset, AGC off, noise of 2 LSB, no DC, a flat
       16QAM burst of 250 LSB rms at ``eps`` 190.2 (``IFO_RANGE`` 400), the
       window opening 125 samples before T0. PREROLL starts at ``T0 -
       1469`` and its settling window ends 82 samples into the prefix. The
       burst must take the estimate taken 64 samples into PREROLL
   * - ``dc_attack_fixed``
     - Reset AGC, ``DC_SCALED`` clear, no DC, noise at ``TARGET``, a
       256QAM burst at 30 dB SNR and 35 dB above the noise that takes an
       attack step of 32 dB in its prefix. It measures the row of the
       loss table of the interface specification (section 7.6) for this
       case
   * - ``dc_late_prefix_p1444``
     - The first job after reset pushed at sample 3,000 with its window at
       4,101, AGC off, noise of 2 LSB, no DC, a flat 256QAM burst of 250
       LSB rms at ``eps`` 14.44 with T0 4,301. PREROLL starts at ``T0 -
       1300``, 21 samples before the prefix. The estimates taken 8 and 16
       samples into PREROLL end before the prefix, and the burst must take
       the later one by rule 2. Every later estimate holds part of the
       prefix
   * - ``dc_late_prefix_m1467``
     - As ``dc_late_prefix_p1444`` at ``eps`` -14.67
   * - ``dc_late_prefix_m015``
     - As ``dc_late_prefix_p1444`` at ``eps`` -0.15
   * - ``dc_late_prefix_p712``
     - As ``dc_late_prefix_p1444`` at ``eps`` 7.12
   * - ``dc_late_prefix_m780``
     - As ``dc_late_prefix_p1444`` at ``eps`` -7.8
   * - ``dc_late_preroll_in_prefix``
     - As ``dc_late_prefix_p1444`` with T0 4,251 and ``eps`` -11.02, so
       PREROLL starts 29 samples into the prefix and no estimate ends
       before it. The burst's search must end as a false alarm
       (``search_fails``, ``CNT_FALSE_ALARM``, no ``ALL_EXCLUDED`` or
       ``ERROR``) and the job must time out with no status and no packet
   * - ``dc_late_training_step``
     - As ``dc_late_prefix_p1444`` at ``eps`` 9.37 with the AGC on,
       ``INIT_GAIN`` 67, ``MAX_STEP`` 3, ``SETTLE`` 255 and ``TARGET``
       0.8 dB under the burst at gain word 64. The load of ``INIT_GAIN``
       is a step with ``STEP_INDEX`` ``T0 - 1294``, and the burst must take
       the estimate taken 8 samples after it by rule 2. One step of -3 dB
       reaches the antenna at ``T0 - 973``
   * - ``dc_late_rfic_dc_scaled``
     - As ``dc_late_training_step`` at ``eps`` -12.61 with a DC of 40 to
       70 LSB per antenna that scales with the gain, ``DC_SCALED`` set
   * - ``dc_late_rfic_dc_fixed``
     - As ``dc_late_rfic_dc_scaled`` with the DC fixed across the step,
       ``DC_SCALED`` clear
   * - ``dc_late_rule2``
     - Late first job, PREROLL from ``T0 - 1361``, 30 dB SNR, burst takes rule 2
   * - ``dc_late_rule2_pick``
     - As ``dc_late_rule2`` without ``evm_dc``
   * - ``dc_after_excluded_burst``
     - AGC at reset with ``MAX_GAIN`` 64, noise 30 dB under ``TARGET`` at
       gain 64, no DC, ``LLR_SCALE`` 255. Flat 256QAM bursts of two data
       symbols: A 2 dB under ``TARGET``, S 30 dB stronger with its prefix
       from the sample after A's last data sample, and B at A's level with
       its prefix 30 samples after S's. The AGC is frozen until 256 samples
       after A, so S's attack step comes 66 samples into its training
       symbol, and S must be a false alarm with ``ALL_EXCLUDED`` and
       ``ERROR`` and time out. B's ``T0 - 1343`` is a multiple of 704, so
       the estimate taken there holds the last 101 samples of S. B is
       checked with ``dc_true`` (4 LSB), ``dc_band`` and ``ber``
   * - ``dc_after_excluded_step1``
     - As ``dc_after_excluded_burst`` with ``MAX_STEP`` 1 and two bursts
       at 30 dB SNR. S, 46 dB above ``TARGET``, takes -1 and -32 dB in its
       prefix and steps of 1 dB through its training symbol until ``T0 -
       120``. Every antenna clips on 127 to 153 samples of the span before
       the final gain and on none more than 12 dB above it, so the second
       saturation test rejects S. B, 2 dB weaker, starts its prefix 30
       samples after S's last data sample, and the estimates kept after S's
       last step hold part of S's first data symbol
   * - ``dc_after_noise_alarm``
     - AGC off, a fixed DC of 40 to 80 LSB, ``LISTEN_CFG.THRESH`` 10000 and
       one noise false alarm with its listen peak at 11,869 in a window
       from 3,000 to 16,500. A 256QAM burst 2 dB under ``TARGET`` starts
       its prefix 30 samples after that detection's ``T0 + 1 + 1280
       NSYM``, and is checked with ``dc_true`` against the case's DC,
       ``dc_band``, ``evm`` and ``ber``. The discard after a detection
       that is not accepted leaves it the estimates from before the false
       alarm
   * - ``dc_init_gain_p7432``
     - The first job after reset pushed in time, its window at 1,853 with
       T0 1,853, AGC off with ``INIT_GAIN`` 60, a fixed DC of 100 LSB at a
       random phase per antenna, noise of 2 LSB and a flat 256QAM burst of
       250 LSB rms at ``eps`` 74.32 (``IFO_RANGE`` 128). The load of
       ``INIT_GAIN`` at PREROLL is a step with ``STEP_INDEX`` 514, so the
       64-sample estimate ends 4 samples into the prefix. The burst must
       take the 32-sample estimate and be received with its own integer
       offset, no bit error and the ``dc_band`` check
   * - ``dc_init_gain_p7039``
     - As ``dc_init_gain_p7432`` at ``eps`` 70.39 with T0 1,855
   * - ``dc_init_gain_m7184``
     - As ``dc_init_gain_p7432`` at ``eps`` -71.84 with T0 1,856
   * - ``dc_late_from1300_p7172``
     - As ``dc_late_prefix_p1444`` at ``eps`` 71.72 with ``IFO_RANGE``
       128. The estimates taken 8 and 16 samples into PREROLL end before
       the prefix, and the burst must take the later one and be received
       with its own integer offset, no bit error and the ``dc_band`` check
   * - ``dc_late_from1300_p6381``
     - As ``dc_late_from1300_p7172`` at ``eps`` 63.81
   * - ``dc_late_from1284_p7203``
     - As ``dc_late_from1300_p7172`` at ``eps`` 72.03 with T0 4,285, so
       PREROLL starts at ``T0 - 1284`` and no estimate ends before the
       prefix. The burst's search must end as a false alarm
       (``search_fails``, ``CNT_FALSE_ALARM``, no ``ALL_EXCLUDED`` or
       ``ERROR``) and the job must time out with no status and no packet
   * - ``dc_late_from1264_m7319``
     - As ``dc_late_from1284_p7203`` at ``eps`` -73.19 with T0 4,265, so
       PREROLL starts 15 samples into the prefix
   * - ``probe_late_dc_short``
     - The first job after reset pushed late, AGC off, a flat 256QAM burst
       at 40 dB SNR and ``eps`` -1.53 (``IFO_RANGE`` 16), PREROLL from ``T0 -
       1170`` to ``T0 - 597`` inside the burst. No estimate ends before the
       prefix, and the search and the job are checked as in
       ``dc_late_preroll_in_prefix``

In the ``dc_late_prefix_*``, ``dc_late_training_step`` and
``dc_late_rfic_dc_*`` cases only a short estimate of 8 or 16 samples ends
before the prefix, and the burst takes it by rule 2. These cases also run
the ``dc_band`` check, which allows the design's EVM within eight bins of
DC to be at most 10 dB above its EVM over the other data subcarriers of the
same symbols, and their bit error bound is zero. A late burst with no
estimate that ends before its prefix is not received, so
``dc_late_preroll_in_prefix``, ``dc_late_from1284_p7203`` and
``dc_late_from1264_m7319`` check its false alarm and the job's timeout
instead.

``make case-NAME`` on the RTL of release 1.1, with the model of the store
and choice of the interface specification (section 7.6), gave the results
below as RTL / float model / float model with the exact DC, in dB.

.. list-table::
   :header-rows: 1
   :widths: 30 22 22 26

   * - Burst
     - EVM
     - EVM within 8 bins of DC
     - Result
   * - ``dc_rule3_after_burst_end``, B
     - -16.68 / -27.31 / -27.36
     - -0.18 / -26.68 / -29.20
     - Fails ``evm``, ``evm_dc``, ``dc_power`` (a DC 36 to 43 LSB off)
       and ``ber`` (8 errors)
   * - ``dc_rule3_ramp_then_step``, second
     - -30.84 / -31.16 / -32.01
     - -19.43 / -32.08 / -33.27
     - Fails ``evm``, ``evm_dc`` and ``dc_power`` (18 to 25 LSB off)
   * - ``dc_rule3_training_step_after_burst``, second bursts
     - -31.08 / -32.30 / -32.30 and -36.68 / -37.03 / -37.03
     - -20.65 / -32.87 / -32.84 and -29.81 / -36.57 / -36.70
     - Fails ``evm``, ``evm_dc`` and ``ber`` (2.39e-3)
   * - ``dc_first_preroll_own_prefix``
     - -17.47 / -43.31 / -44.01
     - +0.49 / -40.52 / -45.62
     - Fails ``evm``, ``evm_dc``, ``dc_power`` (6 to 8 LSB off) and ``ber``
       (17 errors)
   * - ``dc_attack_fixed``
     - -26.90 / -26.90 / -32.03
     - -11.75 / -11.74 / -33.19
     - Fails ``ber`` (5.48e-3), the rule's own loss

In ``dc_rule3_ramp_then_step`` the design's ``SYNC_POWERx`` match, to the
count, the energy that the estimate of ``T0 - 1563`` leaves when scaled by
-21 dB, the sum of the steps saturated to -32 after the attack step and
then raised by +8 and +3. ``dc_rule3_training_step_after_burst`` shows its fault
through the EVM only, because the error of its estimate changes the
training energy by less than the bound. The same runs left
``dc_step_after_ramp`` failing ``evm_dc`` (-31.33 against -33.71 dB in
job 0) and ``restart_search_dc`` failing ``log_wait`` (a wait of 4 cycles
where a scaled estimate asks for 5). Every other ``dc_*`` case, ``smoke``,
``gain_log_kept``, ``restart_search_dc`` apart from its wait,
``limit_strong_neighbour``, ``kept_search_step``,
``kept_search_step_scaled``, ``kept_search_late_dc`` and ``dc_carry_over``
kept its result. ``make test-stress`` was not run with this model.

5.10 Signal level sweep
-----------------------

A burst at any level from the listening level up to full scale at the
lowest gain must be acquired with every antenna that does not clip at the
gain the burst is received with, and decoded, unless the saturation tests
of the interface specification (section 3.6) take every antenna. Such a
burst must be rejected as a false alarm, as in the float model. The listening level is the
input level that the AGC, settled on a noise-only PREROLL, places at its
``TARGET``. With the reset settings and the weak noise of these cases the
AGC climbs from 64 to ``MAX_GAIN`` (127) during PREROLL and holds it, so
the listening level is the reset ``TARGET`` (144, 512 LSB rms, -12.04 dBFS)
at gain 127, or -75.04 dBFS at gain word 64. The noise outside the burst
lies 30 dB under it.

Every case holds one 256QAM burst of six data symbols on ``multipath4``
with ``eps`` 0.37 and its own SNR of 30 dB at every level (burst
``snr_db``). All share the seed, so bits and channel are the same
and only the level and the AGC change. The seed gives a channel whose float
EVM at the listening level is near that of the flat 256QAM case. Other
draws of ``multipath4`` can leave the float model itself far worse at this
SNR, because the fractional offset then keeps a residual error whose phase
drift the tracking loop does not remove within six symbols. The job's
window is 4,096 samples with T0 3,500 samples in, so that the AGC has
reached 127 before the burst also with steps of 4 dB. The program reads the
status after ``SYNC_DONE`` or ``JOB_TIMEOUT`` and waits at most 70,000
cycles for the packet, so a lost burst still reaches the counter reads.

The float model counts clips only at the final gain (``float_clips``,
section 4.4). Each case checks the status (timing within -216..8 samples,
``eps_int``, ``eps_frac`` within 0.05 spacings, ``BURST_MASK`` 0xF),
``SYNC_DONE`` and ``JOB_DONE`` seen and no ``JOB_TIMEOUT``, no
``ALL_EXCLUDED``, ``CNT_EXCLUDED`` 0, the exact LLR count, and the EVM of
the whole burst at most 0.3 dB worse than the float model. The cases are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cases
     - Level above the listening level
   * - ``level_reset_00`` .. ``level_reset_45``
     - 0, 20, 30, 34, 36, 38 and 45 dB, AGC at its reset settings
   * - ``level_reset_50`` .. ``level_reset_85``
     - 50, 55, 65, 80 and 85 dB at the reset settings, which bound the
       highest level acquired and decoded
   * - ``level_reset_02``
     - 2 dB at the reset settings. The error stays within ``DEADBAND``, so
       the gain stays at 127 and the burst is received 2 dB above
       ``TARGET``
   * - ``level_reset_fs``
     - 127.6 dB, where the strongest antenna's largest magnitude is just
       2,047 LSB at gain word 0 (burst ``peak_at_gain``). The last of four
       attack steps reaches the antennas 75 samples into the training
       symbol, so the third saturation test of the interface specification
       (section 3.6) takes every antenna. In place of the checks above the
       job must end with ``ALL_EXCLUDED``, ``ERROR`` and ``JOB_TIMEOUT``,
       with no status and no LLR, as in the float model
   * - ``level_step4_00`` .. ``level_step4_fs``
     - The same six levels and 18 dB (one gain step inside the training
       symbol) with ``AGC_CFG.MAX_STEP`` 4. At full scale the last attack
       step reaches the antennas 59 samples into the training symbol, and
       the burst must be rejected as in ``level_reset_fs``
   * - ``level_step4_50`` .. ``level_step4_80``
     - 50, 55, 65, 70 and 80 dB with ``MAX_STEP`` 4. At 50 and 80 dB
       antenna 1 clips on 62 and 94 samples before the final gain among
       ``d^ - BACKOFF .. d^ + 1023``, above the limit of 48 of the second
       saturation test, and the metric of the other three antennas alone
       at the winner is 0.28 and 0.29, below 3/4. In place of the checks
       above these two jobs must end with ``ALL_EXCLUDED``, ``ERROR`` and
       ``JOB_TIMEOUT``, with no status and no LLR, as in the float model
   * - ``level_step6_25``, ``level_step6_27_late``
     - 25 dB, and 27 dB with T0 3,532 samples into the window, with
       ``MAX_STEP`` 6. Five gain steps, two of them inside the training
       symbol
   * - ``level_step1_40``, ``level_step1_45``
     - 40 and 45 dB with ``MAX_STEP`` 1. At 40 dB antenna 1 is saturated
       by its clips at the final gain and the metric of the other three
       antennas alone at the winner is 0.28, below 3/4. At 45 dB antennas
       1 to 3 clip on 141 to 319 samples before the final gain and are
       saturated, which leaves antenna 0 alone in the burst mask. Both
       bursts must be rejected as in ``level_reset_fs``
   * - ``level_step2_45``
     - 45 dB with ``MAX_STEP`` 2. Antenna 1 clips on 68 samples before the
       final gain, above the limit of 48, and the metric of the other three
       antennas alone at the winner is 0.28, below 3/4. The burst must be
       rejected as in ``level_reset_fs``
   * - ``level_step3_45``
     - 45 dB with ``MAX_STEP`` 3
   * - ``level_reset_29_late``
     - 29 dB at the reset settings with T0 3,532 samples into the window.
       Four gain steps of the largest chain at this setting, the last
       inside the training symbol
   * - ``clip_cp_in_preroll``
     - 26 dB at the reset settings, with a window of 2,048 samples that
       starts at the training symbol. PREROLL then ends inside the clipped
       cyclic prefix, and the last PREROLL block power of every lane but
       the listen lane is taken there at a gain 8 dB above the final one
   * - ``level_attack_in_training``
     - 31 dB with T0 3,516 samples into the window, ``INIT_GAIN`` 127,
       ``MAX_STEP`` 1, ``DEADBAND`` 0, ``SETTLE`` 153 and
       ``LISTEN_CFG.THRESH`` 0.25, with ``RX_TUNE.BACKOFF`` 4. A step of 1
       dB at sample 4,760 blanks the blocks over the rest of the cyclic
       prefix, so the attack step to 94 reaches the antennas at sample
       4,983, 6 samples into the training symbol, and steps to 95, 96 and
       97 follow inside it. The samples ``d^ - BACKOFF .. d^ + 1023`` clip
       on 7 or 8 per antenna before the attack step, at the limit of 8 of
       the third saturation test. At the reset ``BACKOFF`` of 8 they would
       clip on 11 or 12 and the burst would be rejected. ``SYNC_GAIN`` must
       count the five steps
   * - ``search_pair_gain_odd``, ``search_pair_gain_even``
     - A flat 256QAM burst (two data symbols) 2 dB under ``TARGET`` with
       noise 30 dB under it, ``INIT_GAIN`` 12, ``MAX_GAIN`` 64 and
       ``DC_SCALED`` set. The job is pushed at ``T0 - 1350`` (``T0 - 1351``
       for the even case), so the estimate taken 64 samples after the load
       of ``INIT_GAIN`` ends before the cyclic prefix. The gain then climbs
       by 8 dB every 86 samples. The step to 36 falls in the prefix, and
       the steps to 44, 52 and 60 and the step to 64 fall inside the
       training symbol, at odd (even) ``STEP_INDEX``. ``METRIC_PEAK`` and
       ``SYNC_POWERx`` must be within 1 % of the bit-true fine engine on the
       samples conditioned per gain period (``fine_bittrue``)

The table below gives the results of ``make case-<name>`` on the current
design, with the EVM as RTL / float model in dB and the gain words the AGC
stepped to during the burst (its cyclic prefix starts at sample 4,721 and
its training symbol at 4,977). A burst that the block does not detect
leaves no EVM. Every failing case is listed in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Level
     - Reset settings
     - ``MAX_STEP`` 4
   * - 0 dB
     - Pass, -31.84 / -31.65, no step
     - Pass, -31.85 / -31.65, no step
   * - 2 dB
     - Pass, -32.58 / -32.36, no step
     - Not run
   * - 18 dB
     - Not run
     - Pass, -31.54 / -31.28, steps to 123, 119, 115 and 111, the last at
       sample 5,032
   * - 20 dB
     - Pass, -32.58 / -32.31, steps to 119, 111 and 108
     - Fails. Acquired with every antenna and the right offsets, but five
       gain steps, two of them inside the training symbol, leave -22.34 /
       -27.03
   * - 30 dB
     - Pass, -32.67 / -32.37, attack to 95, then 98
     - Pass, -32.69 / -32.37, attack to 95, then 98
   * - 34 dB
     - Pass, -32.90 / -32.55, attack to 95 and no further step, so the
       burst lies 2 dB above ``TARGET`` as at 2 dB
     - Not run
   * - 36 dB
     - Pass, -32.66 / -32.38, attack to 95, then 92
     - Not run
   * - 38 dB
     - Pass, -32.70 / -32.39, attack to 95, then 90
     - Pass, -32.90 / -32.55, attack to 95, then 91
   * - 45 dB
     - Pass, -32.66 / -32.36, attack to 95, then 87 and 83
     - Pass, -32.29 / -32.04, attack to 95, then 91, 87 and 83
   * - 50 dB
     - Pass, -32.89 / -32.55, attack to 95, then 87 and 79
     - Pass, -24.02 / -23.49, attack to 95, then 91, 87, 83 and 79, the
       last two inside the training symbol
   * - 55 dB
     - Pass, -32.88 / -32.53, attacks to 95 and 63, then 71 and 74, the
       last at sample 5,240
     - Fails. Acquired with every antenna and the right offsets, but
       attacks to 95 and 63, then 67, 71 and 74, the last two inside the
       training symbol, leave -22.17 / -32.52
   * - 65 dB
     - Pass, -32.65 / -32.36, attacks to 95 and 63
     - Pass, -32.63 / -32.36, attacks to 95 and 63
   * - 70 dB
     - Not run
     - Pass, -32.90 / -32.55, attacks to 95 and 63, then 59
   * - 80 dB
     - Pass, -27.89 / -27.75, attacks to 95 and 63, then 55 and 48, the
       last at sample 5,048
     - Fails. Attacks to 95 and 63, then 59, 55, 51 and 47, three inside
       the training symbol. ``eps_int`` is 6 instead of 0, and the EVM is
       10.30 / -19.84
   * - 85 dB
     - Fails. Not detected, ``JOB_TIMEOUT``. Attacks to 95, 63 and 31,
       then 39 and 44
     - Not run
   * - Full scale at gain 0
     - Pass, rejected as the case expects. Attacks to 95, 63, 31 and 0, the
       last at sample 5,048, with 70 to 72 clipped samples per antenna
       before it. False alarm with ``ALL_EXCLUDED``, then ``JOB_TIMEOUT``
     - Pass, rejected as the case expects. Attacks to 95, 63, 31 and 0, the
       last at sample 5,032, with 54 to 56 clipped samples per antenna
       before it. False alarm with ``ALL_EXCLUDED``, then ``JOB_TIMEOUT``

The attack step of the gain loop (architecture specification, section
9.1.3) takes the gain of every burst from 30 dB on down by 32 dB in the
cyclic prefix, at sample 4,790 (4,774 with ``MAX_STEP`` 4). The listen
metric of the float model on the recorded samples then peaks at 0.84 to
0.90 from 34 to 45 dB. Without the attack the burst clipped at the
listening gain through the whole cyclic prefix, and once the gain was
compensated the prefix was far weaker than the end of the training symbol
it is correlated with, so the metric peaked at 0.45 at 38 dB and at 0.23 at
45 dB, under ``LISTEN_CFG.THRESH`` (0.5), and the burst was lost. Bursts at
30 and 34 dB took four gain steps before, the last inside the training
symbol, and at 36 dB two steps inside it gave a wrong integer offset. At
full scale the gain must fall by about 125 dB, so four attacks are needed
and the cyclic prefix still clips throughout. The listen metric then peaks
at 0.09.

Above 45 dB the attacks set the limit. From 55 dB on a second attack takes
the gain to 63 at sample 4,876 (4,860 with ``MAX_STEP`` 4), and at the
reset settings the burst is acquired and decoded up to 80 dB. There the
float listen metric on the recorded samples peaks at 0.50 (``make
level-report``), just at ``LISTEN_CFG.THRESH``, so 80 dB is the edge for
this burst. At 85 dB a third attack to 31 comes at sample 4,962, after most
of the cyclic prefix has clipped, the metric peaks at 0.40 and the burst is
not detected. The float model loses 4.6 dB at 80 dB because the first 75
samples of the training symbol are taken 7 dB above the final gain and clip
on every antenna. With ``MAX_STEP`` 4 the number of steps inside the
training symbol decides instead. Bursts at 65 and 70 dB take no step or one
after the second attack and pass, while 55 dB (two steps) and 80 dB (three)
fail. At 55 dB no sample of the training symbol clips, so its loss of 10.4
dB comes from the uncompensated earlier step alone. At 50 dB the RTL
follows the float model, but both lose about 9 dB, because the samples
before the two steps are taken 8 and 4 dB above the final gain and clip.

``make level-sweep`` measures how many gain steps fall inside the training
symbol for each ``MAX_STEP``. It runs the burst of these cases at 10, 15,
20, 25, 27, 29, 31, 35, 40 and 45 dB with ``MAX_STEP`` 4, 6, 8 and the
field's reset value, each with T0 3,500 and 3,532 samples into the window,
so that the AGC's blocks meet the burst at two phases. ``SWEEP_STEPS``
selects the ``MAX_STEP`` values of one run (``make level-sweep
SWEEP_STEPS=4``). Each of the 20 points per value is generated, run and
checked as a level case. ``level_sweep.py`` then counts the steps whose
first sample at the new gain (the recorded change of the gain word plus
``LATENCY``) lies in the cyclic prefix, in samples T0 - 1021 .. T0 and in
the burst's span T0 - 1343 .. T0 + ``LATENCY`` + 5, and reads the EVM
against the float model and the largest float listen metric near T0. Once
the model's register map holds ``SYNC_GAIN``, every point also reads it
after the status, and the summary names the levels whose gain log does not
count every step of the span or reports an overflow. The points are written
to ``level_sweep.txt`` in the build folder.

On the design that compensated only the last step of a burst, a sweep of
``MAX_STEP`` 4, 6, 8, 10, 12 and 15 gave the results below. Every point
with two or more steps inside the training symbol failed its EVM check,
and every other point passed. These points lie at 20 to 27 dB with
``MAX_STEP`` 4 or 6. They take five or six steps, either a chain of steps
down or an attack that overshoots followed by a chain of steps back up, and
the fourth and later steps reach the training symbol. At ``MAX_STEP`` 8 and
above a burst takes at most four steps, and only the last of them reaches
the training symbol (at the reset value ``level_reset_29_late``, -32.43 /
-32.27). ``level_step6_25`` fails at -24.75 / -30.34 and
``level_step6_27_late`` at -18.45 / -27.67. With ``MAX_STEP`` 15 the first
step at 40 and 45 dB is a plain step of 12 to 15 dB instead of the attack,
the cyclic prefix clips longer, and the float listen metric at 45 dB peaks
at 0.59 and 0.65 against 0.84 and 0.72 at the reset value. The sweep covers
one seed and one channel, two phases of the blocks, the levels of the grid
only, and ``SETTLE`` and ``LATENCY`` at their reset values.

``make level-sweep`` ran on the current RTL with the current reference
model in 2 minutes at ``-j3``. All 60 points passed with ``BURST_MASK``
0xF and ``CNT_EXCLUDED`` 0, at
``MAX_STEP`` 4, 6 and 8 (the reset value), and the summary named no level
whose gain log differed from the steps counted in the burst's span. The
figures per setting are given below. The EVM loss is taken as RTL less
float model, and it is positive where the design was worse than the float
model.

.. list-table::
   :header-rows: 1
   :widths: 14 20 18 24 24

   * - ``MAX_STEP``
     - Most steps inside the training symbol
     - Most steps in the span
     - Levels with two or more inside the training symbol
     - Largest EVM loss against the float model
   * - 4
     - 3
     - 6
     - 20, 25 and 27 dB
     - +0.07 dB
   * - 6
     - 2
     - 5
     - 25 and 27 dB
     - +0.09 dB
   * - 8
     - 1
     - 4
     - None
     - +0.07 dB

The sweep does not cover ``MAX_STEP`` below 4, and four cases probe it at
the levels where small steps were seen to fail. With ``MAX_STEP`` 1 the AGC
climbs from 64 by 1 dB every 86 samples. The listen detector takes
candidates on the noise while the gain climbs, and their searches (one
false alarm) freeze the AGC at 91 from sample 3,458, so a burst 40 dB above
the listening level arrives 4 dB above ``TARGET`` and takes its last steps
inside the training symbol (to 90 and 89, and at 45 dB five steps to 86).
Antenna 1 then clips on 4 of the 230 training samples at the final gain (22
of 228 at 45 dB), more than ``SAT_LIMIT`` allows, and is saturated,
although at 40 dB it clips once in the 7,680 data samples. At 40 dB the
metric of the other three antennas alone at the winner is 0.28, and at 45
dB antennas 2 and 3 clip on 141 and 154 samples before the final gain and
are saturated too, which leaves antenna 0 alone. Both bursts are therefore
rejected with ``ALL_EXCLUDED`` (interface specification, section 3.6), as
in the float model. With ``MAX_STEP`` 2 and 3 the gain has climbed to 125
and 124 when the cyclic prefix starts, and the attack step follows inside
it. With ``MAX_STEP`` 2 antenna 1 clips on 68 samples of ``d^ - BACKOFF ..
d^ + 1023`` before the final gain, above the limit of 48, and the metric of
the other three at the winner is 0.28, so that burst is rejected too. The
burst with ``MAX_STEP`` 3 is received with every antenna.

A burst received 2 dB above ``TARGET`` (2 dB, and 34 dB after the attack)
clips at a few peaks of the training symbol and the data, on every
antenna. Many more of its samples stay below the clip level on each axis
but exceed 2,048 LSB in magnitude. Before the NCO halved its output
(architecture specification, section 9.8.3), the rotation of those samples
saturated the 16-bit rotated word while the FFT saturated no bin, and the
two cases were 0.15 and 0.18 dB worse than the float model (-32.21 /
-32.36 and -32.37 / -32.55). The error was largest on the positive outer
subcarriers, whose training bins are 12 dB weaker, so the saturation left
in the training symbol weighed most on their estimate. The NCO monitor
checks every sample up to full scale (section 6.7), so a rotated word that
saturates fails every case that reaches it. Before the attack, the 34 dB
burst ended at the same gain but with steps inside the training symbol,
which cost the float model as much as the RTL (-25.20 / -25.18).

Clips before the burst's gain step count only against the limits of 48 and
8 of the second and third saturation tests. At 50 and 80 dB with
``MAX_STEP`` 4 antenna 1 clips on 62 and 94 samples before the final gain
and is saturated, and the metric of the other three at the winner (0.28 and
0.29) rejects the burst. In ``clip_cp_in_preroll`` the
last PREROLL block of antennas 1 to 3 reads 176, 173 and 172, at the gain
before the burst's last step, which PREROLL ends too early to measure
after. The three antennas measure one block after that step in LISTEN,
which reads 162, 153 and 156, so every antenna stays in the search mask
and the burst is decoded from all four at -32.93 / -32.53. No lost burst
sets ``ALL_EXCLUDED``. Where two or more gain steps fall inside the training
symbol (20, 55 and 80 dB with ``MAX_STEP`` 4, the two cases with
``MAX_STEP`` 6), the single-step design compensated only the last one, and
the training samples before the earlier steps stayed too strong. The
integer offset, the fine metric or the channel estimate then failed, while
the float model, which divides every sample by its own gain, did not. The
gain log of the interface specification (section 7.2) brings every sample
to the final gain, as the float model does.

Clipped samples before an attack step stay clipped after the scaling
(interface specification, section 7.3). In ``level_attack_in_training`` the
samples of the training symbol before the attack clip on every antenna and
read about 30 dB too weak once scaled, so they act as a gap in the training
symbol. ``make case-level_attack_in_training`` decodes the burst at -25.02
dB against -25.03 dB for the float model, and -31.65 dB for the same burst,
channel and bits at the listening level (``level_reset_00``). The third
saturation test also counts the clipped samples ``d^ - BACKOFF .. d^``
(interface specification, section 3.6), so the case sets ``BACKOFF`` 4,
which leaves 7 or 8 clipped samples per antenna before the attack step. At
the reset ``BACKOFF`` of 8 the burst is rejected.

``make clip-scan`` (``dv/model/clip_scan.py``) measures on the float model
alone how many wrong offsets the saturation tests of the interface
specification (section 3.6) leave after such attack steps. Its 2,400
bursts lie 20 to 40 dB above ``TARGET`` at 30 dB SNR, alternately on a
flat channel with a complex Gaussian gain per antenna and on
``multipath4``, with ``eps`` uniform in -15..15 spacings. The gain is held
before the burst, as by the search of a false alarm, and a 32 dB attack
step is placed from 300 samples before to 1,000 samples after the first
sample of the training symbol's FFT window. The loop's later steps follow
from 64-sample blocks of the listen antenna at the reset ``AGC_CFG`` and
``AGC_LIMITS``, up to the freeze at the float listen detector's candidate.
The samples are clipped at 12 bits and brought to the final gain, and the
search mask, the fine search, the applied fraction and the integer-offset
search run twice, once with the saturation rule and once with the three
saturation tests alone. Both runs are repeated on samples that are not
limited to 12 bits, with the detection and the clip flags of the 12-bit
samples so that the tests see the same clips, and the integer-offset search is repeated on
the 12-bit searches with ``IFO_CHARGE`` 0. A received burst is wrong when
``EPS_INT + EPS_APPLIED`` misses ``eps`` by more than 0.05 spacings. The
target prints the rejected, received, wrong and integer-wrong bursts by
set for the six runs, and for the 12-bit samples the wrong offsets by the
largest early and overdrive clip counts of the burst's antennas, by the height of
the highest gain period above the final gain among the span's samples and
the received bursts by attack position. The wrong offsets left by each of
the two are counted by the antennas of the burst mask and by kind: a
fractional miss with the integer right, an integer miss that the unlimited
samples avoid (put down to clipping), or another integer miss, by the
number of antennas received. They are also listed burst by burst with
their clips in ``d^ - BACKOFF .. d^`` and before the overdrive boundary.
Each burst leaves one result line in ``clip_scan/bursts.txt`` in the build
folder.

Two further sets test the saturation rule of section 3.6 of the interface
specification on strong multipath bursts under 1 dB steps: 480 bursts on
channels drawn for each antenna, and the 1,600 draws of ``clip_draws.py``
at seed 40, each searched with the loop's blocks at eight phases. Every
detected burst of the four sets is also searched under the rule with an
early limit of 96, under the rule with the saturated antennas in the dead
test's reference, and under the three tests alone, and the target prints
for each set and rule the rejected and received bursts and the wrong and
integer-wrong offsets, the wrong offsets of each rule burst by burst, and
the bursts that the three tests receive and the rule rejects by the test
that rejects them. The defaults (``--bursts 2400 --strong-bursts 480
--draws 1600``) are the full sets quoted in the architecture specification
(section 9.5.5).

The target fails when a burst crashes the model or leaves no whole result
line, and never on the measured rates. It also fails when the overdrive
boundary that the float chain finds from the gain words differs from the
one of the burst's gain log, or when the third test saturates an antenna
with 8 or fewer clips before it or clears one that the first two saturate.
It runs 240 further bursts with the attack 40 to 300 samples before the
training symbol, so that the span holds no sample before the overdrive
boundary while the cyclic prefix mostly clips, and fails when the third
test rejects an antenna of any of them. A burst with no clip in ``d^ -
BACKOFF .. d^ + 1023`` and the full search mask must come out of every
rule as of the three tests alone, and every rule may only take antennas
out of their burst mask or reject the burst. ``CLIP_SCAN_ARGS="--bursts
24000"`` runs a larger scan, and the seeds are fixed.

``agc_max_step_zero`` writes ``AGC_CFG`` with ``MAX_STEP`` 15 and 0 and
reads each back without ``PSLVERR``, since every value of the field is
accepted (interface specification, section 7.4). With ``MAX_STEP`` 0 the
loop takes attack steps only. A burst at -15 dBFS plus 25 dB on the flat
channel of the DC cases clips at gain word 64, takes the attack to 32 at
sample 2,790 in its cyclic prefix and no further step, and must be received
with ``GAIN_STATUS.GAIN`` 32 and EVM within 0.3 dB of the float model. It
passes on the single-step design, at -31.93 dB against -32.02 dB.

5.11 Limit cases
----------------

The cases below measure the limits that the interface specification states
for acquisition (sections 3.3, 3.4 and 3.6), the behaviour on FFT
saturation (section 4.5), the AGC (section 7), lost symbols (section 6) and
the FFT windows of a long burst (architecture specification, section 5.7).
The cases from ``limit_pair_n1_holdoff`` on hold the block to what it must
still guarantee at the limit: the exact LLR count of every job, no hang,
the specified status and error bits, and a following normal job that
decodes. A burst that the limit may lose is a job of the ``either`` outcome
(section 5.2), and the ``figures`` check prints what the case measures. The
kept and abort cases poll ``QUEUE_STATUS`` and ``CNT_FALSE_ALARM`` every 64
cycles around the burst, so that the order of the searches can be read from
``rec_apb.txt``. Their first event is placed on the listen antenna only, or
as a tone 12 dB or more below the burst on the other antennas, because an
event closer than about 900 samples overlaps the burst's training symbol.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Content
   * - ``limit_kept_detection``
     - A 1,280-sample tone at 480.8 spacings, 5 dB above the burst on the
       listen antenna and 15 dB below it on the others, whose correlation
       peak comes 260 samples before the burst's T0. Its listen metric is
       higher than the burst's, so the burst's detection is kept while the
       tone is searched. ``IFO_RANGE`` is 512, ``LISTEN_CFG.THRESH`` 0.375.
       The listen antenna is dead for the burst, which is decoded from the
       other three. The first LLR may come up to 900 cycles past 15,360
   * - ``limit_kept_chain``
     - Two tone segments at -479.7 and 480.8 spacings with correlation peaks
       950 and 330 samples before the burst's T0, the first stronger than
       the second and both stronger than the burst on the listen antenna.
       The second is kept during the first one's search, and the burst is
       kept during the second one's search, which starts only when the
       first has failed. The first LLR is held to the same 900 cycles past
       15,360, and the ``kept`` check counts one earlier false alarm
   * - ``limit_kept_drop``
     - The tones of ``limit_kept_chain`` with the first peak 850 samples
       before T0, so the burst is detected while the first tone is still
       searched and the second one is kept. The burst's detection is the
       weakest and is not kept, so the job must time out after two false
       alarms
   * - ``limit_abort_search``
     - A decoy symbol on the listen antenna, 800 samples before a burst
       whose listen metric is twice the decoy's. The decoy's search must be
       aborted and restarted on the burst, with no false alarm and the
       first LLR within 15,360 cycles
   * - ``limit_contrast_win4_off``, ``limit_contrast_win4_reset``
     - One burst with ``SEARCH_WIN = 4`` and ``CONTRAST`` 0 or 2.0. The
       float model accepts both, because the other three candidates of a
       flat channel are below 0.1 of the peak's metric
   * - ``limit_contrast_win2_off``, ``limit_contrast_win2_reset``
     - The same burst with ``SEARCH_WIN = 2``. With ``CONTRAST`` 0 it is
       acquired. At the reset value ``CONTRAST / 4`` reaches the window, so
       the job must be retired at PREROLL with ``BAD_JOB`` and ``ERROR``,
       with no search, no false alarm and no LLRs
   * - ``bad_job_contrast``
     - A job pushed with ``SEARCH_WIN`` 2 and ``CONTRAST`` 8, the smallest
       value that reaches ``4 SEARCH_WIN``, must be retired at PREROLL with
       ``BAD_JOB`` and ``ERROR`` and produce no LLRs (interface
       specification, section 4.3). A job pushed after it with
       ``SEARCH_WIN`` 64 and ``CONTRAST`` 15 must be received without bit
       error, with no false alarm and no time-out
   * - ``limit_tone_fft_sat``
     - Six bursts, each under a tone at 123.37 spacings that starts 200
       samples before its cyclic prefix and lasts through the burst, 12,
       10, 8, 7, 6 and 4 dB below the burst. Exact LLR counts, bit error
       rate at most 0.02, EVM within 0.5 dB of the float model and the
       ``fft_sat`` check per job. ``eps_frac_tol`` is 0.04, because the tone
       biases the fractional offset of the float model by up to 0.027
   * - ``limit_pair_n1_holdoff``
     - Three pairs of ``second_burst_n1_worst`` (eps = 511.2, ``IFO_RANGE``
       512, the second cyclic prefix right after a one-symbol burst), with
       ``HOLDOFF`` written to 96, 97 and 128 before each pair is pushed. The
       first LLR of each burst is held to 15,360 + 4 (``HOLDOFF`` - 96)
       cycles. ``BACKOFF`` is 0 in the whole case, because ``HOLDOFF`` 128
       is accepted with no other value
   * - ``limit_search_strong``
     - Six tone segments of 1,280 samples at 200.3 spacings at the listening
       level, each a false alarm that the contrast test rejects, and after
       each a QPSK burst 30 dB above the listening level whose cyclic prefix
       starts 50, 400, 600, 700, 800 or 900 samples after the tone's
       detection. Reset AGC settings, flat channel. The attack step of the
       first four bursts falls inside the training symbol, after more than
       8 clipped samples of every antenna, and their jobs must end with
       ``ALL_EXCLUDED`` and ``JOB_TIMEOUT``. The last two must be received.
       Every job must end as the float model ends it (``model_outcome``),
       ``CNT_FALSE_ALARM`` must reach 10, and a 256QAM burst at the
       listening level follows
   * - ``clip_training_after_alarm``
     - Six 256QAM bursts 28 dB above ``TARGET`` at ``MAX_GAIN`` 64, each with
       its cyclic prefix 8 to 158 samples after the search of a tone false
       alarm began, so that 557 to 715 samples of every antenna's training
       symbol clip before the attack step. Each job must end as the float
       model ends it (``model_outcome``), received with the right integer
       offset or timed out with no packet
   * - ``clip_training_early_attack``
     - Bursts of the same set-up with the attack step from 150 samples before
       the training symbol to 38 samples into it. The five with the step
       before the training symbol have no clipped sample before the
       overdrive boundary and must be received on every antenna with the
       right integer offset and an EVM within 0.3 dB of the float model. In
       one of them only the listen antenna, 12 dB stronger, clips on 14
       samples before the final gain, in gain periods less than 12 dB above
       it, which the third saturation test does not count. The three with
       the step 12, 24 and 38 samples into the training symbol clip on 11 to
       37 samples of every antenna before it, and their jobs must end with
       ``ALL_EXCLUDED`` and ``JOB_TIMEOUT``, as the float model ends them
   * - ``clip_training_near_limit``
     - Bursts of the same set-up with ``RX_TUNE.BACKOFF`` 0, whose attack
       step reaches the antennas 5, 8 and 9 samples after ``d^``, at or
       before ``d^``, and 11 and 14 samples after it. The samples ``d^ ..
       d^ + 1023`` of every antenna then clip on 5, 8, 9, 0, 11 and 14
       samples before the overdrive boundary, on both sides of the limit
       of 8 of the third saturation test (interface specification, section
       3.6). At the reset ``BACKOFF`` of 8 the nine samples ``d^ - 8 ..
       d^`` would clip too. The bursts with 5, 8 and 0 clips must be
       received with an EVM within 0.3 dB of the float model and the
       others rejected with ``ALL_EXCLUDED`` and ``JOB_TIMEOUT``. Each job
       must end as the float model ends it. The attack positions move with
       ``BACKOFF``, because the earlier jobs end at other times
   * - ``clip_training_multipath``
     - Eight bursts of the same set-up on the multipath channel with the
       attack step one sample into the training symbol. In the fourth the
       listen antenna is in a fade, the AGC steps four more times inside the
       training symbol and the other antennas clip at the final gain. Each
       job must end as the float model ends it, with the right integer
       offset when received
   * - ``clip_step1_mp_s17``, ``clip_step1_mp_s20``
     - Four 256QAM bursts each, 43 to 46 dB above ``TARGET`` at
       ``MAX_GAIN`` 64 with noise of 16 LSB rms, ``MAX_STEP`` 1, on channels
       of 3 to 6 taps per antenna over at most 17 and 20 samples with the
       first tap holding 50 to 80 % of the power, ``BACKOFF`` 16 and 18. A
       noise-only job between the bursts brings the gain back to 64, so the
       attack step falls in each cyclic prefix and 1 dB steps follow
       through the training symbol. The bursts are draws of
       ``clip_draws.py``, placed where the float model receives three of
       each case with a wrong integer offset (one on all four antennas, the
       others on one) and rejects the fourth. Every burst must be received
       with its right offset or rejected (``received_or_rejected``)
   * - ``clip_backoff_span_edge``
     - The stimulus of ``probe_clip_edge_mp`` with jobs for its first, sixth
       and last bursts only. The sixth burst's attack step reaches the
       antennas at ``d^ + 1``, so the samples ``d^ - BACKOFF .. d^`` clip at
       the gain before it and no sample of the span does. It must be
       received with its right offset or rejected, and the bursts before
       and after it must be received (``received_or_rejected``)
   * - ``limit_strong_neighbour``
     - A QPSK burst 30 dB above the listening level with a 256QAM burst of
       four data symbols at the listening level right after it (cyclic
       prefix after its last sample), then a burst at the listening level
       with a 256QAM burst 38 dB above it right after it. Reset AGC
       settings. The weak second burst is not held to its status or bit
       error rate. The strong one takes its attack step 70 samples into its
       training symbol, after 69 clipped samples of every antenna, and its
       job must end with ``ALL_EXCLUDED`` and ``JOB_TIMEOUT``. Both must end
       as the float model ends them, and a 256QAM burst at the listening
       level follows
   * - ``limit_sampling_drift``
     - QPSK bursts of 200 and 100 data symbols and one of two symbols at
       +40 ppm sampling offset. The receiver's sample clock is fast, so a
       burst's symbols start earlier than the windows placed at
       ``timing_index + 1280 m - BACKOFF``, by 0.0512 samples per symbol.
       The last window of the first burst starts 2.2 samples after the
       symbol's own samples begin and takes in the next cyclic prefix, and
       that of the second burst still starts 2.9 samples ahead of them.
       ``eps_frac_tol`` is 0.02, because the sampling offset biases the
       fractional offset
   * - ``limit_late_job``
     - Six QPSK jobs pushed late, so that their PREROLL starts 1,400,
       1,130, 1,120, 1,110, 1,100 and 1,000 samples before the burst's T0
       (window from T0 - 512), between a normal job and a 256QAM job
   * - ``limit_done_info_stall``
     - A 256QAM burst of four data symbols, a one-symbol QPSK burst right
       after it and another at T0 21,000. A stall of 30,000 cycles from the
       first status loses the first QPSK burst's training symbol, and a
       second stall of 32,000 cycles from cycle 69,600 holds both QPSK jobs
       in the skid buffer. ``JOB_DONE_INFO`` read after the second must show
       tag 2 without ``LOST``, with ``OVERRUN``, ``ERROR`` and two lost
       symbols reported
   * - ``limit_stall_next_job``
     - The first two bursts of ``limit_done_info_stall`` with the third 3,000
       samples after the second, and only the first stall. The second
       burst's job waits in HANDOVER behind the stalled reader, so the
       third job may be taken too late for its burst (``either``). A burst
       12,000 samples later follows
   * - ``limit_late_job_history``
     - Eight noise-only jobs (noise 2 LSB rms per part), each after its own
       reset with ``ARM`` set at once, pushed 2,000 to 4,300 samples after
       the reset with a window of 3,000 samples begun 300 to 1,250 samples
       earlier, so PREROLL lasts one cycle. Every job must time out, with no
       status, no capture assertion and no detection within 1,024 samples
       of the push, and every search that ends counts as a false alarm
       (``late_history``)
   * - ``rx_state_idle_after_stall``
     - A 256QAM burst of six data symbols and a 16QAM burst of one whose
       cyclic prefix starts 2,000 samples after it, with ``LLR_SCALE`` 255.
       ``TREADY`` is low from the first status until 2,600 samples after the
       second burst's T0, so the first loses its last two data symbols and
       the second, held in HANDOVER, its training symbol. Both packets must
       leave with their exact counts, and ``QUEUE_STATUS.RX_STATE`` must read
       0 one symbol period (5,120 cycles) after the last ``JOB_DONE`` and
       20,000 samples later. ``JOB_DONE`` is set by the last beat, which
       leaves after the last block of the burst, so nothing is left for the
       receive side by then

The run of ``make test`` on the release RTL (``case-<case>``) gave the
results below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Result
   * - ``limit_kept_detection``
     - The tone's search was running 886 cycles before T0 and ended as a
       false alarm 2,708 cycles after it. First LLR at 15,567 cycles, 207
       past 15,360. ``CNT_FALSE_ALARM`` 1, ``CNT_EXCLUDED`` 1, no bit error,
       EVM 0.08 dB above the float model
   * - ``limit_kept_chain``
     - Fails. The first false alarm's search ended 40 to 103 cycles before
       T0 and the second one's then ran until 3,551 cycles after T0. The
       first LLR came at 16,379 cycles, 1,019 past 15,360. The delay is
       bounded by a whole search (about 3,600 cycles), not by the spacing of
       the burst and the false alarm, so it can reach about 1,280 cycles past
       15,360
   * - ``limit_kept_drop``
     - Timed out with two false alarms and no status
   * - ``limit_abort_search``
     - One search state from 3,023 cycles before T0 to about 3,700 cycles
       after it, twice a search's length, with no false alarm. First LLR at
       12,780 cycles, no bit error
   * - ``limit_contrast_win4_off``, ``limit_contrast_win4_reset``
     - Both acquired, first LLR at 11,724 cycles, no bit error
   * - ``limit_contrast_win2_off``, ``limit_contrast_win2_reset``
     - Acquired at 11,732 cycles with the test off. Retired at PREROLL with
       ``BAD_JOB`` at the reset contrast, with no false alarm and no LLRs
   * - ``bad_job_contrast``
     - The first job was retired with ``BAD_JOB`` and ``ERROR`` and no
       LLRs. The second was received without bit error, with no false
       alarm and no time-out (``CNT_JOB_DONE`` 1, ``CNT_TIMEOUT`` 0)
   * - ``limit_tone_fft_sat``
     - ``FFT_SAT``, ``ERROR`` and three ``CNT_FFT_SAT`` steps (training and
       both data symbols) from the tone 8 dB below the burst on, none at 10
       and 12 dB. Bit error rates from 2.4e-3 to 5.2e-3, EVM at most
       0.23 dB worse than the float model, exact LLR counts and 12,787
       cycles to the first LLR for every burst
   * - ``limit_pair_n1_holdoff``
     - First LLR of the first and second burst at ``HOLDOFF`` 96: 13,285 and
       15,359 cycles, at 97: 13,289 and 15,363, at 128: 13,413 and 15,487.
       Both grow by 4 cycles per sample of hold-off, so the bound of 15,360
       holds up to 96 at the worst offset too. No bit error
   * - ``limit_search_strong``
     - In ``make case-limit_search_strong`` on the current RTL the attack
       step of -32 dB (127 to 95) came 662, 312, 112 and 12 samples into the
       training symbol of the bursts at 50, 400, 600 and 700 samples, after
       651 to 11 clipped samples per antenna. Each was a false alarm with
       every antenna saturated and ``ALL_EXCLUDED``, and its job timed out,
       as in the float model. At 800 and 900 samples the step fell 88 and
       188 samples before the training symbol, and both bursts were
       acquired with every antenna and decoded at -32.15 and -32.27 dB
       against -32.17 and -32.27 dB for the float model.
       ``CNT_FALSE_ALARM`` 10, ``CNT_TIMEOUT`` 4, and the 256QAM burst after
       them decoded at -32.13 dB, equal to the float model
   * - ``limit_strong_neighbour``
     - In ``make case-limit_strong_neighbour`` on the current RTL the burst
       at the listening level took four steps of about 8 dB inside its
       training symbol (95 to 126, 70 to 328 samples in), was acquired with
       the right offsets and decoded at -32.14 dB, equal to the float model.
       The burst 38 dB above its predecessor took steps to 92 and 87 at 70
       and 156 samples into its training symbol, after 69 clipped samples of
       every antenna before the first, and was a false alarm with
       ``ALL_EXCLUDED``, as in the float model. The 256QAM burst after them
       was decoded at -31.87 dB, equal to the float model, with a bit error
       rate of 8.3e-4
   * - ``limit_sampling_drift``
     - EVM of the design over the 200-symbol burst -26.28 dB, -28.33 dB
       over its first ten symbols and -20.83 dB over its last ten. The
       100-symbol burst reached -28.96 dB, and -28.70 dB over its last ten.
       Every figure is within 0.04 dB of the float model. The fractional
       offset was biased by -0.009 to -0.014 spacings, and the two-symbol
       burst decoded at -27.26 dB against -27.29 dB
   * - ``limit_late_job``
     - Received with PREROLL from 1,400, 1,130 and 1,110 samples before T0,
       lost at 1,120, 1,100 and 1,000, with two false alarms among the
       lost. Runs of the case with other offsets (1,140 to 1,200, and 1,000
       to 1,100), made outside the make targets on the RTL before release
       1.0 and not repeated, agreed. There every burst from 1,130 samples
       up was received, every one from 1,100 down was lost, and 1,110 and
       1,120 went either way. The float model, which counts a delayed
       sample from before the start of capture as zero, finds the bursts
       from 1,110 samples up and loses those at 1,100 and 1,000 (``make
       case-limit_late_job`` on the release RTL with the model that
       follows that rule). The 256QAM job after
       them decoded with 6 bit errors in 13,200 bits (4.5e-4)
   * - ``limit_done_info_stall``
     - The first QPSK job was sent as 207 zero beats with ``LOST`` and
       ``EPS_INT_VALID`` clear, the second 207 cycles later without loss.
       ``JOB_DONE_INFO`` read 0x9 right after the first and 0x2 after the
       second. ``ERR_STATUS`` 0x4, ``IRQ_STATUS`` 0x12, ``CNT_LOST_SYMBOL`` 2
   * - ``limit_stall_next_job``
     - The third burst was lost with ``JOB_TIMEOUT`` and no false alarm,
       while the second lost its training symbol. The burst after them was
       decoded without bit error

5.11.1 Clips before the overdrive boundary
------------------------------------------

The cases below hold the third saturation test of the interface
specification (section 3.6), which saturates an antenna with more than 8
clipped samples of the span before the overdrive boundary. Every strong
burst follows a tone false alarm as in ``clip_training_after_alarm``, so the
AGC is frozen when the burst's cyclic prefix begins and its first step
after the search falls inside the training symbol. That step reached the
antennas 964 samples after the start of the tone's last search in every
simulation of these stimuli, and each burst is placed from the search start
recorded in a simulation of its case. Except in ``clip_overdrive_alarm``, a
16QAM burst below ``TARGET`` is received ahead of each strong burst. Its
end restarts the DC estimators, and the gain is at ``MAX_GAIN`` when the
next PREROLL begins, so every tone search starts from the same state
whatever became of the strong burst before it. The outcome and burst mask
of each strong job follow from the clip flags and the gain log of the
records by the rule of section 3.6, and the ``model_outcome`` check holds
the float model to the same outcome. The clip counts below are those of
the span ``d^ + 1 .. d^ + 1023``.

The stimuli are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Content
   * - ``clip_overdrive_alarm``
     - A strong burst whose prefix begins during a false alarm's search:
       noise of 16 LSB rms, reset AGC settings with ``MAX_GAIN`` 64,
       ``LLR_SCALE`` 255, a tone of 204 LSB rms at 0.0713 cycles per
       sample in each window, and flat 256QAM bursts of 12,900 LSB rms (28
       dB above ``TARGET``) behind it. The attack step of -32 dB reaches
       the antennas at T0 - 435 in the first burst, with its prefix 118
       samples after the tone's search began, and 14, 19, 27, 49 and 89
       samples into the training symbol in the others, whose antennas clip
       on 13 to 88 samples before it. Every strong burst must be a false
       alarm with ``ALL_EXCLUDED``, and its job must time out with no
       packet
   * - ``clip_overdrive_count``
     - Four strong flat bursts. The attack falls 9 and 10 samples into the
       first two training symbols, so the samples ``d^ - BACKOFF .. d^ +
       1023`` of every antenna clip on 17 and 18 before it (8 and 9 in the
       span). In the last two the listen antenna clips on all 38 samples
       before a step 30 samples in, and the others are 18 to 22 dB weaker.
       Two of them clip on 10 and 11 samples and are saturated, and the
       third, with 1 or 2 clips, is left alone in the burst mask. Every
       strong burst must be a false alarm with ``ALL_EXCLUDED``, and its job
       must time out with no packet
   * - ``clip_overdrive_mp``
     - Four strong 256QAM bursts on the multipath channel at 30 dB SNR,
       with the attack 16, 30, 58 and 88 samples into the training symbol.
       In the first every antenna clips on 23 or 24 samples of ``d^ -
       BACKOFF .. d^ + 1023`` before the attack. In the others one or two
       antennas are faded by 20 to 24 dB for the burst and clip on at most
       4 samples, while the others clip on 35 to 96 and are saturated. The
       two faded antennas of the second burst hold a metric of 0.10 at the
       winner, below 3/4, and the third and fourth bursts leave one antenna
       in the burst mask. Every strong burst must be a false alarm with
       ``ALL_EXCLUDED``, and its job must time out with no packet
   * - ``clip_overdrive_target``
     - The multipath set-up with ``TARGET`` 152, where ``H`` is 9 dB,
       ``MAX_STEP`` 15 and bursts 16 to 18 dB weaker. The loop takes a
       normal step of 8 to 10 dB 58 to 86 samples into the training symbol,
       and a second one of 3 or 4 dB when the clipped block under-read. The
       first gain period lies 11, 8, 14 and 9 dB above the final gain and
       clips on 10 to 72 samples of an antenna. The bursts at 11 and 14 dB
       must be false alarms, and those at 8 and 9 dB must be received on
       every antenna. At ``TARGET`` 144 (``H`` of 12 dB) a period 11 dB
       above the final gain would not count

A received strong burst is held to its integer offset and to an EVM within
0.3 dB of the float model, not to a bit error rate. In
``clip_overdrive_mp`` the 16QAM burst ahead of the second strong burst
lies in a multipath fade and is held to the EVM check alone, because it
decodes with 24 bit errors in 6,600 at -31.20 dB, equal to the float model,
on both designs below.

The cases were run (``make case-<case>``) before the present antenna-mask
rule, on the design with the first two saturation tests only and on the
design with all three, with the results below.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Case
     - Two tests
     - Three tests
   * - ``clip_overdrive_alarm``
     - Fails. The burst with the attack at T0 - 435 clipped on 573 samples
       of every antenna before the final gain and was a false alarm by the
       second test. The other five were received with every antenna and the
       right integer offset, at bit error rates of 2.9e-2 to 1.0e-1 (EVM
       -22.2 to -12.8 dB)
     - Passes. Every strong burst was a false alarm with ``ALL_EXCLUDED``
       and timed out. ``CNT_FALSE_ALARM`` 21, ``CNT_TIMEOUT`` 6
   * - ``clip_overdrive_count``
     - Fails. The 9-clip burst was received with every antenna at a bit
       error rate of 2.4e-2. In the last two the listen antenna was kept,
       the others were dead against it, and both bursts were received on
       antenna 0 alone at -18.1 and -18.2 dB
     - Passes. The 8-clip burst was received with every antenna at -23.28
       dB (bit error rate 2.4e-2), the 9-clip burst was a false alarm, and
       the last two were received on 0xA and 0x6 at -30.57 and -31.81 dB
   * - ``clip_overdrive_mp``
     - Fails. All four were received, the first with every antenna (bit
       error rate 3.2e-2), the others with masks 0x3, 0x5 and 0x5, because
       the faded antennas were dead against the clipping ones
     - Passes. The first was a false alarm, and the others were received on
       0xC, 0x2 and 0x8 at -24.66, -15.99 and -17.73 dB, within 0.06 dB of
       the float model
   * - ``clip_overdrive_target``
     - Fails. All four were received with every antenna, those at 11 and
       14 dB at bit error rates of 2.1e-2 and 4.2e-2
     - Passes. The bursts at 11 and 14 dB were false alarms. Those at 8
       and 9 dB were received at -27.81 and -24.87 dB (bit error rates
       3.9e-3 and 1.3e-2), within 0.06 dB of the float model

A burst whose prefix begins 118 samples after the tone's search began
takes its attack step at T0 - 435, clips on 573 samples of every antenna
before it, and is a false alarm by the second test alone. With 9 to 88
clipped samples before the attack step, the first two tests alone keep the
burst, and it was received with the right integer offset at bit error
rates of 2e-2 to 1e-1. Bursts kept by the rule
also decode poorly at 256QAM. With 8 clips on every antenna
(``clip_overdrive_count``) and with 17 to 37 clips per antenna in a period
9 dB above the final gain at ``H`` of 9 dB (``clip_overdrive_target``), the
bit error rates were 2.4e-2 and 1.3e-2.

Under the present antenna-mask rule of the interface specification
(section 3.6) the second and third tests also count the samples ``d^ -
BACKOFF .. d^``, a burst mask with a saturated antenna must hold more than
one antenna and a metric of at least 3/4 at the winner, and only the
antennas that are not saturated set the dead reference. Every strong burst
of ``clip_overdrive_count`` and ``clip_overdrive_mp`` is then a false alarm
with ``ALL_EXCLUDED``, as in the float model (``make
case-clip_overdrive_count``, ``make case-clip_overdrive_mp``).

5.12 EVM against the float model
--------------------------------

The ``evm_float`` check compares the EVM of the equalizer values
(``rec_eq.txt``) with the EVM of the float model of section 4.4 run on the
same ``rec_rf.txt``. Both are measured against the transmitted symbols over
the data symbols that the design delivered without the lost flag, and the
loss is the design's EVM less the float model's, in dB. The float model
acquires every job itself, so its timing, offsets and burst mask are its
own. A job is not judged when the design delivered no whole symbol, or when
the float model finds no burst or takes a total offset ``eps_int +
eps_applied`` that misses the truth as in section 5.7, because the two EVMs
would then describe different receptions.

The SNR of a burst is the mean data power per antenna over the antennas of
its burst mask, divided by the noise power. A case gives it as ``snr_db``.
In a job stream it follows from the burst's level, the library gains and
the stream's ``level_dbfs - noise_dbfs``, and ``stream_truth.py`` writes it
to ``truth.json`` with the burst's level and fault.

Every job falls into the first kind of the table below that fits it, and is
judged by that kind's bound. The options of the check are ``bound_db``
(0.3), ``guard_db`` (1.0), ``target_mcs`` (``[3]``), ``target_snr_db`` (30)
and ``bound_fails`` (true).

.. list-table::
   :header-rows: 1
   :widths: 12 30 12 46

   * - Kind
     - Jobs
     - Fails above
     - Reason
   * - ``lost``
     - A data symbol lost or missing
     - 1 dB
     - The lost symbols are left out on both sides, but the design's loop
       holds its state across them and the float model's keeps tracking,
       so the symbols after a gap differ by more than rounding
   * - ``fault``
     - A dead, clipping, saturated or stuck antenna, or a tone
     - 1 dB
     - The burst is received on fewer antennas, and the faulty antenna can
       still reach the others' processing (block powers, search mask). The
       requirement covers bursts without a fault
   * - ``target``
     - 256QAM at an SNR of 30 dB or more
     - 0.3 dB
     - The EVM requirement
   * - ``other``
     - Every other MCS or SNR
     - 1 dB
     - No requirement binds them

Every kind is reported against the 0.3 dB bound as well, and a loss between
the bound and 1 dB is marked as reported only. The rounding noise of the
chain does not depend on the MCS, because the EVM is taken before the
demapper, and it matters less as the SNR falls, so a job of another kind
over 0.3 dB points at the same fault as a target job. A loss above 1 dB
cannot come from rounding at these levels and fails a job of any kind. A
target job that is not judged fails, because its requirement could not be
checked. Jobs of the other kinds that are not judged are listed with the
reason.

The check writes the figures and parameters of every job (offsets, T0 in its
window, masks, fault, level, SNR and sampling offset) to ``evm_float.json``
in the case folder. ``evm_report.py stream`` prints the worst target job and
the worst job of any kind of a stream, and ``evm_report.py stats`` merges
the statistics shards. Both leave their lines in ``build/figures``, which
the summary of ``make test`` prints after the results. A missing or
unreadable ``evm_float.json`` fails the report.

5.13 EVM statistics
-------------------

The EVM statistics compare three receivers on the same recorded samples
(``rec_rf.txt``) of every burst: the design (``rec_eq.txt``), the float
model of section 4.4 with its own acquisition, and the genie chain. The
genie chain is the float model's estimator and equalizer with the truth
applied exactly, in the float model's own structure. The carrier offset of
the burst (integer and fraction) is removed sample by sample at the rate at
which the RFIC model applies it (section 6.3), the FFT windows start at the
true timing on the receiver's clock, and each data symbol's estimates are
turned by the exact slope of its timing drift, ``1280 m ppm 10^-6 / 1024``
turns per subcarrier in data symbol ``m``. Tracking and the running phase
are off. The EVM of a burst is taken against the transmitted symbols over
the data symbols that the design delivered whole and without the lost
flag, and the same symbols are taken from the float model and the genie
chain.

This genie chain is the reference of every target, because it has what a
receiver on its own clock can reach with perfect estimates and nothing
more. A second genie chain resamples the samples onto the transmitter's
clock with the case's ``ppm`` and ``ref`` (Kaiser-windowed sinc, 96 taps,
beta 9) before the same receiver. Resampling also removes the interference
between subcarriers that a sampling offset causes inside a symbol, which no
receiver without a resampler can remove, so that chain is printed beside
the others and not judged. In ``make test-evm-stats-long`` the difference
cost a 256QAM burst at 30 dB less than 0.1 dB up to 5 ppm and 0.6 to 1.5 dB
at 20 ppm (0.85 dB on average).

The shards are listed below. Each holds five bursts, one job per burst, in
``multipath4`` with ``IFO_RANGE`` 512 and T0 anywhere in a 2,048-sample
window at least 128 samples from either end. Every burst draws ``eps_int``
from -512..511 and the fraction from -0.5..0.5, from the seed of its shard.
Each shard has a sampling offset of its own, and the offsets of a group are
spread over -20..+20 ppm.

.. list-table::
   :header-rows: 1
   :widths: 22 14 10 10 14 30

   * - Shards
     - MCS
     - SNR
     - NSYM
     - Spacing
     - Sampling offsets (ppm)
   * - ``evm_stats_s00`` to ``s19``
     - 256QAM
     - 30 dB
     - 6
     - 16,000
     - 20, -20, 7, -12, 15, -4, 1, -17, 11, -8, 18, -15, 3, -1, 13, -10,
       9, -6, 5, -19
   * - ``evm_stats24_s00`` to ``s19``
     - 256QAM
     - 30 dB
     - 24
     - 40,000
     - The same values with the opposite sign
   * - ``evm_qpsk10_s00`` to ``s07``
     - QPSK
     - 10 dB
     - 6 (s00 to s03), 24
     - 16,000, 40,000
     - 18, -14, 6, -2, -20, 11, -8, 3
   * - ``evm_qam16_s00`` to ``s07``
     - 16QAM
     - 20 dB
     - 6 (s00 to s03), 24
     - 16,000, 40,000
     - The same values with the opposite sign

``FINE_CFG.THRESH`` is 0x2000, as in the acquisition statistics, because at
the reset value the fine metric of a multipath burst can stay below the
threshold and the job then times out. Each shard checks the status (timing
within -216..8 of the truth, the interference-free range of
``multipath4``, ``eps_int`` by the total of section 5.7 and the fraction
within 0.08 spacings), the framing, the demapper and ``evm_float`` with
``bound_fails`` false.

``evm_report.py stats`` judges each group against the targets below. It
prints, per group, the median and the value that the worst 5 % of bursts
reach (the 95th percentile of the EVM in dB) of the genie chain, the float
model and the design, and every burst that misses a target with its
offsets, with the resampled genie chain's figures alongside. The float
model takes the registers of the case, so its figures follow the reset
values of ``TRACK_CFG`` and ``RX_TUNE``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Targets
   * - 256QAM, 30 dB, NSYM 6 and NSYM 24 (each)
     - Float median EVM at most 1 dB above the genie chain's, and 95 % of
       the bursts within 2 dB of the genie chain
   * - QPSK at 10 dB, 16QAM at 20 dB
     - Float median EVM at most 0.5 dB above the genie chain's
   * - Every group
     - The design's EVM at most 0.3 dB above the float model's on every
       burst

A burst without a float or design figure, or a group with fewer bursts than
required, fails the report. The make targets are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Target
     - Shards
     - Result
   * - ``make test-evm-stats``
     - 00 to 03 of each group
     - ``evm_stats``, 20 bursts per group, run by ``make test``
   * - ``make test-evm-stats-long``
     - Every shard
     - ``evm_stats_long``, 100 bursts per 256QAM group, 40 per QPSK and
       16QAM group

``make test`` (``test-evm-stats``) on the release RTL, with the reset
values of ``TRACK_CFG`` (``CP_WEIGHT`` 16, ``CP_LIMIT`` 80, ``RUN_LEAK`` 2,
``PRED_WEIGHT`` 0) and of ``RX_TUNE`` (``KP_SHIFT`` 1, ``KI_SHIFT`` 2),
passes every target. Every 256QAM burst lies within 2 dB of the genie
chain, and the design is at worst 0.13 dB worse than the float model (job
2 of ``evm_stats_s00``). The table gives the EVM in dB as median and worst
5 %, and the design's largest loss against the float model over the
bursts of each group.

.. list-table::
   :header-rows: 1
   :widths: 20 8 17 17 17 10 11

   * - Group
     - Bursts
     - Genie
     - Float
     - Design
     - Float less genie (median)
     - Design less float (worst)
   * - 256QAM, NSYM 6
     - 20
     - -32.62, -30.99
     - -31.68, -29.90
     - -31.70, -29.88
     - +0.94
     - +0.13
   * - 256QAM, NSYM 24
     - 20
     - -32.31, -30.80
     - -31.71, -30.27
     - -31.67, -30.26
     - +0.60
     - +0.07
   * - QPSK, 10 dB
     - 20
     - -13.31, -12.32
     - -12.93, -11.92
     - -12.92, -11.93
     - +0.38
     - +0.02
   * - 16QAM, 20 dB
     - 20
     - -22.82, -22.35
     - -22.35, -21.81
     - -22.35, -21.80
     - +0.46
     - +0.02

``make test-evm-stats-long`` ran its 56 shards on the current RTL with the
current reference model, in 8 minutes at ``-j3`` on a machine shared with
other jobs. Every shard passed its own checks, and the
run fails on one burst of 400. The table gives its figures in the same
form.

.. list-table::
   :header-rows: 1
   :widths: 20 8 17 17 17 10 11

   * - Group
     - Bursts
     - Genie
     - Float
     - Design
     - Float less genie (median)
     - Design less float (worst)
   * - 256QAM, NSYM 6
     - 100
     - -32.68, -31.10
     - -31.98, -30.42
     - -31.95, -30.38
     - +0.70
     - +0.31
   * - 256QAM, NSYM 24
     - 100
     - -32.50, -30.88
     - -32.00, -30.28
     - -31.96, -30.27
     - +0.50
     - +0.14
   * - QPSK, 10 dB
     - 40
     - -13.15, -11.84
     - -12.74, -11.45
     - -12.74, -11.44
     - +0.41
     - +0.02
   * - 16QAM, 20 dB
     - 40
     - -22.84, -21.43
     - -22.35, -21.03
     - -22.35, -21.03
     - +0.49
     - +0.02

Every burst of both 256QAM groups is within 2 dB of the genie chain. The
closest is job 4 of ``evm_stats_s05`` (-4 ppm), with the float model 1.999
dB above the genie chain. The burst that misses is job 1 of
``evm_stats_s10`` (18 ppm), at -30.70 dB in the design against -31.01 dB in
the float model. The design's listen peak is at sample 20,096, the true T0,
and the float model's three samples later, on a near tie of the metric
(0.9934842 at the design's peak against 0.9934925 in the float model). Both
fine searches give the same timing and ``EPS_FRAC`` (-19,024). At
``CP_WEIGHT`` 16 the applied fraction is the phase of the listen
correlation at the peak, so the applied fractions differ (-19,953 against
-19,874, truth -19,597). The float model's correlation at the design's peak
also gives -19,953, and with that fraction the float model reaches -30.74
dB, 0.04 dB from the design.

The tracking settings were measured with ``tune_tracking.py``, which runs
outside CI on the recorded samples of simulated shards (the input samples
do not depend on the tracking). It reports the fraction's mean-square error
against the truth over a grid of ``CP_WEIGHT`` and ``CP_LIMIT`` and, for
every setting of ``RUN_LEAK``, ``PRED_WEIGHT``, ``KP_SHIFT`` and
``KI_SHIFT`` on that grid, the median and 95th percentile of the float
model's EVM less the genie chain's per group. The figures below are over
every shard of ``make test-evm-stats-long``, from ``tune_tracking.py`` with
its ``--only`` settings (``make tune-tracking`` runs it on those shards and
passes ``TUNE_ARGS``). The full grid ran
on ten shards (``evm_stats_s00`` to ``s03``, ``evm_stats24_s00`` and
``s01``, and shards 00 and 01 of the QPSK and 16QAM groups), and 36
settings around its best ran on every shard.

The table gives the float model's EVM less the genie chain's in dB, as
median and 95th percentile, for the QPSK and 16QAM groups over their
six-symbol shards.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Setting (others at their reset values)
     - 256QAM, NSYM 6
     - 256QAM, NSYM 24
     - QPSK, 10 dB
     - 16QAM, 20 dB
   * - Former reset values (``PRED_WEIGHT`` 8, ``KP_SHIFT`` 2,
       ``KI_SHIFT`` 5)
     - +5.20, +10.28
     - +3.52, +8.02
     - +0.38, +0.85
     - +0.98, +2.32
   * - ``RUN_LEAK`` 1, ``PRED_WEIGHT`` 0, ``KP_SHIFT`` 1, ``KI_SHIFT`` 2
     - +1.80, +3.92
     - +1.16, +2.41
     - +0.64, +0.98
     - +0.76, +1.03
   * - ``RUN_LEAK`` 1, ``PRED_WEIGHT`` 0, ``KP_SHIFT`` 0, ``KI_SHIFT`` 2
     - +1.72, +3.68
     - +1.25, +2.64
     - +0.75, +1.06
     - +0.77, +1.39
   * - ``RUN_LEAK`` 2, ``PRED_WEIGHT`` 0, ``KP_SHIFT`` 1, ``KI_SHIFT`` 2
       (the reset values)
     - +2.17, +5.86
     - +1.38, +3.26
     - +0.60, +1.69
     - +0.65, +1.32

The fraction from the cyclic prefix has a mean-square error of -50.6 dB
(spacings squared) at 30 dB, -50.3 dB at 20 dB and -48.1 dB at 10 dB over
every shard, at ``CP_WEIGHT`` 16. On the ten shards the documents'
estimate alone (``CP_WEIGHT`` 0) gave -36.7 dB at 30 dB and -38.1 dB at
10 dB, and every weight below 16 was worse. ``CP_LIMIT`` from 40 up gave the
same figures, and 20 refused the prefix estimate on many bursts. At 20 ppm
the prefix estimate is biased by about 0.004 spacings, because the
training symbol's power lies mostly in its upper half and a sampling
offset shifts its mean frequency.

No setting of the grid meets the targets. The best settings, which set
``PRED_WEIGHT`` 0 and a faster loop, bring the float model to within
1.8 dB (six symbols) and 1.2 dB (24 symbols) of the genie chain at 256QAM,
and within 0.6 to 0.8 dB at QPSK and 16QAM. In the 24-symbol burst that
was examined (job 0 of ``evm_stats24_s00``, -20 ppm) the loss lies mostly
in the subcarriers with ``|f|`` above 380 during the first five symbols,
while the loop's slope settles.

5.14 Frequency refinement and tracking cases
--------------------------------------------

The cases below cover the applied fraction, the running phase and the loop
with prediction (architecture specification, sections 9.5.11, 9.12.9 and
9.13). Every one also runs the applied-fraction results of section 5.7.1
on each burst.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Content
   * - ``track_w0_residual``
     - ``CP_WEIGHT`` 0, ``multipath4`` at 30 dB, 256QAM, NSYM 12, eps 2.3,
       seed chosen for an ``EPS_FRAC`` residual of +0.0142 spacings. The
       NCO runs with a non-zero loop frequency from data window 4, the EVM
       is within 0.3 dB of the float model, and the back-end rate, first
       LLR and bit-true back end are checked
   * - ``frac_p049``, ``frac_m049``
     - eps 7.49 and -12.49 in ``multipath4`` at 30 dB, 256QAM, NSYM 4. The
       reported total within 0.05 spacings, ``CP_USED`` 1, EVM within 0.3 dB
       of the float model, bit-true back end
   * - ``frac_p051``, ``frac_m051``
     - The same at 5.51 and -3.51. At 5.51 ``EPS_FRAC`` is +0.4965 with
       ``EPS_INT`` 5, so the cyclic-prefix estimate (about -0.488) must be
       unwrapped to carry the applied fraction past +0.5, and the check takes
       ``EPS_INT`` 5 by the total (section 5.7)
   * - ``track_listen_clip``
     - Two samples of the listen antenna at full scale in the training
       symbol's cyclic prefix, inside the listen correlation and outside
       the fine search (``SAT_LIMIT`` 1,023, so the antenna stays in the
       mask): ``CP_USED`` 0 with ``BURST_MASK`` 0xF
   * - ``track_listen_near_clip``
     - A DC of -150 LSB on the listen antenna at -7.66 dBFS, ``eps`` 0.61.
       No raw sample of the 256 pairs of the listen correlation is at full
       scale, but sample 3,901, 99 samples before T0, reads 1,981 LSB,
       which saturates the detector's 16-bit input once the DC estimate is
       removed (interface specification, section 3.5). The detection must
       carry the clip flag, with ``CP_USED`` 0 and ``BURST_MASK`` 0xF
       (``SAT_LIMIT`` 1,023), and the burst must be decoded without bit
       error. The float model flags the sample in the same way, and the
       design is within 0.3 dB of it (-30.43 against -30.49 dB). With raw
       clips alone the float model used the prefix and gave the same
       -30.49 dB in this flat channel
   * - ``track_listen_excluded``
     - Listen antenna 20 dB below the others, detected on it and excluded
       from the burst mask as dead: ``CP_USED`` 0
   * - ``track_listen_failover``
     - Listen antenna 0 dead with ``FAILOVER`` 1: the burst is searched
       with listen antenna 1, which is in the mask, and ``CP_USED`` must
       be 1
   * - ``track_kept_detection``
     - ``limit_kept_detection`` with ``DEAD_SHIFT`` 8, so that the weak
       listen antenna stays in the burst mask. The kept burst is searched
       with its own correlation, not the tone's (whose angle lies about
       0.5 spacings from ``EPS_FRAC``), and ``CP_USED`` must be 1
   * - ``track_lost_symbols``
     - 256QAM, NSYM 16, 2 ppm, an LLR stall of 30,000 cycles after the
       status loses data symbols and the later ones decode again. Bit-true
       back end across the lost symbols, EVM of the kept symbols against
       the float model, BER at most 0.001
   * - ``track_pair_n24``
     - Two 256QAM bursts of NSYM 24 one cyclic prefix apart, 2 ppm: no
       symbol lost, back-end rate, first LLR of both within 15,360 cycles,
       EVM within 0.3 dB of the float model, bit-true back end
   * - ``track_run_leak0_flat``
     - The four bursts of ``dc_carry_over`` (section 5.8) with ``RUN_LEAK``
       0, which turns the running phase off. Every burst within 0.3 dB of
       the float model in the same setting, bit-true back end
   * - ``track_mp13_reset``, ``track_mp13_run_leak0``
     - One 256QAM burst of six data symbols in ``multipath4`` at 30 dB with
       a sampling offset of 13 ppm, at the reset ``TRACK_CFG`` and with
       ``RUN_LEAK`` 0. EVM within 0.3 dB of the float model in the same
       setting, bit-true back end
   * - ``listen_prefix_clip``, ``listen_prefix_clip_w8``
     - The first 69 (130) samples of the cyclic prefix on listen antenna 3
       taken 60 dB above the gain word (``boosts``), so every one clips
       with the signal's quadrant, in the short channel of ``multipath4``
       with delays up to 6 samples, ``ANT_MASK`` 0x9, ``SEARCH_WIN`` 64 (8).
       The clipped pairs weigh by the product of their magnitudes, so the
       listen peak lies within one sample of T0, the search passes without
       a false alarm, ``CP_USED`` is 0 and the burst is decoded within 0.5
       dB of the float model, which detects at T0 with a metric of 0.86
       (0.85). With the mean of squares the peak comes 69 samples late or
       not at all. The stretch stands for the samples taken before an
       attack step. Bit errors are not judged, because the two antennas of
       this channel draw leave subcarriers whose weight ``W`` rounds to 0,
       and their zero LLRs count as errors (6.9 % in the design and in the
       float model's EVM of -24.0 dB)
   * - ``iq_listen_corrected``
     - Quadrature imbalance (alpha, beta) of (0.56, 0.5), (1.8, -0.7),
       (0.9, -0.95) and (1.3, 0) on antennas 0 to 3, with ``IQ_CORRa`` set
       to its inverse, two flat 64QAM bursts at 44 dB and -20 dBFS. The
       reported total must lie within 0.005 spacings of the truth with
       ``CP_USED`` 1, and the EVM at most -38 dB and within 1 dB of the
       float model, which corrects both samples of every listen pair

The running phase adds the noise of the pilots it sums to every data
subcarrier. In the flat channel the four bursts reached -32.25, -32.03,
-32.28 and -32.38 dB at the reset value (``dc_carry_over``) and -32.56,
-32.57, -32.15 and -32.62 dB with ``RUN_LEAK`` 0, each within 0.03 dB of
the float model. In multipath with the sampling offset the running phase
is needed, and the burst reached -31.89 dB at the reset value against
-23.53 dB with ``RUN_LEAK`` 0 (float model -31.93 and -23.62 dB).

The refused ``TRACK_CFG`` write (``CP_WEIGHT`` 17, ``PSLVERR``, value
kept) is covered by ``register_map`` (section 5.4) and, with byte strobes,
by the register unit test (section 7).

6 Top-level testbench
=====================

6.1 Components
--------------

``tb_top`` instantiates ``pcn_rx_top`` as ``u_dut`` with models of the
outside world, two protocol checkers and seven monitors that are attached by
hierarchical reference to unit ports. Only ports are observed, never a unit's
internal signals. The components are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 20 52

   * - Module
     - Instance
     - Function
   * - ``pcn_tb_rfic``
     - ``u_rfic``
     - Channel, strobes, gain response, DC, quantization, ``rec_rf.txt``,
       ``rec_gain.txt``
   * - ``pcn_tb_apb_host``
     - ``u_apb_host``
     - Runs ``prog.txt``, drives ``rst_ni``, job-queue model, random job
       streams, ``rec_apb.txt``, ``rec_reset.txt``, ``rec_stream.txt``,
       ``rec_stress.txt``
   * - ``pcn_tb_llr_sink``
     - ``u_llr_sink``
     - Backpressure, stream checks, ``rec_llr.txt``
   * - ``pcn_tb_apb_checker``
     - ``u_apb_checker``
     - APB4 and reset assertions
   * - ``pcn_tb_axis_checker``
     - ``u_axis_checker``
     - AXI4-Stream assertions
   * - ``pcn_tb_capture_monitor``
     - ``u_capture_monitor``
     - Reader responses of ``u_capture``
   * - ``pcn_tb_nco_monitor``
     - ``u_nco_monitor``
     - Phase law of ``u_nco``, ``rec_nco.txt``
   * - ``pcn_tb_fft_monitor``
     - ``u_fft_monitor``
     - Input order of ``u_fft``, ``rec_fft.txt``
   * - ``pcn_tb_mrc_monitor``
     - ``u_mrc_monitor``
     - Data subcarrier order of ``u_mrc``, ``rec_eq.txt``
   * - ``pcn_tb_backend_monitor``
     - ``u_backend_monitor``
     - Estimator requests, pilots, loop updates and FFT blocks,
       ``rec_backend.txt``, stops of the track clock
   * - ``pcn_tb_acq_monitor``
     - ``u_acq_monitor``
     - Detections of ``u_listen``, search requests and results of
       ``u_fine``, ``rec_acq.txt``
   * - ``pcn_tb_clock_monitor``
     - ``u_clock_monitor``
     - Clock edges of the front-end lanes in LISTEN

``u_backend_monitor`` also counts the edges of the track clock
(``u_track.clk_i``) from each loop update to the next stop of that clock,
taken as 16 cycles without an edge. One line per stop and their number are
printed in ``sim.log`` and are not judged. A stop fewer than six edges
after an update has cut short the loop's preparation of its next terms
(architecture specification, section 9.13.4).

Shared state (case arguments, record files, the job list, check counters and
the record of raw samples) is held in ``pcn_tb_pkg``. The file list is
``dv/tb/tb.f``. The exchange files are those of sections 2 and 3.

6.2 Clock, cycles and reset
---------------------------

The clock has a period of 2,778 time units (2.778 ns with the default
1 ps unit) and ``test_mode_i`` is tied low. The cycle count of every record
is the number of rising edges before the edge at which the block sees the
event, so the first edge is cycle 0. ``rst_ni`` falls one time unit after
start and rises after eight cycles. The host changes ``rst_ni`` and every
APB signal on the falling edge, so a change recorded in ``rec_reset.txt``
carries the cycle of the first rising edge that sees it.

The testbench keeps its own copy of the internal reset, a two-stage
synchronizer of ``rst_ni``. The internal reset is thus released at the second
rising edge after ``rst_ni`` rises. The next program operation, and after the
power-on reset the first strobe, start in the following cycle.

6.3 RFIC model
--------------

The RFIC drives one strobe every fourth cycle and forms each sample from
``channel.txt`` in the steps below, all in SystemVerilog reals.

1. Multipath. Each burst is convolved with its taps, antenna by antenna,
   when the file is read.
2. Sampling offset. With ``ppm`` non-zero, sample ``n`` takes the burst at
   ``ref + (n - ref)(1 + ppm 10^-6) - start`` through a 32-tap windowed
   sinc (Hann window over +-16 samples), otherwise at ``n - start``.
3. Carrier offset. The phase grows by ``2 pi eps / 1024`` per sample, with
   the ``eps`` of the last burst whose start less 64 samples has passed.
4. Tones, then complex Gaussian noise of ``noise_rms`` and of every
   ``noise`` line that covers the sample, drawn by the
   Box-Muller transform from a xorshift64* generator seeded by ``seed``.
5. Antenna faults replace the antenna's signal: zero, random signs at
   10^5 LSB, or a constant. In a stress stream a dead or saturated antenna
   holds over a span of samples only.

Steps 1 to 5 stop at ``length``, after which the signal is zero. The
channel is the NumPy model's own (section 4.3), and with the noise turned
off the two agree to within one LSB after quantization. The gain word in
force for sample ``n`` is ``rf_gain_o`` as seen when sample ``n - LATENCY``
was driven, or the word seen at the first strobe while ``n < LATENCY``.
Each component is then formed as below.

.. code-block:: text

   x   = s x 10^((g - 64)/20) + dc x (10^((g - 64)/20) if dc_scales_with_gain, else 1)
   raw = clamp(round(x), -2048, 2047)           round: half away from zero

The RFIC keeps running through a mid-program ``RESET``, so the ``sample``
column of ``rec_rf.txt`` is the channel's sample index. The block's own
sample index restarts at 0 with the first strobe after the release.
``rec_gain.txt`` has one line when the RFIC starts and one at every change
of ``rf_gain_o``. Its ``sample`` column is the first sample driven with the
new word, which takes effect ``LATENCY`` samples later. The NumPy model
processes the samples of ``rec_rf.txt``, never its own copy of the channel.

6.4 APB host
------------

Every operation of section 2.3 is supported. Blank lines and lines starting
with ``#`` are skipped. A transfer is a setup cycle and an access cycle, and
the access is held while ``pready_o`` is low. Writes drive ``PSTRB = 0xF``
except in ``STRB``, reads drive 0, and ``PPROT`` is random per transfer,
because the block must ignore it. Transfers are separated by one idle
cycle. A ``STALL`` does not hold up the program. A missing ``END`` fails
the run.

The host keeps its own model of the job queue, from the interface
specification alone. It counts the accepted pushes and bounds the jobs
that have left the queue. The lower bound is the larger of two counts:
the jobs up to the newest one seen on the stream, and the ``SYNC_DONE``
and ``JOB_TIMEOUT`` events that it has read and cleared, each of which
ends a different job. The upper bound is every accepted push while ``ARM``
is set, and the count at the time ``ARM`` was cleared while it is clear.
A push of a job with non-zero ``WINDOW_LEN`` and ``NSYM`` is accepted and
takes the next tag when fewer than eight jobs can be queued, and is dropped
with ``QUEUE_FULL`` expected when eight are certainly queued. A push
between the two cannot be decided and fails the run, so every program must
push only where the specification fixes the outcome. Byte strobes are
merged into the mirrored ``JOB_START``, ``RX_JOB``, ``RX_CTRL`` and
``IRQ_ENABLE``. The model and the tag counter are cleared by ``RESET``.

Every read of the registers below is checked against the host's own
state, whichever operation made it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Register
     - Check
   * - ``QUEUE_STATUS``
     - ``COUNT`` within the bounds of the queue model, ``NEXT_TAG`` equal to
       the mirrored tag counter
   * - ``ERR_STATUS``
     - ``QUEUE_FULL`` set exactly when a dropped push is expected and not
       yet cleared
   * - ``SAMPLE_COUNT``
     - Equal to the strobes that the block has taken since the internal
       reset as counted at the completing edge, or at one of the two edges
       before it. The bound allows a register at the sample input and read
       data taken in the setup cycle, so at most one strobe can be missing
   * - ``IRQ_STATUS``
     - ``irq_o`` as in section 6.6
   * - ``SYNC_METRIC``
     - In ``SYNC``, ``START_SC`` equal to the start subcarrier of
       ``SYNC_FREQ.EPS_INT`` (interface specification, section 5.2) when
       ``EPS_INT_VALID`` is set

6.5 LLR sink
------------

``TREADY`` is drawn each cycle. It is low with the probability of the last
``BP`` operation and during a ``STALL`` window. A xorshift generator seeded
from ``+seed`` makes the pattern the same in every simulator.

6.6 Scoreboard checks
---------------------

Every check below counts once in the closing line ``N passed, M failed``.
A failure prints its cause, the first 50 in full.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Where
     - Rule
   * - APB ``R``, ``E``
     - ``(prdata & mask) == expect`` with ``PSLVERR`` low, or ``PSLVERR`` high
   * - APB ``W``, ``RD``, ``SYNC``, ``IRQ``
     - ``PSLVERR`` low
   * - ``IRQ``, ``DONE``
     - The event arrives within the timeout
   * - ``IRQ_STATUS`` reads
     - ``irq_o`` equals the OR of the read value and the mirrored
       ``IRQ_ENABLE``, at one of the edges before, at and after the read
   * - Stream beat
     - ``JOB_FIRST`` only on the first beat of a packet, the tag of a pushed
       job and constant, ``SYM_FIRST`` on the first beat of each symbol,
       ``START_SC`` constant per job and one above an outer pilot,
       ``LOST`` constant per symbol, ``TKEEP``
       0xFF except the last beat of a symbol (0x03, 0x0F, 0x3F, 0xFF by
       MCS), unused lanes zero, lanes sign-extended from 6 bits and not
       -32, lanes of a lost symbol zero, ``TLAST`` only on the last beat
       of the job
   * - Stream job
     - ``NSYM x 825 x B`` LLRs at ``TLAST``. ``START_SC`` equal to the
       ``SYNC_METRIC.START_SC`` of the same job when its status was read
       after a ``SYNC_DONE``. The status of tag ``t`` is given to the first
       job with tag ``t`` after the last job whose status was read
   * - ``u_capture``
     - Reader responses of a window come as ``start + bitrev(p)``, and every
       response without ``lost`` equals the raw sample that the block took
       at that index on all four antennas
   * - ``u_fft``
     - Each block has 4,096 input transfers with ``ant = p mod 4``,
       ``offset = bitrev(p div 4)``, ``first`` on p = 0, ``final_sample``
       on p = 4,095 and one descriptor. Blocks of a tag come as training
       (index 0), then data 1, 2, ... Flush samples are zero
   * - ``u_nco``
     - The phase law of section 6.7
   * - ``u_mrc``
     - Each symbol has 825 transfers with one ``start_sc``, one above an
       outer pilot. Their ``freq`` follows the order of the interface
       specification (section 5.2) from that start: the outer data
       subcarriers by ``(f - start_sc) mod 1024``, then ``f = -71..-1`` and
       ``+1..+71``. ``first`` is set on the first transfer and
       ``final_bin`` on the last
   * - Watchdog
     - The run ends before ``max_cycles``

Jobs that time out leave nothing on the stream, so a packet is matched to
the oldest queued job with its tag, and the older jobs are dropped from the
list. After a reset the open packet may be truncated, and the next beat must
carry ``JOB_FIRST``.

6.7 NCO phase law
-----------------

Input and output transfers of ``u_nco`` are paired in order, and every
attribute but the data must pass unchanged. Flush samples must pass
unrotated. For other samples the monitor keeps its own phase per burst, in
2^-32 turns, as below.

.. code-block:: text

   window 0 (training):   Phi = 0,  w = -eps_applied x 64
   entering window k:     Phi += 1280 w
                          if an update with apply_index = k arrived:
                              Phi += update.phase,  w = -eps_applied x 64 + update.freq
   expected rotation:     Phi + w x offset

A data window from 4 on without its update fails. The measured rotation is
``angle(out) - angle(in)``. It must be within ``3 / (pi |in|) + 2^-11``
turns of the expected one, and ``|out|`` within 2 % plus 3 LSB of
``|in| / 2``, the gain of the NCO. Samples with ``|in|`` below 64 are not
checked. Samples up to full scale are, so a rotated word that saturates
fails the check. The loop frequency in force (the last ``update.freq``) is
written to ``rec_nco.txt`` at the first sample of every window.

6.8 Assertions
--------------

The concurrent assertions of the two protocol checkers and the clock
monitor are listed below. A failing assertion is counted as a failed check
in the closing line.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``a_setup_then_access``
     - A setup cycle is followed by an access cycle
   * - ``a_request_stable``
     - Address, direction, data, strobes and protection hold from setup to
       completion
   * - ``a_wait_holds``, ``a_enable_with_select``
     - A waiting access stays, ``PENABLE`` only with ``PSEL``
   * - ``a_read_strobes_low``
     - ``PSTRB`` is zero on reads
   * - ``a_error_only_on_completion``
     - ``PSLVERR`` only with ``PSEL``, ``PENABLE`` and ``PREADY``
   * - ``a_rdata_zero_when_idle``
     - ``PRDATA`` is zero when no read completes
   * - ``a_ready_outside_reset``
     - ``PREADY`` is high whenever the internal reset is released
   * - ``a_reset_ready``, ``a_reset_rdata``, ``a_reset_irq``, ``a_reset_gain``
     - During the internal reset ``PREADY``, ``PSLVERR``, ``PRDATA`` and
       ``irq_o`` are low and ``rf_gain_o`` is 64
   * - ``a_outputs_known``
     - No unknown value on ``pslverr_o``, ``irq_o``, ``rf_gain_o``,
       ``prdata_o`` outside reset
   * - ``a_valid_holds``, ``a_payload_stable``
     - A stalled beat keeps ``TVALID`` and its payload
   * - ``a_valid_known``, ``a_payload_known``
     - ``TVALID`` is known outside reset, the payload while ``TVALID`` is high
   * - ``a_quiet_in_reset``
     - ``TVALID`` is low during the internal reset
   * - ``a_idle_lane_still``
     - In LISTEN a lane other than the listen lane takes a clock edge only
       while the DC estimators run or restart, or in a gain-change cycle,
       from the fourth cycle after LISTEN begins or the listen antenna
       moves. Its closing line counts the LISTEN cycles and each lane's
       edges while another antenna listens. A copy of the RTL with every
       lane gate held open fails it in ``second_burst_n1``

6.9 Cover points
----------------

The cover points are plain covergroups, sampled by the host and the sink,
as listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Covergroup
     - Bins
   * - ``cg_job``
     - MCS (4 bins) crossed with backpressure seen during the job, at ``TLAST``
   * - ``cg_symbol``
     - Symbol with ``LOST`` clear and set
   * - ``cg_start``
     - ``START_SC`` above an upper and above a lower outer pilot, at the
       first beat of a job
   * - ``cg_reset``
     - ``RESET`` while idle and while a job is queued or a packet is open
   * - ``cg_irq_bits``
     - Each of the five ``IRQ_STATUS`` bits read as set
   * - ``cg_pslverr``
     - An ``E`` operation that ended with ``PSLVERR``

6.10 Plusargs and runs
----------------------

The plusargs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Plusarg
     - Effect
   * - ``+outdir=<dir>``
     - Case folder with ``tb_args.txt``, ``channel.txt`` and ``prog.txt``,
       and the records. Default is the working folder
   * - ``+seed=<n>``
     - Seed of ``PPROT``, the backpressure pattern and the schedule of a
       random job stream, default 1
   * - ``+rec_fft``
     - Writes ``rec_fft.txt``
   * - ``+max_cycles=<n>``
     - Replaces the watchdog of ``tb_args.txt``

``tb_args.txt`` also accepts ``rec_fft 1``, so a case can ask for the FFT
record itself. A missing key keeps its default (no DC, ``rf_latency`` 4,
20,000,000 cycles). A missing or malformed file or line fails the run.

With a fault the run prints the closing line and ends with ``$error``, so
the simulator exits non-zero. Under Verilator the individual failures are
printed as ``%Error`` lines and ``$error`` is raised once at the end,
because its first ``$error`` stops the run. The testbench reads no register
of the block before the reset, so it runs the same with a random initial
state of ``u_dut``. A case runs in Verilator as below.

.. code-block:: text

   verilator --binary --timing --assert -Wno-fatal -f dv/tb/tb.f --top-module tb_top -j 8 --Mdir build/tb/obj
   build/tb/obj/Vtb_top +outdir=<dir> +seed=1

6.11 Random job streams
-----------------------

In a random job stream the testbench draws the schedule itself from
``+seed``, places the bursts in its channel and runs the jobs. The model
supplies only the burst library, sixteen bursts (four of each MCS) with 1
to 32 data symbols and random flat gains per antenna (case field
``stream``), and afterwards checks every job against the recorded
schedule. The
schedule is drawn as listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Drawn
   * - Job
     - An empty window (12 %) or a burst of the library, with its MCS and
       ``NSYM``
   * - Gap between bursts
     - One cyclic prefix to 320 samples (30 %), up to 3,000 samples or
       3,000 to 8,000 samples
   * - Window
     - 1,024 to 4,096 samples with T0 at least 64 samples inside, trimmed so
       that no window holds a neighbouring burst's T0. Empty windows are 256
       to 2,048 samples
   * - Carrier offset
     - Uniform over -512..512 subcarrier spacings (``IFO_RANGE = 512``)
   * - Level
     - Down to 18, 12, 6 or 2 dB below the library level for QPSK, 16QAM,
       64QAM and 256QAM, with the noise 35 dB below the library level
   * - Antenna fault
     - 20 % of the bursts: one antenna other than the listen antenna is
       silent or 20 dB above the library level (clipping) during the burst
       only, and the burst mask leaves it out
   * - Backpressure
     - ``BP`` of 0 to 50 % for the run, and for 12 % of the bursts a stall
       of 30,000 to 60,000 cycles from the status read, after which the job
       may lose symbols (outcome ``lossy``) and the next gap grows by the
       stall
   * - APB traffic
     - Between polls of ``irq_o``, one read in twenty of a status or counter
       register, and now and then a write of ``IRQ_ENABLE``
   * - Shadow rule
     - After each status read, ``FINE_CFG``, ``RX_TUNE``, ``ACQ_TUNE`` and
       ``TRACK_CFG`` (``CP_WEIGHT`` between 0 and 16, the other fields
       inverted in part) are changed while the burst is received and
       restored at least 300
       samples before the next job can enter PREROLL, when its window allows

The host pushes every job as soon as the queue model of section 6.4 shows
room, arms the block, reads and clears ``IRQ_STATUS`` whenever ``irq_o``
rises and reads the status after each ``SYNC_DONE``. The run ends when
every burst's packet has arrived and the last window has passed, and fails
20,000 samples after that. ``rec_stream.txt`` holds the schedule (``bp``,
``burst``, ``job``, ``mask`` and ``poison`` lines). ``stream_truth.py`` in
``dv/tb`` turns it into the ``case.json`` and ``truth.json`` that
``check.py`` reads, and the checks of ``dv/tests/streams/stream.json``
(status fields, events, framing, hard decisions, demapping and EVM against
the float model of every job) then run as for a case. After its result,
``make stream-<seed>`` prints the stream's worst target job and its worst
job of any kind (section 5.12). The make targets are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - Runs
   * - ``make stream-<seed>``
     - One stream of 24 jobs
   * - ``make test-streams``
     - Seeds 1, 2 and 3
   * - ``make test-streams-long``
     - Seeds 1 to 40

The EVM lines of the last runs on the current design are listed below. A
stream fails on EVM when a target job is more than 0.3 dB worse than the
float model, or any job more than 1 dB.

.. list-table::
   :header-rows: 1
   :widths: 18 12 40 30

   * - Stream
     - Result
     - Worst target job
     - Worst job of any kind
   * - ``stream-1``
     - PASS
     - job 14, +0.11 dB
     - job 17, +0.13 dB (64QAM)
   * - ``stream-2``
     - PASS
     - job 12, +0.08 dB
     - job 12, +0.08 dB
   * - ``stream-3``
     - PASS
     - job 8, +0.08 dB
     - job 11, +0.09 dB (16QAM)

The three streams ran in ``make test-streams`` with the float model of the
DC rule (section 4.4). With the earlier float model, which removed no DC in
these streams, the worst target jobs lost +0.05, +0.15 and +0.10 dB and the
worst jobs +0.16, +0.31 and +0.12 dB.

``make test-streams-long`` ran on the current RTL with the current
reference model, whose float model applies the DC rule. Of the 40 streams
37 passed. ``stream-10``, ``stream-13`` and ``stream-21`` each have one
256QAM job 0.33 to 1.96 dB behind the float model, where the air time of a
failed search about 1,560 samples before the burst ends inside it and the
estimators restart under the burst's own detection (known-issues list).
Every other job was within its bound, and every packet held its exact LLR
count.

6.12 Stress streams
-------------------

A stress stream is a random job stream with the fault events of the
interface specification added. The block is driven through resets,
disarms, capture overruns, faulted antennas and shadowed writes in every
state, and must still give each job the outcome that the specification
states for it and then recover. The testbench draws the schedule and the
events from ``+seed`` (operation ``STRESS``) on the burst library of
section 6.11, with the case ``dv/tests/streams/stress.json`` of 28 jobs.
The last job is a clean 256QAM burst, pushed after the last event, which
must decode. The schedule is drawn as listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Item
     - Drawn
   * - Burst
     - 76 % of the jobs, a burst of the library at the levels of section
       6.11. The gap to the previous burst is one cyclic prefix to 64
       samples more in 40 % of the bursts, and otherwise up to 3,000
       samples or 3,000 to 8,000 samples
   * - Noise-only window
     - 10 % of the jobs, 256 to 2,048 samples
   * - Window in the past
     - 6 % of the jobs, ending before the sample count at the push
   * - Overlapping window
     - 8 % of the jobs, starting inside the previous burst's window and
       ending up to 200 samples after its T0
   * - Antenna fault
     - 20 % of the bursts. One antenna, the listen antenna included, is
       dead (zero) or saturated (random signs at 10^5 LSB) from 64 samples
       before PREROLL to 64 samples after the burst
   * - Stall
     - 15 % of the bursts, 30,000 to 60,000 cycles from the status read.
       The gaps are not grown, so the training symbols of the next bursts
       can be overwritten
   * - Reset
     - Two or three, ``rst_ni`` low for 1 to 24 cycles
   * - Disarm
     - Two or three, ``ARM`` clear for 0 to 6,000 samples
   * - Shadowed write
     - 25 % of the bursts. ``RX_CFG`` with ``ANT_MASK`` 0 and
       ``LISTEN_CFG.THRESH`` and ``FINE_CFG.THRESH`` of 0xFFFF are written
       as soon as a ``QUEUE_STATUS`` read shows the job in PREROLL, and
       restored 16 to 100 samples later
   * - Bad push
     - Before 5 % of the pushes, a push with ``WINDOW_LEN`` or ``NSYM``
       zero
   * - Backpressure
     - ``BP`` of 0 to 50 % for the run

Each reset and disarm is aimed at the PREROLL, LISTEN, search or LLR
output of one burst, at least 6,000 samples from any other event. The
``ACQ_STATE``, ``RX_STATE``, queue count and open packet at the event are
read just before it and printed with the result. The interface
specification defines one reset and no abort command, so clearing ``ARM``
is the event that stops the block taking jobs.

After a reset the first APB transfer starts in the first cycle after the
internal reset is released (a read of ``ID`` or ``QUEUE_STATUS``, or a
write of ``IRQ_ENABLE``). In one reset of four a write of ``IRQ_ENABLE``
starts while ``rst_ni`` is low instead, waits for ``PREADY`` and must take
effect. Every register is then read against its reset value before the
configuration is written again and ``ARM`` set. A job pushed before the
reset that had not ended is cut off, unless its window and burst ended more
than 24,000 samples before, in which case it is judged. A job whose PREROLL
is still ahead is pushed again, with its window moved to the new sample
count.

Every job has an expected outcome, one of the four below. A job taken
while ``ARM`` is clear or less than 2,000 samples after the re-arm,
apart from the job in acquisition and those on the receive side, becomes
``any``, and so does a job whose PREROLL begins less than 2,000 samples
after a reset.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Outcome
     - Jobs
     - Required
   * - ``decode``
     - Bursts without a stall before them, listen antenna good
     - A closed packet of ``NSYM x 825 x B`` LLRs with no lost symbol, a
       bit error rate of at most 0.002 against the transmitted bits, and
       a status with the timing index within 2 samples, the right
       ``EPS_INT`` and a ``BURST_MASK`` without the faulted antenna
   * - ``none``
     - Windows in the past or of noise only, bursts with the listen
       antenna dead or saturated
     - No LLR
   * - ``lossy``
     - The stalled burst, each later burst whose training symbol a model
       of the receive side reaches late (below), and a burst whose other
       antenna saturates only after its PREROLL has begun, which can stay
       in the search mask and fail the search
     - A closed packet of the exact count, or no LLR. The symbols not
       lost meet the bit error rate of ``decode``
   * - ``any``
     - Overlapping windows, jobs near a disarm or a reset
     - A closed packet of the exact count, or no LLR

After a stall the receive side is behind the air, and it gains only 256
samples back per symbol, since it takes one FFT block of 1,024 sample
periods for every symbol of 1,280, lost or not. The draw therefore follows
a model of the receive side. It reads a burst's training symbol 2,200
samples after the burst starts, or when it has finished the bursts before,
whichever is later, and then needs 1,024 samples per symbol, one block more
per burst and the stall. A burst after a stall is ``lossy`` while the
model reaches it late, and ``decode`` again from the first burst it reaches
in time.

The checks of the whole run are listed below. The watchdog, the protocol
checkers, the monitors and the sink's beat and count checks of section 6.6
run throughout.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Check
     - Rule
   * - Drain
     - Within 400,000 cycles of the recovery job's packet, ``QUEUE_STATUS``
       shows no job queued, ``ACQ_STATE`` and ``RX_STATE`` idle and
       ``SYNC_PENDING`` clear, and no packet is open
   * - Accounting
     - Since the last reset, ``CNT_JOB_DONE`` equals the closed packets and
       ``CNT_TIMEOUT`` the accepted pushes less those packets
   * - Errors
     - ``OVERRUN`` set, and ``CNT_LOST_SYMBOL`` non-zero, exactly when a
       symbol since the last reset was flagged lost. ``BAD_JOB`` set
       exactly when a bad push was made since the last reset.
       ``QUEUE_FULL`` as the queue model of section 6.4 expects
   * - Events
     - Since the last reset, ``IRQ_STATUS`` has shown ``JOB_DONE`` exactly
       when a packet closed, ``JOB_TIMEOUT`` exactly when
       ``CNT_TIMEOUT`` is non-zero, ``ERROR`` exactly when an
       ``ERR_STATUS`` bit is set, and never ``LISTEN_ANT_FAULT`` (the AGC
       is off)
   * - ``JOB_DONE_INFO``
     - The tag and the lost flag of the last packet
   * - Lost training
     - A status with ``EPS_INT_VALID`` clear belongs to a job whose every
       LLR is zero with ``LOST`` set
   * - Outcome
     - Every job that was not cut off by a reset ends as its outcome
       requires
   * - Recovery
     - The last job decodes

``dv/tb/stress_check.py`` runs the bit error rate, status and lost-training
checks on ``rec_stress.txt``, ``rec_llr.txt`` and ``rec_apb.txt`` and
prints the state at each event and the outcomes by kind of job. The make
targets are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - Runs
   * - ``make stress-<seed>``
     - One stress stream of 28 jobs
   * - ``make test-stress``
     - Seeds 1 and 2, in ``make test``
   * - ``make test-stress-long``
     - Seeds 1 to 26

Two cases of ``dv/tests/cases`` come from the stress profile. They are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Content
   * - ``window_start_early``
     - A window that starts at sample 1,000, before the 1,344 samples of
       PREROLL, after power-on, and one at sample 796 after a reset. Both
       bursts must decode with no bit error
   * - ``dc_after_saturation``
     - Antenna 3 saturated from sample 0 to 64 samples after a 16QAM burst,
       which is decoded without it (``BURST_MASK`` 0x7). A 64QAM burst
       follows one cyclic prefix after the first has left the air, 6 dB
       down, on four good antennas, and must meet an ``EPS_FRAC`` error of
       0.01 and a bit error rate of 0.002

``make test-stress-long`` ran on the current RTL with the current reference
model. Of the 26 streams 21 passed. ``stress-12``, ``stress-14``,
``stress-16`` and ``stress-26`` miss their bit error bound next to the DC
bin, where the float model with the DC rule misses or nearly misses it
too, and ``stress-20`` delivers a packet for a job whose listen antenna
went dead after PREROLL, as the float model does. The known-issues list
gives each of them. Every packet held its exact LLR count.

In ``stress-20`` the fault starts after PREROLL, where the schedule of this
section places every antenna fault from 64 samples before PREROLL, so the
draw and this specification disagree. The interface specification (section
7.5) declares a listen antenna dead only at ``MAX_GAIN`` after settling,
and does not say what happens when it goes dead after PREROLL while the
gain is elsewhere, so it does not state the outcome ``none`` that the
testbench expects for this job.

The same run found the states below at the events.

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Event
     - PREROLL
     - LISTEN
     - SEARCH
     - HANDOVER
     - IDLE
   * - Reset
     - 20
     - 21
     - 21
     - 1
     - 5
   * - Disarm
     - 17
     - 16
     - 16
     - 2
     - 12

The receive side was in RECEIVE at 59 events, in FLUSH at 25 and idle at
47, and a packet was open at 27 resets and 25 disarms. The run also had
21 resets with a write started while ``rst_ni`` was low, 61 packets with
lost symbols (27 with every symbol lost), 122 shadowed writes in PREROLL
(10 more found the job past PREROLL and were not made) and 47 bad pushes.

An earlier revision, before clipped samples were kept out of the DC
estimate, failed four more streams (``stress-4``, ``stress-10``,
``stress-17`` and ``stress-18``) on the bit error rate of bursts that
followed an antenna's saturation, because their DC estimate averaged the
saturated samples and rule 5 could hand it on to a later burst. A clipped
sample now stays out of the estimate (interface specification, section
7.6), and these four streams and ``case-dc_after_saturation`` pass.

6.13 Netlist runs
-----------------

``make gate`` runs the cases ``smoke`` and ``evm_256qam_30db`` on the RTL
and on the synthesized netlist, which starts from an unknown state with the
kit's cell models and no timing. Both runs must pass the testbench's own
checks, and the netlist run must give the same trace of the block's outputs
line for line, with no unknown control output and no unknown payload in a
transfer. ``make power`` runs
the same netlist testbench. Every monitor that reaches inside the block,
by its connections or by a path in its own body, is left out of the
netlist testbench, so the unit monitors, the lane clock check and the cover
points run on the RTL only.

On the release RTL of version 1.1, ``make gate`` ran from a clean tree
after ``make synth`` and took 5 minutes 21 seconds. Both cases passed, with
the results given in the table below. In both runs of each case the payload
was unknown in as many idle cycles outside transfers, which the check
allows.

.. list-table::
   :header-rows: 1
   :widths: 22 22 16 16 24

   * - Case
     - Testbench checks passed, RTL / netlist
     - Output changes, equal
     - Last change (cycle)
     - Result
   * - ``smoke``
     - 16,646 / 258
     - 460
     - 32,771
     - Pass, no unknown control output or transfer payload
   * - ``evm_256qam_30db``
     - 52,112 / 5,001
     - 9,946
     - 55,654
     - Pass, no unknown control output or transfer payload

6.14 Acquisition record
-----------------------

``u_acq_monitor`` writes ``rec_acq.txt`` from the ports of two units. A
detection (``detect_valid_o`` and ``detect_o`` of ``u_listen``) is taken on
the listen detector's clock, and a search request (``req_valid_i``,
``req_ready_o`` and ``req_i`` of ``u_fine``) and a search result
(``rsp_valid_o`` and ``rsp_o``) on the fine engine's clock. The file is
created when the case arguments are read, so a run without a detection
leaves it empty. A search that is aborted leaves a request without a
result. ``check.py`` pairs each result with the request before it and each
request with the detection at its centre (section 5.7.1).

7 Unit tests
============

Every unit test runs in the simulator and in Verilator, closes with
``N passed, M failed`` and is run by ``make unit-<unit>``. Expected values
come from models of the specified rules, from exact integer sums or from
NumPy. The unit sections of the architecture specification (section
9) give the rules that the tests check.

7.1 Capture, conditioning, front end and listen detector
--------------------------------------------------------

``dv/unit/capture`` tests the four units together. ``gen.py`` writes the
stimulus and the expected values from Python models of the rules, and
``tb_capture`` checks the RTL against them. The checks and their results in
``make unit-capture`` on the release RTL are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Check
     - Result
   * - Capture, 10,000 sample periods, random reads on all five ports,
       a write gap with sleep and one with odd edges
     - 27,763 reads exact, 3,592 of them lost, margin assertions quiet
   * - Conditioning, single and pair, random and saturation cases, with
       separate estimates before and after the recorded step
     - 2,008 + 2,008 vectors bit-exact
   * - Conditioning of pairs with ``Passes`` = 8 and 2, inputs at the
       closest spacing or up to 3 cycles later, coefficients changing
       between inputs
     - 2,008 + 2,008 vectors bit-exact, latency 12 and 6
   * - Listen, 12 symbols at 10 dB SNR, noise stretches, two clears,
       a noise-free constant stretch, the last three symbols with the loop
       stopped and the gain frozen as in a search
     - Peaks as the model, all within 0..-2 samples of T0
   * - Listen, 14 AGC gain steps of -8, -4, +4 and +8 dB in cyclic
       prefixes, symbol bodies and tails, one just before a clear, reported
       to the detector five samples ahead as the AGC does
     - Peaks as the model, all within +-1 sample of T0
   * - Listen detection after T0 (``HOLDOFF = 32``)
     - 144 cycles, budget 150
   * - Gain loop, two 20 dB level steps with the default settings
     - Each settled in 3 steps, 237 samples
   * - Dead and stuck listen antennas, failover and hold
     - Faults at ``MAX_GAIN`` and ``MIN_GAIN`` only, as the model

``dv/unit/condition`` tests the conditioning on its own in the reader's
and the search ports' configurations. ``gen.py`` applies the formulas of
the interface specification (section 7.2) to random samples and gain logs,
with steps at odd and even indices in both samples of a pair, ``DC_SCALED``
set and clear, a full log, a log across the wrap of the sample count and
saturating coefficients, and ``tb_condition`` drives the unit with random
values on its inputs between samples. In ``make unit-condition`` on the
current RTL all 4,146 vectors are bit-exact.

7.2 Fine timing engine and CORDIC
---------------------------------

The two tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Content
   * - ``dv/unit/fine``
     - 51 searches built from the training symbol (architecture
       specification, section 3.1) through four antennas: flat channel
       h = (1, j, -1, -j), Rayleigh gains with multipath, eps = 0.7, 5.7
       and random, 10 dB to 30 dB SNR, a dead and a clipped antenna,
       partial masks, windows across a multiple of 4,096 and across 2^32,
       ``SEARCH_WIN`` of 2 to 64, ``written_count`` rising one sample per
       four cycles, noise only, full-scale data, equal metrics, threshold
       and clip-limit boundaries, and aborts in the first pass and in P2.
       Each abort must leave no capture request standing in the next cycle,
       no capture transfer and no response in the 400 cycles after, and an
       idle engine, and the next search must be exact. Both aborts meet a
       capture request that the buffer has not yet taken, and the test
       fails if none does.
       The contrast test is exercised by a tone alone with ``CONTRAST`` 8
       and 0, a tone 10 dB under a burst, a tone 3 dB over a burst with
       ``CONTRAST`` at the measured ratio and one step above it, and
       constant data at the exact tie (``CONTRAST`` 4 passes, 5 fails). An
       antenna at eight times the level of the others clips only in the
       training symbol and must be excluded as saturated while the others
       stay neither dead nor saturated. Gain steps are modelled by raising
       every antenna before each step, so that it clips, and scaling the
       samples before the recorded step as the conditioning does. The
       search carries the step in the training symbol (no antenna
       saturated), two steps (counted from the last), two steps with a long
       early segment (metric below the threshold), the step on the second
       sample of a pair, the step before the window (the clipped antenna
       still saturated), the step after the training symbol (no clip
       counted), an antenna still clipping at the final gain (saturated),
       and the step across 2^32. One search gets a response flagged lost
       and must fail with ``lost`` set.
       Expected values are exact integer sums. Every field is checked
       exactly but ``eps_frac``, which must lie within 1 LSB of the angle
       of the exact sum (worst 0.48 LSB in ``make unit-fine`` on the
       release RTL). The capture model checks that
       no request reaches an unwritten sample, and the search time with
       ``SEARCH_WIN = 64`` is checked against the stated worst of 3,561
       cycles at the default response latency (limit 3,650)
   * - ``dv/unit/cordic``
     - Rotation and vectoring at the widths of the CORDIC accuracy table
       (architecture specification, section 9.6), with the bounds given
       there and the fixed latency

7.3 Symbol reader, NCO and integer-offset search
------------------------------------------------

The two tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - ``dv/unit/reader``
     - Six bursts against a capture-port model (slots 4 and 5, response
       latency 6, one sample written per four cycles, lost for overwritten
       samples). Every request address and order, no read of an unwritten
       sample or window, every output transfer with its value, antenna,
       offset, flags and descriptor, the cumulative lost flag and
       ``lost_event_o``, ``busy_o``, ``flushing_o`` and ``cond_o``. The
       flush rule of architecture specification section 9.7.4 is checked
       against a model of its hold modes (none, burst offered during the
       last window, next burst due in time, due too late, search fails,
       burst never offered): flush start cycle, flush count per burst, the
       one-cycle hold of one-symbol bursts and the one-block limit. Every
       descriptor carries the burst serial. At the NCO output the rotation of
       every sample against the phase model, within 1e-3 rad in angle and
       1e-3 in magnitude relative to half the input, for inputs with
       magnitude 2,900 to 46,300 (every other 16 samples close to full
       scale), updates applied at their window, late updates and updates of
       another serial ignored (one decoy carries the same tag and another
       serial), and waits for two late updates
   * - ``dv/unit/ifo``
     - 85 blocks: training spectra through multipath at 10 dB, a flat
       channel at 30 dB and random SNRs, random spectra with a wide dynamic
       range, every range 0, 1, 16, 71, 72, 300, 511 and 512, random antenna
       masks, constructed ties, a large DC bin and large neighbours of it,
       the largest and most negative metrics, a lost block and a data block
       that must be ignored, at charge weights 0, 4 and 15 and six random
       ones. ``gen.py`` evaluates ``Q(s)`` of interface specification
       section 3.5 directly, not by edge differences, and checks at weight
       0 that the decision equals that of ``Lambda`` alone. ``eps_int``,
       ``peak_metric``, tag, serial and ``valid`` must be exact, and every
       response must come exactly ``16 + ceil((min(R, 511) + R) / 4)``
       cycles after the last bin

7.4 FFT and spectrum buffer
---------------------------

``dv/unit/fft`` runs 14 blocks after a mid-block reset. The blocks carry
Gaussian noise from -6 to -40 dBFS, full-scale uniform noise, impulses,
tones on and between bins, saturating exponents and four flush blocks, two
of them back to back, with random input gaps, random sink stalls and a
3,000-cycle pause. Every output transfer is compared with the bit-true model
``dv/model/fft_bittrue.py`` (value, ``sat``, antenna, bin, flags and
descriptor), which matches the RTL exactly. The SQNR of the Gaussian blocks
at ``fft_exp = 6`` is checked against 60 dB, the saturation events are
checked block by block, and ``in_ready_o`` is checked low whenever the sink
has stalled a full output buffer.

``dv/unit/specbuf`` sends 12 blocks with random gaps (three training, five
data and four flush blocks) to a reader that reads each announced symbol as
soon as progress allows and releases it after a random or long hold. The
reader reads both slots at once, a training slot once it is full and a data
slot trailing the writes. The test checks every response and its latency,
the announcement order, slots and descriptors, ``progress_o`` against the
accepted bins, ``in_ready_o`` in every cycle against a slot model, and
``rd_req_ready_o`` in every request cycle against its own write model (a
read is refused exactly when it names the slot written in that cycle). It
requires at least one read accepted during a write of the other slot and
one refused by a write of its own slot. Two held symbols make the source
meet both slots in use, with a stored block waiting and a flush block
passing.

7.5 Channel estimator and tracking loop
---------------------------------------

The two tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Test
     - Target
     - Content
   * - ``dv/unit/chest``
     - ``make unit-chest``
     - The estimator against a bit-true model, and the tracking loop in
       closed loop with a plant, as described below
   * - ``dv/unit/track``
     - ``make unit-track``
     - 16 bursts of pilots, ten fixed and six with random gains, NSYM and
       lost symbols, from a carrier residual and a sampling offset turned
       by the loop's own NCO frequencies and predictions, with noise and
       random pilot levels. ``gen.py`` runs the loop equations of
       architecture specification section 9.13.2 on the measurement of the
       bit-true model, and every NCO update and prediction must match it
       exactly in count, order and fields. The bursts cover KP_SHIFT 0 with
       KI_SHIFT 0 and 1, lost symbols including the first, two bursts in a
       row with one serial, a burst that starts at data symbol 3 and a
       reset in the middle of a symbol. Every prediction must leave with
       its NCO update, and both within 100 cycles of the last pilot
       (28 cycles in ``make unit-track`` on the release RTL)

``gen.py`` of the estimator test builds ten bursts of training and data
spectra through a 25-tap exponential multipath channel per antenna at
30 dB SNR, with the backoff phase slope, integer offsets 0, 5, -7, 2, 1,
-300, -72, 511, -512 and 37 (the bursts at -72, 511 and -512 also cover
both wraps of the cyclic order and a split training run), antenna masks
0xF, 0xD, 0xB and 0x7, two lost data symbols, a lost training symbol, two
invalid integer-offset results and an output stall of 12,000 cycles from
the first output of the last data symbol of the burst at offset 5. Five
bursts carry predictions on symbols 3 and later, seven bursts have a
phase, phase rate or slope left beyond the prediction, and the bursts run
with ``RUN_LEAK`` 0 to 3 and ``PRED_WEIGHT`` 0, 8 and 15. ``gen.py`` writes the exact outputs
of a bit-true model of the estimator, prediction and running phase
included, and the true channel. It also runs the stability script
(architecture specification, section 9.13.3) and compares the
interpolator tables with linear interpolation on a flat channel.

The testbench emulates the spectrum buffer (two slots, progress,
three-cycle reads with a random grant, release order, a read refused only
in a cycle that writes the requested slot) and the integer-offset result.
It sends each prediction 150 cycles after the last output of the symbol
that it follows, takes the outputs with random backpressure, resets the
estimator in mid-traffic and runs the whole sequence again. The checks of
the estimator and their limits are listed below, with the figures that
``make unit-chest`` measured on the release RTL.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Check
     - Limit
   * - Order, count, pilot flags, first and final, descriptor, lost flag
     - Exact, against the model of interface specification section 5.2
   * - ``y``, ``h``, ``csi`` and ``csi_ref`` of every subcarrier
     - Exact, against the bit-true model
   * - Error against the channel, outer bins
     - Below -27 dB (measured -29.2 dB)
   * - Error against the channel, inner region
     - Below -26 dB and within 3 dB of the outer bins (measured -30.9 dB)
   * - Running phase in the model (``gen.py``)
     - Outer data subcarriers turned, and the outer error higher without
       it (measured -24.5 against -29.2 dB)
   * - Interpolator tables on a flat channel at 40 dB SNR, against linear
       interpolation after the backoff slope is removed (``gen.py``)
     - Within 1.5 dB (measured -40.7 against -41.8 dB)
   * - Cycles per data symbol, spectrum written, sink ready
     - 4,096 (measured 3,845 with the running phase, 3,620 without)
   * - First subcarrier of data symbol 1 after its first bin and the
       integer-offset result
     - 1,500 cycles (measured 995)
   * - ``CSI_ref`` after the integer-offset result, bursts at -72, 511
       and -512 with the read port refused as the spectrum buffer refuses it
     - 765 cycles (measured 762)
   * - First request of data symbol 1 after the integer-offset result,
       same bursts
     - 768 cycles (measured 766 to 767)
   * - Reads only of written bins in held slots, release order
     - Exact
   * - No spectrum read of an earlier symbol after a training symbol is
       taken. The next burst's integer-offset result arrives during the
       stall and its training symbol is taken after it
     - Exact
   * - ``loop_stability.py``
     - Stable and settled at the register defaults

In the model (``gen.py`` of ``make unit-chest``), linear interpolation
without the slope removal leaves an inner error of -11.8 dB.

The second part runs ``pcn_track`` on a reset of its own in closed loop
with a plant. The plant holds a true carrier residual ``eps`` (subcarrier
spacings) and sampling offset ``ppm``, each with a drift per symbol, and
forms the 55 pilots of data symbol ``n`` at amplitude 256 with the phase
below, in turns. Each part gets uniform noise of up to 1 LSB before it is
rounded, and a lost symbol gets zero pilots.

.. code-block:: text

   phase(n, f) = th(n) + A(n) + sg(n) f - thp(n) - angle_of(f, sgp(n))
   th(n)       = 1.25 (eps n + eps_drift n (n + 1) / 2)
   sg(n)       = 1.25 x 10^-6 (ppm n + ppm_drift n (n + 1) / 2)

``A(n)`` is the window phase of architecture specification section
9.13.2, formed from the loop frequencies that the NCO holds for each
window, and ``(thp(n), sgp(n))`` is the prediction that the estimator
holds for symbol ``n``, zero for symbols 1 and 2. ``angle_of`` is the
estimator's rotation of section 9.12.3. The plant takes every update by
its ``apply_index``, serial and NSYM, as the NCO and the estimator take
it. The two bursts are listed below. The second has a new serial and its
first two symbols lost.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 30 20 16

   * - Serial
     - KP_SHIFT, KI_SHIFT
     - NSYM
     - eps, eps_drift, ppm, ppm_drift
     - Lost symbols
     - Checked from
   * - 5
     - 2, 5
     - 100
     - 0.014, 2 x 10^-5, 20, 0.02
     - 6, 9, 10, 64, 80, 81, 99
     - Symbol 50
   * - 6
     - 1, 2 (register defaults)
     - 40
     - -0.012, -2 x 10^-5, -15, -0.03
     - 1, 2, 7, 28, 33, 34
     - Symbol 24

The bounds on the residuals follow from the gains. The innovation removes
the prediction and ``A(n)``, so the loop is the alpha-beta tracker of
architecture specification section 9.13.3. A constant drift ``a`` (turns
per symbol squared) leaves the prediction ``k`` symbols ahead and the rate
behind by the steady lags below, with ``Kp = 2^-KP_SHIFT`` and
``Ki = 2^-KI_SHIFT``. A gap leaves its extra lag for some symbols after
it, so ``k`` is 2 plus the longest run of lost symbols in the burst.

.. code-block:: text

   L_k = a k (k - 1) / 2 + (1 + (k - 1) Kp) a / Ki       prediction k ahead
   L_F = k a + (Kp / Ki) a                               rate of the NCO window

Measurement noise reaches the prediction through the gain ``G_h``, the rms
of the recurrence's impulse response for the symbol's own horizon ``h``
(0.52 at KP_SHIFT 2, KI_SHIFT 5 and 1.17 at the defaults for ``h = 2``),
and reaches the rate through ``G_0``. The phase noise of one pilot,
``sigma_p``, is 4.0 x 10^-4 turns. The common phase averages 46 outer
pilots, so ``sigma_theta = sigma_p / sqrt(46)``, which is 5.9 x 10^-5
turns. The pair angle of each half telescopes to its two end pilots, so
the slope noise at the band edge is ``sigma_edge = 1.25 sigma_p`` with the
rounding of ``alpha`` added, 5.2 x 10^-4 turns. The bounds are five
standard deviations over the lag, plus the rounding of the prediction and
10^-4 turns for the initial transient, as below.

.. code-block:: text

   B_phase   = L_k(a_theta) + 5 G_h sigma_theta + 2^-16 + 10^-4                turns
   B_edge    = 440 L_k(a_slope) + 5 G_h sigma_edge + 440 x 2^-21 + 10^-4       turns
   B_carrier = (L_F(a_theta) + 5 G_0 sigma_theta + 10^-4) / 1.25               spacings

``a_theta = 1.25 eps_drift`` and ``a_slope = 1.25 x 10^-6 ppm_drift``. The
initial transient shrinks by the pole radius ``sqrt(1 - Kp)`` per symbol,
0.87 and 0.71, from about 0.06 and 0.015 turns, so it falls below 10^-4
turns some 45 and 16 symbols after the first measured symbol. The lost
symbols early in each burst and a margin of a few symbols place the start
of the checks at symbols 50 and 24.
The checks of the loop are listed below, with the worst figures of
``make unit-chest`` on the release RTL for the first and the second burst.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Check
     - Limit
   * - Updates after symbol ``m``: one NCO update with ``apply_index =
       m + 3`` and phase 0, and one prediction with ``apply_index =
       m + 2`` while ``m + 2`` is at most NSYM, with the burst's serial
     - Exact, 140 NCO updates and 136 predictions in all
   * - ``weighted``
     - 0 until the first measured symbol of the burst, 1 after it
   * - New serial, symbols before the first measured one
     - ``F = 0`` and prediction (0, 0)
   * - Lost symbol ``m``
     - ``F`` equal to the one before. The prediction steps from the one
       before by ``Omega + A(m + 2) - A(m + 1)``, with ``Omega`` taken
       from ``F``, within 1.02 LSB
   * - Two lost symbols in a row
     - The three predictions of one state in line, phase within 2 LSB
       once ``A`` is removed and slope within 1 LSB
   * - Phase left, ``th(n) + A(n) - thp(n)``, every symbol from the
       checked one
     - ``B_phase`` (worst 1.58 x 10^-3 against 1.84 x 10^-3 turns, and
       0.48 x 10^-3 against 1.03 x 10^-3)
   * - Phase left at the band edge, ``440 (sg(n) - sgp(n))``
     - ``B_edge`` (worst 1.06 x 10^-3 against 2.32 x 10^-3 turns, and
       1.30 x 10^-3 against 4.30 x 10^-3)
   * - Carrier left after the NCO, ``eps + eps_drift n + 1024 F(n)``
     - ``B_carrier`` (worst 2.6 x 10^-4 against 3.3 x 10^-4 spacings,
       and 1.5 x 10^-4 against 2.7 x 10^-4)

The predictions alone do not show a wrong loop frequency, because the
plant and the loop apply the same ``F``. The carrier check does. A
prediction sent for ``m + 3``, an NCO update for ``m + 4``, a lost symbol
that updates the state or predicts one symbol short, a shift of 25 in
place of 26 for ``F``, and a window phase with a quarter of the frequency
step in place of half each fail the test.

7.6 Equalizer, demapper, stream port, register file and DC store
----------------------------------------------------------------

The three tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Checks
   * - ``dv/unit/demap``
     - ``gen.py`` builds eight jobs (every modulation, odd and even symbol
       counts, both orders, masks of one to four antennas, lost symbols, a
       job with every symbol lost, zero-channel bins, a zero and a tiny
       ``csi_ref``, SNR from -10 to 35 dB). The testbench checks every
       equalized value within ``0.76 + 4 x 10^-5 |value|`` LSB (at most
       0.69 LSB in ``make unit-demap`` on the release RTL), every weight
       exactly, the attributes, first and final
       flags and pilots (divided by ``csi_ref``), then computes the LLRs
       from the equalizer's own output and checks every beat (lanes,
       ``TKEEP``, ``TLAST``,
       ``TUSER``), beats per symbol, job completions, the request spacing
       and that nothing is lost or duplicated. Requests arrive with random
       gaps, and the sink applies random backpressure at changing rates and
       three stalls of 7,000 cycles that fill the skid buffer. A reset in
       the middle of a job follows (stream idle during it), and the job
       then runs again from its start
   * - ``dv/unit/csr``
     - A register model runs beside the register file and every output is
       compared in every cycle. Directed parts cover reset values, access
       types with random byte strobes, ``PSLVERR`` cases, W1C with a
       same-cycle event, the interrupt per enable bit, the sync status
       cases (architecture specification, section 9.18.2), counter clear
       and saturation, job pushes, reset during an access and an access
       right after reset. ``ACQ_TUNE`` fields and reset values,
       ``SYNC_METRIC.START_SC`` and ``SYNC_FREQ`` bit 28 reading 0 are
       checked, with 0x058 and 0x0BC as unmapped probes. ``TRACK_CFG``
       (reset 0x0002_5010, field mask 0x00F3_FF1F) and ``SYNC_APPLIED``
       (read-only, part of the snapshot taken at the ``SYNC_TIMING`` read)
       are in the model. A write whose resulting ``CP_WEIGHT`` exceeds 16,
       after the byte strobes, must end with ``PSLVERR`` and leave the
       register unchanged. A directed part writes 16 and 17, 31 by byte 0
       alone, bytes 1 to 3 with byte 0 at 0xFF, no strobe and 0. Random
       traffic with events, status and live values follows
   * - ``dv/unit/dcunit``
     - ``gen.py`` drives the DC store's ports sample by sample, four cycles
       each, and takes every expected pick from the selector of the
       reference model, fed with the same events. Every estimate encodes the
       sample count at which it was offered, so a pick names its slot. 123
       picks check the validity, the estimate and the saturated steps since:
       no estimate before the first PREROLL, the 8, 16, 32, 64 and 272-sample
       marks of the first PREROLL and of restarts into an empty store (counted
       from ``STEP_INDEX`` for a step and from the end for a rejection's
       period), none of the short marks after a restart with estimates kept,
       rule 1 against a newer estimate of rule 2 and against the 8, 16 and
       32-sample estimates, each limit one sample either side, discards on an
       accepted burst of rule 1 and of rule 2, a rejected search with no pick
       and one that picked a 32-sample estimate, drops in LISTEN, no take on
       the air or in a rejection's period, none at its end even on a snap,
       a step inside a period that leaves it running, a step right after a
       period's end that ends the marks of that end, two overlapping periods
       in both orders with the restart at the later end alone, rejections and
       a burst accepted whose ends have passed (marks from the sample of the
       restart), a count jumped to near 2^32 after reset with marks, picks and
       a rejection across the wrap, and one estimate picked by bursts up to
       2^32 + 2^31 samples after it, with the count jumping while each burst
       is on the air. Every reset leaves the count at 0, and the 704-sample
       estimates are modelled on the store's count of sample changes since
       reset, which a jump advances by one. Every ``dc_restart_o`` pulse,
       every ``after_burst_o`` window (to 256 samples after the air time) and
       every ``after_reject_o`` window (256 samples from the restart) is
       checked by sample count. The test runs in the simulator and in
       Verilator

8 Coverage
==========

8.1 Flow
--------

``make coverage`` builds every unit testbench and the top-level testbench
in Verilator with line and user coverage, runs every unit test and every
top-level case except the acquisition statistics shards on seed 1, merges
the data with ``verilator_coverage`` and reports the RTL under ``rtl/``.
One integer-offset shard (``acq_ifo_mp30_s00``) also runs, because its 50
bursts carry the burst serial past 15 and give the charge a decision against
the ratio metric. The macro models in ``rtl/macros`` and the testbench are
left out. Runs and builds go in parallel under ``$(BUILD)/coverage``.

The figures are counted as Verilator counts them. A line point is one
statement block, and every case item is a line point of its own. A branch
point is one arm of an ``if`` or of a conditional operator. The points of a
module are merged over its instances, so a point is hit when any instance
hits it. Assertions carry no points.

The target passes when line and branch coverage both reach the minimum,
every cover point of the test plan (sections 6.9 and 8.2) is hit and every
run passed. A run fails on a failed build, a non-zero exit, a
time-out, any ``%Error`` line, a missing pass line (unit tests) or a failed
``check.py`` (top-level cases). Runs go on after a failed assertion so that
their coverage is kept, but the failure is reported and fails the target.
A failing run that the known-issues list names is reported as a known
issue and does not fail the target when it failed on the checks that its
entry names and no other. Its coverage up to the failure is counted.

The settings below can be given on the make command line.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Variable
     - Default
     - Meaning
   * - ``COV_MIN``
     - 90
     - Minimum line and branch coverage in percent
   * - ``COV_JOBS``
     - cores
     - Builds and runs in parallel
   * - ``COV_THREADS``
     - 2
     - Threads of one Verilator build
   * - ``COV_TIMEOUT``
     - 1200
     - Seconds allowed to one run

8.2 Cover points of acquisition and scheduling
----------------------------------------------

``pcn_tb_cover`` adds the covergroups below to those of section 6.9. It
watches the block's own acquisition and scheduling signals, checks nothing
and writes no record. A burst counts when the sequencer hands it to the
receive side.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Covergroup
     - Bins
   * - ``cg_order_wrap``
     - ``START_SC`` of an upper and of a lower outer pilot, at the first beat
       of a job whose first outer pilot leaves the FFT at bin 145 to 160.
       That is the last pilot spacing before the other pilot group starts
       the order, and the first LLR leaves latest there
   * - ``cg_pair``
     - A burst whose cyclic prefix starts at most one cyclic prefix (plus 32
       samples of timing error) after the end of the previous burst, with
       that burst one symbol long and longer
   * - ``cg_acceptance``
     - A search whose metric passes ``FINE_THRESH`` and that the contrast
       test refuses. An accepted search with an antenna of the search mask
       saturated over the training symbol
   * - ``cg_schedule``
     - A burst with serial 0 after one with serial 15. A burst whose latest
       gain step falls 1 to 1,023 samples after its timing index, inside
       the training symbol
   * - ``cg_ifo_charge``
     - An integer offset, with ``IFO_CHARGE`` not 0, that differs from the
       arg max of ``Lambda`` alone. The covergroup sums the search's own
       ``Lambda`` differences and breaks ties as the search does

8.3 Exclusions
--------------

Exclusions are listed in ``dv/coverage_exclusions.txt``, one point or line
range per line with its reason. An exclusion that matches no point fails the
report. No point is excluded.

8.4 Results
-----------

The table below gives the figures of the run of ``make coverage`` on the
current RTL, with 261 runs (the unit tests, every top-level case and one
statistics shard) eight at a time.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Measure
     - Hit
     - Total
     - Coverage
   * - Line points
     - 1,849
     - 1,913
     - 96.7 %
   * - Branch points
     - 2,237
     - 2,344
     - 95.4 %
   * - Cover points of the test plan
     - 35
     - 35
     - 100 %
   * - Runs passed
     - 243
     - 261
     - The 18 others fail as listed

The 9 runs that fail are failing tests of the known-issues list, and their
coverage up to their end is counted.

The files below 90 % in either measure are listed in the next table.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - File
     - Lines (%)
     - Branches (%)
   * - ``pcn_condition.sv``
     - 98.3
     - 85.5
   * - ``pcn_fine_mult.sv``
     - 100.0
     - 50.0
   * - ``pcn_fine_seq.sv``
     - 100.0
     - 83.3
   * - ``pcn_fine_step.sv``
     - 89.5
     - 90.0
   * - ``pcn_chest_inner.sv``
     - 91.7
     - 66.7
   * - ``pcn_chest_rotate.sv``
     - 90.0
     - 50.0
   * - ``pcn_recip.sv``
     - 84.6
     - 83.3
   * - ``pcn_cordic.sv``
     - 68.0
     - 93.2
   * - ``pcn_ram_sp.sv``
     - 100.0
     - 75.0
   * - ``pcn_reset_sync.sv``
     - 100.0
     - 75.0

9 Formal proofs
===============

9.1 Flow
--------

``make formal`` runs the SymbiYosys tasks in ``formal/`` in parallel under
``$(BUILD)/formal`` and prints one line per task. A task passes only when
SymbiYosys ends with ``PASS``. A failed, undecided or timed-out task fails
the target. Each unit is read with ``SYNTHESIS`` defined, which leaves out
the unit's own concurrent assertions, and with ``FORMAL`` defined, which
selects the immediate assertions and assumptions of the checkers.

Every proof top starts in reset and drives all inputs of the unit freely,
except for the assumptions listed per unit. Induction proofs use either
``abc pdr``, which needs no depth, or k-induction in ``smtbmc``, whose
depth is the induction length. A bounded task holds only up to its depth.

The capture buffer, symbol reader and sequencer are proved at a reduced
size. Their proof scripts read the shared package through
``formal/small_package.py``, which changes the constants below and fails
the task when one of them is not found. Buffer, symbol, window and preroll
keep their ratios to the FFT size, and the RTL is read unchanged.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Constant
     - Full size
     - Proof size
   * - ``FftSize``, ``CpLen``, ``SymSamples``
     - 1,024, 256, 1,280
     - 16, 4, 20
   * - ``CaptureDepth``, ``PrerollSamples``
     - 4,096, 1,344
     - 64, 21
   * - ``BinWidth``, ``NsymWidth``, ``WinLenWidth``
     - 10, 10, 16
     - 4, 2, 8
   * - ``TimeWidth``
     - 32
     - 10, and 13 for the sequencer

The capture buffer proof halves the FFT, symbol, prefix and buffer once
more (8, 10, 2 and 32 samples), so that its cover task reaches a read of an
overwritten sample within 80 cycles. The sequencer needs the wider sample
count, because a window may start up to 1,023 samples after its push and
the timeout mark lies up to 510 samples after the window start.

The table below gives the tasks and the results of the run on the release
RTL on eight cores, which took about 5 minutes for the whole target while
other jobs shared the machine. ``make formal-sva`` took about a minute.

.. list-table::
   :header-rows: 1
   :widths: 22 28 14 10 14 12

   * - Task
     - Size
     - Method
     - Depth
     - Result
     - Time (s)
   * - ``job_queue small``
     - Depth 4, 9-bit job
     - pdr
     - unbounded
     - proved
     - 27
   * - ``job_queue full``
     - Depth 8, ``pcn_job_t``
     - k-induction
     - 3
     - proved
     - 52
   * - ``job_queue cover``
     - Depth 4, 9-bit job
     - cover
     - 20
     - reached
     - 7
   * - ``llr_out prove``
     - full size, 825 beats
     - k-induction
     - 4
     - proved
     - 10
   * - ``llr_out order``
     - full size, 825 beats
     - bounded
     - 16
     - no failure
     - 232
   * - ``llr_out cover``
     - full size, 825 beats
     - cover
     - 16
     - reached
     - 11
   * - ``specbuf prove``
     - full size, memory cut
     - k-induction
     - 2
     - proved
     - 13
   * - ``specbuf cover``
     - full size, memory cut
     - cover
     - 24
     - reached
     - 14
   * - ``capture prove``
     - 32-sample buffer, memory cut
     - k-induction
     - 4
     - proved
     - 12
   * - ``capture cover``
     - 32-sample buffer, memory cut
     - cover
     - 80
     - reached
     - 186
   * - ``reader prove``
     - 16-sample window, FIFO of 8
     - k-induction
     - 8
     - proved
     - 25
   * - ``reader cover``
     - 16-sample window, FIFO of 8
     - cover
     - 80
     - reached
     - 293
   * - ``sequencer prove``
     - 16-sample FFT, queue of 8
     - k-induction
     - 4
     - proved
     - 58
   * - ``sequencer bound``
     - 16-sample FFT, queue of 8
     - k-induction
     - 6
     - proved
     - 43
   * - ``sequencer cover``
     - 16-sample FFT, queue of 8
     - cover
     - 60
     - reached
     - 134
   * - ``demap prove``
     - full size
     - pdr
     - unbounded
     - proved
     - 5
   * - ``demap cover``
     - full size
     - cover
     - 16
     - reached
     - 5

The runs of ``make formal`` and ``make formal-sva`` on the release RTL
passed every task of the table, the two demapper tasks included, and every
checker in the simulator.
The demapper's property is the bound on its pending word (section 11.2).

9.2 Job queue
-------------

``pcn_job_queue_check`` keeps a reference queue whose entry 0 is the head
and compares the unit with it in every cycle. The reduced job type keeps
``tag`` at full width and two bits of every other field, so bad jobs and
tag wrap are both reached. There are no assumptions. A pop of an empty
queue is allowed and must be ignored. The properties are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - ``job_count``
     - ``count_o`` equals the reference count
   * - ``job_valid``
     - ``valid_o`` is set exactly when the queue holds a job
   * - ``job_order``
     - The head equals the oldest job not yet popped, with the tag given at
       its push, so jobs leave in push order and none is lost or duplicated
   * - ``job_tag``
     - ``next_tag_o`` advances by one on an accepted push only
   * - ``job_full_drop``
     - ``full_event_o`` is raised exactly for a good push into a full queue,
       which is dropped even when a pop retires a job in the same cycle
   * - ``job_bad_drop``
     - ``bad_event_o`` is raised exactly for a push with ``window_len`` or
       ``nsym`` zero, which is dropped
   * - ``job_count_range``, ``job_pointer_distance``, ``job_stored``
     - Induction invariants relating the pointers and storage to the
       reference queue

9.3 LLR output
--------------

``pcn_llr_out_check`` counts accepted and sent beats modulo 1,024, which is
above the 832 beats the unit can hold. The unit is proved at full size with
its skid RAM of 825 beats in the macro models. For the order task the
input of transfer ``n`` is assumed to be a fixed 64-bit pattern of ``n``,
so the expected stream beat follows from the output count alone. The
properties are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - ``llr_stall_stable``
     - A beat held by ``TREADY`` low stays valid and unchanged
   * - ``llr_count``
     - Beats accepted minus beats sent equals the beats held in the input
       queue, the RAM, the pending read and the output queue, so none is
       lost or created
   * - ``llr_empty``, ``llr_valid``
     - ``empty_o`` is set exactly when no beat is held, and ``TVALID`` is
       never set then
   * - ``llr_done``, ``llr_done_tag``
     - The job completion comes exactly with the ``TLAST`` transfer and
       carries its tag
   * - ``llr_order``
     - Every stream beat is the image of the next input beat in order
       (bounded task only)
   * - ``llr_in_range``, ``llr_ram_range``, ``llr_out_range``,
       ``llr_out_space``, ``llr_out_pointers``
     - Induction invariants of the three queues

9.4 Spectrum buffer
-------------------

``pcn_specbuf_check`` models slot ownership. A slot is held from the first
bin of a stored block until its release, and the slots are taken in turn.
The memory macros are cut out of the proof, because ownership does not
depend on the stored spectra. The neighbours are assumed to keep the rules
below, which the checker asserts instead in simulation.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assumption
     - Meaning
   * - ``input_in_order``
     - Input transfers come in bin order with the antenna index fastest,
       ``first`` on position 0 and ``final_sample`` on position 4,095
   * - ``release_held``
     - Only a held slot is released, so no slot is released twice
   * - ``release_filled``
     - A slot is not released while its block is written, including the
       cycle of its last write

The properties are listed in the next table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - ``spec_claim_free``
     - A block never takes a slot that is held
   * - ``spec_write_expected``
     - Every complete bin of a stored block is written once, one cycle
       after its last antenna, and nothing else is written
   * - ``spec_write_owner``, ``spec_write_room``
     - Every write goes to the slot of its own block, which is held and not
       yet complete, so a held slot is never overwritten
   * - ``spec_progress0``, ``spec_progress1``
     - ``progress_o`` equals the bins written into the slot since it was
       taken
   * - ``spec_ready_rule``
     - Input is refused only in sleep or for the first bin of a stored
       block whose slot is held
   * - ``spec_busy`` .. ``spec_fill_count1``
     - Induction invariants relating the unit's slot state to the model

9.5 Capture buffer
------------------

``pcn_capture_check`` keeps a record of the sample pair last written to
each word and compares every read with it. The proof follows one word,
chosen freely and held for the whole trace, and cuts the memory out, since
the margins concern which pair a word holds and not its samples. The
checker also follows the current run of written pairs, which starts again
after a gap in the writes. The neighbours are assumed to keep the rules
below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assumption
     - Meaning
   * - ``strobe_spaced``
     - The sample strobe is never set in two consecutive cycles
   * - ``asleep_idle``
     - No pair is written while the memory sleeps
   * - ``search_even``
     - A search port asks for an even sample
   * - ``request_in_run``
     - A read asks for a sample behind the written count that belongs to
       the current run (proof only)
   * - ``request_behind``, ``older_written``
     - A read lies at most four buffers behind the written count, and a
       sample of an earlier run was written (simulation only)

The properties are listed in the next table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - ``cap_run_read_written``
     - A read of a sample of the current run finds its own pair or a newer
       one in its word, so no sample is read before it is written
   * - ``cap_response_lost``
     - A response not flagged lost carries the pair its word holds, so a
       sample that was overwritten is always flagged lost. Within the run
       the flag is exact. Before it the flag may also mark a sample whose
       newer pair fell into a gap and was never written
   * - ``cap_reader_response``, ``cap_search_response``,
       ``cap_reader_index``, ``cap_search_index``
     - Every accepted read is answered two cycles later, on its own port,
       with its own index
   * - ``cap_listen_lag``, ``cap_listen_written``
     - The listen read trails the written count by exactly one FFT length
       and finds its pair once a full lag has been written in the run
   * - ``cap_written_even`` .. ``cap_record_current``
     - Induction invariants of the write schedule, the run and the record

9.6 Symbol reader
-----------------

``pcn_reader_check`` models the requests of a burst and its output
stream. Request ``n`` of window ``w`` must ask for sample
``timing_index - backoff + w x SymSamples + bit_reverse(n)``, and the
output must carry the windows 0 to ``nsym`` in order, each with its
positions in order and the four antennas of a position in a row, followed
by one flush block or the next burst. Responses return in request order,
so response ``k`` carries the samples of output sample ``k``. The proof
follows one response, chosen freely, and one bit of each antenna, and
simulation compares every response. The neighbour rule is below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assumption
     - Meaning
   * - ``response_owed``
     - A response comes only for a request taken and not yet answered

The properties are listed in the next table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - ``rdr_request_written``
     - Every request belongs to a window whose last sample the written
       count had passed before it, so the reader trails the write pointer
   * - ``rdr_request_in_burst``, ``rdr_request_index``
     - Requests come only within a burst, one per position and window, for
       the sample given above
   * - ``rdr_data_fields``, ``rdr_flush_fields``, ``rdr_no_stray_output``
     - Every transfer of a window or flush block comes once and in order,
       with its antenna, offset, ``first``, ``final_sample``, kind, symbol
       index and ``last``, and nothing is sent outside a burst
   * - ``rdr_data_sample``
     - Every output sample carries the capture response of its own request
       on its own antenna
   * - ``rdr_data_lost``, ``rdr_lost_event``
     - A lost response marks its sample and the rest of the window lost,
       and the window raises the overrun event
   * - ``rdr_burst_between``
     - A burst is taken only after every window and flush block of the one
       before
   * - ``rdr_outstanding`` .. ``rdr_watch``
     - Induction invariants relating the request state, the FIFO and the
       output state to the models

9.7 Sequencer
-------------

``pcn_sequencer_check`` follows each job from its pop to its retirement,
which is exactly one of a timeout (``JOB_TIMEOUT``), a drop at PREROLL
(``BAD_JOB``) or the hand-over of its burst, which ``JOB_DONE`` of the back
end later closes. The proof binds ``pcn_job_queue_check`` to the queue as
well. The task ``prove`` has one assumption, ``done_handed``: the back end
closes only bursts handed over. Its properties are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - ``seq_one_retirement``, ``seq_retire_active``
     - A job retires by exactly one of the three ways, and only a popped job
       retires
   * - ``seq_pop_idle``, ``seq_idle_inactive``
     - A job is popped only when none is active, and the acquisition is idle
       exactly when no job is active
   * - ``seq_push_once``, ``seq_full_event``, ``seq_bad_event``
     - Every push is queued or dropped once, with ``QUEUE_FULL`` or
       ``BAD_JOB``
   * - ``seq_events``
     - The retirement and drop events are raised in the next cycle
   * - ``seq_in_flight``
     - The bursts in flight are the bursts handed over less ``JOB_DONE``

The task ``bound`` proves that a job retires within ``RetireLimit`` cycles
of its deadline, the later of its timeout mark and the last sample at which
a detection can still report a peak in its window. It adds the assumptions
below, with the proof's own bounds (8, 8, 16 and 4), which give a
``RetireLimit`` of 72 cycles: at most one search running, one saved peak
searched, a listen and the hand-over. The bound is proved for one job at a
time. A queued job waits at most the bounds of the jobs ahead of it,
because ``prove`` and the queue proof hold for any push sequence.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assumption
     - Meaning
   * - ``count_step``
     - The sample count moves by at most one per cycle
   * - ``detect_fresh``
     - A detection reports a peak already passed, at most 4 samples back
   * - ``bounds_kept``
     - A detection stays pending for less than 8 cycles, a search request
       and a burst wait less than 8 cycles, and a search is answered within
       16 cycles, by one response per request taken
   * - ``arm_i``, ``job_lead``, ``one_job``
     - The block stays armed, a window starts less than an eighth of the
       counter range after its push, and a job is pushed only when the
       queue is empty and no job is active

9.8 Checkers in simulation
--------------------------

Every property is also written as a concurrent assertion in the same
checker. The checkers are bound to their units as the table below shows.
``make coverage`` runs them in Verilator and ``make formal-sva`` runs them
in the simulator. In simulation the LLR checker compares the stream with a
queue of the accepted beats, so order is checked without a depth limit and
across RAM wrap. The capture checker keeps a record of every word instead
of one, and the reader checker a queue of every response. The sequencer
checker holds a job to the retirement bound with the full-size latencies
(4,096 cycles for each wait, detections up to 64 samples late) and only
while the neighbours keep them, because the bounds of the proof are its
own.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Checker
     - Unit test
     - Top-level testbench
   * - ``pcn_job_queue_check``
     - none
     - ``tb_top`` (sequencer's queue)
   * - ``pcn_llr_out_check``
     - ``tb_demap``
     - ``tb_top``
   * - ``pcn_specbuf_check``
     - ``tb_specbuf``
     - ``tb_top``
   * - ``pcn_capture_check``
     - ``tb_capture``
     - ``tb_top``
   * - ``pcn_reader_check``
     - ``tb_reader``
     - ``tb_top``
   * - ``pcn_sequencer_check``
     - none
     - ``tb_top``
   * - ``pcn_demap_check``
     - ``tb_demap``
     - ``tb_top``

9.9 Not proved
--------------

The capture buffer margins are proved for every read up to four buffers
behind the written count, and a read before the current run of written
pairs must be flagged lost. That the fine engine's search ports ask only
for samples behind the written count is asserted in simulation and not
proved, while the reader's side of the rule is proved. The proofs at reduced size
cover the full-size design only as far as its logic depends on the reduced
constants through their ratios. The sequencer's retirement bound holds
under the bounds of its assumptions, for one job at a time and while the
block stays armed. It is not proved with the full-size latencies of the
fine engine and the receive path.

The LLR order is proved only for the first 16 cycles after reset, which
reach the bypass, the RAM write and read-back and the output queue but not
the RAM wrap at 825 beats. Order over longer runs rests on the simulation
checker. The release of a spectrum slot twice is a rule of the channel
estimator and is an assumption of the unit proof. It is asserted in the
top-level testbench only.

10 Mutants
==========

10.1 Table
----------

``dv/mutants/mutants.tsv`` holds 32 one-line RTL faults. They are deliberate
test bugs, each applied to a copy of the tree and never to the product. A
row gives the identifier, file, line, kind, the test that must catch the
fault, the old text and the new text. Thirty rows are drawn as described
below, fifteen in control logic and fifteen in data paths. A line counts as control logic when it names a
state, valid, ready, count, pointer, flag or similar control signal.
Two more rows were placed by hand. M35 is on rule 2 of the DC store's pick
(interface specification, section 7.6), whose file has no unit test and
is left out of the draw, and M36 is on the early clip limit of the fine
engine. Each carries the fault that the operator list
below gives its line, and its kind follows the control-word test above.

``scripts/draw_mutants.py`` lists the candidate lines of every unit's RTL,
which are assignments outside the assertion blocks that hold one of the
operators below. It draws the control and the data lines apart with
``shuf`` from a fixed seed, and gives each drawn line the fault of the list
that a hash of its place selects.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Operator
     - Fault
   * - ``==``, ``!=``
     - ``!=``, ``==``
   * - ``&&``, ``||``
     - ``||``, ``&&``
   * - ``+``, ``-``
     - ``-``, ``+``
   * - ``<``, ``>``, ``>=``
     - ``<=``, ``>=``, ``>``
   * - ``&``, ``|``, ``^``
     - ``|``, ``&``, ``&``
   * - ``1'b1``, ``1'b0``
     - ``1'b0``, ``1'b1``
   * - ``!``, ``~``
     - removed

The table is committed before it is run. When the RTL changes,
``draw_mutants.py --relocate`` follows every row to the line that now holds
its old text. Text that stands more than once in its file is followed
through the difference from the file as the table's last commit held it. A
row whose line is gone leaves the table, and a new draw fills each half back
to fifteen rows, with identifiers above every earlier one. A row leaves in
no other way, apart from a fault that does not build. The rows below left
the table when the receive chain and the acquisition were reworked, and
M31 to M34 were drawn in their place.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Row
     - File
     - Reason
   * - M08
     - ``pcn_chest.sv``
     - The output valid is no longer formed from the output count
   * - M14
     - ``pcn_ifo.sv``
     - The line moved to ``pcn_ifo_log.sv`` with new text (``ant_i`` in
       place of ``in_i.ant``). The relocation follows only identical text
       within one file
   * - M15
     - ``pcn_chest_order.sv``
     - The slot is now released after the last tap segment
   * - M16
     - ``pcn_fine_sync.sv``
     - The pass condition now also holds the contrast test

10.2 Run
--------

``make mutants`` runs ``scripts/run_mutants.py``, which refuses a table
that differs from the last commit. Every row is applied to its own copy of
the last commit, and its test runs in that copy. ``MUTANT_JOBS`` sets the
number of copies that run at once (half the cores by default). Each test
that the table names first runs on an unchanged copy, and a row is killed
only when that run passed and the test fails with the fault in place. A
failed check, a failed assertion and the testbench's cycle watchdog are
kills. A fault that does not compile, a missing result and a wall-clock
time-out (900 s) are not. The first failure line of every killed row is
printed with it.

A survivor fails the run unless ``dv/mutants/equivalent.tsv`` lists it and
eqy proves its module equivalent to the original, or
``dv/mutants/waivers.tsv`` waives it with a reason. At most two rows may be
waived. Rows whose test is missing from ``dv/mutants/ci_tests.txt`` are
listed and not run. The file holds every test that the table names.

10.3 Results
------------

The run of ``make mutants`` on the current RTL killed 31 rows and proved
one equivalent, with none waived, after every test passed its baseline. Rows whose lines moved
in the changed files carry their new line numbers, and row M22 carries the
response line of the register file as it now reads (its refusal term
added) with the same fault. The
table below gives the rows by test.

.. list-table::
   :header-rows: 1
   :widths: 32 12 12 12 12 10 10

   * - Test
     - Rows
     - Control
     - Data
     - Killed
     - Proved
     - Waived
   * - ``unit-capture``
     - 6
     - 3
     - 3
     - 6
     - 0
     - 0
   * - ``unit-chest``
     - 3
     - 2
     - 1
     - 3
     - 0
     - 0
   * - ``unit-cordic``
     - 1
     - 0
     - 1
     - 1
     - 0
     - 0
   * - ``unit-csr``
     - 2
     - 0
     - 2
     - 2
     - 0
     - 0
   * - ``unit-demap``
     - 3
     - 1
     - 2
     - 2
     - 1
     - 0
   * - ``unit-fft``
     - 2
     - 1
     - 1
     - 2
     - 0
     - 0
   * - ``unit-fine``
     - 4
     - 4
     - 0
     - 4
     - 0
     - 0
   * - ``unit-ifo``
     - 2
     - 2
     - 0
     - 2
     - 0
     - 0
   * - ``unit-reader``
     - 1
     - 1
     - 0
     - 1
     - 0
     - 0
   * - ``unit-specbuf``
     - 2
     - 1
     - 1
     - 2
     - 0
     - 0
   * - ``case-second_burst_n1``
     - 5
     - 1
     - 4
     - 5
     - 0
     - 0
   * - ``case-dc_late_rule2_pick``
     - 1
     - 0
     - 1
     - 1
     - 0
     - 0
   * - Total
     - 32
     - 16
     - 16
     - 31
     - 1
     - 0

M17 changes a cast width in a comparison with the constant 2^18, which
both widths hold, so the proof shows the reciprocal unchanged.


11 Netlist equivalence
======================

11.1 Method
-----------

The routed netlist of every unit is proved equal to the unit's RTL, one
unit at a time (``make eq-<unit>``, or ``make equivalence`` for every unit).
The reference is the RTL read flat, with the SRAM macros as black boxes
that are compared at their pins. The proof starts with two cycles of reset,
after which every power-up state of the netlist must behave as some
power-up state of the RTL. An unknown value of the RTL must be matched
whatever it holds. The inner stages that synthesis writes guide the search.
Before the proof, the netlist that entered the layout is compared byte for
byte with the unit's synthesized netlist, because the stages come from that
synthesis.

A unit passes only on an equivalent verdict. A difference, a refused input
and a proof without an answer within its budget (1,800 s by default) fail.
Every verdict is written to ``build/eq/<unit>/result.txt``, and ``make
eq-table`` fails unless every unit passed.

11.2 Split proof
----------------

A unit of ``EQ_SPLIT_UNITS`` in ``mk/impl.mk`` is proved in two steps by
``make eq-split-<unit>``, which ``make equivalence`` runs in place of the
single proof:

1. The RTL against the synthesized netlist, from reset, with the stages.
2. The synthesized netlist against the routed netlist, register by
   register, from any state and without the reset. Layout keeps every
   register and its name and only adds buffers, clock-tree cells and
   resized cells, so this step needs no search.

Each step has its own budget. Together they give the claim of the single
proof, and the second step is the stronger of the two. Where the reference
holds an unknown value (an ``x`` finding of the reference, an undriven net
or a case with ``full_case`` or ``parallel_case``), step 1 takes it as
don't care. The netlist is then proved equal to the RTL wherever the RTL
defines a value, and the finding is printed and written to the result line.

The demapper once needed it. Its beat read ``pending_q[lane]`` for every
lane below ``pending_count_q``, which would have read past the eighth lane
had the count exceeded eight. The reset never lets that happen, and ``demap
prove`` of section 9.1 shows it, but the single proof had to match the
unknown value of that read and ended without an answer after 30 and 10
minutes. The beat now reads a pending lane only below eight, the reference
holds no unknown value, and the single proof of the routed demapper is
equivalent (section 11.3).

11.3 Results
------------

Every routed unit of the current RTL was proved equal to its RTL with the
single proof, by ``make eq-<unit>`` on the layouts of ``make pnr``
(architecture specification, section 10.4). ``pcn_condition_search`` is
proved against ``pcn_condition`` with the parameters of the search ports.
The machine was shared with other jobs, so the times are upper bounds. The
table gives each unit's proof time, from the proofs that followed the
layouts of the current RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Result
     - Time (s)
   * - ``pcn_fine_sync``
     - equivalent
     - 231
   * - ``pcn_chest``
     - equivalent
     - 69
   * - ``pcn_fft``
     - equivalent
     - 23
   * - ``pcn_sequencer``
     - equivalent
     - 125
   * - ``pcn_listen``
     - equivalent
     - 20
   * - ``pcn_track``
     - equivalent
     - 32
   * - ``pcn_condition``
     - equivalent
     - 9
   * - ``pcn_mrc``
     - equivalent
     - 7
   * - ``pcn_nco``
     - equivalent
     - 10
   * - ``pcn_reader``
     - equivalent
     - 4
   * - ``pcn_condition_search``
     - equivalent
     - 10
   * - ``pcn_ifo``
     - equivalent
     - 9
   * - ``pcn_frontend``
     - equivalent
     - 75
   * - ``pcn_csr``
     - equivalent
     - 2
   * - ``pcn_capture``
     - equivalent
     - 2
   * - ``pcn_demap``
     - equivalent
     - 6
   * - ``pcn_specbuf``
     - equivalent
     - 2
   * - ``pcn_llr_out``
     - equivalent
     - 2
   * - ``pcn_job_queue``
     - equivalent
     - 1

The split proof was checked on an earlier demapper against faults planted
in copies of the netlists. An XOR gate turned into XNOR in the routed
netlist failed step 2, and an AND gate turned into OR in the synthesized
netlist failed step 1. No unit of the current RTL needs it.

12 Checks on the current RTL
============================

The checks below ran on the current RTL of version 1.1. The checks of
continuous integration ran from a clean clone with an empty home folder,
and each flow target ran from a tree of the same RTL. The table lists each
check and its result.

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - Make target
     - Run
     - Result
   * - ``make lint``, ``make elab``
     - ``.ci/run``, clean clone, empty home folder
     - No warning, no waiver in ``make elab``
   * - ``make test``
     - ``.ci/run``
     - 330 passed, 0 failed. The 18 failing tests of the known-issues list
       fail on their listed checks alone
   * - ``make coverage``
     - ``.ci/run``
     - 96.7 % of lines, 95.4 % of branches, 35 of 35 cover points, 243
       of 261 runs passing, the 18 others failing as listed
   * - ``make formal``, ``make formal-sva``
     - ``.ci/run``
     - 17 of 17 tasks proved, covered or checked to their depth (section
       9.1), and the checkers of 9 simulator runs passed
   * - ``make mutants``
     - ``.ci/run``
     - 31 killed, 1 proved equivalent, none waived
   * - ``make pnr``
     - The 17 units whose files the last changes left alone in one
       command, ``pcn_fine_sync`` and ``pcn_sequencer`` from the current
       RTL
     - 19 of 19 units routed with no design-rule violation and no negative
       setup, hold, recovery or removal slack at either corner (section 10
       of the architecture specification)
   * - ``make eq-<unit>``, every unit of ``make equivalence``
     - After ``make pnr``
     - 19 of 19 routed units proved equal to their RTL (section 11.3)
   * - ``make sta-top``
     - After ``make pnr``
     - The 21 routed unit instances timed together met at both corners
       (section 10.3 of the architecture specification)
   * - ``make synth``
     - Clean tree
     - 697,703 cells, 136,020 flip-flops, 154,911 um², WNS +194 ps, TNS 0
       at the slow corner
   * - ``make gate``
     - After ``make synth``
     - Both cases pass (section 6.13)
   * - ``make power``
     - After ``make synth``
     - Fails on its ratio, listen 16.6 % of receive (known-issues list)
   * - ``make test-stats-long``, ``make test-stats-ifodc-long``
     - Clean tree
     - Both pass
   * - ``make test-evm-stats-long``
     - Clean tree
     - One burst of 400 at +0.31 dB against the float model, known-issues
       list
   * - ``make test-streams-long``
     - Clean tree
     - 37 of 40 streams pass, the three others listed
   * - ``make test-stress-long``
     - Clean tree
     - 21 of 26, the five others listed
   * - ``make level-sweep``
     - Clean tree
     - 59 of 60 points received and within 0.09 dB of the float model. At
       ``MAX_STEP`` 4, 25 dB and an offset of 32 samples the burst is
       rejected with ``ALL_EXCLUDED``, as in the float model

The targets ``make level-report``, ``make tune-tracking`` and ``make
stats-ifo-charge`` print figures of the float model for tuning and are not
checks of the RTL. Only ``make level-report`` was run on this RTL. No layout of the whole
top level was made, so the clock tree between units has not been shown
(known-issues list). The flow tools of each step are listed in the
flow-tool notes (tools folder). The runs shared one eight-core machine with
other jobs, so their times are upper bounds.
