.. ============================================================================
.. model.rst : reference model, channel, case schema and checks
.. ============================================================================

==================================
Pecan-RX reference model
==================================

1 Structure
===========

The reference model is plain Python 3 with NumPy in ``dv/model``. It builds
each test case, and after the simulation it processes the files that the
testbench recorded. The files are listed below.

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
   * - ``check.py``
     - Checks of one case
   * - ``eq_report.py``
     - Equalizer error by subcarrier region and by symbol, RTL against the
       float model, for locating a loss
   * - ``acq_stats.py``
     - Acquisition statistics over the statistics shards
   * - ``synthetic.py``
     - Model-made records, used only by the self-test
   * - ``test_model.py``
     - Self-test of the model

A case runs as follows, from the repository root::

   python3 dv/model/gen_case.py dv/tests/cases/<case>.json <outdir>
   (simulation of tb_top with +outdir=<outdir>)
   python3 dv/model/check.py <outdir>

The acquisition target is evaluated after all statistics shards have run::

   python3 dv/model/acq_stats.py <outdir of acq_e07_s00> ... <outdir of acq_e57_s09>

2 Transmitter
=============

A burst is the training symbol followed by ``NSYM`` data symbols, each with
a 256-sample cyclic prefix. Training bins carry amplitude 1/2 and 2, pilots
carry amplitude 1 and data subcarriers carry Gray QAM at unit mean energy.
The time-domain scale gives data symbols unit mean power, so the training
symbol is 2.5 dB stronger. Data bits are drawn from the case seed and kept
as truth.

The signal level of a case (``level_dbfs``) is the rms of the complex data
signal relative to a full-scale amplitude of 2,048 LSB, at gain word 64.

3 Channel model
===============

Every burst gets its own channel realization. The received signal of antenna
``a`` is the burst through the taps of antenna ``a``, resampled for the
sampling-clock offset, rotated by the carrier offset, and summed with noise.
The parameters are listed below.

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
   * - ``eps``
     - Carrier offset in subcarrier spacings, one phase law over the record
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
   * - ``dc``, ``dc_scales_with_gain``
     - Passed to the testbench, which adds the offset
   * - ``dead``
     - Antennas driven with zero
   * - ``saturated``
     - Antennas driven with random signs at 10^5 LSB, so every component
       clips
   * - ``stuck``
     - Antennas driven with a constant value
   * - ``level_step``
     - Burst gain step of ``db`` decibels from training sample ``at`` on
   * - decoy burst
     - One QPSK data symbol with its cyclic prefix and no training symbol,
       which the listen detector takes for a burst

T0 of a burst is the stimulus index of its training symbol's last sample
plus the first path's delay, and the true timing index is ``T0 - 1023``. The
true offsets are ``eps_int = floor(eps + 1/2)``, wrapped to -512..511, and
``eps_frac = eps - eps_int``.

4 Case schema
=============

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
     - Section 3
   * - ``bursts``
     - List of bursts with ``t0`` or ``gap`` (samples of silence after the
       previous burst), ``mcs``, ``nsym``, optional ``eps``, ``level_db``,
       ``channel``, ``kind`` (``decoy``)
   * - ``jobs``
     - List of jobs (section 4.1)
   * - ``series``
     - ``count`` equal bursts, one job each, ``spacing`` samples apart, T0 at
       a random position of a ``window_len`` window
   * - ``mix``
     - ``count`` jobs drawn from the seed. A share ``empty_share`` are
       noise-only windows, the others bursts of random MCS (from ``mcs``)
       and 1..``max_nsym`` symbols, with windows of 1,024..2,048 samples and
       at least ``gap`` samples of silence between bursts
   * - ``listen_fault``
     - The default sequence waits for ``LISTEN_ANT_FAULT`` after ``ARM``
   * - ``config``
     - Register fields by register, for example
       ``{"RX_CFG": {"IFO_RANGE": 512}}``. ``AGC_CFG.TARGET`` may be
       ``noise`` or ``auto`` (section 4.4)
   * - ``program``
     - APB program in steps (section 4.2). Without it the default firmware
       sequence runs
   * - ``bp``
     - Sink backpressure in percent from the start
   * - ``rf_latency``
     - RFIC gain latency in samples, also written to ``AGC_LIMITS.LATENCY``
   * - ``irq_enable``
     - ``IRQ_ENABLE`` value (default 0x1F)
   * - ``stats``, ``stats_group``
     - Statistics shard and the group it is merged into
   * - ``rec_fft``
     - Written to ``tb_args.txt`` as ``rec_fft``, which turns on
       ``rec_fft.txt``. A case with the ``fft`` check sets it as well
   * - ``checks``
     - Checks to run (section 6)
   * - ``max_cycles``, ``extra_cycles``
     - Watchdog, or cycles added to the estimated one

AGC_CFG.EN is written as 0 unless the case sets it, because the reset
target drives the gain to its limit on a noise-only PREROLL.

4.1 Jobs
--------

A job names its burst (``burst``) or has none (a noise-only window). Its
window is ``window_start`` and ``window_len`` (default 2,048), or is placed
so that T0 lies ``t0_offset`` samples after the window start (default half
the window). ``mcs`` and ``nsym`` default to the burst's. The key
``expect`` says what the job must produce.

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

``burst_mask`` overrides the expected burst mask and ``after_reset`` marks a
job pushed after a ``RESET`` step, whose window is given in stimulus indices
and converted to the block's sample count.

4.2 Program steps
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
       block is idle (section 4.3)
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

4.3 Register map step
---------------------

``REGMAP`` reads every register and compares it with its reset value
(``SAMPLE_COUNT`` only for a clean response). Every RW register but
``RX_CTRL`` and ``RX_JOB`` is written with all ones, read back as its field
mask, written with zero and restored. A write to every RO register must end
with ``PSLVERR`` and leave the value. A write of all ones to a W1C register
that holds no event must read back zero. ``RX_CTRL`` is checked with ``ARM``
on an empty queue and with ``CNT_CLEAR``, which reads as zero. A push of all
ones while disarmed is queued, and a push of zero is dropped with
``BAD_JOB`` and ``ERROR``, which are then cleared. Reads and writes at twelve
offsets outside the map must end with ``PSLVERR``. ``GAIN_STATUS.GAIN`` is
expected at 64 after reset, the gain word on ``rf_gain_o``.

4.4 AGC targets
---------------

``TARGET = noise`` sets the target to the median noise power of the
antennas before the first burst. ``TARGET = auto`` with
``agc_target_offset_db`` sets it to the listen antenna's power over the
first training symbol plus the offset, and with ``agc_noise_offset_db`` to
the noise power minus the offset. Powers are taken at gain word 64 and
converted to ``log2`` in 2^-3 units.

5 Files
=======

``gen_case.py`` writes the exchange files of the verification specification
and a truth file. ``truth.json`` holds per burst its index, T0, timing
index, offsets, ``eps_frac`` in register units, order, tag, job, largest
path delay and the data bits of each symbol (in-phase bits first, data
subcarriers in increasing frequency). It also holds ``dut_base``, the
estimated stimulus index of the block's sample 0 after a reset.

6 Checks
========

``check.py`` runs the checks that the case names, prints one line per check
and closes with ``N passed, M failed``. A missing or unparsable record file
fails every check that needs it. The checks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Key
     - Pass criterion
   * - ``sync``
     - The first snapshot with the job's tag: timing index within
       ``timing_tol`` (a number or ``[low, high]``) of the truth, ``eps_int``
       exact, ``eps_frac`` within ``eps_frac_tol`` spacings (circular),
       ``EPS_INT_VALID``, ``ORDER``, ``BURST_MASK`` (``ANT_MASK`` less dead and
       saturated antennas) and ``METRIC_PEAK`` at or above ``FINE_CFG.THRESH``
   * - ``irq``
     - Bits of ``expect`` seen and bits of ``absent`` never seen, in the IRQ
       records and the ``IRQ_STATUS`` reads
   * - ``err``
     - The same on the ``ERR_STATUS`` reads
   * - ``reads``
     - Last read of a register (or a ``field``) against ``eq``, ``min``,
       ``max``
   * - ``snapshot``
     - ``SYNC_FREQ`` read after a lone ``SYNC_TIMING`` read belongs to the
       same burst, and the next status is kept for the next ``SYNC``
   * - ``framing``
     - One packet per job with LLRs, split at ``JOB_FIRST``. Exact LLR and
       beat count, ``SYM_FIRST`` and ``TKEEP`` per symbol, zero unused lanes,
       ``TLAST`` only on the last beat, tag, ``ORDER`` equal to the truth and
       to the snapshot, lost flags per whole symbol with zero LLRs, LLRs in
       -31..31
   * - ``ber``
     - Hard decisions of the LLR signs against the bits (zero counts as an
       error), lost symbols left out, bit error rate at most ``max``
   * - ``evm``
     - EVM of the equalizer values (``rec_eq.txt``, 2^-8 PAM units) against
       the transmitted symbols, at most ``max_db``, and at most
       ``vs_float_db`` above the float model's EVM on ``rec_rf.txt``. The
       subcarrier order of each symbol is checked too
   * - ``demap``
     - LLRs of ``rec_llr.txt`` equal to the bit-true demapper on the values
       and weights of ``rec_eq.txt``
   * - ``latency``
     - First beat of the job minus the cycle of T0's strobe, at most 15,360
   * - ``fft``
     - Every block of ``rec_fft.txt``: each offset once per antenna, bins in
       natural order, one exponent, SQNR against NumPy's FFT scaled by
       ``2^-exp`` at least ``sqnr_db`` over unsaturated bins
   * - ``acq``
     - One IRQ record and one snapshot per job of a statistics shard

7 Floating-point receiver
=========================

``rx_float.py`` takes ``rec_rf.txt``, removes the recorded gain and the
known DC, and runs the chain of the architecture specification in floating
point. Its listen detector starts its history at the job's PREROLL, or at
the previous burst's peak if that is later. The fine search, ``eps_frac``,
derotation by the NCO law, FFT windows with ``BACKOFF``, the IFO search and
the bin selection with ``j^(-eps_int m)`` follow the specification. Choices
that the specification leaves open are listed below, and an RTL that
differs in them can differ in EVM.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Float model
   * - Smoothing
     - Taps ``[1 2 1] / 4`` within each run of training bins, after the
       ``BACKOFF`` slope is removed, with the two end bins of a run
       unsmoothed, as in the channel estimator
   * - Inner region
     - Linear interpolation between f = -72, the nine inner pilots and
       f = +72, after the slope and the current slope correction are removed
   * - Loop error
     - Phase of the sum of ``z`` over the 46 outer pilots (common phase) and
       phase of adjacent pilot products divided by 16 (slope)
   * - Loop
     - Integrator ``2^-KI_SHIFT`` and proportional ``2^-KP_SHIFT`` on both.
       The NCO update applies from symbol ``m + 3``, the slope from ``m + 2``
   * - Antenna exclusion
     - An antenna with more than ``SAT_LIMIT`` clipped samples in the
       search span is left out of ``M``, and the dead-antenna reference is
       the largest ``R`` of the antennas not saturated

8 Bit-true models
=================

``bittrue.py`` holds the conditioning (section 5.3), the fine engine's
integer sums, winner, metric, powers, clip counts, masks and ``fft_exp``
(section 5.5, angle in floating point), the NCO phase law (section 5.8), the
IFO metric with a floating-point logarithm (section 5.11), and the demapper
and beat packing of the interface specification. ``round`` is half up by
default. The demapper check accepts half away from zero on exact ties and
reports their number, because the specification does not fix ties.

9 Acquisition statistics
========================

The shards ``acq_e07_s00`` to ``acq_e07_s09`` and ``acq_e57_s00`` to
``acq_e57_s09`` hold 50 bursts each (NSYM 1, QPSK, 10 dB, ``multipath4``,
``FINE_CFG.THRESH`` 0x2000), one job per burst. ``acq_stats.py`` pairs the
n-th snapshot of a shard with its n-th job. A snapshot counts only with the
job's tag and T0 in its window. The float model runs on the same recorded
samples. The figures are defined below and apply to both sides.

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
500 bursts per offset. On ideal RFIC records the float model gives the
figures below.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Offset
     - Timing correct
     - IFO correct
     - Fractional MSE
   * - eps = 0.7
     - 100.0 %
     - 96.8 %
     - -37.3 dB
   * - eps = 5.7
     - 100.0 %
     - 98.0 %
     - -37.1 dB

10 Self-test
============

``python3 dv/model/test_model.py`` checks the model alone: the PN sequence,
the training symbol's symmetries and 4:1 structure, pilot positions, Gray
mapping and LLR signs for every MCS, beat counts, LLR order, the gain table,
conditioning and NCO continuity, the fine metric peak in float and bit-true,
acquisition with h = (1, j, -1, -j), ``eps = 0.7``, the IFO search at
+-16 and -512, the float chain's EVM at 30 dB in 256QAM, and the checks
themselves on model-made records, with injected faults that must fail.
