# Pecan-RX

Pecan-RX is a four-antenna OFDM inner receiver IP in SystemVerilog for ASAP7
at 360 MHz. It listens for scheduled bursts at low power, acquires timing and
carrier offset from a conjugate-symmetric training symbol over offsets of up
to ±512 subcarriers, runs a 1,024-point FFT, combines the antennas by
maximum-ratio combining and delivers 6-bit LLRs on a 64-bit AXI4-Stream port.
Firmware drives it through an APB4 register file and one interrupt.

## Block diagram

```
 RFIC 4 x I/Q --> front end (DC, power, AGC) ---------------> rf_gain_o
      |                 | listen lane
      v                 v
 capture buffer <--- listen detector --> sequencer --> fine timing (32 MAC lanes)
 (4,096 x 4 SRAM)                            |            |
      |  bit-reversed reads                  v burst descriptor
      v
 conditioning -> symbol reader -> NCO -> FFT (R2^2 SDF) -> spectrum buffer -> channel estimator
                                   ^                 |                            |
                                   |                 +--> IFO search ------------>+
                                   +---- tracking loop <---- MRC equalizer <------+
                                                                  |
                                                     demapper -> skid buffer -> AXI4-Stream
 APB4 <-> register file <-> sequencer (job queue, contexts, clock enables) -> irq_o
```

## Features

- Four antennas of 12-bit I/Q at 90 Msps each, one core clock of 360 MHz.
- Job queue of eight scheduled windows, with PREROLL, listen, search and
  receive contexts that overlap across bursts.
- Listening on one antenna with the rest of the receiver clock-gated.
- Fine timing from the metric `M(d) = sum |P1_a|^2 / sum R_a^2` over 64
  candidates, fractional offset by CORDIC, integer offset by a log-domain
  search over up to ±512 subcarriers.
- Radix-2² single-path delay-feedback FFT, four antennas interleaved, delay
  lines in SRAM, block exponent per burst.
- Least-squares channel estimate with frequency smoothing, pilot-based inner
  band, common-phase and slope tracking loop.
- QPSK to 256QAM, max-log LLRs weighted by channel state, eight per beat.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Ports, registers, job flow and LLR stream |
| `doc/architecture.rst` | Units, interfaces, numerology and numerics |
| `doc/verification.rst` | Testbench, reference model, cases, unit tests, coverage, proofs and mutants |
| `doc/design_review.rst` | Review findings, fixes and covering tests |
| `doc/known_issues.rst` | Open issues, failing tests and unmet targets |
| `sw/pcn_rx_regs.h` | Register header for software |
| `tools/README.rst` | Flow tools, their versions and the steps they run |

## Build and test

The test command is

```
make lint test elab coverage formal formal-sva mutants
```

`make lint` runs Verilator `-Wall` and slang on the shipped build
(`rtl/pcn_rx_top.f`), `make test` runs the unit tests, the model's
self-test, every top-level case, two cases with every register of the block
starting at a random value, and the acquisition statistics, and `make elab`
checks the whole design
in synthesis for latches, loops and bad drivers. `make coverage` reruns
the unit tests and cases in Verilator and measures line and branch coverage
of the RTL, `make formal` proves the job queue, the LLR stream and the
spectrum-buffer slots with SymbiYosys, and `make formal-sva` runs the same
properties as concurrent assertions in simulation. `make mutants` applies
each of the thirty deliberate test bugs of `dv/mutants/mutants.tsv` to a
copy of the tree and runs the test that must catch it. `.ci/run` installs
what is missing and runs the same command. The simulator and synthesis commands are
kept in `tools/`.

## Measured results

Results are filled in only from runs of the make target named in each row.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Timing correct detection, ε = 0.7, 10 dB, 500 bursts | within 2 points of float (100.0 %) | 100.0 % | `make test` (`test-stats`) |
| Integer-offset correct detection, ε = 0.7 | within 2 points of float (96.8 %) | 97.0 % | `make test` (`test-stats`) |
| Fractional-offset MSE, ε = 0.7 | within 1 dB of float (-37.32 dB) | -37.33 dB | `make test` (`test-stats`) |
| Timing correct detection, ε = 5.7, 10 dB, 500 bursts | within 2 points of float (100.0 %) | 100.0 % | `make test` (`test-stats`) |
| Integer-offset correct detection, ε = 5.7 | within 2 points of float (98.0 %) | 98.2 % | `make test` (`test-stats`) |
| Fractional-offset MSE, ε = 5.7 | within 1 dB of float (-37.11 dB) | -37.11 dB | `make test` (`test-stats`) |
| EVM, 256QAM, 30 dB SNR, four-antenna multipath | at most 0.3 dB worse than float (-32.51 dB) | -32.48 dB | `make case-evm_256qam_30db` |
| Synthesis, ASAP7 slow corner, 360 MHz, before layout | no negative slack | 575,498 cells, 138,358 µm², WNS +381 ps | `make synth` |
| Layout of the job queue, both corners | routed, no DRC, no setup or hold violation | routed, 0 DRC, 0 violations, worst setup slack +704 ps | `make pnr-pcn_job_queue` |
| RTL line coverage | 90 % | 96.5 % | `make coverage` |
| RTL branch coverage | 90 % | 95.0 % | `make coverage` |
| Testbench cover points hit | all | 26 of 26 | `make coverage` |
| Mutants killed or proved equivalent | 30 of 30, at most two waived | 29 killed, 1 proved equivalent, none waived | `make mutants` |
| First LLR after the training symbol, worst of the latency cases | 15,360 cycles | 15,072 cycles | `make test` (`latency_*`, `second_burst_*`) |

Timing counts as correct when the training FFT window is free of
inter-symbol interference (timing error from -216 to +8 samples in the
multipath model), for the design and for the floating-point model alike.
The floating-point model processes the samples that the testbench recorded
at the block's input.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | Synthesizable RTL, file lists, simulation models of the SRAM macros |
| `dv/` | Top-level testbench, unit tests, reference model, test cases |
| `doc/` | Specifications and review |
| `syn/` | Timing constraints |
| `sw/` | Register header |
| `scripts/` | Table generators and test helpers |
| `tools/` | Flow-tool commands and notes |
