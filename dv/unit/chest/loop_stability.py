#!/usr/bin/env python3
# =============================================================================
# loop_stability.py : tracking loop with its predictions in flight
# =============================================================================
"""Stability and settling of the tracking loop with its update delays.

usage: loop_stability.py [kp_shift ki_shift]

The loop is simulated symbol by symbol as the design runs it. Symbol m is
measured against the prediction that the estimator applied to it, sent after
symbol m - 2 (zero for symbols 1 and 2), and through the NCO, whose loop
frequency from the update after symbol m - 3 has turned window m by its mean
phase A(m). The innovation adds both back and compares with the state, the
state moves by the alpha-beta step, and the loop sends the prediction for
m + 2 and the frequency -omega / 1280 for window m + 3. Phase is in turns,
slope in turns per subcarrier, and both wrap as the measured angles do.

The plant is a carrier offset residual (subcarrier spacings) and a sampling
offset (ppm), each with a drift per symbol. Every pair of the 4-bit gain
fields is run against a step and a drift. The script fails (exit status 1)
when the pair given, by default KP_SHIFT 2 and KI_SHIFT 5, is unstable or
does not settle. It also prints the residual phase after 6 and 24 symbols
for KP_SHIFT 0 to 3 and KI_SHIFT 0 to 6.
"""

import math
import sys

import numpy as np

FFT = 1024
SYMBOL = 1280
WINDOW_MEAN = 511.5
EDGE = 440
PAIR_SPAN = 16
DEFAULT = (2, 5)
SHIFTS = range(16)

SETTLE_SYMBOLS = 1500
PHASE_TOL = 1e-3
TAIL = 200
TAIL_SPREAD = 1e-5
NOISE_SYMBOLS = 4000
NOISE_SEED = 1

STEP = dict(eps=0.014, eps_drift=0.0, ppm=20.0, ppm_drift=0.0)
DRIFT = dict(eps=0.014, eps_drift=2e-5, ppm=20.0, ppm_drift=0.02)
REPORT_STEPS = (6, 24)
REPORT_KP = range(4)
REPORT_KI = range(7)


def wrap(turns, span=1.0):
    return (turns + span / 2) % span - span / 2


class Plant:
    """Residual phase (turns) and slope (turns per subcarrier) of data symbol n."""

    def __init__(self, eps, eps_drift, ppm, ppm_drift):
        self.eps = eps
        self.eps_drift = eps_drift
        self.ppm = ppm
        self.ppm_drift = ppm_drift

    def frequency(self, n):
        return self.eps + self.eps_drift * n

    def phase(self, n):
        return SYMBOL / FFT * (self.eps * n + self.eps_drift * n * (n + 1) / 2)

    def slope(self, n):
        return SYMBOL / FFT * 1e-6 * (self.ppm * n + self.ppm_drift * n * (n + 1) / 2)


def run(kp_shift, ki_shift, plant, symbols, noise=0.0, rng=None):
    """Residual phase, slope and NCO frequency of symbols 1..symbols.

    Returns three arrays indexed by symbol: the phase and slope left after
    the prediction, and the carrier offset left after the NCO (spacings).
    """
    kp = 2.0 ** -kp_shift
    ki = 2.0 ** -ki_shift
    psi = omega = sl = rate = 0.0
    freq = [0.0] * (symbols + 4)
    window = [0.0] * (symbols + 4)
    sent_phase = [0.0] * (symbols + 3)
    sent_slope = [0.0] * (symbols + 3)
    phase_left = np.zeros(symbols + 1)
    slope_left = np.zeros(symbols + 1)
    carrier_left = np.zeros(symbols + 1)
    noisy = noise > 0.0

    for m in range(1, symbols + 1):
        # phase of the loop frequency at the mean of samples 0 to 1023
        n = m + 2
        window[n] = window[n - 1] + SYMBOL * freq[n - 1] + WINDOW_MEAN * (freq[n] - freq[n - 1])
        thp = sent_phase[m]
        sgp = sent_slope[m]
        theta = wrap(plant.phase(m) + window[m] - thp)
        alpha = wrap(plant.slope(m) - sgp, 1.0 / PAIR_SPAN)
        phase_left[m] = theta
        slope_left[m] = alpha
        carrier_left[m] = plant.frequency(m) + FFT * freq[m]
        if noisy:
            theta = wrap(theta + rng.normal(0.0, noise))
            alpha = wrap(alpha + rng.normal(0.0, noise / EDGE), 1.0 / PAIR_SPAN)

        # alpha-beta step, the base always one symbol back
        e = wrap(theta + thp - (psi + omega + window[m]))
        ea = alpha + sgp - (sl + rate)
        psi = psi + omega + kp * e
        omega = omega + ki * e
        sl = sl + rate + kp * ea
        rate = rate + ki * ea

        freq[m + 3] = -omega / SYMBOL
        sent_phase[m + 2] = wrap(psi + 2 * omega + window[m + 2])
        sent_slope[m + 2] = sl + 2 * rate
    return phase_left, slope_left, carrier_left


def poles(kp_shift, ki_shift):
    """Roots of z^2 - (2 - Kp - Ki) z + (1 - Kp), the loop without delays."""
    kp = 2.0 ** -kp_shift
    ki = 2.0 ** -ki_shift
    return np.roots([1.0, -(2.0 - kp - ki), 1.0 - kp])


def settle(kp_shift, ki_shift):
    """Symbol from which both residuals stay within tolerance, or None."""
    phase_left, slope_left, _ = run(kp_shift, ki_shift, Plant(**STEP), SETTLE_SYMBOLS)
    outside = np.flatnonzero((np.abs(phase_left) > PHASE_TOL) |
                             (np.abs(slope_left) * EDGE > PHASE_TOL))
    if outside.size and outside[-1] >= SETTLE_SYMBOLS - TAIL:
        return None
    return int(outside[-1]) + 1 if outside.size else 1


def drift_lag(kp_shift, ki_shift):
    """Lag and its spread over the last symbols under drift."""
    phase_left, slope_left, _ = run(kp_shift, ki_shift, Plant(**DRIFT), SETTLE_SYMBOLS)
    tail = phase_left[-TAIL:]
    edge = slope_left[-TAIL:] * EDGE
    spread = max(float(np.ptp(tail)), float(np.ptp(edge)))
    return float(tail[-1]), float(edge[-1]), spread


def noise_gain(kp_shift, ki_shift):
    """rms phase left by the prediction per unit rms of measurement noise."""
    rng = np.random.default_rng(NOISE_SEED)
    plant = Plant(0.0, 0.0, 0.0, 0.0)
    sigma = 1e-3
    phase_left, _, _ = run(kp_shift, ki_shift, plant, NOISE_SYMBOLS, sigma, rng)
    return float(np.sqrt(np.mean(phase_left[100:] ** 2))) / sigma


def check(kp_shift, ki_shift):
    radius = float(np.max(np.abs(poles(kp_shift, ki_shift))))
    settled = settle(kp_shift, ki_shift)
    lag, edge_lag, spread = drift_lag(kp_shift, ki_shift)
    stable = radius < 1.0
    settles = settled is not None and spread < TAIL_SPREAD
    print(f"KP_SHIFT {kp_shift} KI_SHIFT {ki_shift}: pole radius {radius:.4f}, "
          f"settled from symbol {settled if settled else '-'}, drift lag {lag:+.2e} turns "
          f"(band edge {edge_lag:+.2e}), tail spread {spread:.1e}: "
          f"{'stable' if stable else 'UNSTABLE'}, {'settles' if settles else 'DOES NOT SETTLE'}")
    return stable and settles


def grid():
    print(f"Symbol from which the residuals stay within {PHASE_TOL} turns, step of "
          f"{STEP['eps']} spacings and {STEP['ppm']:.0f} ppm ('-' not within "
          f"{SETTLE_SYMBOLS - TAIL}, '*' unstable)")
    print("KP\\KI " + "".join(f"{ki:>6d}" for ki in SHIFTS))
    unstable = []
    for kp_shift in SHIFTS:
        cells = []
        for ki_shift in SHIFTS:
            radius = float(np.max(np.abs(poles(kp_shift, ki_shift))))
            if radius >= 1.0:
                unstable.append((kp_shift, ki_shift))
                cells.append("*")
                continue
            settled = settle(kp_shift, ki_shift)
            cells.append(str(settled) if settled else "-")
        print(f"{kp_shift:>5d} " + "".join(f"{c:>6s}" for c in cells))
    print(f"pairs with a pole on or outside the unit circle: {len(unstable)}")


def report():
    print()
    print("Residual after the prediction on symbols 6 and 24 (rad): common phase for a "
          f"{STEP['eps']}-spacing residual, band-edge phase (f = {EDGE}) for "
          f"{STEP['ppm']:.0f} ppm, carrier offset left after the NCO (spacings), and noise "
          "gain of the prediction")
    print("KP KI   phase@6  phase@24   edge@6  edge@24    nco@6   nco@24  noise")
    for kp_shift in REPORT_KP:
        for ki_shift in REPORT_KI:
            carrier = Plant(STEP["eps"], 0.0, 0.0, 0.0)
            timing = Plant(0.0, 0.0, STEP["ppm"], 0.0)
            phase_left, _, carrier_left = run(kp_shift, ki_shift, carrier, 24)
            _, slope_left, _ = run(kp_shift, ki_shift, timing, 24)
            to_rad = 2 * math.pi
            cells = [phase_left[n] * to_rad for n in REPORT_STEPS]
            cells += [slope_left[n] * EDGE * to_rad for n in REPORT_STEPS]
            cells += [carrier_left[n] for n in REPORT_STEPS]
            print(f"{kp_shift:>2d} {ki_shift:>2d} " + " ".join(f"{c:+9.5f}" for c in cells) +
                  f" {noise_gain(kp_shift, ki_shift):6.2f}")


def main():
    if len(sys.argv) == 3:
        kp_shift, ki_shift = int(sys.argv[1]), int(sys.argv[2])
    else:
        kp_shift, ki_shift = DEFAULT
    grid()
    report()
    print()
    sys.exit(0 if check(kp_shift, ki_shift) else 1)


if __name__ == "__main__":
    main()
