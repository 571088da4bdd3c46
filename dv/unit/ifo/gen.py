#!/usr/bin/env python3
# =============================================================================
# gen.py : training spectra and expected IFO search results
# =============================================================================
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from numerology import N, TRAIN_HIGH, TRAIN_LOW, TRAIN_X  # noqa: E402

SNR_DB = 10.0
SEED = 20261


# -----------------------------------------------------------------------------
# Fixed-point and float searches
# -----------------------------------------------------------------------------
LOG_TABLE = [round(64 * math.log2(1.0 + i / 64)) for i in range(64)]


def log_fixed(energy):
    if energy == 0:
        return 0
    exponent = energy.bit_length() - 1
    normalized = energy << (33 - exponent)
    mantissa = (normalized >> 27) & 63
    return exponent * 64 + LOG_TABLE[mantissa]


def shifts(ifo_range):
    r = min(ifo_range, 512)
    return range(-r, min(r, 511) + 1)


def lambda_of(logs, s):
    total = 0
    for k in range(TRAIN_LOW, TRAIN_HIGH + 1):
        total += logs[(k + s + 512) % N] - logs[(k + s) % N]
    return total


def arg_max(logs, ifo_range):
    best = None
    for s in shifts(ifo_range):
        key = (lambda_of(logs, s), -abs(s), -s)
        if best is None or key > best[0]:
            best = (key, s)
    return best[1], best[0][0]


def fixed_search(bins, mask, ifo_range):
    logs = []
    for b in range(N):
        energy = 0
        for a in range(4):
            if mask >> a & 1:
                re, im = bins[b][a]
                energy += re * re + im * im
        logs.append(log_fixed(energy))
    return arg_max(logs, ifo_range)


def float_search(bins, mask, ifo_range):
    logs = []
    for b in range(N):
        energy = sum(bins[b][a][0] ** 2 + bins[b][a][1] ** 2 for a in range(4) if mask >> a & 1)
        logs.append(math.log2(max(energy, 1e-3)))
    best = None
    for s in shifts(ifo_range):
        value = sum(logs[(k + s + 512) % N] - logs[(k + s) % N] for k in range(TRAIN_LOW, TRAIN_HIGH + 1))
        if best is None or value > best[0]:
            best = (value, s)
    return best[1]


# -----------------------------------------------------------------------------
# Received spectra
# -----------------------------------------------------------------------------


def received(rng, eps, scale, mask):
    x = TRAIN_X
    signal_power = np.mean(np.abs(x[x != 0]) ** 2)
    bins = [[(0, 0)] * 4 for _ in range(N)]
    for a in range(4):
        taps = (rng.normal(size=6) + 1j * rng.normal(size=6)) * np.exp(-np.arange(6) / 2.0)
        taps /= np.sqrt(np.sum(np.abs(taps) ** 2))
        h = np.fft.fft(taps, N)
        y = np.roll(h * x, eps)
        noise_sigma = math.sqrt(signal_power / 10 ** (SNR_DB / 10) / 2)
        y = y + noise_sigma * (rng.normal(size=N) + 1j * rng.normal(size=N))
        y = y * scale
        for b in range(N):
            re = int(np.clip(np.round(y[b].real), -32768, 32767))
            im = int(np.clip(np.round(y[b].imag), -32768, 32767))
            bins[b][a] = (re, im)
    return bins


def spiked(values):
    bins = [[(0, 0)] * 4 for _ in range(N)]
    for b, amplitude in values.items():
        bins[b] = [(amplitude, -amplitude)] * 4
    return bins


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    cases = []

    # (kind, eps, range, mask, lost, scale)
    plan = [
        (0, 0, 16, 0xF, 0, 2000),
        (0, 1, 16, 0xF, 0, 2000),
        (0, -1, 16, 0xB, 0, 2000),
        (0, 16, 16, 0xF, 0, 2000),
        (1, 5, 16, 0xF, 0, 2000),
        (0, -16, 16, 0x6, 0, 2000),
        (0, -512, 512, 0xF, 0, 2000),
        (0, 511, 512, 0xF, 0, 2000),
        (0, 300, 512, 0x1, 1, 1500),
        (0, 40, 16, 0xF, 0, 2000),
        (0, 0, 0, 0xF, 0, 2000),
        (0, -3, 7, 0xF, 0, 9000),
    ]
    for _ in range(4):
        ifo_range = int(rng.integers(1, 513))
        eps = int(rng.integers(-ifo_range, min(ifo_range, 511) + 1))
        mask = int(rng.integers(1, 16))
        plan.append((0, eps, ifo_range, mask, 0, int(rng.integers(500, 4000))))

    for kind, eps, ifo_range, mask, lost, scale in plan:
        cases.append((kind, eps, ifo_range, mask, lost, received(rng, eps, scale, mask)))

    # Ties: all-zero spectrum, and equal spikes at both ends of the run
    cases.append((0, 0, 16, 0xF, 0, spiked({})))
    cases.append((0, 0, 16, 0xF, 0, spiked({72: 300, 440: 300})))
    cases.append((0, 0, 512, 0xF, 0, spiked({72: 300, 440: 300})))

    with open(os.path.join(outdir, "ifo_cases.txt"), "w") as handle:
        handle.write(f"{len(cases)}\n")
        for tag, (kind, eps, ifo_range, mask, lost, bins) in enumerate(cases):
            if kind == 0:
                expect, metric = fixed_search(bins, mask, ifo_range)
                reference = float_search(bins, mask, ifo_range)
                print(f"case {tag:2d}: eps {eps:5d} range {ifo_range:3d} mask {mask:x} "
                      f"fixed {expect:5d} float {reference:5d} metric {metric}")
            else:
                expect, metric = 0, 0
            handle.write(f"{kind} {tag % 8} {ifo_range} {mask} {lost} {expect} {metric}\n")
            for b in range(N):
                for a in range(4):
                    handle.write(f"{bins[b][a][0]} {bins[b][a][1]}\n")


if __name__ == "__main__":
    main()
