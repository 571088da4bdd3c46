#!/usr/bin/env python3
# =============================================================================
# test_bt_backend.py : self-test of the bit-true back-end model
# =============================================================================

import math
import sys

import numpy as np

import bittrue as bt
import bt_backend as bb
import bt_backend_check as bc
import numerology as nm

BACKOFF = 8
TUNE = {"BACKOFF": BACKOFF, "KP_SHIFT": 2, "KI_SHIFT": 5, "LLR_SCALE": 64}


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


def spectrum_of(values_by_freq, eps_int=0, m=0, gains=(1500 - 700j,) * 4):
    """Integer FFT output of one symbol: bin (f + eps_int) holds H X j^(eps_int m)."""
    re = np.zeros((nm.NUM_ANT, nm.N), dtype=np.int64)
    im = np.zeros((nm.NUM_ANT, nm.N), dtype=np.int64)
    for f, x in values_by_freq.items():
        b = (f + eps_int) % nm.N
        for a, gain in enumerate(gains):
            y = channel(f, gain) * x * (1j ** (eps_int * m))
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
    requests = bb.symbol_requests(spectrum, m, eps_int, 0xF, store, csi_ref, 0, BACKOFF)
    r.check("every used subcarrier", sorted(requests) == sorted(int(f) for f in nm.USED_FREQS))
    y_ok = all(requests[f][0][a] == (-int(spectrum[0][a, (f + 2) % 1024]),
                                     -int(spectrum[1][a, (f + 2) % 1024]))
               for f in (100, -300, 5) for a in range(4))
    r.check("quarter-turn j^(-eps_int m) of y", y_ok)
    r.check("outer estimate unturned at slope 0",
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

    # A slope of S turns the outer estimate by exp(j 2 pi S f)
    turned = bb.symbol_requests(spectrum, m, eps_int, 0xF, store, csi_ref, 1000, BACKOFF)
    h0 = complex(*store[400][0][0])
    h1 = complex(*turned[400][1][0])
    angle = np.angle(h1 / h0) / (2 * np.pi)
    r.check("slope rotation", abs(angle - 400 * 1000 / 2 ** 20) < 2e-3, f"{angle:.5f} turns")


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
# Tracking loop
# -----------------------------------------------------------------------------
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

    # Equations of the loop, KP_SHIFT 2 and KI_SHIFT 5
    loop = bb.TrackLoop(2, 5)
    first = loop.update(8192, 64)
    second = loop.update(0, 64)
    r.check("loop update of theta and alpha", first == (-13107, -134217728, 18), first)
    r.check("loop integrator", second == (-13107, 0, 20), second)
    r.check("lost symbol holds the state", loop.step({}, True) == (-13107, 0, 0) and
            loop.integrator == 1024 and loop.total == 9728)

    # Outer pilots at one phase and no slope
    pilots = {f: (int(nm.PILOT_SIGNS[j]) * 1000, int(nm.PILOT_SIGNS[j]) * 1000)
              for f, j in nm.PILOT_OF_FREQ.items()}
    pilots[1] = (0, 5000)
    r.check("measurement of a common phase", bb.pilot_measure(pilots) == (8192, 0),
            bb.pilot_measure(pilots))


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
    r.check("lost symbol", out[2]["lost"] and out[2]["slope"] == (5, 0) and
            out[2]["csi_ref"] == 0 and
            all(v == (0, 0) and w == 255 for v, w in out[2]["data"].values()))
    r.check("loop updates carry m + 3 and m + 2",
            [rec["nco"][0] for rec in out] == [4, 5, 6, 7] and
            [rec["slope"][0] for rec in out] == [3, 4, 5, 6])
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
    loop_model = dict(model, start=0, end=None, serial=5)
    loop_records = {"P": [], "N": [], "L": []}
    for cycle, record in enumerate(out, start=1):
        for f, (value, _) in record["pilots"].items():
            loop_records["P"].append([cycle, 0, record["index"], int(record["lost"]), f,
                                      value[0], value[1], 0, 0])
        loop_records["N"].append([cycle, *record["nco"], 5])
        loop_records["L"].append([cycle, *record["slope"], 5])
    compared, faults = bc.compare_loop(job, loop_model, loop_records)
    r.check("loop comparison on model records", compared == 12 and not faults, faults[:2])
    loop_records["L"][1][2] += 1
    loop_records["P"][60][5] += 1
    loop_records["N"].insert(0, [0, 4, 0, 0, 6])
    _, faults = bc.compare_loop(job, loop_model, loop_records)
    r.check("loop comparison catches a pilot and a slope", len(faults) == 2, faults)
    swapped = dict(eq_rows, freq=eq_rows["freq"].copy())
    swapped["freq"][10], swapped["freq"][11] = swapped["freq"][11], swapped["freq"][10]
    _, faults = bc.compare_eq(FakeChecker(model, job, swapped, beats), job, model)
    r.check("eq comparison catches swapped subcarriers", len(faults) >= 1, len(faults))


def main():
    r = Results()
    for test in (test_least_squares, test_rotation, test_symbol, test_equalizer, test_loop,
                 test_burst):
        try:
            test(r)
        except Exception as error:  # a crash is a failure, never a skip
            r.check(test.__name__, False, f"raised {type(error).__name__}: {error}")
    print(f"backend model: {r.passed} passed, {r.failed} failed")
    return r.failed


if __name__ == "__main__":
    sys.exit(1 if main() else 0)
