#!/usr/bin/env python3
# =============================================================================
# gen.py : fine timing vectors and exact expected results
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import numerology  # noqa: E402
from numerology import CP, N, NUM_ANT  # noqa: E402

# -----------------------------------------------------------------------------
# Numerology
# -----------------------------------------------------------------------------
P1_TERMS = 383
P2_TERMS = 127
WRAP = 1 << 32
RAW_MAX = 2047
RAW_MIN = -2048
MARGIN = 24


# -----------------------------------------------------------------------------
# Training symbol
# -----------------------------------------------------------------------------
def training_symbol():
    symbol = numerology.training_symbol()
    n = np.arange(1, 384)
    assert np.allclose(symbol[768 - n], np.conj(symbol[n]))
    return symbol


def data_symbol(rng):
    spectrum = np.zeros(N, dtype=complex)
    used = np.r_[1:441, N - 440:N]
    spectrum[used] = 1.33 * (rng.choice([-1, 1], used.size)
                             + 1j * rng.choice([-1, 1], used.size)) / np.sqrt(2)
    return np.fft.ifft(spectrum)


# -----------------------------------------------------------------------------
# Channel and quantization
# -----------------------------------------------------------------------------
def burst_samples(rng, case, length, start):
    """Signal of every antenna on local indices 0..length-1, burst at start."""
    train = training_symbol()
    parts = [train[-CP:], train]
    for _ in range(2):
        data = data_symbol(rng)
        parts += [data[-CP:], data]
    tx = np.concatenate(parts)
    tx_start = start - CP
    scale = case.get("scale", 16 * 7750.0)
    signal = np.zeros((NUM_ANT, length), dtype=complex)
    noise_power = scale ** 2 * np.mean(np.abs(train) ** 2) / 10 ** (case["snr"] / 10)
    taps = case.get("taps", [1.0])
    for ant in range(NUM_ANT):
        gain = case["gains"][ant]
        rx = np.zeros(length, dtype=complex)
        if case.get("burst", True) and gain != 0:
            profile = np.array(taps, dtype=complex)
            if len(taps) > 1:
                profile = profile * np.exp(2j * np.pi * rng.random(len(taps)))
                profile[0] = taps[0]
            path = np.convolve(tx, profile)[: tx.size] * gain * scale
            lo = max(0, tx_start)
            hi = min(length, tx_start + tx.size)
            rx[lo:hi] = path[lo - tx_start: hi - tx_start]
        k = np.arange(length)
        phase0 = 2 * np.pi * rng.random()
        rx = rx * np.exp(1j * (2 * np.pi * case["eps"] * k / N + phase0))
        rx += np.sqrt(noise_power / 2) * (rng.standard_normal(length)
                                          + 1j * rng.standard_normal(length))
        signal[ant] = rx
    return signal


def quantize(signal):
    raw_re = np.clip(np.round(signal.real / 16), RAW_MIN, RAW_MAX).astype(np.int64)
    raw_im = np.clip(np.round(signal.imag / 16), RAW_MIN, RAW_MAX).astype(np.int64)
    clip = ((raw_re == RAW_MIN) | (raw_re == RAW_MAX)
            | (raw_im == RAW_MIN) | (raw_im == RAW_MAX))
    return raw_re * 16, raw_im * 16, clip


# -----------------------------------------------------------------------------
# Exact reference
# -----------------------------------------------------------------------------
def expected(case, re, im, clip, base):
    win = case["win"]
    mask = case["mask"]
    first = (case["centre"] - win // 2) % WRAP
    local0 = (first - base) % WRAP
    n = np.arange(1, P1_TERMS + 1)
    m = np.arange(1, P2_TERMS + 1)
    results = []
    for k in range(win):
        d = local0 + k
        p1 = []
        r = []
        for ant in range(NUM_ANT):
            ar, ai = re[ant, d + n], im[ant, d + n]
            br, bi = re[ant, d + 768 - n], im[ant, d + 768 - n]
            pr = int(np.sum(ar * br - ai * bi))
            pi = int(np.sum(ar * bi + ai * br))
            p1.append((pr, pi))
            r.append(int(np.sum(ar * ar + ai * ai)))
        num = sum(p1[a][0] ** 2 + p1[a][1] ** 2 for a in range(NUM_ANT) if mask >> a & 1)
        den = sum(r[a] ** 2 for a in range(NUM_ANT) if mask >> a & 1)
        results.append((num, den, p1, r))

    best = 0
    for k in range(1, win):
        if results[k][0] * results[best][1] > results[best][0] * results[k][1]:
            best = k
    num, den, p1, r = results[best]
    assert den > 0
    d = local0 + best

    s_re = 0
    s_im = 0
    for ant in range(NUM_ANT):
        if not mask >> ant & 1:
            continue
        ar, ai = re[ant, d + 768 + m], im[ant, d + 768 + m]
        br, bi = re[ant, d + 1024 - m], im[ant, d + 1024 - m]
        qr = int(np.sum(ar * br - ai * bi))
        qi = int(np.sum(ar * bi + ai * br))
        pr, pi = p1[ant]
        s_re += pr * qr + pi * qi
        s_im += pr * qi - pi * qr
    eps = np.arctan2(float(s_im), float(s_re)) / (2 * np.pi) * 65536.0

    metric = min(0xFFFF, (num << 16) // den)
    passed = int((num << 16) >= case["thresh"] * den)
    max_r = max([r[a] for a in range(NUM_ANT) if mask >> a & 1], default=0)
    power = []
    clips = []
    dead = 0
    sat = 0
    for ant in range(NUM_ANT):
        if not mask >> ant & 1:
            power.append(0)
            clips.append(0)
            continue
        power.append(min(r[ant] >> 20, 0xFFFF))
        count = min(1023, int(np.sum(clip[ant, d + 1: d + 1024])))
        clips.append(count)
        if (r[ant] << case["dead_shift"]) < max_r:
            dead |= 1 << ant
        if count > case["sat_limit"]:
            sat |= 1 << ant
    top = max_r.bit_length() - 1
    fft_exp = 0 if max_r == 0 or top <= 22 else min(10, (top - 21) >> 1)
    timing = (first + best) % WRAP
    return dict(timing=timing, passed=passed, metric=metric, power=power,
                clips=clips, dead=dead, sat=sat, fft_exp=fft_exp, eps=eps,
                best=best)


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def rayleigh(rng):
    return list((rng.standard_normal(NUM_ANT) + 1j * rng.standard_normal(NUM_ANT))
                / np.sqrt(2))


def build_cases(rng):
    flat = [1, 1j, -1, -1j]
    multipath = [1.0, 0.45, 0.0, 0.25, 0.0, 0.0, 0.12]
    cases = [
        dict(name="flat_eps0p7_30db", gains=flat, eps=0.7, snr=30, win=64, start=20000,
             offset=0),
        dict(name="rayleigh_eps5p7_10db", gains=rayleigh(rng), eps=5.7, snr=10, win=64,
             start=21111, offset=5, taps=multipath),
        dict(name="rayleigh_eps0p7_10db", gains=rayleigh(rng), eps=0.7, snr=10, win=64,
             start=30001, offset=-7, taps=multipath),
        dict(name="flat_eps5p7_30db_win32", gains=flat, eps=5.7, snr=30, win=32,
             start=40002, offset=3),
        dict(name="win2", gains=rayleigh(rng), eps=-0.31, snr=30, win=2, start=50003,
             offset=0),
        dict(name="dead_and_clipped", gains=[1, 6.0, 0, 0.8j], eps=0.2, snr=30, win=64,
             start=60004, offset=-2, sat_limit=16),
        dict(name="mask_0101", gains=rayleigh(rng), eps=-2.45, snr=20, win=64, start=70005,
             offset=4, mask=0b0101),
        dict(name="mask_1000_win34", gains=rayleigh(rng), eps=1.2, snr=25, win=34,
             start=72005, offset=-9, mask=0b1000),
        dict(name="wrap_4096", gains=rayleigh(rng), eps=0.45, snr=30, win=64,
             start=4096 * 7 - 500, offset=1),
        dict(name="wrap_2e32", gains=rayleigh(rng), eps=-0.45, snr=30, win=64,
             start=WRAP - 600, offset=0),
        dict(name="wrap_2e32_centre", gains=flat, eps=3.3, snr=30, win=64,
             start=WRAP + 16, offset=-1),
        dict(name="ramp_written", gains=rayleigh(rng), eps=0.7, snr=30, win=64, start=80006,
             offset=2, ramp=True),
        dict(name="ramp_written_win32", gains=rayleigh(rng), eps=-0.1, snr=30, win=32,
             start=81007, offset=-3, ramp=True),
        dict(name="noise_only", gains=[1, 1, 1, 1], eps=0.0, snr=30, win=64, start=90007,
             offset=0, burst=False),
        dict(name="full_scale_random", full_scale=True, eps=0.0, snr=30, win=64,
             start=100008, offset=0),
        dict(name="all_equal_tie", constant=True, eps=0.0, snr=30, win=64,
             start=110009, offset=0, dead_shift=0, sat_limit=1023),
        dict(name="all_equal_tie_sat", constant=True, eps=0.0, snr=30, win=64,
             start=110009, offset=0, dead_shift=15, sat_limit=1022),
        dict(name="abort_early", gains=rayleigh(rng), eps=0.7, snr=30, win=64, start=120010,
             offset=0, abort=600),
        dict(name="after_abort", gains=rayleigh(rng), eps=0.7, snr=30, win=64, start=120010,
             offset=1),
        dict(name="abort_late", gains=rayleigh(rng), eps=0.7, snr=30, win=64, start=130011,
             offset=0, abort=3300),
        dict(name="after_abort_late", gains=rayleigh(rng), eps=-0.6, snr=30, win=64,
             start=130011, offset=0),
    ]
    for index in range(8):
        win = int(rng.integers(1, 33)) * 2
        cases.append(dict(name=f"random_{index}", gains=rayleigh(rng),
                          eps=float(rng.uniform(-8, 8)), snr=float(rng.uniform(10, 30)),
                          win=win, start=int(rng.integers(0, WRAP)),
                          offset=int(rng.integers(-win // 2, win // 2)),
                          taps=multipath, ramp=bool(index % 3 == 0)))
    return cases


def write_case(outdir, index, case, rng, handle):
    win = case["win"]
    case.setdefault("mask", 0xF)
    case.setdefault("thresh", 0x4000)
    case.setdefault("dead_shift", 4)
    case.setdefault("sat_limit", 16)
    true_start = case["start"] % WRAP
    case["centre"] = (true_start + case["offset"]) % WRAP
    first = (case["centre"] - win // 2) % WRAP
    base = (first - MARGIN) % WRAP & ~1
    length = (win + 1024 + 2 * MARGIN + 1) & ~1
    start_local = (true_start - base) % WRAP

    if case.get("full_scale"):
        re = rng.choice([-32768, 32767, -16, 16], (NUM_ANT, length)).astype(np.int64)
        im = rng.choice([-32768, 32767, -32752, 512], (NUM_ANT, length)).astype(np.int64)
        clip = rng.random((NUM_ANT, length)) < 0.3
    elif case.get("constant"):
        re = np.full((NUM_ANT, length), -32768, dtype=np.int64)
        im = np.full((NUM_ANT, length), -32768, dtype=np.int64)
        clip = np.ones((NUM_ANT, length), dtype=bool)
    else:
        signal = burst_samples(rng, case, length, start_local)
        re, im, clip = quantize(signal)

    result = expected(case, re, im, clip, base)

    path = os.path.join(outdir, f"samples_{index}.txt")
    with open(path, "w") as out:
        for i in range(length):
            values = []
            flags = 0
            for ant in range(NUM_ANT):
                values += [int(re[ant, i]), int(im[ant, i])]
                flags |= int(clip[ant, i]) << ant
            out.write(" ".join(str(v) for v in values) + f" {flags}\n")

    # Ramp cases start with samples written up to about the true T0 plus the
    # listen hold-off, so the clip span and P2 of late candidates must wait.
    if case.get("ramp"):
        written = (true_start + 1023 - 40 - base) % WRAP
        written = max(0, min(written, length)) & ~1
    else:
        written = length
    fields = [
        index, case["centre"], win, case["mask"], case["thresh"], case["dead_shift"],
        case["sat_limit"], base, length, written, case.get("abort", 0),
        result["timing"], result["passed"], result["metric"], *result["power"],
        *result["clips"], result["dead"], result["sat"], result["fft_exp"],
    ]
    handle.write(" ".join(str(int(v)) for v in fields) + f" {result['eps']:.4f} "
                 + case["name"] + "\n")
    return result


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(1729)
    cases = build_cases(rng)

    # threshold and clip limit boundaries on the data of earlier cases
    cases.insert(1, dict(cases[0], name="thresh_at_metric"))
    cases.insert(2, dict(cases[0], name="thresh_above_metric"))
    clipped = next(i for i, c in enumerate(cases) if c["name"] == "dead_and_clipped")
    cases.insert(clipped + 1, dict(cases[clipped], name="sat_at_limit"))

    with open(os.path.join(outdir, "cases.txt"), "w") as handle:
        handle.write(f"{len(cases)}\n")
        first_metric = None
        clip_counts = None
        for index, case in enumerate(cases):
            seed = 1000 + index
            if case["name"] in ("thresh_at_metric", "thresh_above_metric"):
                seed = 1000
            if case["name"] == "sat_at_limit":
                seed = 1000 + index - 1
            case_rng = np.random.default_rng(seed)
            if case["name"] == "thresh_at_metric":
                case["thresh"] = first_metric
            if case["name"] == "thresh_above_metric":
                case["thresh"] = min(0xFFFF, first_metric + 1)
            if case["name"] == "sat_at_limit":
                case["sat_limit"] = clip_counts[1]
            result = write_case(outdir, index, case, case_rng, handle)
            if index == 0:
                first_metric = result["metric"]
            if case["name"] == "dead_and_clipped":
                clip_counts = result["clips"]
            print(f"{index:2d} {case['name']:24s} win {case['win']:2d} best {result['best']:2d} "
                  f"metric {result['metric']:5d} pass {result['passed']} eps {result['eps']:9.1f} "
                  f"dead {result['dead']:x} sat {result['sat']:x} exp {result['fft_exp']}")


if __name__ == "__main__":
    main()
