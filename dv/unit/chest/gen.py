#!/usr/bin/env python3
# =============================================================================
# gen.py : spectra, estimates and loop check for the estimator
# =============================================================================
import math
import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import gen_chest_tables as tables  # noqa: E402
# The tracking loop's normalization and vectoring CORDIC are the reference
# numerics of the running phase
from bt_backend import normalize, vector_angle  # noqa: E402

N = 1024
SEED = 20261220
SNR_DB = 30.0
FLAT_SNR_DB = 40.0
FLAT_MARGIN_DB = 1.5
H_RMS = 2500.0
TAPS = 25
CENTRE = tables.CENTRE

# Bursts in order. preds maps a data symbol m to the prediction (phase in
# 2^-16 turns, slope in 2^-20 turns per subcarrier, weighted) that the
# tracking loop sends after it for symbol m + 2. residual is the phase of the
# channel beyond the prediction: (phase, phase per symbol) in turns and a slope
# in turns per subcarrier. A fast burst is written at one bin per cycle and
# taken by an equalizer that never stalls. A timed burst is written at one bin
# per four cycles, its reads are refused only in write cycles, as in the
# spectrum buffer, and the equalizer never stalls. The equalizer stops taking
# outputs for a while from the first output of a stalled burst's last data
# symbol, so the next training symbol waits for it.
BURSTS = [
    dict(tag=1, serial=3, eps=0, nsym=4, mask=0xF, backoff=8, train_lost=0, ifo_valid=1,
         lost=[], preds={1: (1200, 35, 1), 2: (2600, 60, 1)}, leak=2, weight=8,
         residual=(0.006, 0.002, 4.0e-6), fast=1, timed=0, stall=0),
    dict(tag=2, serial=4, eps=5, nsym=4, mask=0xB, backoff=8, train_lost=0, ifo_valid=1,
         lost=[], preds={1: (0, 40, 1), 2: (0, 28, 1)}, leak=1, weight=15,
         residual=(-0.004, 0.001, -3.0e-6), fast=0, timed=0, stall=1),
    dict(tag=3, serial=5, eps=-7, nsym=5, mask=0xF, backoff=8, train_lost=0, ifo_valid=1,
         lost=[2, 4], preds={1: (-900, -20, 1), 2: (-1500, -26, 1), 3: (-2100, -31, 1)},
         leak=3, weight=0, residual=(0.008, -0.002, 6.0e-6), fast=0, timed=0, stall=0),
    dict(tag=4, serial=6, eps=2, nsym=2, mask=0xF, backoff=8, train_lost=1, ifo_valid=0,
         lost=[], preds={}, leak=2, weight=8, residual=(0.0, 0.0, 0.0), fast=0, timed=0,
         stall=0),
    dict(tag=5, serial=7, eps=1, nsym=1, mask=0xF, backoff=8, train_lost=0, ifo_valid=0,
         lost=[], preds={}, leak=2, weight=8, residual=(0.0, 0.0, 0.0), fast=0, timed=0,
         stall=0),
    dict(tag=6, serial=8, eps=-300, nsym=3, mask=0x7, backoff=16, train_lost=0, ifo_valid=1,
         lost=[], preds={1: (3000, -50, 1)}, leak=0, weight=8, residual=(0.0, 0.0, 0.0),
         fast=1, timed=0, stall=0),
    dict(tag=7, serial=9, eps=-72, nsym=2, mask=0xF, backoff=8, train_lost=0, ifo_valid=1,
         lost=[], preds={}, leak=2, weight=8, residual=(0.005, 0.0, 2.0e-6), fast=0, timed=1,
         stall=0),
    dict(tag=0, serial=10, eps=511, nsym=1, mask=0xF, backoff=8, train_lost=0, ifo_valid=1,
         lost=[], preds={}, leak=3, weight=15, residual=(-0.005, 0.0, 0.0), fast=0, timed=1,
         stall=0),
    dict(tag=1, serial=11, eps=-512, nsym=2, mask=0xD, backoff=8, train_lost=0, ifo_valid=1,
         lost=[], preds={}, leak=2, weight=8, residual=(0.004, 0.0, -2.0e-6), fast=0,
         timed=1, stall=0),
    dict(tag=2, serial=12, eps=37, nsym=4, mask=0xF, backoff=8, train_lost=0, ifo_valid=1,
         lost=[], preds={1: (-700, 22, 1), 2: (-1400, 25, 1)}, leak=3, weight=15,
         residual=(0.007, 0.003, -5.0e-6), fast=1, timed=0, stall=0),
    # start subcarriers +434 and -79, whose first run holds no pilot, and two
    # inside a run
    dict(tag=3, serial=13, eps=-433, nsym=3, mask=0xF, backoff=8, train_lost=0, ifo_valid=1,
         lost=[], preds={1: (800, 18, 1)}, leak=2, weight=8,
         residual=(0.006, 0.002, 5.0e-6), fast=1, timed=0, stall=0),
    dict(tag=4, serial=14, eps=80, nsym=3, mask=0x7, backoff=8, train_lost=0, ifo_valid=1,
         lost=[], preds={1: (-1100, -15, 1)}, leak=1, weight=8,
         residual=(-0.005, 0.002, -4.0e-6), fast=0, timed=0, stall=0),
    dict(tag=5, serial=15, eps=-200, nsym=3, mask=0xF, backoff=8, train_lost=0, ifo_valid=1,
         lost=[], preds={1: (1500, 30, 1)}, leak=3, weight=15,
         residual=(0.007, 0.001, 6.0e-6), fast=1, timed=0, stall=0),
    dict(tag=6, serial=16, eps=200, nsym=2, mask=0xE, backoff=8, train_lost=0, ifo_valid=1,
         lost=[], preds={}, leak=2, weight=8, residual=(-0.006, 0.0, 3.0e-6), fast=0,
         timed=0, stall=0),
]

# Running phase numerics
SUM_BITS = 24
REF_BITS = 13
NORM_BITS = 18
NUM_OUTER_PILOTS = 46


def used_freqs():
    return list(range(-440, 0)) + list(range(1, 441))


def used_index(freq):
    return freq + 440 if freq < 0 else freq + 439


def pn():
    bits = tables.pn_bits(369 + 55)
    return bits[:369], bits[369:]


TRAIN_BITS, PILOT_BITS = pn()


def pilot_of(freq):
    u = used_index(freq)
    if u % 16 == 8:
        j = u // 16
        return 1, PILOT_BITS[j]
    return 0, 0


def training_x():
    x = {}
    for k in range(72, 441):
        c = 1 - 2 * TRAIN_BITS[k - 72]
        x[k] = 0.5 * c * np.exp(-1j * 3 * np.pi * k / 4)
        kk = k + 512
        x[kk - N] = 2.0 * c * np.exp(-1j * 3 * np.pi * kk / 4)
    return x


TRAIN_X = training_x()


def start_subcarrier(eps):
    outer_pilots = [f for f in used_freqs() if abs(f) >= 72 and pilot_of(f)[0]]
    first = min(outer_pilots, key=lambda f: (f + eps) % N)
    return first + 1


def llr_order(start):
    outer = sorted((f for f in used_freqs() if abs(f) >= 72), key=lambda f: (f - start) % N)
    return outer + list(range(-71, 0)) + list(range(1, 72))


def quantize(values):
    return np.clip(np.round(values), -32768, 32767)


def channel(rng, backoff):
    pdp = np.exp(-np.arange(TAPS) / 8.0)
    pdp /= pdp.sum()
    freqs = np.arange(-512, 512)
    response = np.zeros((4, N), complex)
    for ant in range(4):
        taps = (rng.standard_normal(TAPS) + 1j * rng.standard_normal(TAPS)) * np.sqrt(pdp / 2)
        for delay in range(TAPS):
            response[ant] += taps[delay] * np.exp(-2j * np.pi * freqs * (delay + backoff) / N)
    return {f: H_RMS * response[:, f + 512] for f in range(-512, 512)}


def rotate_turns(value, turns):
    return value * np.exp(2j * np.pi * turns)


def flat_inner_error(rng, coef_table, backoff=8, snr_db=FLAT_SNR_DB, trials=400):
    """Inner-region error of the interpolator and of linear interpolation after the
    backoff slope is removed, the reference model's rule, on a flat channel."""
    points = np.array(tables.POINTS)
    targets = np.array([f for f in range(-71, 72) if f != 0])
    sigma = 10 ** (-snr_db / 20) / np.sqrt(2)
    error = np.zeros(2)
    power = 0.0
    for _ in range(trials):
        gain = np.exp(2j * np.pi * rng.uniform())
        truth = gain * np.exp(-2j * np.pi * targets * backoff / N)
        seen = gain * np.exp(-2j * np.pi * points * backoff / N) + sigma * (
            rng.standard_normal(points.size) + 1j * rng.standard_normal(points.size))
        centred = rotate_turns(seen, points * (backoff + CENTRE) / N)
        design = np.array([sum(coef_table[f][1][t] * centred[coef_table[f][0] + t]
                               for t in range(4)) for f in targets])
        design = rotate_turns(design, -targets * (backoff + CENTRE) / N)
        level = rotate_turns(seen, points * backoff / N)
        linear = np.interp(targets, points, level.real) + 1j * np.interp(targets, points,
                                                                          level.imag)
        linear = rotate_turns(linear, -targets * backoff / N)
        error += [np.sum(np.abs(design - truth) ** 2), np.sum(np.abs(linear - truth) ** 2)]
        power += targets.size
    return 10 * np.log10(error / power)


def round_up(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def saturate(value, bits):
    high = (1 << (bits - 1)) - 1
    return max(-high - 1, min(high, value))


def negate16(value):
    return saturate(-value, 16)


def quarter(value, count):
    """(re, im) times j^count, a negated -32768 saturating."""
    re, im = value
    count %= 4
    if count == 1:
        return negate16(im), re
    if count == 2:
        return negate16(re), negate16(im)
    if count == 3:
        return im, negate16(re)
    return re, im


SINE = [int(round(tables.SINE_SCALE * math.sin(math.pi / 2 * s / tables.SINE_STEPS)))
        for s in range(tables.SINE_STEPS + 1)]


def table_rotate(value, angle):
    """value exp(j 2 pi angle / 2^16) on the 10-bit table of the rotator."""
    step = round_up(angle % 65536, 6) % 1024
    quadrant, fine = step >> 8, step & 255
    rise, fall = SINE[fine], SINE[256 - fine]
    cos, sin = [(fall, rise), (-rise, fall), (-fall, -rise), (rise, -fall)][quadrant]
    re, im = value
    return (saturate(round_up(re * cos - im * sin, 15), 16),
            saturate(round_up(re * sin + im * cos, 15), 16))


def angle_of(freq, rate):
    return ((freq * rate + 8) >> 4) % 65536


def exact_store(train_spec, eps, mask):
    """Stored estimate {f: [(re, im)] * 4} and its CSI, the training steps."""
    store = {}
    for run in (range(72, 441), range(-440, -71)):
        twice = []
        for f in run:
            k = f % N
            eighths = (3 * k) % 8
            sign = 1 - 2 * TRAIN_BITS[(k if k < 512 else k - 512) - 72]
            per_ant = []
            for a in range(4):
                v = train_spec[(f + eps) % N][a]
                re, im = sign * int(v.real), sign * int(v.imag)
                for _ in range(eighths // 2):
                    re, im = -im, re
                if eighths % 2:
                    re, im = re - im, re + im
                    re, im = round_up(re * 23170, 15), round_up(im * 23170, 15)
                scale = 4 if f > 0 else 1
                per_ant.append((re * scale, im * scale))
            twice.append(per_ant)
        for i, f in enumerate(run):
            h = []
            for a in range(4):
                if not mask >> a & 1:
                    h.append((0, 0))
                elif i in (0, len(run) - 1):
                    h.append(tuple(saturate(round_up(twice[i][a][t], 1), 16) for t in (0, 1)))
                else:
                    h.append(tuple(saturate(round_up(twice[i - 1][a][t] + 2 * twice[i][a][t]
                                                     + twice[i + 1][a][t], 3), 16)
                                   for t in (0, 1)))
            store[f] = h
    csi = {f: sum(re * re + im * im for re, im in h) >> 2 for f, h in store.items()}
    csi_ref = ((sum(csi.values()) >> 10) * 90934) >> 16
    return store, csi, csi_ref


def walk_runs(order):
    """Run of every outer subcarrier of the walk, counted from 0 and advanced
    wherever the walk jumps (band wrap, inner gap)."""
    runs = {}
    run = 0
    previous = None
    for f in order:
        if previous is not None and f != previous + 1:
            run += 1
        runs[f] = run
        previous = f
    return runs


def running_phases(pilots, leak, weight, weighted, csi_ref):
    """Running phase after each outer pilot in walk order.

    pilots: list of (sign, [(h, y)] per antenna in the mask, restart), restart
    set on the first pilot of each run of the walk."""
    scale = max(0, csi_ref.bit_length() - REF_BITS)
    bias = (weight * csi_ref) >> (scale + 1) if weighted else 0
    sum_re, sum_im = 0, 0
    phases = []
    for sign, pairs, restart in pilots:
        if restart:
            sum_re, sum_im = 0, 0
        r_re = sum(h[0] * y[0] + h[1] * y[1] for h, y in pairs) * sign
        r_im = sum(h[0] * y[1] - h[1] * y[0] for h, y in pairs) * sign
        r_re, r_im = saturate(r_re >> scale, SUM_BITS), saturate(r_im >> scale, SUM_BITS)
        sum_re = saturate(sum_re - (sum_re >> leak) + r_re, SUM_BITS)
        sum_im = saturate(sum_im - (sum_im >> leak) + r_im, SUM_BITS)
        v_re, v_im = bias + sum_re, sum_im
        if v_re == 0 and v_im == 0:
            phases.append(0)
        else:
            phases.append(vector_angle(*normalize(v_re, v_im, NORM_BITS)) % 65536)
    return phases


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEED)

    stability = subprocess.run([sys.executable, os.path.join(HERE, "loop_stability.py")],
                               capture_output=True, text=True, check=False)
    print(stability.stdout, end="")
    with open(os.path.join(outdir, "loop_ok.txt"), "w", encoding="ascii") as handle:
        handle.write("1\n" if stability.returncode == 0 else "0\n")

    coef_table = {}
    for freq in (f for f in range(-71, 72) if f != 0):
        base, coef = tables.interpolator(freq)
        coef_table[freq] = (base, np.array(coef) / (1 << tables.COEF_FRAC))

    noise_sigma = H_RMS / np.sqrt(10 ** (SNR_DB / 10)) / np.sqrt(2)
    sym_lines = []
    spec_lines = []
    expect_lines = []
    summary = {"outer_err": 0.0, "outer_pow": 0.0, "inner_err": 0.0, "inner_pow": 0.0,
               "linear_err": 0.0, "fixed_err": 0.0, "turned": 0}

    for burst in BURSTS:
        eps = burst["eps"]
        start = start_subcarrier(eps)
        order = llr_order(start)
        mask = burst["mask"]
        backoff = burst["backoff"]
        chan = channel(rng, backoff)
        good = not burst["train_lost"] and burst["ifo_valid"]

        def spectrum(values_by_freq, m):
            spec = (rng.standard_normal((N, 4)) + 1j * rng.standard_normal((N, 4))) * noise_sigma
            for freq, value in values_by_freq.items():
                spec[(freq + eps) % N] += value * (1j ** (eps * m))
            return quantize(spec.real) + 1j * quantize(spec.imag)

        # training symbol
        train_spec = spectrum({f: chan[f] * TRAIN_X[f] for f in TRAIN_X}, 0)
        context = f"{burst['stall']} {burst['leak']} {burst['weight']}"
        sym_lines.append(f"0 {burst['tag']} {burst['serial']} 0 {burst['nsym']} "
                         f"{burst['train_lost']} {mask} {backoff} {eps} {burst['ifo_valid']} "
                         f"{burst['fast']} {burst['timed']} {start} 0 0 0 {context}")
        for b in range(N):
            spec_lines.append(" ".join(f"{int(v.real)} {int(v.imag)}" for v in train_spec[b]))

        # stored estimate, exact
        store, csi_of, csi_ref = exact_store(train_spec, eps, mask)
        turn = (backoff + CENTRE) << 10
        walk_pilots = [f for f in order if abs(f) >= 72 and pilot_of(f)[0]]
        assert len(walk_pilots) == NUM_OUTER_PILOTS and walk_pilots[-1] == start - 1
        run_of = walk_runs(order[:738])
        assert max(run_of.values()) == 2

        def masked(values):
            return [values[a] if mask >> a & 1 else (0, 0) for a in range(4)]

        for m in range(1, burst["nsym"] + 1):
            thp, sgp, weighted = burst["preds"].get(m - 2, (0, 0, 0)) if m >= 3 else (0, 0, 0)
            lost = m in burst["lost"]
            phase0, rate, slope = burst["residual"]
            common = thp / 65536.0 + phase0 + rate * m
            ramp = sgp / 1048576.0 + slope
            truth = {f: rotate_turns(chan[f], common + ramp * f) for f in used_freqs()}
            values = {}
            for f in used_freqs():
                is_pilot, sign = pilot_of(f)
                if is_pilot:
                    data = 1 - 2 * sign
                else:
                    data = (rng.choice([-1, 1]) + 1j * rng.choice([-1, 1])) / np.sqrt(2)
                values[f] = truth[f] * data
            spec = spectrum(values, m)
            thp_next, sgp_next, weighted_next = burst["preds"].get(m, (0, 0, 0))
            sym_lines.append(f"1 {burst['tag']} {burst['serial']} {m} {burst['nsym']} "
                             f"{int(lost)} {mask} {backoff} {eps} {burst['ifo_valid']} "
                             f"{burst['fast']} {burst['timed']} {start} {thp_next % 65536} "
                             f"{sgp_next} {weighted_next} {context}")
            for b in range(N):
                spec_lines.append(" ".join(f"{int(v.real)} {int(v.imag)}" for v in spec[b]))

            out_lost = int(lost or not good)
            expect_lines.append(f"S {burst['tag']} {m} {out_lost} {start} "
                                f"{csi_ref if good else 0}")
            ymap = {}
            for f in used_freqs():
                ymap[f] = [quarter((int(v.real), int(v.imag)), -eps * m)
                           for v in spec[(f + eps) % N]]

            exact = {}
            if not out_lost:
                # running phase over the outer pilots in walk order
                observed = []
                for k, f in enumerate(walk_pilots):
                    h = masked([table_rotate(v, angle_of(f, sgp) + thp) for v in store[f]])
                    sign = 1 - 2 * pilot_of(f)[1]
                    restart = k == 0 or run_of[walk_pilots[k - 1]] != run_of[f]
                    observed.append((sign, list(zip(h, ymap[f])), restart))
                if burst["leak"]:
                    phases = running_phases(observed, burst["leak"], burst["weight"], weighted,
                                            csi_ref)
                else:
                    phases = [0] * NUM_OUTER_PILOTS
                # the pilots passed and the next one, or only those passed when
                # the next one lies across a jump of the walk
                passed = 0
                for f in order[:738]:
                    is_pilot, _ = pilot_of(f)
                    if is_pilot:
                        c = 0
                        passed += 1
                    elif m == 1 and passed == 0:
                        c = 0
                    elif passed < NUM_OUTER_PILOTS and run_of[walk_pilots[passed]] == run_of[f]:
                        c = phases[passed]
                    elif passed > 0:
                        c = phases[passed - 1]
                    else:
                        c = 0
                    h = masked([table_rotate(v, angle_of(f, sgp) + thp + c) for v in store[f]])
                    exact[f] = (h, csi_of[f])
                    # the same estimate without its running phase, for the record
                    if burst["leak"] and not is_pilot:
                        summary["turned"] += int(c != 0)
                        fixed = masked([table_rotate(v, angle_of(f, sgp) + thp)
                                        for v in store[f]])
                        summary["fixed_err"] += sum(abs(complex(*fixed[a]) - truth[f][a]) ** 2
                                                    - abs(complex(*h[a]) - truth[f][a]) ** 2
                                                    for a in range(4) if mask >> a & 1)

                # inner region from anchors and pilots
                points = []
                for f in tables.POINTS:
                    if f in tables.ANCHORS:
                        c = phases[walk_pilots.index(f)]
                        points.append([table_rotate(v, angle_of(f, sgp + turn) + thp + c)
                                       for v in store[f]])
                    else:
                        flip = 2 if pilot_of(f)[1] else 0
                        points.append([table_rotate(quarter(v, flip), angle_of(f, turn))
                                       for v in ymap[f]])
                for f in [f for f in range(-71, 72) if f != 0]:
                    base, coef = tables.interpolator(f)
                    h = []
                    for a in range(4):
                        acc = [sum(coef[t] * points[base + t][a][part] for t in range(4))
                               for part in (0, 1)]
                        value = tuple(saturate(round_up(v, tables.COEF_FRAC), 16) for v in acc)
                        h.append(table_rotate(value, angle_of(f, -turn)))
                    h = masked(h)
                    exact[f] = (h, sum(re * re + im * im for re, im in h) >> 2)

            # linear interpolation without slope removal, for the record
            grid = [-80, -64, -48, -32, -16, 1, 17, 33, 49, 65, 81]
            for f in [f for f in range(-71, 72) if f != 0]:
                left = max(g for g in grid if g <= f)
                right = min(g for g in grid if g > f)
                weight = (f - left) / (right - left)

                def seen(g):
                    if g in (-80, 81):
                        return np.array([complex(*v) for v in store[g]])
                    _, sign = pilot_of(g)
                    return np.array([complex(*v) for v in ymap[g]]) * (1 - 2 * sign)
                linear = (1 - weight) * seen(left) + weight * seen(right)
                for a in range(4):
                    if mask >> a & 1 and good and not lost:
                        summary["linear_err"] += abs(linear[a] - truth[f][a]) ** 2

            for f in order:
                is_pilot, sign = pilot_of(f)
                first = int(f == order[0])
                final = int(f == 71)
                if out_lost:
                    y = [(0, 0)] * 4
                    h = [(0, 0)] * 4
                    csi = 0
                else:
                    y = ymap[f]
                    h, csi = exact[f]
                    region = "outer" if abs(f) >= 72 else "inner"
                    for a in range(4):
                        if mask >> a & 1:
                            summary[region + "_err"] += abs(complex(*h[a]) - truth[f][a]) ** 2
                            summary[region + "_pow"] += abs(truth[f][a]) ** 2
                ht = truth[f] * np.array([mask >> a & 1 for a in range(4)])
                fields = [f, is_pilot, sign, first, final]
                fields += [v for pair in y for v in pair]
                fields += [v for pair in h for v in pair]
                line = " ".join(str(v) for v in fields)
                line += " " + " ".join(f"{v:.2f}" for c in ht for v in (c.real, c.imag))
                line += f" {int(csi)}"
                expect_lines.append(line)

    with open(os.path.join(outdir, "symbols.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{len(sym_lines)}\n" + "\n".join(sym_lines) + "\n")
    with open(os.path.join(outdir, "spec.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(spec_lines) + "\n")
    with open(os.path.join(outdir, "expect.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(expect_lines) + "\n")

    outer = 10 * np.log10(summary["outer_err"] / summary["outer_pow"])
    inner = 10 * np.log10(summary["inner_err"] / summary["inner_pow"])
    linear = 10 * np.log10(summary["linear_err"] / summary["inner_pow"])
    fixed = 10 * np.log10((summary["outer_err"] + summary["fixed_err"]) / summary["outer_pow"])
    print(f"model error: outer {outer:.1f} dB, inner {inner:.1f} dB, "
          f"linear without slope removal {linear:.1f} dB")
    # A running phase that stays at zero would leave the check without a case
    running_ok = summary["turned"] > 0 and fixed > outer
    print(f"running phase: {summary['turned']} outer data subcarriers turned, outer error "
          f"{fixed:.1f} dB without it, {'PASS' if running_ok else 'FAIL'}")

    # The tables against linear interpolation on a flat channel
    flat_design, flat_linear = flat_inner_error(np.random.default_rng(SEED + 1), coef_table)
    flat_ok = flat_design <= flat_linear + FLAT_MARGIN_DB
    print(f"flat channel at {FLAT_SNR_DB:.0f} dB: interpolator {flat_design:.1f} dB, "
          f"linear after slope removal {flat_linear:.1f} dB, "
          f"{'PASS' if flat_ok else 'FAIL'} (margin {FLAT_MARGIN_DB} dB)")
    return 0 if stability.returncode == 0 and flat_ok and running_ok else 1


if __name__ == "__main__":
    sys.exit(main())
