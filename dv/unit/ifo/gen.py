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

SEED = 20261
CHARGE_DEFAULT = 4
FULL_SCALE = 32767

# -----------------------------------------------------------------------------
# Log energy and Q(s) as the interface specification defines them
# -----------------------------------------------------------------------------
LOG_TABLE = [round(64 * math.log2(1.0 + i / 64)) for i in range(64)]
RUN = np.arange(TRAIN_LOW, TRAIN_HIGH + 1)
ZONE = np.concatenate([np.arange(-71, 0), np.arange(1, 72)])


def log_fixed(energy):
    if energy == 0:
        return 0
    exponent = energy.bit_length() - 1
    normalized = energy << (33 - exponent)
    mantissa = (normalized >> 27) & 63
    return exponent * 64 + LOG_TABLE[mantissa]


def log_energies(bins, mask):
    logs = []
    for b in range(N):
        energy = 0
        for a in range(4):
            if mask >> a & 1:
                re, im = bins[b][a]
                energy += re * re + im * im
        logs.append(log_fixed(energy))
    return np.array(logs, dtype=np.int64)


def shifts(ifo_range):
    r = min(ifo_range, 512)
    return range(-r, min(r, 511) + 1)


def lambda_of(logs, s):
    return int(np.sum(logs[(RUN + s + 512) % N]) - np.sum(logs[(RUN + s) % N]))


def zone_logs(logs):
    """The DC bin enters the charge through the smaller of its neighbours."""
    charged = logs.copy()
    charged[0] = min(logs[1], logs[N - 1])
    return charged


def zone_of(charged, s):
    return int(np.sum(charged[(ZONE + s) % N]))


def arg_max(values):
    """values maps shift to metric; larger metric, then smaller |s|, then negative s."""
    best = max(values, key=lambda s: (values[s], -abs(s), -s))
    return best, values[best]


def expected(bins, mask, ifo_range, charge):
    logs = log_energies(bins, mask)
    lambdas = {s: lambda_of(logs, s) for s in shifts(ifo_range)}
    charged = zone_logs(logs)
    zones = {s: zone_of(charged, s) for s in shifts(ifo_range)}
    q_values = {s: 8 * lambdas[s] - charge * zones[s] for s in lambdas}
    shift, metric = arg_max(q_values)

    # W = 0 keeps the decision of the ratio metric alone
    if charge == 0:
        plain, peak = arg_max(lambdas)
        assert (plain, 8 * peak) == (shift, metric)
    return shift, metric


def float_search(bins, mask, ifo_range, charge):
    logs = np.zeros(N)
    for b in range(N):
        energy = sum(bins[b][a][0] ** 2 + bins[b][a][1] ** 2 for a in range(4) if mask >> a & 1)
        logs[b] = math.log2(max(energy, 1.0))
    charged = zone_logs(logs)
    values = {s: 8 * float(lambda_of(logs, s)) - charge * float(zone_of(charged, s))
              for s in shifts(ifo_range)}
    return arg_max(values)[0]


# -----------------------------------------------------------------------------
# Spectra
# -----------------------------------------------------------------------------
def quantized(y):
    re = np.clip(np.round(y.real), -32768, 32767).astype(int)
    im = np.clip(np.round(y.imag), -32768, 32767).astype(int)
    return list(zip(re.tolist(), im.tolist()))


def received(rng, eps, scale, snr_db, flat=False):
    """Training symbol through a channel, shifted by eps bins, with noise."""
    x = TRAIN_X
    signal_power = np.mean(np.abs(x[x != 0]) ** 2)
    columns = []
    for _ in range(4):
        if flat:
            h = np.exp(2j * np.pi * rng.random())
        else:
            taps = (rng.normal(size=6) + 1j * rng.normal(size=6)) * np.exp(-np.arange(6) / 2.0)
            taps /= np.sqrt(np.sum(np.abs(taps) ** 2))
            h = np.fft.fft(taps, N)
        y = np.fft.fft(np.fft.ifft(h * x) * np.exp(2j * np.pi * eps * np.arange(N) / N))
        sigma = math.sqrt(signal_power / 10 ** (snr_db / 10) / 2)
        y = (y + sigma * (rng.normal(size=N) + 1j * rng.normal(size=N))) * scale
        columns.append(quantized(y))
    return [[columns[a][b] for a in range(4)] for b in range(N)]


def random_spectrum(rng):
    """Independent bins with magnitudes spread over the whole log range."""
    magnitude = np.exp2(rng.uniform(-1.0, 15.0, size=(N, 4)))
    magnitude[rng.random((N, 4)) < 0.05] = 0.0
    phase = np.exp(2j * np.pi * rng.random((N, 4)))
    y = magnitude * phase
    columns = [quantized(y[:, a]) for a in range(4)]
    return [[columns[a][b] for a in range(4)] for b in range(N)]


def filled(values):
    """Bins set to (amplitude, -amplitude) on every antenna, zero elsewhere."""
    bins = [[(0, 0)] * 4 for _ in range(N)]
    for b, amplitude in values.items():
        bins[b % N] = [(amplitude, -amplitude)] * 4
    return bins


# -----------------------------------------------------------------------------
# Plan
# -----------------------------------------------------------------------------
def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEED)

    # (name, kind, range, charge, mask, lost, bins)
    cases = []

    def add(name, bins, ifo_range, charge, mask=0xF, lost=0, kind=0):
        cases.append((name, kind, ifo_range, charge, mask, lost, bins))

    # training spectra through multipath at 10 dB, every range, three charges
    for charge in (0, CHARGE_DEFAULT, 15):
        for ifo_range, eps in ((0, 0), (1, 1), (1, -1), (16, 16), (16, -16), (16, 3),
                               (511, 511), (511, -300), (512, -512), (512, 211)):
            mask = int(rng.choice([0xF, 0xB, 0x6, 0x1]))
            scale = int(rng.integers(500, 4000))
            add(f"train eps {eps}", received(rng, eps, scale, 10.0), ifo_range, charge, mask)

    # flat channel at 30 dB with a small fraction left after correction
    for charge in (0, CHARGE_DEFAULT, 15):
        for eps in (-2.02, 5.03, -40.01):
            add(f"flat eps {eps}", received(rng, eps, 9000, 30.0, flat=True), 48, charge)

    # strong and weak bursts at random offsets and charges
    for _ in range(6):
        ifo_range = int(rng.integers(1, 513))
        eps = int(rng.integers(-ifo_range, min(ifo_range, 511) + 1))
        charge = int(rng.integers(0, 16))
        snr = float(rng.uniform(0.0, 30.0))
        add(f"train eps {eps} snr {snr:.0f}", received(rng, eps, int(rng.integers(200, 9000)), snr),
            ifo_range, charge, int(rng.integers(1, 16)))

    # random spectra
    for ifo_range in (0, 1, 16, 511, 512, 72, 71, 300):
        for charge in (0, CHARGE_DEFAULT, 15):
            add("random", random_spectrum(rng), ifo_range, charge, int(rng.integers(1, 16)))

    # lost block and a data block, which gives no response
    add("lost", received(rng, 300, 1500, 10.0), 512, CHARGE_DEFAULT, 0x1, lost=1)
    add("data", received(rng, 5, 2000, 10.0), 16, CHARGE_DEFAULT, kind=1)

    # ties: zero spectrum, equal spikes at both run ends, equal flat levels
    for charge in (0, CHARGE_DEFAULT):
        add("zero", filled({}), 16, charge)
        add("spikes 72 440", filled({72: 300, 440: 300}), 16, charge)
        add("spikes 72 440", filled({72: 300, 440: 300}), 512, charge)
    add("flat level", filled({b: FULL_SCALE for b in range(N)}), 512, 15)

    # residual DC and strong neighbours of the DC bin, at ranges that put
    # bin 0 inside the first zone (1..71) and outside it, and at every word
    # alignment of the scan with the winner past every place of bin 0
    def strong(bins, places):
        for b, (re, im) in places.items():
            bins[b % N] = [(re, im)] * 4
        return bins

    for charge in (0, CHARGE_DEFAULT, 15):
        add("flat eps 0", received(rng, 0.0, 9000, 30.0, flat=True), 48, charge)
        for ifo_range, eps in ((1, 0), (16, 0.02), (71, -3), (72, 72), (73, 73.02),
                               (74, 74), (75, 75), (512, 300)):
            bins = received(rng, eps, 9000, 30.0, flat=True)
            add(f"dc eps {eps}", strong(bins, {0: (24000, -18000)}), ifo_range, charge)
        for place in (1, N - 1):
            bins = received(rng, 0.0, 9000, 30.0, flat=True)
            add(f"bin {place} eps 0", strong(bins, {place: (-20000, 9000)}), 16, charge)
            bins = received(rng, -2.03, 3000, 20.0)
            add(f"dc bin {place} eps -2", strong(bins, {0: (30000, 30000), place: (6000, 0)}),
                71, charge)
        add("dc neighbours", filled({0: 20000, 1: 3000, N - 1: 40, 584: 3000}), 16, charge)
        add("dc neighbours", filled({0: 20000, 1: 40, N - 1: 3000, 583: 3000}), 2, charge)

    # largest metrics of either sign, full-scale bins and charge 15
    add("largest", filled({b + 512: -32768 for b in range(TRAIN_LOW - 16, TRAIN_HIGH + 17)}),
        16, 0)
    add("most negative", filled({b: -32768 for b in range(-87, TRAIN_HIGH + 17)}), 16, 15)

    with open(os.path.join(outdir, "ifo_cases.txt"), "w") as handle:
        handle.write(f"{len(cases)}\n")
        for index, (name, kind, ifo_range, charge, mask, lost, bins) in enumerate(cases):
            if kind == 0:
                shift, metric = expected(bins, mask, ifo_range, charge)
                reference = float_search(bins, mask, ifo_range, charge)
                print(f"case {index:2d} {name:22s} range {ifo_range:3d} W {charge:2d} "
                      f"mask {mask:x} shift {shift:5d} float {reference:5d} metric {metric}")
            else:
                shift, metric = 0, 0
            serial = (index * 5) % 16
            handle.write(f"{kind} {index % 8} {serial} {ifo_range} {charge} {mask} {lost} "
                         f"{shift} {metric}\n")
            for b in range(N):
                for a in range(4):
                    handle.write(f"{bins[b][a][0]} {bins[b][a][1]}\n")


if __name__ == "__main__":
    main()
