# Pecan-RX

Version 1.1. Every figure of the measured results below comes from a run
of the make target named in its row on the RTL of this version. The
known-issues list gives the failing tests, the open items and the stated
limits.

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
- Listening on one antenna with the rest of the receiver clock-gated (each
  front-end lane behind its own clock gate), with the firmware's I/Q
  correction and gain steps applied inside the listen detector.
- Gain loop with settle blanking and a 32 dB attack step on a block read at
  the clip ceiling, so bursts up to 80 dB above the listening level are
  detected (`make test`, `level_reset_80`). A burst whose attack step
  reaches the antennas after the first sample of its training symbol (at the
  reset `BACKOFF`) loses every antenna that clipped, and is dropped as a
  false alarm when no antenna is left (interface specification, section
  3.6).
- Fine timing from the metric `M(d) = sum |P1_a|^2 / sum R_a^2` over 64
  candidates, with a peak-contrast test that rejects tones and other
  stationary signals, and antenna exclusion by three clip tests on the
  training symbol: the clip rate at the gain that the burst is received
  with, more than 48 clips before that gain, and more than 8 clips before
  the newest gain step whose preceding gain lay more than `H` dB above it
  (`H` set by `AGC_CFG.TARGET`, 12 dB at reset), the last two over the
  symbol's FFT window. With an antenna saturated, a burst left on one
  antenna, or on antennas whose own metric at the winner is below 3/4, is
  dropped rather than received with a wrong integer offset.
- Fractional offset by CORDIC over the burst's antennas, refined by the
  listen detector's cyclic-prefix correlation, which the multipath channel
  does not bias, and reported as the documents' estimate and the applied
  value (`SYNC_APPLIED`). Integer offset by a log-domain search over up to
  ±512 subcarriers with a charge for energy on the training symbol's empty
  bins.
- A gain log of every step in a burst's span (up to 21), so each sample is
  scaled to the burst's final gain and has its own gain period's DC
  removed, scaled by the steps between where the RFIC's DC follows its
  gain (`AGC_CFG.DC_SCALED`). The step count is read in `SYNC_GAIN`. Each
  burst takes a DC estimate from a store of the eight newest that ends
  before its own cyclic prefix, and a burst without one is dropped as a
  false alarm. Estimates taken while a detected burst, accepted or not,
  may be on the air are discarded.
- Radix-2² single-path delay-feedback FFT, four antennas interleaved, delay
  lines in SRAM, block exponent per burst, and a spectrum buffer with one
  bank per symbol slot.
- Least-squares channel estimate with frequency smoothing, formed in the LLR
  order so that the first data symbol trails it, and a four-tap inner band
  from each symbol's own pilots.
- Phase on the symbol itself: a running phase over the outer pilots of each
  symbol, read two pilot spacings ahead of the data that uses them, so a
  residual offset and a sampling offset's phase slope are removed where
  they occur. A loop that measures each symbol against its prediction sends
  the frequency to the NCO and predicts phase and slope for the symbols in
  flight.
- QPSK to 256QAM, max-log LLRs weighted by channel state, eight per beat, in
  a cyclic subcarrier order from the first outer pilot that leaves the FFT,
  with its start subcarrier in `SYNC_METRIC` and `TUSER`.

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
(`rtl/pcn_rx_top.f`). `make test` runs the unit tests, the model's
self-test, every top-level case, two cases with every register of the block
starting at a random value, three job streams that the testbench draws
itself and whose every job is judged against the float model's EVM, two
stress streams with resets, disarms, stalls and antenna faults whose every
job is held to its exact LLR count and specified outcome, and the
acquisition, integer-offset and EVM statistics. A test of the
known-issues list passes only when it fails on the checks that its entry
names and on no other. `make elab`
checks the whole design in synthesis for latches, loops and bad drivers and
fails on any warning not waived. `make coverage` reruns the unit tests and
cases in Verilator and measures line and branch coverage of the RTL, `make
formal` proves the job queue, the LLR stream, the spectrum-buffer slots,
the capture margins, the symbol reader's order and the retirement of every
job with SymbiYosys, and `make formal-sva` runs the same properties as
concurrent assertions in simulation. `make mutants` applies each of the
thirty-two deliberate test bugs of `dv/mutants/mutants.tsv` to a copy of the
tree and runs the test that must catch it. `.ci/run` installs what is
missing and runs the same command.

Longer runs stay outside continuous integration: `make test-stats-long`
(acquisition statistics with the integer-offset charge off),
`make test-stats-ifodc-long` (integer offsets next to the DC bin, 200 bursts
each), `make test-evm-stats-long` (EVM of 100 bursts in each 256QAM group
and 40 in each QPSK and 16QAM group), `make test-streams-long` (40 job
streams), `make test-stress-long` (26 stress
streams), `make level-sweep` (burst levels against `MAX_STEP`), `make
synth`, `make pnr`, `make equivalence`, `make sta-top`, `make power` and
`make gate`. The flow tools and the steps
they run are described in `tools/README.rst`.

The design is past 40,000 cells, so it is laid out unit by unit at full
size. `make pnr` synthesizes each unit of the top level on its own and
places and routes it at both corners from one configuration and one set of
constraints (`make pnr UNIT=<name>` takes one unit), and it fails on an
unrouted net, a router design-rule violation, negative setup, hold,
recovery or removal slack at either corner, or a reset clear without its
check. The search-port configuration of the conditioning is laid out as a
unit of its own (`pcn_condition_search`). Inside a unit the reset is
timed as the retimed output of the block's synchronizer. `make sta-top`
then joins the routed units under the top level's own logic and times the
whole block at both corners, so the paths between units are signed off
end to end rather than by port budgets. It models the top-level clock
tree as balancing the units' own trees and leaves out the top level's own
wires, because the block has no top-level layout yet (architecture
specification, section 10).

## Measured results

Results are filled in only from runs of the make target named in each row.
The statistics compare the design with the floating-point model on the same
recorded input samples.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Timing correct detection, ε = 0.7, 10 dB, 500 bursts | within 2 points of float (100.0 %) | 100.0 % | `make test` (`test-stats`) |
| Integer-offset correct detection, ε = 0.7 | within 2 points of float (100.0 %) | 100.0 % | `make test` (`test-stats`) |
| Fractional-offset MSE, ε = 0.7 | within 1 dB of float (-37.12 dB) | -37.12 dB | `make test` (`test-stats`) |
| Timing correct detection, ε = 5.7, 10 dB, 500 bursts | within 2 points of float (100.0 %) | 100.0 % | `make test` (`test-stats`) |
| Integer-offset correct detection, ε = 5.7 | within 2 points of float (99.6 %) | 99.6 % | `make test` (`test-stats`) |
| Fractional-offset MSE, ε = 5.7 | within 1 dB of float (-37.08 dB) | -37.08 dB | `make test` (`test-stats`) |
| Integer-offset correct detection with the charge off, ε = 0.7 and 5.7, 500 bursts each | within 2 points of float (98.8 %, 97.6 %) | 98.8 %, 97.4 % | `make test-stats-long` |
| Integer-offset correct detection, flat and multipath, 10 dB, 200 bursts each | within 2 points of float (99.0 %, 99.5 %) | 99.5 %, 99.5 % | `make test` (`test-stats`) |
| Integer-offset correct detection, flat and multipath, 20 dB, 200 bursts each | within 2 points of float | 100.0 %, 100.0 % | `make test` (`test-stats`) |
| Integer-offset decisions, flat and multipath, 30 dB, 500 bursts each | no wrong decision | 0 wrong of 1,000 | `make test` (`test-stats`) |
| Integer-offset correct detection next to the DC bin, ε_int = +71, +72, -71, -72, +441, -440, multipath, 10 dB, residual DC, 200 bursts each | within 2 points of float | 97.5, 99.0, 99.5, 91.5, 99.0, 100.0 %, equal to float burst for burst | `make test-stats-ifodc-long` |
| The same offsets, 10 bursts each | every burst that float decides right is right | 6 of 6 groups pass | `make test` (`test-stats`) |
| EVM against the genie chain, 256QAM, 30 dB, multipath, 6 data symbols, ±20 ppm, 20 bursts | float median within 1 dB of genie, 95 % of bursts within 2 dB | float +0.94 dB, 20 of 20 within 2 dB. Median and 5th-percentile EVM: genie -32.62 and -30.99 dB, float -31.68 and -29.90 dB, design -31.70 and -29.88 dB | `make test` (`test-evm-stats`) |
| The same, 24 data symbols, 20 bursts | as above | float +0.60 dB, 20 of 20 within 2 dB. Genie -32.31 and -30.80 dB, float -31.71 and -30.27 dB, design -31.67 and -30.26 dB | `make test` (`test-evm-stats`) |
| The same, QPSK at 10 dB and 16QAM at 20 dB, 20 bursts each | float median within 0.5 dB of genie | +0.38 dB and +0.46 dB | `make test` (`test-evm-stats`) |
| Design against float on every burst of the EVM statistics, 80 bursts | at most 0.3 dB worse | +0.13 dB at worst (`evm_stats_s00` job 2) | `make test` (`test-evm-stats`) |
| The same statistics, 100 bursts of each 256QAM group and 40 of QPSK and 16QAM | as above | float +0.70 and +0.50 dB from genie, 100 of 100 within 2 dB in both, QPSK +0.41 dB, 16QAM +0.49 dB. Design against float missed on one burst of 400: +0.31 dB (`evm_stats_s10` job 1, listen peaks three samples apart on a near tie, known-issues list). The worst burst of the other groups +0.14 dB | `make test-evm-stats-long` |
| EVM of the 256QAM jobs at 30 dB or more without fault, three job streams | at most 0.3 dB worse than float | +0.11 dB (stream 1, job 14) | `make test` (`test-streams`) |
| The same, 40 job streams | at most 0.3 dB worse than float | 37 of 40 streams pass. In streams 10, 13 and 21 one 256QAM job each is 1.96, 0.33 and 0.46 dB behind, where the DC estimators restart at the end of a failed search's air time inside the burst (known-issues list) | `make test-streams-long` |
| Stress streams with resets, disarms, stalls and antenna faults, 26 streams | every job its exact LLR count, outcome and bit error bound | 21 of 26 pass. Four jobs miss their bit error bound next to DC, where the float model with the DC rule misses or nearly misses it too (worst stream 26, job 19: 1.45e-2 against 2e-3, after a reset cut off a burst still on the air), and one job whose listen antenna went dead after PREROLL is acquired at the same wrong timing by the design and the float model (known-issues list). Every packet held its exact LLR count | `make test-stress-long` |
| EVM, 256QAM, 30 dB SNR, flat channel | at most 0.3 dB worse than float (-32.36 dB) | -32.34 dB | `make case-evm_256qam_30db` |
| Strong bursts acquired and decoded, 256QAM, 30 dB, multipath, dB above the listening level | up to 12-bit full scale at the final gain | 0 to 85 dB at the reset settings, with every gain step in the burst compensated. Not met at full scale at gain word 0: the last attack step falls 59 to 75 samples into the training symbol and the burst is rejected as a false alarm by the saturation tests (interface specification, section 7.4). A strong multipath burst with a saturated antenna is rejected when the other antennas' own metric at the winner lies below 3/4, as at `MAX_STEP` 1 at 40 and 45 dB (known-issues list). The level sweep receives 59 of its 60 points, the design at worst 0.09 dB worse than float (`MAX_STEP` 6), and rejects the point at `MAX_STEP` 4, 25 dB, as the float model does | `make test` (`level_*`), `make level-sweep` |
| First LLR after the training symbol, worst of every case that measures it | 15,360 cycles | Single bursts 13,035 cycles, a one-symbol burst that waits for the next one 15,076 (`pair_n1_r512`), and a pair after a one-symbol burst that sends a flush block 15,359 at `HOLDOFF = 96`. Not met, as the interface specification (section 3.4) states: chains of one-symbol bursts (15,916 in `latency_chain_four`, 17,359 at `HOLDOFF = 120` in `holdoff_chain_120`), a false alarm searched during a one-symbol burst's wait (15,466 in `alarm_in_wait_n1`), and a detection kept behind a stronger false alarm (16,379 behind a chain of two in `limit_kept_chain`) | `make test` (`latency_*`, `pair_*`, `holdoff_*`, `alarm_*`, `limit_kept_*`) |
| Listen dynamic power against 256QAM receive | at most 15 % | 16.6 % (16.64 %, 7.77 against 46.70 mW), not met. The sequencer, whose DC history has 8,081 registers clocked in every mode, draws 3.69 mW of it (known-issues list). No unit outside the LISTEN set draws power in LISTEN | `make power` |
| Netlist runs from unknown state, `smoke` and `evm_256qam_30db` | outputs equal to the RTL run, control outputs known after reset | both pass, output traces equal over 460 and 9,946 changes, no unknown control output or transfer payload | `make gate` |
| Synthesis, ASAP7 slow corner, 360 MHz, before layout | no negative slack | 725,434 cells, 136,828 flip-flops, 157,315 um², WNS +354 ps, TNS 0 | `make synth` |
| Layout of every unit, both corners, 360 MHz | routed, no DRC, no setup or hold violation | 19 of 19 units met, the search-port configuration of the conditioning included, with recovery and removal checked at every reset clear. Worst setup slack +327 ps (`pcn_chest`, slow corner), worst hold +3 ps and removal +26 ps (`pcn_condition_search`, slow corner), worst recovery +742 ps (`pcn_fine_sync`, slow corner) | `make pnr` |
| Routed units timed together, both corners, 360 MHz | no negative setup, hold, recovery or removal slack | met, 21 unit instances. Setup +323 ps and hold +13.9 ps at the slow corner, +814 and +4.1 ps at the fast corner, recovery +1,429 and removal +85 ps at worst. The top-level clock tree is modelled as balancing the units' trees and the top level's wires carry no parasitics (architecture specification, section 10.3) | `make sta-top` |
| Equivalence of each routed unit with its RTL | every unit proved | 19 of 19 proved, the longest in 674 s (`pcn_fine_sync`) | `make eq-<unit>` for each unit of `make equivalence` |
| Lint, Verilator `-Wall` and slang | no warning unwaived, every waiver with a reason | 0 warnings, 4 waivers with their reasons in `lint/waivers.vlt` | `make lint` |
| Unit, top-level, stream, stress and statistics tests | every test passes but those of the known-issues list | 330 passed, the 18 listed tests failing on their listed checks alone | `make test` |
| Elaboration warnings | none unwaived | 0, no waivers | `make elab` |
| RTL line coverage | 90 % | 96.7 % | `make coverage` |
| RTL branch coverage | 90 % | 95.4 % | `make coverage` |
| Testbench cover points hit | all | 35 of 35 | `make coverage` |
| Formal proofs, covers and bounded checks | every task passes | 17 of 17 tasks, and the checkers of 9 simulator runs | `make formal`, `make formal-sva` |
| Mutants killed or proved equivalent | 32 of 32, at most two waived | 31 killed, 1 proved equivalent, none waived | `make mutants` |

Timing counts as correct when the training FFT window is free of
inter-symbol interference (timing error from -216 to +8 samples in the
multipath model), for the design and for the floating-point model alike.
The per-unit figures (cells, flip-flops, area, and slack at both corners
after layout) are printed by `make pnr-table` and listed in section 10 of
the architecture specification. `make pnr` laid out the 17 units whose
files this version's last changes left alone in one command, and the two
changed units (`pcn_fine_sync`, `pcn_sequencer`) from the final RTL, each
from an empty folder. Every other flow target ran as one command on the
final RTL, and the long targets ran outside continuous integration (verification specification, section 12). The genie chain of
the EVM statistics is the float chain given the true carrier offset, timing and
each symbol's sampling-offset phase slope, with tracking off (verification
specification, section 5.13). The known-issues list gives every open item
and limit.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | Synthesizable RTL, file lists, simulation models of the SRAM macros |
| `dv/` | Top-level testbench, unit tests, reference model, test cases |
| `doc/` | Specifications and review |
| `syn/` | Timing constraints and the layout configuration |
| `sw/` | Register header |
| `mk/` | Make includes for coverage, proofs, job streams, layout and power |
| `scripts/` | Table generators, test helpers, power and layout tables |
| `tools/` | Flow-tool commands and notes |
