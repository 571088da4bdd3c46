#!/usr/bin/env python3
# =============================================================================
# test_bt_backend.py : self-test of the bit-true back-end model
# =============================================================================

import math
import os
import sys
import tempfile

import numpy as np

import bittrue as bt
import bt_backend as bb
import bt_backend_check as bc
import numerology as nm
import records as rc

BACKOFF = 8
TUNE = {"BACKOFF": BACKOFF, "KP_SHIFT": 2, "KI_SHIFT": 5, "LLR_SCALE": 64, "RUN_LEAK": 2,
        "PRED_WEIGHT": 8}


class Results:
    def __init__(self):
        self.failed = 0
        self.passed = 0

    def check(self, name, ok, detail=""):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
        print(f"{'PASS' if ok else 'FAIL'} backend {name}{': ' + str(detail) if detail else ''}")


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def channel(f, gain):
    """Flat channel seen through the early window of BACKOFF samples."""
    return gain * np.exp(-2j * np.pi * f * BACKOFF / nm.N)


def spectrum_of(values_by_freq, eps_int=0, m=0, gains=(1500 - 700j,) * 4, turns=None):
    """Integer FFT output of one symbol: bin (f + eps_int) holds H X j^(eps_int m),
    turned by turns(f) turns when given."""
    re = np.zeros((nm.NUM_ANT, nm.N), dtype=np.int64)
    im = np.zeros((nm.NUM_ANT, nm.N), dtype=np.int64)
    for f, x in values_by_freq.items():
        b = (f + eps_int) % nm.N
        phasor = 1.0 if turns is None else np.exp(2j * np.pi * turns(f))
        for a, gain in enumerate(gains):
            y = channel(f, gain) * x * (1j ** (eps_int * m)) * phasor
            re[a, b] = int(round(y.real))
            im[a, b] = int(round(y.imag))
    return re, im


def training_values():
    return {int(f): nm.TRAIN_X[int(f) % nm.N] for f in nm.TRAIN_FREQS}


def data_values(bits, bits_per_sc):
    values = {}
    pam = nm.map_bits(bits, bits_per_sc) * nm.qam_scale(bits_per_sc)
    for row, f in enumerate(nm.DATA_FREQS):
        values[int(f)] = pam[row]
    for f, j in nm.PILOT_OF_FREQ.items():
        values[f] = float(nm.PILOT_SIGNS[j])
    return values


# -----------------------------------------------------------------------------
# Least squares and smoothing
# -----------------------------------------------------------------------------
def test_least_squares(r):
    # f = 72: no turn, c = -1 (first PN bit is 1), scale 4
    r.check("2H at f = 72", bb.twice_estimate(100, -50, 72) == (-400, 200),
            bb.twice_estimate(100, -50, 72))
    # f = -440: bin 584, no turn, c = -1, scale 1
    r.check("2H at f = -440", bb.twice_estimate(30, 7, -440) == (-30, -7),
            bb.twice_estimate(30, 7, -440))
    # f = 73: three eighths, c = -1; 2H = 4000 exp(j 3 pi / 4) / -1 = (2828, -2828)
    r.check("2H at f = 73", bb.twice_estimate(1000, 0, 73) == (2828, -2828),
            bb.twice_estimate(1000, 0, 73))

    # An impulse at f = 200 (no turn) smooths to 2H / 4 and 2H / 8 either side
    sign = int(nm.TRAIN_SIGNS[200 - nm.TRAIN_LOW])
    re = np.zeros((nm.NUM_ANT, nm.N), dtype=np.int64)
    im = np.zeros((nm.NUM_ANT, nm.N), dtype=np.int64)
    re[:, 200] = 800
    re[:, 440] = 100
    store, _ = bb.train((re, im), 0, 0xF)
    seen = [store[f][0][0][0] for f in (199, 200, 201, 202)]
    r.check("smoothing of an impulse", seen == [400 * sign, 800 * sign, 400 * sign, 0], seen)
    end_sign = int(nm.TRAIN_SIGNS[440 - nm.TRAIN_LOW])
    seen = [store[f][0][0][0] for f in (439, 440)]
    r.check("unsmoothed run end", seen == [50 * end_sign, 200 * end_sign], seen)

    # Flat channel: every stored value within one LSB of H
    store, csi_ref = bb.train(spectrum_of(training_values()), 0, 0xF)
    worst = 0
    for f in nm.TRAIN_FREQS:
        expected = channel(int(f), 1500 - 700j)
        for a in range(nm.NUM_ANT):
            h = store[int(f)][0][a]
            worst = max(worst, abs(h[0] - expected.real), abs(h[1] - expected.imag))
    # The spectrum's rounding is doubled on the run at amplitude 1/2.
    r.check("flat channel estimate", worst <= 3, f"worst {worst:.2f} LSB")
    csi_ok = all(csi == sum(h[0] ** 2 + h[1] ** 2 for h in hs) >> 2
                 for hs, csi in store.values())
    r.check("csi of stored bins", csi_ok)
    mean = sum(csi for _, csi in store.values()) / 738
    r.check("csi_ref", abs(csi_ref - mean) <= 1e-5 * mean + 1, f"{csi_ref} against {mean:.1f}")

    masked, _ = bb.train(spectrum_of(training_values()), 0, 0x5)
    hs, csi = masked[100]
    r.check("antenna mask", hs[1] == (0, 0) and hs[3] == (0, 0) and
            csi == (hs[0][0] ** 2 + hs[0][1] ** 2 + hs[2][0] ** 2 + hs[2][1] ** 2) >> 2)


# -----------------------------------------------------------------------------
# Rotator and interpolation
# -----------------------------------------------------------------------------
def test_rotation(r):
    r.check("rotate by zero", bb.rotate(1000, 0, 0) == (1000, 0), bb.rotate(1000, 0, 0))
    r.check("rotate by a quarter", bb.rotate(1000, 0, 16384) == (0, 1000),
            bb.rotate(1000, 0, 16384))
    r.check("rotate by an eighth", bb.rotate(1000, 0, 8192) == (707, 707),
            bb.rotate(1000, 0, 8192))
    r.check("quarter turns negate with saturation",
            [bb.turn_sample(-32768, 5, 2), bb.turn_sample(3, -32768, 1),
             bb.turn_sample(-32768, -32768, 3)] == [(32767, -5), (32767, 3), (-32768, 32767)],
            [bb.turn_sample(-32768, 5, 2), bb.turn_sample(3, -32768, 1)])
    r.check("rotate by a half", bb.rotate(300, -200, 32768) == (-300, 200),
            bb.rotate(300, -200, 32768))
    # 440 x 96 = 42240 in 2^-20 turns is 2640 in 2^-16 turns
    r.check("slope angle", bb.angle_of(440, 96) == 2640 and bb.angle_of(-1, 1) == 0 and
            bb.angle_of(-8, 1) == 0 and bb.angle_of(-9, 1) == 65535,
            [bb.angle_of(440, 96), bb.angle_of(-8, 1), bb.angle_of(-9, 1)])
    worst = 0
    rng = np.random.default_rng(3)
    for _ in range(500):
        angle = int(rng.integers(0, 1 << 16))
        x = complex(*rng.integers(-20000, 20000, 2))
        seen = complex(*bb.rotate(int(x.real), int(x.imag), angle))
        exact = x * np.exp(2j * np.pi * ((angle + 32) // 64) / 1024)
        worst = max(worst, abs(seen - exact))
    r.check("rotator against the 10-bit angle", worst <= 1.5, f"worst {worst:.2f} LSB")
    taps = [sum(bb.INNER_TAPS[f][1]) for f in bb.INNER_FREQS]
    r.check("interpolator taps", all(15000 < t < 17500 for t in taps) and
            bb.INNER_TAPS[1][0] == 5, (min(taps), max(taps)))


def test_symbol(r):
    eps_int = 2
    m = 1
    training = spectrum_of(training_values(), eps_int, 0)
    store, csi_ref = bb.train(training, eps_int, 0xF)
    rng = np.random.default_rng(5)
    bits = rng.integers(0, 2, (nm.NUM_DATA, 2))
    spectrum = spectrum_of(data_values(bits, 2), eps_int, m)
    requests = bb.symbol_requests(spectrum, m, eps_int, 0xF, store, csi_ref, bb.NO_PREDICTION,
                                  BACKOFF, 0, 8)
    r.check("every used subcarrier", sorted(requests) == sorted(int(f) for f in nm.USED_FREQS))
    y_ok = all(requests[f][0][a] == (-int(spectrum[0][a, (f + 2) % 1024]),
                                     -int(spectrum[1][a, (f + 2) % 1024]))
               for f in (100, -300, 5) for a in range(4))
    r.check("quarter-turn j^(-eps_int m) of y", y_ok)
    r.check("outer estimate unturned without prediction and running phase",
            all(requests[f][1] == store[f][0] and requests[f][2] == store[f][1]
                for f in (72, 300, -72, -440)))
    error = 0.0
    power = 0.0
    for f in bb.INNER_FREQS:
        expected = channel(f, 1500 - 700j)
        for h in requests[f][1]:
            error += abs(complex(*h) - expected) ** 2
            power += abs(expected) ** 2
    error_db = 10 * math.log10(error / power)
    r.check("inner region on a flat channel", error_db < -30, f"{error_db:.1f} dB")

    # A predicted slope sgp and phase thp turn the outer estimate by exp(j 2 pi (sgp f + thp))
    turned = bb.symbol_requests(spectrum, m, eps_int, 0xF, store, csi_ref, (3000, 1000, 0),
                                BACKOFF, 0, 8)
    h0 = complex(*store[400][0][0])
    h1 = complex(*turned[400][1][0])
    angle = np.angle(h1 / h0) / (2 * np.pi)
    expected = 400 * 1000 / 2 ** 20 + 3000 / 2 ** 16
    r.check("prediction rotation", abs(angle - expected) < 2e-3, f"{angle:.5f} turns")


# -----------------------------------------------------------------------------
# Reciprocal, equalizer and weight
# -----------------------------------------------------------------------------
def exact_value(z, csi, mcs, pilot):
    mantissa, exponent = bb.PAM_SCALES[None if pilot else mcs]
    value = z * mantissa / 2.0 ** exponent * 256 / (4 * csi)
    return min(max(value, -32768), 32767)


def test_equalizer(r):
    r.check("seed of interval 0", bb.recip_seed(0) == 4088 and bb.recip_seed(255) == 2050,
            [bb.recip_seed(0), bb.recip_seed(255)])
    r.check("reciprocal of zero", bb.reciprocal(0) is None)
    rng = np.random.default_rng(7)
    inputs = [1 << p for p in range(32)] + [int(v) for v in rng.integers(1, 1 << 32, 20000)]
    worst = 0.0
    in_range = True
    for x in inputs:
        value, p = bb.reciprocal(x)
        in_range &= (1 << 17) <= value < (1 << 18)
        worst = max(worst, abs(value * 2.0 ** -(18 + p) * x - 1))
    r.check("reciprocal error", worst <= 2 ** -17.6 + 2 ** -18 and in_range, f"{worst:.2e}")

    h = [(1000, 0)] * 4
    value, weight = bb.equalize([(1000, 0)] * 4, h, 10 ** 6, 10 ** 6, 0xF, 0, True)
    r.check("pilot of a flat channel", value == (256, 0) and weight == 16, (value, weight))
    pilot, _ = bb.equalize([(1000, 0)] * 4, h, 10 ** 6, 2 * 10 ** 6, 0xF, 0, True)
    data, _ = bb.equalize([(707, -707)] * 4, h, 10 ** 6, 2 * 10 ** 6, 0xF, 0, False)
    r.check("pilot over CSI_ref, data over its own CSI", pilot == (128, 0) and
            data == (256, -256), (pilot, data))
    value, _ = bb.equalize([(707, -707)] * 4, h, 10 ** 6, 10 ** 6, 0xF, 0, False)
    r.check("QPSK value in PAM units", value == (256, -256), value)
    value, _ = bb.equalize([(707, -707)] * 4, h, 0, 10 ** 6, 0xF, 0, False)
    r.check("zero csi gives zero", value == (0, 0))
    r.check("weights", [bb.equalize([(0, 0)] * 4, h, csi, ref, 0xF, 0, False)[1]
                        for csi, ref in ((15, 10), (0, 0), (200, 10), (0, 5), (7, 112))]
            == [24, 255, 255, 0, 1])

    worst = 0.0
    for mcs in (0, 1, 2, 3, None):
        for _ in range(3000):
            csi = int(rng.integers(1, 1 << int(rng.integers(2, 32))))
            z = [int(v) for v in rng.integers(-(1 << 34), 1 << 34, 2)]
            z = [v >> int(rng.integers(0, 30)) for v in z]
            mantissa, exponent = bb.PAM_SCALES[mcs]
            inverse = bb.reciprocal(csi)
            for part in z:
                seen = bb.scale_value(part, inverse[0], inverse[1], mantissa, exponent)
                exact = exact_value(part, csi, mcs, mcs is None)
                worst = max(worst, abs(seen - exact) - 3.6e-5 * abs(exact))
    r.check("value against z K 256 / (4 csi)", worst <= 0.75, f"worst {worst:.3f} LSB")


# -----------------------------------------------------------------------------
# Walk, pilot observation and running phase
# -----------------------------------------------------------------------------
GAINS = (6000 - 3000j, -2500 + 5200j, 4000 + 4000j, 5500 + 1000j)
PHASE_EPS_INT = 5


def wrapped(value):
    return (value + 32768) % 65536 - 32768


def phase_setup():
    training = spectrum_of(training_values(), PHASE_EPS_INT, 0, GAINS)
    store, csi_ref = bb.train(training, PHASE_EPS_INT, 0xF)
    bits = np.random.default_rng(13).integers(0, 2, (nm.NUM_DATA, 2))
    return store, csi_ref, data_values(bits, 2)


def outer_error_db(requests, values):
    """Error of the outer data bins after combining, against the sent values."""
    error = 0.0
    power = 0.0
    for f in bb.OUTER_FREQS:
        if f in nm.PILOT_OF_FREQ:
            continue
        y, h, csi = requests[f]
        z = complex(*bb.combine(y, h, 0xF)) / (4 * csi)
        error += abs(z - values[f]) ** 2
        power += abs(values[f]) ** 2
    return 10 * math.log10(error / power)


def inner_error_db(requests, turns):
    error = 0.0
    power = 0.0
    for f in bb.INNER_FREQS:
        for a, gain in enumerate(GAINS):
            expected = channel(f, gain) * np.exp(2j * np.pi * turns(f))
            error += abs(complex(*requests[f][1][a]) - expected) ** 2
            power += abs(expected) ** 2
    return 10 * math.log10(error / power)


def test_walk_and_observation(r):
    good = True
    for eps_int in (0, 511, -512, -72, -66, 3, 200):
        walk = bb.walk_order(eps_int)
        outer = [f for f in walk if f not in nm.PILOT_OF_FREQ]
        llr = [int(f) for f in nm.llr_order(eps_int)[:len(outer)]]
        pilots = [f for f in walk if f in nm.PILOT_OF_FREQ]
        good &= outer == llr and len(pilots) == 46 and walk[0] == nm.start_subcarrier(eps_int)
        good &= walk[-1] == walk[0] - 1 and walk[-1] in nm.PILOT_OF_FREQ
    r.check("walk is the LLR order with the 46 outer pilots", good)

    # csi_ref 35,342,902 has 26 bits, so E = 13 and csi_ref >> E = 4314
    r.check("reference shift", [bb.reference_shift(v) for v in (0, 4095, 8191, 8192, 35342902)]
            == [0, 0, 0, 1, 13])
    h = [(3000, -1000)] * 4
    csi_ref = bb.csi_of(h, 0xF)
    positive = bb.pilot_observation(h, h, 0xF, 1, csi_ref)
    negative = bb.pilot_observation(h, h, 0xF, -1, csi_ref)
    size = abs(complex(*positive))
    r.check("reference pilot in [2^14, 2^15)", 2 ** 14 <= size < 2 ** 15 and positive[1] == 0
            and negative == ((-4 * 10 ** 7) >> 11, 0), (positive, negative))
    y = [(1000, 0), (0, 1000), (-1000, 0), (0, -1000)]
    turned = [(0, 1000), (-1000, 0), (0, -1000), (1000, 0)]
    seen = bb.pilot_observation(turned, y, 0x3, 1, 1)
    r.check("observation sums conj(h) y over the mask", seen == (0, 2000000), seen)
    big = [(32767, 32767)] * 4
    seen = [bb.pilot_observation(big, [(32767, 0)] * 4, 0xF, sign, 1) for sign in (1, -1)]
    r.check("observation saturates at 24 bits",
            seen == [(2 ** 23 - 1, 2 ** 23 - 1), (-(2 ** 23), -(2 ** 23))], seen)
    r.check("prediction weight",
            [bb.prediction_weight(8, 35342902, 1), bb.prediction_weight(8, 35342902, 0),
             bb.prediction_weight(15, 4095, 1)] == [17257, 0, 30712])

    # Leaky sum by hand at RUN_LEAK 1: S = (1000, 0), then (1000 - 500, 0 + 1000), then
    # (500 - 250 - 3, 1000 - 500) with the truncating shift; atan2(1000, 500) is 11548
    walk = [81, 82, 97, 98, 113]
    observations = {81: (1000, 0), 97: (0, 1000), 113: (-3, 0)}
    seen = bb.running_phases(walk, observations, 1, 0)
    expected = {81: 0, 97: 11548, 113: bb.vector_angle(247, 500)}
    r.check("leaky sum by hand", seen == expected and
            abs(expected[113] - math.atan2(500, 247) / (2 * math.pi) * 65536) <= 1, seen)
    r.check("data take the next pilot", bb.data_phases(walk, seen, 2) == {82: 11548, 98: seen[113]}
            and bb.data_phases([80] + walk, seen, 1)[80] == 0)
    seen = bb.running_phases([81, 97], {81: (0, 0), 97: (-3, 0)}, 1, 0)
    r.check("zero vector gives c = 0", seen[81] == 0 and abs(wrapped(seen[97] - 32768)) <= 1,
            seen)
    seen = bb.running_phases([81, 97], {81: (0, 0), 97: (0, 0)}, 2, 4314)
    r.check("prediction weight alone gives c = 0", seen == {81: 0, 97: 0}, seen)
    big = {f: (2 ** 23 - 1, -(2 ** 23)) for f in bb.OUTER_PILOTS}
    seen = bb.running_phases(bb.OUTER_PILOTS, big, 3, 0)
    r.check("running sum saturates at 24 bits", set(seen.values()) == {-8192}, set(seen.values()))


def run_of(f, start):
    """Run of an outer subcarrier from the three stretches of the walk from S."""
    if start > 0:
        return 0 if f >= start else 1 if f < 0 else 2
    return 0 if start <= f < 0 else 1 if f > 0 else 2


def test_runs(r):
    good = True
    for eps_int in range(-512, 512):
        start = nm.start_subcarrier(eps_int)
        runs = bb.walk_runs(bb.walk_order(eps_int))
        good &= all(run == run_of(f, start) for f, run in runs.items())
    r.check("three runs of the walk for every eps_int", good)

    # Band wrap by hand at RUN_LEAK 1: -432 restarts from (0, 1000), then
    # (0 - 0 - 3000, 1000 - 500) at -416; the data either side take their own run
    walk = [433, 434, 440, -440, -433, -432, -431, -416]
    observations = {433: (1000, 0), -432: (0, 1000), -416: (-3000, 0)}
    seen = bb.running_phases(walk, observations, 1, 0)
    expected = {433: 0, -432: 16384, -416: bb.vector_angle(-3000, 500)}
    r.check("sum restarts after the band wrap", seen == expected, seen)
    data = bb.data_phases(walk, seen, 2)
    r.check("data at the band wrap stay in their run",
            data == {434: 0, 440: 0, -440: 16384, -433: 16384, -431: expected[-416]}, data)

    # Inner gap by hand, with a weight of 1000 added to every sum: +81 restarts from
    # (-2000, 0), then (-2000 + 1000, 0 + 1000) at +97
    walk = [-96, -80, -79, -72, 72, 80, 81, 82, 97]
    observations = {-96: (0, 1000), -80: (0, 1000), 81: (-2000, 0), 97: (0, 1000)}
    seen = bb.running_phases(walk, observations, 1, 1000)
    expected = {-96: 8192, -80: bb.vector_angle(1000, 1500), 81: -32768, 97: 16384}
    r.check("sum restarts after the inner gap", seen == expected, seen)
    data = bb.data_phases(walk, seen, 2)
    r.check("data at the inner gap stay in their run",
            data == {-79: expected[-80], -72: expected[-80], 72: -32768, 80: -32768, 82: 16384},
            data)

    # Both jumps on the whole walk, every pilot with its own phase
    def taken(eps_int, m):
        walk = bb.walk_order(eps_int)
        pilots = [f for f in walk if f in nm.PILOT_OF_FREQ]
        phases = {f: 100 * (k + 1) for k, f in enumerate(pilots)}
        data = bb.data_phases(walk, phases, m)
        source = {v: f for f, v in phases.items()}
        return {f: source.get(c) for f, c in data.items()}

    def uses(seen, low, high, pilot):
        return all(seen[f] == pilot for f in range(low, high + 1))

    seen = taken(0, 2)
    r.check("S = +82: examples at both jumps",
            uses(seen, 434, 440, 433) and uses(seen, -440, -433, -432) and
            uses(seen, -79, -72, -80) and uses(seen, 72, 80, 81) and uses(seen, 82, 96, 97) and
            uses(seen, 98, 112, 113) and uses(seen, -431, -417, -416))
    seen = taken(0, 1)
    r.check("S = +82: symbol 1 before q_1", uses(seen, 82, 96, None) and
            uses(seen, 434, 440, 433) and uses(seen, 72, 80, 81))
    seen = taken(432, 2)
    r.check("S = -431: examples at both jumps",
            uses(seen, -431, -417, -416) and uses(seen, -79, -72, -80) and
            uses(seen, 72, 80, 81) and uses(seen, 434, 440, 433) and
            uses(seen, -440, -433, -432))

    # Every subcarrier against the next pilot of its run, else the one before
    def rule(eps_int, m):
        start = nm.start_subcarrier(eps_int)
        walk = bb.walk_order(eps_int)
        pilots = [i for i, f in enumerate(walk) if f in nm.PILOT_OF_FREQ]
        out = {}
        for i, f in enumerate(walk):
            if f in nm.PILOT_OF_FREQ:
                continue
            own = [k for k in pilots if run_of(walk[k], start) == run_of(f, start)]
            after = [k for k in own if k > i]
            before = [k for k in own if k < i]
            if m == 1 and i < pilots[0]:
                out[f] = None
            else:
                out[f] = walk[after[0]] if after else walk[before[-1]] if before else None
        return out

    offsets = list(range(-512, 512, 7)) + [-425, 88, 432, 0]
    good = all(taken(eps_int, m) == rule(eps_int, m) for eps_int in offsets for m in (1, 2))
    r.check("every data subcarrier takes a pilot of its own run", good)

    # A first run without a pilot takes the empty sum in every symbol
    seen = taken(-425, 3)
    r.check("S = +434: first run has no pilot", uses(seen, 434, 440, None) and
            uses(seen, -440, -433, -432) and uses(seen, 72, 80, 81))
    seen = taken(88, 3)
    r.check("S = -79: first run has no pilot", uses(seen, -79, -72, None) and
            uses(seen, 72, 80, 81) and uses(seen, -440, -433, -432))

    # First pilot of each run on the whole walk sees its own observation and W
    walk = bb.walk_order(0)
    rng = np.random.default_rng(19)
    observations = {f: tuple(int(v) for v in rng.integers(-20000, 20000, 2))
                    for f in bb.OUTER_PILOTS}
    seen = bb.running_phases(walk, observations, 2, 17257)
    alone = {f: bb.vector_angle(*bb.normalize(17257 + observations[f][0], observations[f][1]))
             for f in (97, -432, 81)}
    r.check("first pilot of every run alone", all(seen[f] == v for f, v in alone.items()),
            (seen[97], seen[-432], seen[81], alone))


def test_running_phase(r):
    store, csi_ref, values = phase_setup()
    walk = bb.walk_order(PHASE_EPS_INT)
    pilots = [f for f in walk if f in nm.PILOT_OF_FREQ]

    def run(m, turns, leak=2, prediction=bb.NO_PREDICTION, weight=8):
        spectrum = spectrum_of(values, PHASE_EPS_INT, m, GAINS, turns)
        trace = {}
        requests = bb.symbol_requests(spectrum, m, PHASE_EPS_INT, 0xF, store, csi_ref,
                                      prediction, BACKOFF, leak, weight, trace)
        return requests, trace

    # Common phase of 0.06 turns, 3932 in 2^-16 turns
    def common(f):
        return 0.06

    requests, trace = run(2, common)
    worst = max(abs(wrapped(trace[f] - 3932)) for f in pilots)
    r.check("running phase of a common phase", worst <= 3, f"worst {worst} LSB")
    off, off_trace = run(2, common, leak=0)
    on_db = outer_error_db(requests, values)
    off_db = outer_error_db(off, values)
    r.check("common phase removed from the outer bins", on_db < -45 and off_db > -10,
            f"{on_db:.1f} dB, {off_db:.1f} dB with RUN_LEAK 0")
    r.check("RUN_LEAK 0 gives c = 0", set(off_trace.values()) == {0})
    first = [f for f in walk[:walk.index(pilots[0])]]
    r.check("symbol 2 uses q_1 before q_1", all(trace[f] == trace[pilots[0]] for f in first))
    one, one_trace = run(1, common)
    r.check("symbol 1 uses c = 0 before q_1", len(first) == 15 and
            all(one_trace[f] == 0 for f in first))
    pilots_ok = all(requests[f][1] == [bb.rotate(*v, 0) for v in store[f][0]]
                    for f in bb.OUTER_PILOTS)
    r.check("pilots to the equalizer turned by the prediction alone", pilots_ok)
    on_db = inner_error_db(requests, common)
    off_db = inner_error_db(off, common)
    r.check("anchors take the running phase", on_db < -45 and off_db > -35,
            f"inner region {on_db:.1f} dB, {off_db:.1f} dB with RUN_LEAK 0")

    # Phase ramp and slope against the same leaky sum in floating point
    worst = 0.0
    for phase, slope, leak in ((0.06, 2e-5, 2), (0.02, 4e-5, 1), (-0.3, -3e-5, 3),
                               (0.45, 1e-5, 2)):
        def ramp(f):
            return phase + slope * f

        _, trace = run(2, ramp, leak)
        total = 0
        shift = bb.reference_shift(csi_ref)
        for before, f in zip([None] + pilots[:-1], pilots):
            # Each jump of the walk changes the sign of f
            if before is not None and (before > 0) != (f > 0):
                total = 0
            r_float = sum(abs(channel(f, g)) ** 2 for g in GAINS) * np.exp(2j * np.pi * ramp(f))
            total = total * (1 - 2.0 ** -leak) + r_float / 2 ** shift
            exact = np.angle(total) / (2 * np.pi) * 65536
            worst = max(worst, abs(wrapped(trace[f] - exact)))
    r.check("leaky sum against floating point", worst <= 3, f"worst {worst:.2f} LSB")

    def ramp(f):
        return 0.02 + 4e-5 * f

    # Next to the jumps the error is the distance to the pilot, and before a jump also
    # the lag of the leaky sum (3 pilots at RUN_LEAK 2, bounded here by 4)
    def steep(f):
        return 0.02 + 1e-4 * f

    _, trace = run(2, steep)
    lsb = 65536 * 1e-4
    worst = {}
    for low, high, bound in ((-440, -433, 8 * lsb + 4), (72, 80, 9 * lsb + 4),
                             (434, 440, 71 * lsb + 4), (-79, -72, 72 * lsb + 4)):
        error = max(abs(wrapped(trace[f] - round(65536 * steep(f)))) for f in range(low, high + 1))
        worst[low] = (error, round(bound))
    r.check("phase error next to the jumps", all(e <= b for e, b in worst.values()), worst)

    on, _ = run(2, ramp)
    off, _ = run(2, ramp, leak=0)
    on_db = outer_error_db(on, values)
    off_db = outer_error_db(off, values)
    r.check("phase ramp and slope removed from the outer bins", on_db < -28 and off_db > -18,
            f"{on_db:.1f} dB, {off_db:.1f} dB with RUN_LEAK 0")

    # A weighted prediction of one reference pilot halves the first pilot's angle
    _, trace = run(2, common, prediction=(0, 0, 1))
    half = wrapped(trace[pilots[0]] - 1966)
    _, unweighted = run(2, common, prediction=(0, 0, 1), weight=0)
    r.check("prediction weight W", abs(half) <= 20 and
            abs(wrapped(unweighted[pilots[0]] - 3932)) <= 3,
            (trace[pilots[0]], unweighted[pilots[0]]))

    # A prediction that matches the symbol leaves c near zero
    _, trace = run(2, common, prediction=(3932, 0, 1))
    worst = max(abs(wrapped(trace[f])) for f in pilots)
    r.check("prediction that matches leaves c near 0", worst <= 40, f"worst {worst} LSB")

    # RUN_LEAK 0: every outer estimate is turned by the prediction alone
    prediction = (1000, 50, 1)
    requests, _ = run(2, ramp, leak=0, prediction=prediction)
    good = all(requests[f][1] == [bb.rotate(*v, (bb.angle_of(f, 50) + 1000) % 65536)
                                  for v in store[f][0]] for f in bb.OUTER_FREQS)
    r.check("RUN_LEAK 0 gives the prediction alone", good)


# -----------------------------------------------------------------------------
# Tracking loop
# -----------------------------------------------------------------------------
def plant_pilots(phase, slope):
    """Pilots of a flat channel at phase + slope f (turns), large enough that their
    rounding leaves no dead band."""
    pilots = {}
    for f, j in nm.PILOT_OF_FREQ.items():
        value = int(nm.PILOT_SIGNS[j]) * 4096 * np.exp(2j * np.pi * (phase + slope * f))
        pilots[f] = (int(round(value.real)), int(round(value.imag)))
    return pilots


def closed_loop(symbols, offset, slope, lost=(), kp=2, ki=5):
    """Loop driven by pilots of a residual of offset turns per symbol and a slope in
    turns per subcarrier, as seen after the NCO and the prediction."""
    loop = bb.TrackLoop(kp, ki, symbols)
    errors = []
    predictions = {}
    for m in range(1, symbols + 1):
        thp, sgp = loop.pred_sent.get(m, (0, 0))
        seen = offset * m + loop.nco_phase(m) / 2 ** 32 - thp / 2 ** 16
        seen_slope = slope - sgp / 2 ** 20
        errors.append(abs((seen + 0.5) % 1 - 0.5))
        _, pred = loop.step(m, plant_pilots(seen, seen_slope), m in lost)
        if pred is not None:
            predictions[pred[0]] = pred
    return loop, errors, predictions


def test_loop(r):
    angles = [(1 << 16, 0, 0), (0, 1 << 16, 16384), (-(1 << 16), 0, -32768),
              (1 << 16, 1 << 16, 8192), (1 << 16, -(1 << 16), -8192),
              (-(1 << 16), -(1 << 16), -24576)]
    seen = [bb.vector_angle(x, y) for x, y, _ in angles]
    r.check("CORDIC axes and diagonals", all(abs(s - e) <= 1 or abs(s - e) == 65536
                                             for s, (_, _, e) in zip(seen, angles)), seen)
    rng = np.random.default_rng(9)
    worst = 0.0
    for _ in range(2000):
        x, y = (int(v) for v in rng.integers(-(1 << 30), 1 << 30, 2))
        if max(abs(x), abs(y)) < 512:
            continue
        seen = bb.vector_angle(*bb.normalize(x, y))
        exact = math.atan2(y, x) / (2 * math.pi) * 65536
        worst = max(worst, abs((seen - exact + 32768) % 65536 - 32768))
    r.check("CORDIC angle within 1 LSB", worst <= 1.0, f"worst {worst:.2f} LSB")

    pilots = {f: (int(nm.PILOT_SIGNS[j]) * 1000, int(nm.PILOT_SIGNS[j]) * 1000)
              for f, j in nm.PILOT_OF_FREQ.items()}
    pilots[1] = (0, 5000)
    r.check("measurement of a common phase", bb.pilot_measure(pilots) == (8192, 0),
            bb.pilot_measure(pilots))

    # A(n) by hand: F(4) = 1000, F(5) = 3000, F(6) = -1
    loop = bb.TrackLoop(2, 5)
    loop.freq_sent = {4: 1000, 5: 3000, 6: -1}
    seen = [loop.nco_phase(n) for n in range(1, 7)]
    expected = [0, 0, 0, 511500, 511500 + 1280000 + 1023000,
                2814500 + 3840000 + ((1023 * -3001) >> 1)]
    r.check("NCO phase A(n)", seen == expected, seen)

    # First update by hand, KP_SHIFT 2 and KI_SHIFT 5, theta 8192 and alpha 64:
    # e = 2^29, Psi = 2^27, Omega = 2^24, ea = 2^14, Sl = 2^12, R = 2^9,
    # F = -floor(2^24 x 52429 / 2^26) = -13107, thp(3) = (2^27 + 2^25) / 2^16 = 2560,
    # sgp(3) = (2^12 + 2^10 + 2^7) >> 8 = 20
    loop = bb.TrackLoop(2, 5, 24)
    loop.update(1, 8192, 64)
    state = (loop.psi, loop.omega, loop.slope, loop.rate, loop.base, loop.weighted)
    r.check("loop state after the first update",
            state == (2 ** 27, 2 ** 24, 2 ** 12, 2 ** 9, 1, 0), state)
    outputs = loop.outputs(1)
    r.check("NCO update and prediction", outputs == ((4, -13107, 0), (3, 2560, 20, 0)), outputs)

    # Lost symbol 2: state kept, F sent again, prediction for 4 from the same state.
    # A(4) = (1023 x -13107) >> 1 = -6704231, th(4) = 2^27 + 3 x 2^24 - 6704231,
    # thp(4) = 2714, sgp(4) = (2^12 + 3 x 2^9 + 2^7) >> 8 = 22
    outputs = loop.step(2, {}, True)
    r.check("lost symbol keeps the state and advances the prediction",
            outputs == ((5, -13107, 0), (4, 2714, 22, 0)) and
            (loop.psi, loop.omega, loop.base) == (2 ** 27, 2 ** 24, 1), outputs)

    # The innovation adds back the prediction sent: symbol 3 measured at the prediction
    # of (2560, 20) with theta = 16 and alpha = 1 sees e = 2576 x 2^16 - th(3)
    before = loop.phase_at(3)
    loop.update(3, 16, 1)
    expected = 2 ** 27 + 2 * 2 ** 24 + ((2576 * 2 ** 16 - before) >> 2)
    r.check("innovation against the prediction sent", loop.psi == expected and loop.base == 3,
            (loop.psi, expected))

    # Across the gap ea = 21 x 2^8 - (2^12 + 2 x 2^9) = 256, so Sl = 5120 + 64, and the
    # rates stay
    state = (loop.omega, loop.slope, loop.rate, loop.weighted)
    r.check("gap of two keeps Omega and R, second measurement weights",
            before == 2 ** 27 + 2 ** 25 and state == (2 ** 24, 5184, 2 ** 9, 1), state)

    # Symbol 1 lost: symbol 2 at theta 8192 and alpha 64 moves Psi and Sl alone,
    # thp(4) = 2^27 / 2^16 = 2048, sgp(4) = (2^12 + 2^7) >> 8 = 16.
    # Symbol 3 at the prediction (0, 0) sent after symbol 1 has e = -2^27 and ea = -2^12,
    # so Psi = 3 x 2^25, Omega = -2^22, Sl = 3 x 2^10, R = -2^7
    loop = bb.TrackLoop(2, 5, 24)
    first = loop.step(1, {}, True)
    loop.update(2, 8192, 64)
    state = (loop.psi, loop.omega, loop.slope, loop.rate, loop.base, loop.weighted)
    outputs = loop.outputs(2)
    r.check("symbol 1 lost: no rate update and no weight",
            first == ((4, 0, 0), (3, 0, 0, 0)) and
            state == (2 ** 27, 0, 2 ** 12, 0, 2, 0) and outputs == ((5, 0, 0), (4, 2048, 16, 0)),
            (state, outputs))
    loop.update(3, 0, 0)
    state = (loop.psi, loop.omega, loop.slope, loop.rate, loop.base, loop.weighted)
    r.check("symbol 1 lost: consecutive update and weight",
            state == (3 * 2 ** 25, -(2 ** 22), 3 * 2 ** 10, -(2 ** 7), 3, 1), state)

    # Predictions beyond NSYM are dropped, and none is weighted before two measurements
    loop = bb.TrackLoop(2, 5, 4)
    seen = [loop.step(m, plant_pilots(0.01, 0), m <= 2) for m in range(1, 5)]
    r.check("predictions up to NSYM, weighted after two measurements",
            [p for _, p in seen][2:] == [None, None] and seen[0][1][3] == 0 and
            seen[1][1][3] == 0 and [n[0] for n, _ in seen] == [4, 5, 6, 7], seen)

    # Residual of 0.014 spacings (0.0175 turns per symbol) and a slope of 2e-5 turns
    offset = 0.014 * nm.SYM / nm.N
    loop, errors, predictions = closed_loop(80, offset, 2e-5)
    omega = loop.omega / 2 ** 32
    freq = loop.freq_sent[83] * nm.SYM / 2 ** 32
    r.check("loop follows a residual offset",
            abs(omega - offset) < 1e-3 * offset and abs(freq + offset) < 1e-3 * offset,
            f"Omega {omega:.6f}, F x 1280 {freq:.6f} turns per symbol, offset {offset:.6f}")
    r.check("NCO corrected from symbol 4", loop.freq_sent[4] != 0 and loop.nco_phase(5) != 0)
    late = max(errors[60:])
    r.check("prediction error after settling", late < 1e-4, f"{late:.2e} turns")
    slope = predictions[80][2] / 2 ** 20
    r.check("slope prediction", abs(slope - 2e-5) < 2e-7, f"{slope:.3e} turns per subcarrier")
    _, errors_lost, _ = closed_loop(80, offset, 2e-5, lost=(6, 7, 15))
    late = max(errors_lost[60:])
    r.check("loop with lost symbols", late < 1e-4, f"{late:.2e} turns")
    _, errors_gain, _ = closed_loop(80, -offset, -1e-5, kp=1, ki=3)
    r.check("loop at KP_SHIFT 1 and KI_SHIFT 3", max(errors_gain[40:]) < 1e-4,
            f"{max(errors_gain[40:]):.2e} turns")

    # Loss patterns at the extreme gains. With the rates scaled by the gap these diverge.
    loop, errors, _ = closed_loop(400, offset, 2e-5, lost=range(20, 28), kp=1, ki=2)
    omega = loop.omega / 2 ** 32
    r.check("run of 8 lost symbols at KP_SHIFT 1 and KI_SHIFT 2",
            max(errors[40:]) < 1e-4 and abs(omega - offset) < 1e-3 * offset,
            f"{max(errors[40:]):.2e} turns, Omega {omega:.6f}")
    lost = [m for m in range(1, 401) if m % 3 != 1]
    _, errors, _ = closed_loop(400, offset, 2e-5, lost=lost, kp=0, ki=0)
    r.check("two of three lost at KP_SHIFT 0 and KI_SHIFT 0", max(errors[100:]) < 1e-4,
            f"{max(errors[100:]):.2e} turns")
    lost = [m for m in range(1, 401) if m % 3 == 0]
    _, errors, _ = closed_loop(400, offset, 2e-5, lost=lost, kp=1, ki=2)
    r.check("one of three lost at KP_SHIFT 1 and KI_SHIFT 2", max(errors[100:]) < 1e-4,
            f"{max(errors[100:]):.2e} turns")

    # One in 13 measured never updates the rates after symbol 1, so the error settles
    # at no more than 13 symbols of residual over Kp
    small = 0.001
    lost = [m for m in range(1, 401) if m % 13 != 1]
    loop, errors, _ = closed_loop(400, small, 0, lost=lost, kp=1, ki=2)
    first, _, _ = closed_loop(1, small, 0, kp=1, ki=2)
    r.check("one in 13 measured at KP_SHIFT 1 and KI_SHIFT 2",
            max(errors) <= 13 * small * 2 and loop.omega == first.omega != 0,
            f"{max(errors):.2e} turns, Omega {loop.omega} and {first.omega} after symbol 1")


# -----------------------------------------------------------------------------
# Applied fraction
# -----------------------------------------------------------------------------
def gamma_at(angle):
    """17-bit correlation at an angle in 2^-16 turns."""
    value = 60000 * np.exp(2j * np.pi * angle / 65536)
    return int(round(value.real)), int(round(value.imag))


def test_applied_fraction(r):
    corners = [(0, 0), (1000, 0), (0, 1000), (-1000, 0), (1000, 1000), (0, -5), (-7, -7)]
    seen = [bt.cp_angle(*g) for g in corners]
    r.check("angle of Gamma", seen == [0, 0, 16384, -32768, 8192, -16384, -24576], seen)
    r.check("angle of Gamma at 3000 and -32000",
            [bt.cp_angle(*gamma_at(3000)), bt.cp_angle(*gamma_at(-32000))] == [3000, -32000])

    def applied(eps_frac, angle, clip=0, ant=1, mask=0xF, weight=16, limit=80):
        return bt.applied_fraction(eps_frac, *gamma_at(angle), clip, ant, mask, weight, limit)

    # d = 2000: weight 16 takes Gamma's angle, 8 the mean, 3 gives (6000 + 8) >> 4 = 375
    seen = [applied(1000, 3000), applied(1000, 3000, weight=8), applied(1000, 3000, weight=3),
            applied(3000, 1000, weight=3)]
    r.check("combination by weight", seen == [(3000, 1), (2000, 1), (1375, 1), (2625, 1)], seen)
    seen = [applied(1000, 3000, weight=0), applied(1000, 3000, mask=0xD),
            applied(1000, 3000, clip=1),
            bt.applied_fraction(1000, 0, 0, 0, 1, 0xF, 16, 80)]
    r.check("weight forced to 0", seen == [(1000, 0)] * 4, seen)
    seen = [applied(1000, 3000, limit=31), applied(1000, 3000, limit=32),
            applied(1000, 2984, limit=31), applied(0, -32768, limit=255)]
    r.check("limit on |d| in 2^-10 spacings", seen == [(1000, 0), (3000, 1), (2984, 1), (0, 0)],
            seen)
    seen = [applied(32000, -32000), applied(-32000, 32000, weight=8)]
    r.check("applied fraction passes +-0.5", seen == [(33536, 1), (-32768, 1)], seen)
    outcomes = bt.applied_fraction_outcomes(1000, *gamma_at(2984), 0, 1, 0xF, 16, 31)
    r.check("outcomes within the angle tolerance", outcomes == {(2983, 1), (2984, 1), (1000, 0)},
            outcomes)


# -----------------------------------------------------------------------------
# Whole burst and the case check
# -----------------------------------------------------------------------------
class FakeChecker:
    """Records of a burst made by the model itself."""

    def __init__(self, model, job, eq_rows, beats):
        self.job = job
        self.model = model
        self.rows = eq_rows
        self.beats = beats

    def eq(self):
        return self.rows

    def eq_symbols(self, job):
        chunks = {}
        for row, index in enumerate(self.rows["index"]):
            chunks.setdefault(int(index), []).append(row)
        return {m: np.array(rows) for m, rows in chunks.items()}

    def packet_of(self, job):
        return self.beats

    def symbols_of(self, packet, job):
        symbols = []
        for beat in packet:
            if beat["sym_first"]:
                symbols.append([])
            symbols[-1].append(beat)
        return symbols


def records_of(out, order, mcs):
    columns = {key: [] for key in ("index", "freq", "re", "im", "weight", "lost")}
    beats = []
    for record in out:
        for f in order:
            value, weight = record["data"][int(f)]
            for key, item in (("index", record["index"]), ("freq", int(f)), ("re", value[0]),
                              ("im", value[1]), ("weight", weight),
                              ("lost", int(record["lost"]))):
                columns[key].append(item)
        llrs = bb.symbol_llrs(record, order, mcs, TUNE["LLR_SCALE"])
        for i, (data, keep) in enumerate(bt.pack_beats(llrs)):
            beats.append({"tdata": data, "tkeep": keep, "sym_first": int(i == 0),
                          "lost": int(record["lost"])})
    return {key: np.array(v) for key, v in columns.items()}, beats


def test_burst(r):
    eps_int = -3
    mcs = 1
    rng = np.random.default_rng(11)
    training = spectrum_of(training_values(), eps_int, 0)
    symbols = []
    truth = []
    for m in (1, 2, 3, 4):
        bits = rng.integers(0, 2, (nm.NUM_DATA, 4))
        truth.append(bits)
        symbols.append((m, spectrum_of(data_values(bits, 4), eps_int, m), m == 3))
    out = bb.receive(training, symbols, eps_int, True, 0xF, mcs, TUNE)
    order = nm.llr_order(eps_int)
    rows = [int(np.nonzero(nm.DATA_FREQS == f)[0][0]) for f in order]
    errors = 0
    for record, bits in zip(out, truth):
        llrs = bb.symbol_llrs(record, order, mcs, TUNE["LLR_SCALE"])
        if record["lost"]:
            errors += int(np.any(llrs != 0))
        else:
            errors += int(np.sum((llrs <= 0).astype(int) != bits[rows]))
    r.check("noise-free burst decodes", errors == 0, f"{errors} errors")
    r.check("lost symbol", out[2]["lost"] and out[2]["pred"] is None and
            out[2]["nco"] == (6, out[1]["nco"][1], 0) and out[2]["csi_ref"] == 0 and
            all(v == (0, 0) and w == 255 for v, w in out[2]["data"].values()))
    r.check("loop updates carry m + 3 and m + 2 up to NSYM",
            [rec["nco"][0] for rec in out] == [4, 5, 6, 7] and
            [rec["pred"][0] for rec in out[:2]] == [3, 4] and out[3]["pred"] is None)
    blind = bb.receive(None, symbols, eps_int, False, 0xF, mcs, TUNE)
    r.check("burst without training", all(rec["lost"] for rec in blind) and
            all(w == 255 for rec in blind for _, w in rec["data"].values()))

    # The comparisons must pass on the model's own records and fail on a changed one
    job = {"index": 0, "tag": 0, "mcs": mcs, "nsym": 4}
    model = {"sync": {"eps_int": eps_int}, "symbols": out, "llr_scale": TUNE["LLR_SCALE"]}
    eq_rows, beats = records_of(out, order, mcs)
    fake = FakeChecker(model, job, eq_rows, beats)
    compared, faults = bc.compare_eq(fake, job, model)
    r.check("eq comparison on model records", compared == 4 * nm.NUM_DATA and not faults,
            faults[:2])
    compared, faults = bc.compare_llr(fake, job, model)
    r.check("LLR comparison on model records", compared == 4 * 413 and not faults, faults[:2])
    eq_rows["re"][100] += 1
    eq_rows["weight"][2000] += 1
    beats[50] = dict(beats[50], tdata=beats[50]["tdata"] ^ 0x01)
    beats[900] = dict(beats[900], lost=1 - beats[900]["lost"])
    _, faults = bc.compare_eq(fake, job, model)
    r.check("eq comparison catches a value and a weight", len(faults) == 2, len(faults))
    _, faults = bc.compare_llr(fake, job, model)
    r.check("LLR comparison catches a lane and a lost flag", len(faults) == 2, len(faults))
    requests = []
    for record in out:
        for f in sorted(record["data"]) + sorted(record["pilots"]):
            y, h, csi = record["requests"][f]
            requests.append([0, 0, record["index"], int(record["lost"]), f, 0, 0, 0, 0, 15] +
                            [v for pair in y for v in pair] + [v for pair in h for v in pair] +
                            [csi, record["csi_ref"]])
    compared, faults = bc.compare_requests(job, model, {"Q": requests})
    r.check("request comparison on model records", compared == 4 * nm.NUM_USED and not faults,
            faults[:2])
    requests[700][19] += 1
    requests[2000][26] += 1
    _, faults = bc.compare_requests(job, model, {"Q": requests})
    r.check("request comparison catches an estimate and a csi", len(faults) == 2, len(faults))
    loop_model = dict(model, start=0, end=None, serial=5, serial_end=100)
    loop_records = {"P": [], "N": [], "L": []}
    for cycle, record in enumerate(out, start=1):
        for f, (value, _) in record["pilots"].items():
            loop_records["P"].append([cycle, 0, record["index"], int(record["lost"]), f,
                                      value[0], value[1], 0, 0])
        loop_records["N"].append([cycle, *record["nco"], 5])
        if record["pred"] is not None:
            loop_records["L"].append([cycle, *record["pred"], 5])
    loop_records["N"].append([100, 4, 0, 0, 5])
    compared, faults = bc.compare_loop(job, loop_model, loop_records)
    r.check("loop comparison on model records", compared == 10 and not faults, faults[:2])
    changed = {kind: [list(row) for row in rows] for kind, rows in loop_records.items()}
    changed["L"][1][2] += 1
    changed["P"][60][5] += 1
    changed["N"].insert(0, [0, 4, 0, 0, 6])
    _, faults = bc.compare_loop(job, loop_model, changed)
    r.check("loop comparison catches a pilot and a prediction phase", len(faults) == 2, faults)
    for column, name in ((3, "slope"), (4, "weighted flag")):
        changed = {kind: [list(row) for row in rows] for kind, rows in loop_records.items()}
        changed["L"][0][column] ^= 1
        _, faults = bc.compare_loop(job, loop_model, changed)
        r.check(f"loop comparison catches a prediction {name}", len(faults) == 1, faults)
    changed = {kind: [list(row) for row in rows] for kind, rows in loop_records.items()}
    changed["L"].append([9, 5, 0, 0, 1, 5])
    changed["N"][2][2] += 1
    _, faults = bc.compare_loop(job, loop_model, changed)
    r.check("loop comparison catches an extra prediction and an NCO frequency",
            len(faults) == 2, faults)
    swapped = dict(eq_rows, freq=eq_rows["freq"].copy())
    swapped["freq"][10], swapped["freq"][11] = swapped["freq"][11], swapped["freq"][10]
    _, faults = bc.compare_eq(FakeChecker(model, job, swapped, beats), job, model)
    r.check("eq comparison catches swapped subcarriers", len(faults) >= 1, len(faults))


def test_burst_phase(r):
    """Burst whose data symbols carry a common phase and a slope against the training."""
    eps_int = 7
    mcs = 0
    turns = {f: 0.03 + 1e-5 * f for f in range(-512, 512)}
    training = spectrum_of(training_values(), eps_int, 0, GAINS)
    rng = np.random.default_rng(17)
    symbols = []
    truth = []
    for m in range(1, 9):
        bits = rng.integers(0, 2, (nm.NUM_DATA, 2))
        truth.append(bits)
        symbols.append((m, spectrum_of(data_values(bits, 2), eps_int, m, GAINS, turns.get),
                        False))
    out = bb.receive(training, symbols, eps_int, True, 0xF, mcs, TUNE)
    order = nm.llr_order(eps_int)
    rows = [int(np.nonzero(nm.DATA_FREQS == f)[0][0]) for f in order]
    errors = sum(int(np.sum((bb.symbol_llrs(record, order, mcs, TUNE["LLR_SCALE"]) <= 0)
                            .astype(int) != bits[rows])) for record, bits in zip(out, truth))
    r.check("burst with a phase and a slope decodes", errors == 0, f"{errors} errors")
    r.check("predictions weighted from symbol 4",
            [rec["prediction"][2] for rec in out] == [0, 0, 0, 1, 1, 1, 1, 1] and
            [rec["pred"] is None for rec in out] == [False] * 6 + [True] * 2)
    thp = [wrapped(rec["prediction"][0] - 1966) for rec in out[4:]]
    sgp = [rec["prediction"][1] for rec in out[4:]]
    r.check("prediction approaches the symbols' phase and slope",
            abs(thp[-1]) < abs(thp[0]) and abs(thp[-1]) <= 200 and
            all(abs(v - 10) <= 3 for v in sgp[1:]), (thp, sgp))

    tune = dict(TUNE, RUN_LEAK=0)
    plain = bb.receive(training, symbols, eps_int, True, 0xF, mcs, tune)
    store, _ = bb.train(training, eps_int, 0xF)
    alone = all(record["requests"][f][1] ==
                [bb.rotate(*v, (bb.angle_of(f, record["prediction"][1]) +
                                record["prediction"][0]) % 65536) for v in store[f][0]]
                for record in plain for f in bb.OUTER_FREQS)
    differs = any(out[k]["requests"][f][1] != plain[k]["requests"][f][1]
                  for k in range(8) for f in (100, -300))
    r.check("RUN_LEAK 0 turns the burst by the prediction alone", alone and differs)


def test_records(r):
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "rec_backend.txt")
        with open(path, "w") as handle:
            handle.write("10 B 1 0 0 0 3\n20 N 4 -13107 0 3\n30 L 3 2560 -20 1 3\n")
        found = bc.read_backend(folder)
        r.check("new prediction line", found["L"] == [[30, 3, 2560, -20, 1, 3]] and
                found["N"] == [[20, 4, -13107, 0, 3]], found["L"])
        with open(path, "w") as handle:
            handle.write("30 L 3 20 3\n")
        try:
            bc.read_backend(folder)
            refused = False
        except rc.RecordError:
            refused = True
        r.check("prediction line of the old format refused", refused)


def main():
    r = Results()
    for test in (test_least_squares, test_rotation, test_symbol, test_equalizer,
                 test_walk_and_observation, test_runs, test_running_phase, test_loop,
                 test_applied_fraction, test_burst, test_burst_phase, test_records):
        try:
            test(r)
        except Exception as error:  # a crash is a failure, never a skip
            r.check(test.__name__, False, f"raised {type(error).__name__}: {error}")
    print(f"backend model: {r.passed} passed, {r.failed} failed")
    return r.failed


if __name__ == "__main__":
    sys.exit(1 if main() else 0)
