#!/usr/bin/env python3
# =============================================================================
# gen.py : pilot streams and expected updates of the tracking loop
# =============================================================================
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import bt_backend as bb  # noqa: E402
import numerology as nm  # noqa: E402

SEED = 20261221
TURNS32 = 1 << 32
FREQ_GAIN = 52429
PILOT_LEVEL = 256.0
NOISE = 3.0
SYMBOL_GAP = 120
RESET_CYCLES = 4

OUTER = sorted((f for f in nm.PILOT_OF_FREQ if abs(f) >= nm.TRAIN_LOW), key=lambda f: f % nm.N)
INNER = sorted(f for f in nm.PILOT_OF_FREQ if abs(f) < nm.TRAIN_LOW)

# Bursts in order: serial, NSYM, KP_SHIFT, KI_SHIFT, first index, lost
# symbols, carrier residual (spacings), its drift per symbol, sampling offset
# (ppm), its drift per symbol, and the symbol whose pilots a reset cuts.
BURSTS = [
    dict(serial=3, nsym=30, kp=2, ki=5, first=1, lost=(), eps=0.014, eps_drift=2e-5,
         ppm=20.0, ppm_drift=0.05, reset_at=None),
    dict(serial=4, nsym=12, kp=1, ki=2, first=1, lost=(1, 5, 6), eps=-0.011, eps_drift=0.0,
         ppm=-15.0, ppm_drift=0.0, reset_at=None),
    dict(serial=4, nsym=3, kp=2, ki=5, first=1, lost=(), eps=0.02, eps_drift=0.0,
         ppm=8.0, ppm_drift=0.0, reset_at=None),
    dict(serial=5, nsym=1, kp=2, ki=5, first=1, lost=(), eps=0.01, eps_drift=0.0,
         ppm=5.0, ppm_drift=0.0, reset_at=None),
    dict(serial=5, nsym=2, kp=0, ki=1, first=1, lost=(2,), eps=-0.02, eps_drift=0.0,
         ppm=-5.0, ppm_drift=0.0, reset_at=None),
    dict(serial=6, nsym=6, kp=3, ki=4, first=1, lost=(), eps=0.005, eps_drift=0.0,
         ppm=12.0, ppm_drift=0.0, reset_at=None),
    dict(serial=7, nsym=8, kp=2, ki=5, first=3, lost=(4,), eps=0.012, eps_drift=0.0,
         ppm=-20.0, ppm_drift=0.0, reset_at=None),
    dict(serial=8, nsym=10, kp=0, ki=0, first=1, lost=(7,), eps=0.3, eps_drift=1e-3,
         ppm=2000.0, ppm_drift=20.0, reset_at=None),
    dict(serial=9, nsym=9, kp=1, ki=4, first=1, lost=(), eps=0.008, eps_drift=0.0,
         ppm=10.0, ppm_drift=0.0, reset_at=5),
    dict(serial=10, nsym=5, kp=2, ki=5, first=1, lost=(3,), eps=-0.014, eps_drift=0.0,
         ppm=-20.0, ppm_drift=0.0, reset_at=None),
    dict(serial=11, nsym=10, kp=1, ki=2, first=1, lost=(1,), eps=0.014, eps_drift=0.0,
         ppm=20.0, ppm_drift=0.0, reset_at=None),
    dict(serial=12, nsym=12, kp=1, ki=2, first=1, lost=(4, 5), eps=-0.014, eps_drift=0.0,
         ppm=20.0, ppm_drift=0.0, reset_at=None),
    dict(serial=13, nsym=11, kp=0, ki=0, first=1, lost=(3, 5, 6, 8), eps=0.02, eps_drift=0.0,
         ppm=-18.0, ppm_drift=0.0, reset_at=None),
    dict(serial=14, nsym=6, kp=2, ki=2, first=1, lost=(), eps=0.014, eps_drift=0.0,
         ppm=20.0, ppm_drift=0.0, reset_at=None),
]
RANDOM_BURSTS = 6


# -----------------------------------------------------------------------------
# Loop, written from the specification
# -----------------------------------------------------------------------------
def wrap(value, bits):
    return ((value + (1 << (bits - 1))) % (1 << bits)) - (1 << (bits - 1))


def saturate(value, bits):
    high = (1 << (bits - 1)) - 1
    return max(-high - 1, min(high, value))


class Loop:
    """State and outputs of the tracking loop, one data symbol at a time."""

    def __init__(self, reached):
        self.serial = 0
        self.reached = reached
        self.clear(1)

    def clear(self, index):
        self.psi = 0
        self.omega = 0
        self.sl = 0
        self.rate = 0
        self.mb = 0
        self.measured = 0
        self.first = index
        self.freq = {}
        self.window = {index: 0}
        self.sent = {}

    def f(self, n):
        return self.freq.get(n, 0)

    def a(self, n):
        if n not in self.window:
            step = 1280 * self.f(n - 1) + ((1023 * (self.f(n) - self.f(n - 1))) >> 1)
            self.window[n] = wrap(self.a(n - 1) + step, 32)
        return self.window[n]

    def th_cur(self, n):
        return wrap(self.psi + (n - self.mb) * self.omega + self.a(n), 32)

    def sg_cur(self, n):
        return wrap(self.sl + (n - self.mb) * self.rate, 32)

    def step(self, serial, m, lost, nsym, kp, ki, theta, alpha):
        if m == 1 or serial != self.serial:
            self.clear(m)
        self.serial = serial
        thp_sent, sgp_sent = self.sent.get(m, (0, 0))
        if not lost:
            e = wrap((((theta + thp_sent) % (1 << 16)) << 16) - self.th_cur(m), 32)
            ea = wrap(((alpha + sgp_sent) << 8) - self.sg_cur(m), 32)
            d = m - self.mb
            self.psi = wrap(self.psi + d * self.omega + (e >> kp), 32)
            self.sl = wrap(self.sl + d * self.rate + (ea >> kp), 32)
            # rates move only on the symbol right after the base
            if d == 1:
                self.omega = wrap(self.omega + (e >> ki), 32)
                self.rate = wrap(self.rate + (ea >> ki), 32)
            elif (e >> ki) != 0 or (ea >> ki) != 0:
                self.reached["held"] += 1
            self.mb = m
            self.measured += 1
            self.freq[m + 3] = wrap(-((self.omega * FREQ_GAIN) >> 26), 32)
        else:
            self.freq[m + 3] = self.f(m + 2)
        weighted = int(self.measured >= 2)
        thp = wrap((self.th_cur(m + 2) + (1 << 15)) >> 16, 16)
        sgp = saturate((self.sg_cur(m + 2) + (1 << 7)) >> 8, 16)
        self.sent[m + 2] = (thp, sgp)
        nco = (serial, (m + 3) % 1024, self.freq[m + 3], 0)
        pred = (serial, m + 2, thp, sgp, weighted) if m + 2 <= nsym else None
        if pred is not None and self.measured == 1:
            self.reached["unweighted"] += 1
        return nco, pred


# -----------------------------------------------------------------------------
# Plant: residual carrier and sampling offset seen through the loop's own
# NCO frequencies and predictions
# -----------------------------------------------------------------------------
def pilot_order(rng):
    start = int(rng.integers(len(OUTER)))
    return OUTER[start:] + OUTER[:start] + INNER


def symbol_pilots(rng, burst, n, applied, prediction):
    phase = 1.25 * (burst["eps"] * n + 0.5 * burst["eps_drift"] * n * n)
    slope = (burst["ppm"] + burst["ppm_drift"] * n) * 1e-6 * 1.25 * n
    thp, sgp = prediction
    rows = []
    for f in pilot_order(rng):
        turns = phase + applied + f * slope - thp / 65536.0 - f * sgp / 1048576.0
        level = PILOT_LEVEL * rng.uniform(0.4, 1.6)
        value = level * np.exp(2j * math.pi * turns) * bb.pilot_sign(f)
        re = int(round(value.real + rng.normal(0, NOISE)))
        im = int(round(value.imag + rng.normal(0, NOISE)))
        rows.append((f, re, im))
    return rows


def nco_phase(freqs, n):
    """Mean phase (turns) that the loop frequencies add to window n."""
    total = 0.0
    for k in range(1, n):
        total += 1280.0 * freqs.get(k, 0)
    return (total + 511.5 * freqs.get(n, 0)) / TURNS32


def burst_list(rng):
    bursts = list(BURSTS)
    for i in range(RANDOM_BURSTS):
        nsym = int(rng.integers(1, 16))
        lost = tuple(int(m) for m in range(1, nsym + 1) if rng.uniform() < 0.15)
        bursts.append(dict(serial=(11 + i) % 16, nsym=nsym, kp=int(rng.integers(0, 16)),
                           ki=int(rng.integers(0, 16)), first=1, lost=lost,
                           eps=float(rng.uniform(-0.03, 0.03)), eps_drift=0.0,
                           ppm=float(rng.uniform(-25, 25)), ppm_drift=0.0, reset_at=None))
    return bursts


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    reached = {"held": 0, "unweighted": 0}
    loop = Loop(reached)
    events = []
    expect = []
    symbols = 0
    for burst in burst_list(rng):
        freqs = {}
        predictions = {}
        for m in range(burst["first"], burst["nsym"] + 1):
            lost = m in burst["lost"]
            if lost:
                rows = [(f, 0, 0) for f in pilot_order(rng)]
            else:
                rows = symbol_pilots(rng, burst, m, nco_phase(freqs, m),
                                     predictions.get(m, (0, 0)))
            head = (f"P {burst['serial']} {m} {int(lost)} {burst['nsym']} {burst['kp']} "
                    f"{burst['ki']}")
            if burst["reset_at"] == m:
                for f, re, im in rows[:20]:
                    events.append(f"{head} {f} {int(bb.pilot_sign(f) < 0)} {re} {im}")
                events.append(f"R {RESET_CYCLES}")
                loop = Loop(reached)
                break
            for f, re, im in rows:
                events.append(f"{head} {f} {int(bb.pilot_sign(f) < 0)} {re} {im}")
            events.append(f"G {SYMBOL_GAP}")
            symbols += 1
            theta, alpha = bb.pilot_measure({f: (re, im) for f, re, im in rows})
            nco, pred = loop.step(burst["serial"], m, lost, burst["nsym"], burst["kp"],
                                  burst["ki"], theta, alpha)
            freqs[m + 3] = nco[2]
            expect.append("N " + " ".join(str(v) for v in nco))
            if pred is not None:
                predictions[m + 2] = (pred[2], pred[3])
                expect.append("Q " + " ".join(str(v) for v in pred))
        if burst is BURSTS[0]:
            last = burst["nsym"]
            residual = 1.25 * (burst["eps"] * last + 0.5 * burst["eps_drift"] * last ** 2) \
                + nco_phase(freqs, last) - predictions[last][0] / 65536.0
            print(f"burst {burst['serial']}: phase left on symbol {last} "
                  f"{residual - round(residual):+.5f} turns")
    with open(os.path.join(outdir, "track_events.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(events) + "\n")
    with open(os.path.join(outdir, "track_expect.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(expect) + "\n")
    print(f"{symbols} symbols, {len(expect)} updates expected")

    # The cases must reach both rules with a visible effect.
    print(f"{reached['held']} updates after a gap with a nonzero rate step held, "
          f"{reached['unweighted']} predictions after one measured symbol")
    if reached["held"] == 0 or reached["unweighted"] == 0:
        print("the bursts do not exercise the rate hold or the prediction weight")
        sys.exit(1)


if __name__ == "__main__":
    main()
