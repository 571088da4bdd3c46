#!/usr/bin/env python3
# =============================================================================
# gen.py : spectra, estimates and loop check for the estimator
# =============================================================================
import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
import gen_chest_tables as tables  # noqa: E402

N = 1024
SEED = 20261220
SNR_DB = 30.0
FLAT_SNR_DB = 40.0
FLAT_MARGIN_DB = 1.5
H_RMS = 2500.0
TAPS = 25
CENTRE = tables.CENTRE

# Bursts in order. slopes maps a data symbol m to the slope update that the
# tracking loop sends after it (applied from m + 2). A fast burst is written
# at one bin per cycle and taken by an equalizer that never stalls. A timed
# burst is written at one bin per four cycles, its reads are refused only in
# write cycles, as in the spectrum buffer, and the equalizer never stalls.
# The equalizer stops taking outputs for a while from the first output of a
# stalled burst's last data symbol, so the next training symbol waits for it.
BURSTS = [
    dict(tag=1, serial=3, eps=0, nsym=4, mask=0xF, backoff=8, train_lost=0, ifo_valid=1,
         lost=[], slopes={}, fast=1, timed=0, stall=0),
    dict(tag=2, serial=4, eps=5, nsym=4, mask=0xB, backoff=8, train_lost=0, ifo_valid=1,
         lost=[], slopes={1: 40, 2: -12}, fast=0, timed=0, stall=1),
    dict(tag=3, serial=5, eps=-7, nsym=4, mask=0xF, backoff=8, train_lost=0, ifo_valid=1,
         lost=[2], slopes={}, fast=0, timed=0, stall=0),
    dict(tag=4, serial=6, eps=2, nsym=2, mask=0xF, backoff=8, train_lost=1, ifo_valid=0,
         lost=[], slopes={}, fast=0, timed=0, stall=0),
    dict(tag=5, serial=7, eps=1, nsym=1, mask=0xF, backoff=8, train_lost=0, ifo_valid=0,
         lost=[], slopes={}, fast=0, timed=0, stall=0),
    dict(tag=6, serial=8, eps=-300, nsym=2, mask=0x7, backoff=16, train_lost=0, ifo_valid=1,
         lost=[], slopes={}, fast=1, timed=0, stall=0),
    dict(tag=7, serial=9, eps=-70, nsym=2, mask=0xF, backoff=8, train_lost=0, ifo_valid=1,
         lost=[], slopes={}, fast=0, timed=1, stall=0),
    dict(tag=0, serial=10, eps=511, nsym=1, mask=0xF, backoff=8, train_lost=0, ifo_valid=1,
         lost=[], slopes={}, fast=0, timed=1, stall=0),
    dict(tag=1, serial=11, eps=-512, nsym=2, mask=0xD, backoff=8, train_lost=0, ifo_valid=1,
         lost=[], slopes={}, fast=0, timed=1, stall=0),
]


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


def smooth_run(values):
    out = list(values)
    for i in range(1, len(values) - 1):
        out[i] = (values[i - 1] + 2 * values[i] + values[i + 1]) / 4
    return out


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
               "linear_err": 0.0}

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
        sym_lines.append(f"0 {burst['tag']} {burst['serial']} 0 {burst['nsym']} "
                         f"{burst['train_lost']} {mask} {backoff} {eps} {burst['ifo_valid']} "
                         f"{burst['fast']} {burst['timed']} {start} 0 {burst['stall']}")
        for b in range(N):
            spec_lines.append(" ".join(f"{int(v.real)} {int(v.imag)}" for v in train_spec[b]))

        # model of the stored estimate
        stored = {}
        for run in (range(72, 441), range(-440, -71)):
            freqs = list(run)
            ls = [train_spec[(f + eps) % N] / TRAIN_X[f] for f in freqs]
            for f, value in zip(freqs, smooth_run(ls)):
                value = np.array([value[a] if mask >> a & 1 else 0 for a in range(4)])
                stored[f] = np.clip(np.round(value.real), -32768, 32767) + \
                    1j * np.clip(np.round(value.imag), -32768, 32767)
        csi_of = {f: np.floor(np.sum(np.abs(v) ** 2) / 4) for f, v in stored.items()}
        csi_ref = np.floor(sum(csi_of.values()) / len(csi_of))

        slope_sum = 0
        for m in range(1, burst["nsym"] + 1):
            if m - 2 in burst["slopes"]:
                slope_sum += burst["slopes"][m - 2]
            lost = m in burst["lost"]
            truth = {f: rotate_turns(chan[f], slope_sum * f / 1048576.0) for f in used_freqs()}
            values = {}
            data = {}
            for f in used_freqs():
                is_pilot, sign = pilot_of(f)
                if is_pilot:
                    data[f] = 1 - 2 * sign
                else:
                    data[f] = (rng.choice([-1, 1]) + 1j * rng.choice([-1, 1])) / np.sqrt(2)
                values[f] = truth[f] * data[f]
            spec = spectrum(values, m)
            upd = burst["slopes"].get(m, 0)
            sym_lines.append(f"1 {burst['tag']} {burst['serial']} {m} {burst['nsym']} "
                             f"{int(lost)} {mask} {backoff} {eps} {burst['ifo_valid']} "
                             f"{burst['fast']} {burst['timed']} {start} {upd} "
                             f"{burst['stall']}")
            for b in range(N):
                spec_lines.append(" ".join(f"{int(v.real)} {int(v.imag)}" for v in spec[b]))

            out_lost = int(lost or not good)
            expect_lines.append(f"S {burst['tag']} {m} {out_lost} {start} "
                                f"{int(csi_ref) if good else 0}")
            turn = 1j ** (-(eps * m) % 4)
            ymap = {f: spec[(f + eps) % N] * turn for f in used_freqs()}

            # inner region model
            slope_turns = slope_sum / 1048576.0
            centre = (backoff + CENTRE) / N
            points = []
            for freq in tables.POINTS:
                if freq in tables.ANCHORS:
                    points.append(rotate_turns(stored[freq], freq * (slope_turns + centre)))
                else:
                    _, sign = pilot_of(freq)
                    points.append(rotate_turns(ymap[freq] * (1 - 2 * sign), freq * centre))
            inner = {}
            for f in [f for f in range(-71, 72) if f != 0]:
                base, coef = coef_table[f]
                value = sum(coef[t] * points[base + t] for t in range(4))
                value = rotate_turns(value, -f * centre)
                inner[f] = np.array([value[a] if mask >> a & 1 else 0 for a in range(4)])

            # linear interpolation without slope removal, for the record
            grid = [-80, -64, -48, -32, -16, 1, 17, 33, 49, 65, 81]
            for f in [f for f in range(-71, 72) if f != 0]:
                left = max(g for g in grid if g <= f)
                right = min(g for g in grid if g > f)
                weight = (f - left) / (right - left)

                def observed(g):
                    if g in (-80, 81):
                        return stored[g]
                    _, sign = pilot_of(g)
                    return ymap[g] * (1 - 2 * sign)
                linear = (1 - weight) * observed(left) + weight * observed(right)
                for a in range(4):
                    if mask >> a & 1 and good and not lost:
                        summary["linear_err"] += abs(linear[a] - truth[f][a]) ** 2

            for f in order:
                is_pilot, sign = pilot_of(f)
                first = int(f == order[0])
                final = int(f == 71)
                if out_lost:
                    y = np.zeros(4, complex)
                    h = np.zeros(4, complex)
                    csi = 0
                else:
                    y = ymap[f]
                    if abs(f) >= 72:
                        h = rotate_turns(stored[f], f * slope_turns)
                        csi = csi_of[f]
                    else:
                        h = inner[f]
                        csi = np.floor(np.sum(np.abs(h) ** 2) / 4)
                    region = "outer" if abs(f) >= 72 else "inner"
                    for a in range(4):
                        if mask >> a & 1:
                            summary[region + "_err"] += abs(h[a] - truth[f][a]) ** 2
                            summary[region + "_pow"] += abs(truth[f][a]) ** 2
                ht = truth[f] * np.array([mask >> a & 1 for a in range(4)])
                fields = [f, is_pilot, sign, first, final]
                fields += [int(v) for c in y for v in (c.real, c.imag)]
                line = " ".join(str(v) for v in fields)
                line += " " + " ".join(f"{v:.2f}" for c in h for v in (c.real, c.imag))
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
    print(f"model error: outer {outer:.1f} dB, inner {inner:.1f} dB, "
          f"linear without slope removal {linear:.1f} dB")

    # The tables against linear interpolation on a flat channel
    flat_design, flat_linear = flat_inner_error(np.random.default_rng(SEED + 1), coef_table)
    flat_ok = flat_design <= flat_linear + FLAT_MARGIN_DB
    print(f"flat channel at {FLAT_SNR_DB:.0f} dB: interpolator {flat_design:.1f} dB, "
          f"linear after slope removal {flat_linear:.1f} dB, "
          f"{'PASS' if flat_ok else 'FAIL'} (margin {FLAT_MARGIN_DB} dB)")
    return 0 if stability.returncode == 0 and flat_ok else 1


if __name__ == "__main__":
    sys.exit(main())
