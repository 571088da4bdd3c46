#!/usr/bin/env python3
# =============================================================================
# loop_stability.py : tracking loop with its predictions in flight
# =============================================================================
"""Stability and settling of the tracking loop with its update delays and losses.

usage: loop_stability.py [kp_shift ki_shift]

The loop is simulated symbol by symbol as the design runs it. Symbol m is
measured against the prediction that the estimator applied to it, sent after
symbol m - 2 (zero for symbols 1 and 2), and through the NCO, whose loop
frequency from the update after symbol m - 3 has turned window m by its mean
phase A(m). The innovation adds both back and compares with the state at
m - mb symbols from its base, the state moves by the alpha-beta step, and the
loop sends the prediction for m + 2 and the frequency -omega / 1280 for window
m + 3. A lost symbol leaves the state alone and sends the prediction for its
own m + 2 and the current frequency. Phase is in turns, slope in turns per
subcarrier, and both wrap as the measured angles do.

The rates move only on a symbol measured right after its base. The older
rule, which moved them on every measured symbol, is kept for comparison.

The plant is a carrier offset residual (subcarrier spacings) and a sampling
offset (ppm), each with a drift per symbol. Every pair of the 4-bit gain
fields is run against a step and a drift, without losses and with a run of 8
lost symbols. Periodic loss patterns are judged by the spectral radius of
the error map over one period, and the simulation is checked against that
map. The script fails (exit status 1) when the pair given, by default the
register reset values, is unstable or does not settle, diverges under one of
the loss patterns, or when a pair that settles without losses does not
settle after the run of 8 lost symbols. It also prints the residual phase
after 6 and 24 symbols for KP_SHIFT 0 to 3 and KI_SHIFT 0 to 6, and the
pairs that diverge under repeated runs of lost symbols, which it does not
fail on.
"""

import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import registers  # noqa: E402

FFT = 1024
SYMBOL = 1280
WINDOW_MEAN = 511.5
EDGE = 440
PAIR_SPAN = 16
DEFAULT = (registers.FIELDS["RX_TUNE"]["KP_SHIFT"][2], registers.FIELDS["RX_TUNE"]["KI_SHIFT"][2])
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

# -----------------------------------------------------------------------------
# Loss patterns
# -----------------------------------------------------------------------------
# One period each, 1 for a measured symbol, starting with data symbol 1
PATTERNS = (
    ("1 in 2 measured", (1, 0)),
    ("2 in 3 measured", (1, 1, 0)),
    ("1 in 3 measured", (1, 0, 0)),
    ("1 in 13 measured", (1,) + (0,) * 12),
)
LOST_RUN = frozenset(range(3, 11))
AFTER_RUN = (13, 14)
RUN_SETTLE_SYMBOLS = 2 * SETTLE_SYMBOLS
PATTERN_SYMBOL = 23
MAP_CHECK_SYMBOLS = 120
MAP_TOL = 1e-9
RADIUS_TOL = 1e-9
BURST_MEASURED = range(1, 17)
BURST_LOST = range(1, 33)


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


def pattern_lost(pattern, symbols):
    return frozenset(m for m in range(1, symbols + 1) if not pattern[(m - 1) % len(pattern)])


# -----------------------------------------------------------------------------
# Loop simulation
# -----------------------------------------------------------------------------
class Trace:
    """Per symbol: phase and slope left after the prediction, carrier offset
    left after the NCO (spacings), and the phase innovation (NaN when lost)."""

    def __init__(self, symbols):
        self.phase = np.zeros(symbols + 1)
        self.slope = np.zeros(symbols + 1)
        self.carrier = np.zeros(symbols + 1)
        self.innovation = np.full(symbols + 1, np.nan)
        self.measured = np.zeros(symbols + 1, dtype=bool)


def run(kp_shift, ki_shift, plant, symbols, noise=0.0, rng=None, lost=frozenset(), hold=True):
    kp = 2.0 ** -kp_shift
    ki = 2.0 ** -ki_shift
    psi = omega = sl = rate = 0.0
    base = 0
    freq = [0.0] * (symbols + 4)
    window = [0.0] * (symbols + 4)
    sent_phase = [0.0] * (symbols + 3)
    sent_slope = [0.0] * (symbols + 3)
    trace = Trace(symbols)
    noisy = noise > 0.0

    for m in range(1, symbols + 1):
        # phase of the loop frequency at the mean of samples 0 to 1023
        n = m + 2
        window[n] = window[n - 1] + SYMBOL * freq[n - 1] + WINDOW_MEAN * (freq[n] - freq[n - 1])
        thp = sent_phase[m]
        sgp = sent_slope[m]
        theta = wrap(plant.phase(m) + window[m] - thp)
        alpha = wrap(plant.slope(m) - sgp, 1.0 / PAIR_SPAN)
        trace.phase[m] = theta
        trace.slope[m] = alpha
        trace.carrier[m] = plant.frequency(m) + FFT * freq[m]
        if noisy:
            theta = wrap(theta + rng.normal(0.0, noise))
            alpha = wrap(alpha + rng.normal(0.0, noise / EDGE), 1.0 / PAIR_SPAN)

        # alpha-beta step from the base
        if m not in lost:
            gap = m - base
            e = wrap(theta + thp - (psi + gap * omega + window[m]))
            ea = alpha + sgp - (sl + gap * rate)
            psi = psi + gap * omega + kp * e
            sl = sl + gap * rate + kp * ea
            if gap == 1 or not hold:
                omega = omega + ki * e
                rate = rate + ki * ea
            base = m
            trace.innovation[m] = e
            trace.measured[m] = True
            freq[m + 3] = -omega / SYMBOL
        else:
            freq[m + 3] = freq[m + 2]
        sent_phase[m + 2] = wrap(psi + (m + 2 - base) * omega + window[m + 2])
        sent_slope[m + 2] = sl + (m + 2 - base) * rate
    return trace


def poles(kp_shift, ki_shift):
    """Roots of z^2 - (2 - Kp - Ki) z + (1 - Kp), the loop without delays."""
    kp = 2.0 ** -kp_shift
    ki = 2.0 ** -ki_shift
    return np.roots([1.0, -(2.0 - kp - ki), 1.0 - kp])


def settle(kp_shift, ki_shift, lost=frozenset(), symbols=SETTLE_SYMBOLS):
    """Symbol from which both residuals of the measured symbols stay within
    tolerance, or None."""
    trace = run(kp_shift, ki_shift, Plant(**STEP), symbols, lost=lost)
    outside = np.flatnonzero(((np.abs(trace.phase) > PHASE_TOL) |
                              (np.abs(trace.slope) * EDGE > PHASE_TOL)) & trace.measured)
    if outside.size and outside[-1] >= symbols - TAIL:
        return None
    return int(outside[-1]) + 1 if outside.size else 1


def drift_lag(kp_shift, ki_shift):
    """Lag and its spread over the last symbols under drift."""
    trace = run(kp_shift, ki_shift, Plant(**DRIFT), SETTLE_SYMBOLS)
    tail = trace.phase[-TAIL:]
    edge = trace.slope[-TAIL:] * EDGE
    spread = max(float(np.ptp(tail)), float(np.ptp(edge)))
    return float(tail[-1]), float(edge[-1]), spread


def noise_gain(kp_shift, ki_shift):
    """rms phase left by the prediction per unit rms of measurement noise."""
    rng = np.random.default_rng(NOISE_SEED)
    plant = Plant(0.0, 0.0, 0.0, 0.0)
    sigma = 1e-3
    trace = run(kp_shift, ki_shift, plant, NOISE_SYMBOLS, sigma, rng)
    return float(np.sqrt(np.mean(trace.phase[100:] ** 2))) / sigma


# -----------------------------------------------------------------------------
# Error map over a period of losses
# -----------------------------------------------------------------------------
# With phase error p at the base and rate error r, a symbol measured g symbols
# on sees e = p + g r and leaves p' = (1 - Kp) e and r' = r - Ki e, where Ki
# is 0 when the rate is held. Delays and predictions do not enter.
def gap_map(kp, ki, gap, hold):
    k = ki if (gap == 1 or not hold) else np.zeros_like(ki)
    step = np.empty(kp.shape + (2, 2))
    step[..., 0, 0] = 1.0 - kp
    step[..., 0, 1] = gap * (1.0 - kp)
    step[..., 1, 0] = -k
    step[..., 1, 1] = 1.0 - gap * k
    return step


def period_radius(pattern, hold):
    """Spectral radius of the error map over one period, for every pair."""
    kp_grid, ki_grid = np.meshgrid([2.0 ** -s for s in SHIFTS], [2.0 ** -s for s in SHIFTS],
                                   indexing="ij")
    measured = [i for i, kept in enumerate(pattern) if kept]
    period = np.broadcast_to(np.eye(2), kp_grid.shape + (2, 2)).copy()
    for j, i in enumerate(measured):
        gap = i - measured[j - 1] if j else i + len(pattern) - measured[-1]
        period = gap_map(kp_grid, ki_grid, gap, hold) @ period
    return np.max(np.abs(np.linalg.eigvals(period)), axis=-1)


def map_error(kp_shift, ki_shift, lost):
    """Largest difference between the simulated innovations and the error map,
    from the state at zero, while the phase error stays below a quarter turn."""
    plant = Plant(STEP["eps"], 0.0, 0.0, 0.0)
    trace = run(kp_shift, ki_shift, plant, MAP_CHECK_SYMBOLS, lost=lost)
    kp = 2.0 ** -kp_shift
    ki = 2.0 ** -ki_shift
    phase_error = 0.0
    rate_error = plant.phase(1)
    base = 0
    worst = 0.0
    for m in range(1, MAP_CHECK_SYMBOLS + 1):
        if m in lost:
            continue
        gap = m - base
        e = phase_error + gap * rate_error
        if abs(e) > 0.25:
            break
        worst = max(worst, abs(e - trace.innovation[m]))
        phase_error = (1.0 - kp) * e
        rate_error = rate_error - (ki if gap == 1 else 0.0) * e
        base = m
    return worst


# -----------------------------------------------------------------------------
# Checks and tables
# -----------------------------------------------------------------------------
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
    """Settling of every pair without losses and after the run of lost symbols.
    Returns the pairs that settle without losses but not after the run."""
    first, last = min(LOST_RUN), max(LOST_RUN)
    print(f"Symbol from which the residuals stay within {PHASE_TOL} turns, step of "
          f"{STEP['eps']} spacings and {STEP['ppm']:.0f} ppm ('*' unstable), without losses "
          f"('-' not within {SETTLE_SYMBOLS - TAIL}) and with symbols {first} to {last} lost "
          f"('-' not within {RUN_SETTLE_SYMBOLS - TAIL}, because the early run leaves a "
          "larger error)")
    print("KP\\KI " + "".join(f"{ki:>10d}" for ki in SHIFTS))
    unstable = []
    failed = []
    for kp_shift in SHIFTS:
        cells = []
        for ki_shift in SHIFTS:
            radius = float(np.max(np.abs(poles(kp_shift, ki_shift))))
            if radius >= 1.0:
                unstable.append((kp_shift, ki_shift))
                cells.append("*")
                continue
            settled = settle(kp_shift, ki_shift)
            after_run = settle(kp_shift, ki_shift, LOST_RUN, RUN_SETTLE_SYMBOLS)
            if settled and not after_run:
                failed.append((kp_shift, ki_shift))
            cells.append(f"{settled if settled else '-'}/{after_run if after_run else '-'}")
        print(f"{kp_shift:>5d} " + "".join(f"{c:>10s}" for c in cells))
    print(f"pairs with a pole on or outside the unit circle: {len(unstable)}")
    print(f"pairs that settle without losses but not after the run: {len(failed)} {failed}")
    return failed


def losses(given):
    """Periodic losses for every pair under both rules. Returns False when the
    pair given diverges under a pattern or the simulation leaves the map."""
    ok = True
    print()
    print("Spectral radius of the error map over one period of losses: pairs above 1 "
          "(diverge) and at 1 (rate never updated, phase lag held), with the rate held "
          "after a gap and with the rate gain multiplied by the gap")
    print(f"{'pattern':<18s} {'held >1':>8s} {'held =1':>8s} {'scaled >1':>10s} "
          f"{'given held':>11s} {'map error':>10s}")
    for name, pattern in PATTERNS:
        held = period_radius(pattern, True)
        scaled = period_radius(pattern, False)
        lost = pattern_lost(pattern, MAP_CHECK_SYMBOLS)
        worst = max(map_error(kp_shift, ki_shift, lost) for kp_shift in SHIFTS
                    for ki_shift in SHIFTS)
        given_radius = float(held[given])
        print(f"{name:<18s} {int(np.sum(held > 1 + RADIUS_TOL)):>8d} "
              f"{int(np.sum(np.abs(held - 1) <= RADIUS_TOL)):>8d} "
              f"{int(np.sum(scaled > 1 + RADIUS_TOL)):>10d} {given_radius:>11.4f} "
              f"{worst:>10.1e}")
        if given_radius > 1 + RADIUS_TOL or worst > MAP_TOL:
            ok = False

    # repeated runs of lost symbols, reported only
    print()
    print(f"Repeated runs: k measured then g lost, k = {BURST_MEASURED.start} to "
          f"{BURST_MEASURED.stop - 1}, g = {BURST_LOST.start} to {BURST_LOST.stop - 1}")
    worst_held = np.zeros((len(SHIFTS), len(SHIFTS)))
    worst_case = {}
    shortest = {}
    diverged_scaled = np.zeros((len(SHIFTS), len(SHIFTS)), dtype=bool)
    for k in BURST_MEASURED:
        for g in BURST_LOST:
            pattern = (1,) * k + (0,) * g
            held = period_radius(pattern, True)
            diverged_scaled |= period_radius(pattern, False) > 1 + RADIUS_TOL
            for pair in zip(*np.nonzero(held > worst_held)):
                worst_case[(int(pair[0]), int(pair[1]))] = (k, g)
            for pair in zip(*np.nonzero(held > 1 + RADIUS_TOL)):
                pair = (int(pair[0]), int(pair[1]))
                if pair not in shortest or g < shortest[pair][1]:
                    shortest[pair] = (k, g, float(held[pair]))
            worst_held = np.maximum(worst_held, held)
    diverged = worst_held > 1 + RADIUS_TOL
    print(f"pairs that diverge for some k and g: {int(np.sum(diverged))} with the rate held, "
          f"{int(np.sum(diverged_scaled))} with the gain multiplied")
    for kp_shift in SHIFTS:
        safe = [ki for ki in SHIFTS if not diverged[kp_shift, ki]]
        print(f"  KP_SHIFT {kp_shift:>2d}: bounded for KI_SHIFT "
              f"{', '.join(str(ki) for ki in safe) if safe else 'none'}")
    for pair in ((1, 2), given):
        k, g = worst_case.get(pair, (0, 0))
        line = (f"  KP_SHIFT {pair[0]} KI_SHIFT {pair[1]}: largest radius "
                f"{worst_held[pair]:.4f} ({k} measured, {g} lost)")
        if pair in shortest:
            k, g, radius = shortest[pair]
            line += f", shortest run that diverges {g} lost ({k} measured, radius {radius:.4f})"
        print(line)
    return ok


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
            phase_trace = run(kp_shift, ki_shift, carrier, 24)
            slope_trace = run(kp_shift, ki_shift, timing, 24)
            to_rad = 2 * math.pi
            cells = [phase_trace.phase[n] * to_rad for n in REPORT_STEPS]
            cells += [slope_trace.slope[n] * EDGE * to_rad for n in REPORT_STEPS]
            cells += [phase_trace.carrier[n] for n in REPORT_STEPS]
            print(f"{kp_shift:>2d} {ki_shift:>2d} " + " ".join(f"{c:+9.5f}" for c in cells) +
                  f" {noise_gain(kp_shift, ki_shift):6.2f}")

    first, last = min(LOST_RUN), max(LOST_RUN)
    print()
    print(f"Common phase left with losses (rad), {STEP['eps']}-spacing residual: on symbols "
          f"{AFTER_RUN[0]} and {AFTER_RUN[1]} after symbols {first} to {last} lost, with the "
          f"rate held and with the gain multiplied, and on symbol {PATTERN_SYMBOL} with "
          f"{PATTERNS[0][0]} and {PATTERNS[1][0]} (rate held)")
    print("KP KI  held@13  held@14   mult@13  mult@14  1in2@23  2in3@23")
    carrier = Plant(STEP["eps"], 0.0, 0.0, 0.0)
    for kp_shift in REPORT_KP:
        for ki_shift in REPORT_KI:
            held = run(kp_shift, ki_shift, carrier, 24, lost=LOST_RUN)
            scaled = run(kp_shift, ki_shift, carrier, 24, lost=LOST_RUN, hold=False)
            cells = [held.phase[n] for n in AFTER_RUN] + [scaled.phase[n] for n in AFTER_RUN]
            for _, pattern in PATTERNS[:2]:
                trace = run(kp_shift, ki_shift, carrier, 24, lost=pattern_lost(pattern, 24))
                cells.append(trace.phase[PATTERN_SYMBOL])
            print(f"{kp_shift:>2d} {ki_shift:>2d} " +
                  " ".join(f"{c * 2 * math.pi:+8.4f}" for c in cells))


def main():
    if len(sys.argv) == 3:
        kp_shift, ki_shift = int(sys.argv[1]), int(sys.argv[2])
    else:
        kp_shift, ki_shift = DEFAULT
    failed = grid()
    with_losses = losses((kp_shift, ki_shift))
    report()
    print()
    ok = check(kp_shift, ki_shift)
    print(f"periodic losses: {'bounded' if with_losses else 'FAILED'}, run of lost symbols: "
          f"{'settles' if not failed else 'DOES NOT SETTLE'}")
    sys.exit(0 if ok and with_losses and not failed else 1)


if __name__ == "__main__":
    main()
