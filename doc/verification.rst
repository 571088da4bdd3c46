.. ============================================================================
.. verification.rst : testbench, reference model and exchange files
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
The two sides exchange plain text files in one case folder.

A case is defined by ``dv/tests/cases/<case>.json``. The test flow of one
case is:

.. code-block:: text

   python3 dv/model/gen_case.py dv/tests/cases/<case>.json <outdir>
   simulator: tb_top +outdir=<outdir> +seed=<n>
   python3 dv/model/check.py <outdir>

Each step fails the case when it exits non-zero. ``check.py`` prints its
checks and closes with the line ``N passed, M failed``.

2 Files written by the model
============================

2.1 stim.txt
------------

One line per sample period, starting at sample 0, with eight decimal
floating-point numbers ``re0 im0 re1 im1 re2 im2 re3 im3``. They are the
antenna signals in ADC LSB units as they would be digitized at gain word 64
(0 dB), before RFIC gain, DC offset and quantization. After the last line
the RFIC model drives zero signal (noise-free) until the test ends.

2.2 case.json
-------------

A copy of the case with derived values. The testbench reads these keys:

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

The APB program, one operation per line, numbers in hexadecimal unless
stated. The APB host runs the operations in order.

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
       ``SYNC_POWER01`` and ``SYNC_POWER23`` in this order and record them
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
   * - ``END``
     - End of the program; the test ends when the watchdog has not fired
       and every check passed

3 Files written by the testbench
================================

Every record line starts with the cycle count since the start of the
simulation (decimal). Numbers are decimal unless stated.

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
     - ``cycle RD addr data``, ``cycle SYNC timing freq metric p01 p23`` and
       ``cycle IRQ status`` (register values in hexadecimal)
   * - ``rec_eq.txt``
     - ``cycle tag index freq re im weight lost`` per transfer on the
       equalizer's data output (``u_mrc``)
   * - ``rec_fft.txt``
     - ``cycle I ant offset re im`` per FFT input transfer, ``cycle O ant
       bin re im exp sat`` per output transfer and ``cycle S tag index
       kind`` at the first transfer of each block, when ``+rec_fft`` is set
   * - ``rec_reset.txt``
     - ``cycle low`` or ``cycle high`` at every change of ``rst_ni``
