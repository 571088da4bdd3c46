.. ============================================================================
.. tb.rst : top-level testbench of pcn_rx_top
.. ============================================================================

=======================================
Pecan-RX top-level testbench
=======================================

1 Structure
===========

``tb_top`` instantiates ``pcn_rx_top`` as ``u_dut`` with models of the
outside world, two protocol checkers and four monitors that are attached by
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
     - Strobes, gain response, DC, quantization, ``rec_rf.txt``, ``rec_gain.txt``
   * - ``pcn_tb_apb_host``
     - ``u_apb_host``
     - Runs ``prog.txt``, drives ``rst_ni``, ``rec_apb.txt``, ``rec_reset.txt``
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
     - Phase law of ``u_nco``
   * - ``pcn_tb_fft_monitor``
     - ``u_fft_monitor``
     - Input order of ``u_fft``, ``rec_fft.txt``
   * - ``pcn_tb_mrc_monitor``
     - ``u_mrc_monitor``
     - Data subcarrier order of ``u_mrc``, ``rec_eq.txt``

Shared state (case arguments, record files, the job list, check counters and
the record of raw samples) is held in ``pcn_tb_pkg``. The file list is
``dv/tb/tb.f``. The exchange files follow the verification specification,
sections 2 and 3.

2 Timing
========

2.1 Clock, cycles and reset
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

2.2 RFIC model
--------------

The RFIC drives one strobe every fourth cycle. Sample ``n`` is stim line
``n``, and after the last line the signal is zero. The gain word in force
for sample ``n`` is ``rf_gain_o`` as seen when sample ``n - LATENCY`` was
driven, or the word seen at the first strobe while ``n < LATENCY``. Each
component is

.. code-block:: text

   x = stim x 10^((g - 64)/20) + dc x (10^((g - 64)/20) if dc_scales_with_gain, else 1)
   raw = clamp(round(x), -2048, 2047)           round: half away from zero

The RFIC keeps running through a mid-program ``RESET``, so the ``sample``
column of ``rec_rf.txt`` is the stim line. The block's own sample index
restarts at 0 with the first strobe after the release. ``rec_gain.txt`` has
one line when the RFIC starts and one at every change of ``rf_gain_o``. Its
``sample`` column is the first sample driven with the new word, which takes
effect ``LATENCY`` samples later.

2.3 APB host
------------

Every operation of the verification specification, section 2.3, is
supported. Blank lines and lines starting with ``#`` are skipped. A transfer
is a setup cycle and an access cycle, and the access is held while
``pready_o`` is low. Writes drive ``PSTRB = 0xF``, reads drive 0, and
``PPROT`` is random per transfer, because the block must ignore it.
Transfers are separated by one idle cycle. The ``DONE`` timeout is read as
hexadecimal, because the specification does not state otherwise. A
``STALL`` does not hold up the program. A missing ``END`` fails the run.

The host keeps a mirror of the job tags. A write of ``RX_JOB`` with
non-zero ``WINDOW_LEN`` and ``NSYM`` takes the next tag unless
``u_sequencer.live_o.queue_count`` reads 8 at that edge. The mirror and the
tag counter are cleared by ``RESET``.

2.4 LLR sink
------------

``TREADY`` is drawn each cycle. It is low with the probability of the last
``BP`` operation and during a ``STALL`` window. A xorshift generator seeded
from ``+seed`` makes the pattern the same in every simulator.

3 Checks
========

3.1 Scoreboard checks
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
       ``ORDER`` constant per job, ``LOST`` constant per symbol, ``TKEEP``
       0xFF except the last beat of a symbol (0x03, 0x0F, 0x3F, 0xFF by
       MCS), unused lanes zero, lanes sign-extended from 6 bits and not
       -32, lanes of a lost symbol zero, ``TLAST`` only on the last beat
       of the job
   * - Stream job
     - ``NSYM x 825 x B`` LLRs at ``TLAST``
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
     - See section 3.2
   * - ``u_mrc``
     - Each symbol has 825 transfers whose ``freq`` follows the data
       subcarrier order of its ``order`` bit, ``first`` on the first and
       ``final_bin`` on the last
   * - Watchdog
     - The run ends before ``max_cycles``

Jobs that time out leave nothing on the stream, so a packet is matched to
the oldest queued job with its tag, and the older jobs are dropped from the
list. After a reset the open packet may be truncated, and the next beat must
carry ``JOB_FIRST``.

3.2 NCO phase law
-----------------

Input and output transfers of ``u_nco`` are paired in order, and every
attribute but the data must pass unchanged. Flush samples must pass
unrotated. For other samples the monitor keeps its own phase, in 2^-32
turns, per burst.

.. code-block:: text

   window 0 (training):   Phi = 0,  w = -eps_frac x 64
   entering window k:     Phi += 1280 w
                          if an update with apply_index = k arrived:
                              Phi += update.phase,  w = -eps_frac x 64 + update.freq
   expected rotation:     Phi + w x offset

A data window from 4 on without its update fails. The measured rotation is
``angle(out) - angle(in)``. It must be within ``3 / (2 pi |in|) + 2^-11``
turns of the expected one, and ``|out|`` within 2 % plus 3 LSB of ``|in|``.
Samples with ``|in|`` below 64 or above 32,000 are not checked.

3.3 Assertions
--------------

The concurrent assertions are listed below. A failing assertion is counted
as a failed check in the closing line.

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

4 Coverage
==========

The cover points are plain covergroups, sampled by the host and the sink.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Covergroup
     - Bins
   * - ``cg_job``
     - MCS (4 bins) crossed with backpressure seen during the job, at ``TLAST``
   * - ``cg_symbol``
     - Symbol with ``LOST`` clear and set
   * - ``cg_order``
     - ``ORDER`` 0 and 1 at the first beat of a job
   * - ``cg_reset``
     - ``RESET`` while idle and while a job is queued or a packet is open
   * - ``cg_irq_bits``
     - Each of the five ``IRQ_STATUS`` bits read as set
   * - ``cg_pslverr``
     - An ``E`` operation that ended with ``PSLVERR``

5 Use
=====

The plusargs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Plusarg
     - Effect
   * - ``+outdir=<dir>``
     - Case folder with ``tb_args.txt``, ``stim.txt`` and ``prog.txt``, and
       the records. Default is the working folder
   * - ``+seed=<n>``
     - Seed of ``PPROT`` and the backpressure pattern, default 1
   * - ``+rec_fft``
     - Writes ``rec_fft.txt``
   * - ``+max_cycles=<n>``
     - Replaces the watchdog of ``tb_args.txt``

``tb_args.txt`` also accepts ``rec_fft 1``, so a case can ask for the FFT
record itself. A missing key keeps its default (no DC, ``rf_latency`` 4,
20,000,000 cycles). A missing or malformed file or line fails the run.

With a fault the run prints the closing line and ends with ``$error``, so
the simulator exits non-zero. Under Verilator the individual failures are
printed as ``%Error`` lines and ``$error`` is raised once at the end, because
its first ``$error`` stops the run. The testbench reads no register of the
block before the reset, so it runs the same with a random initial state of
``u_dut``. A case runs in Verilator as

.. code-block:: text

   verilator --binary --timing --assert -Wno-fatal -f dv/tb/tb.f --top-module tb_top -j 8 --Mdir build/tb/obj
   build/tb/obj/Vtb_top +outdir=<dir> +seed=1
