#!/usr/bin/env python3
# =============================================================================
# gen.py : fine timing vectors and exact expected results
# =============================================================================

import math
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
EARLY_LIMIT = 48
OVERDRIVE_LIMIT = 8
TONE_FREQ = 0.0917
# Reduced widths of the contrast comparison (architecture specification, 9.5.7)
CONTRAST_DEN_BITS = 84
CONTRAST_NUM_BITS = 83
# Angle of the fine engine (architecture specification, 9.5.11): sums
# shifted until the larger part fits 22 bits, 24-bit vectoring CORDIC with 20
# iterations, 13 guard bits on x and y, 7 below the 16-bit angle
ANGLE_KEEP_BITS = 22
CORDIC_ITERATIONS = 20
CORDIC_GUARD = 13
CORDIC_ANGLE_GUARD = 7
TURN = 1 << 16
# Reset value of RX_TUNE.BACKOFF (interface specification, section 4.2)
BACKOFF_DEFAULT = 8
# Reset values of TRACK_CFG (interface specification, section 4.2)
CP_WEIGHT_DEFAULT = 16
CP_LIMIT_DEFAULT = 80
GAMMA_RADIUS = 50000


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
        if "tone" in case:
            level = scale * np.sqrt(np.mean(np.abs(train) ** 2)) * 10 ** (case["tone"] / 20)
            tone_phase = 2 * np.pi * (0.29 + 0.37 * ant)
            rx += level * np.exp(1j * (2 * np.pi * TONE_FREQ * k + tone_phase))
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
def wrap16(value):
    return ((value + TURN // 2) % TURN) - TURN // 2


def vector_angle(x, y):
    """Vectoring CORDIC angle of (x, y) in 2^-16 turns, rounded half up."""
    unit = 1 << (16 + CORDIC_ANGLE_GUARD)
    z = 0
    if x < 0:
        if y >= 0:
            x, y, z = y, -x, unit // 4
        else:
            x, y, z = -y, x, -(unit // 4)
    x <<= CORDIC_GUARD
    y <<= CORDIC_GUARD
    for i in range(CORDIC_ITERATIONS):
        step = math.floor(math.atan(2.0 ** -i) / (2 * math.pi) * unit + 0.5)
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
    return wrap16((z + (1 << (CORDIC_ANGLE_GUARD - 1))) >> CORDIC_ANGLE_GUARD)


def sum_angle(s_re, s_im):
    """Angle of an exact sum after the engine's normalization shift."""
    shift = max(0, (abs(s_re) | abs(s_im)).bit_length() - ANGLE_KEEP_BITS)
    return vector_angle(s_re >> shift, s_im >> shift)


def applied_fraction(case, eps_frac, burst_mask):
    """eps_applied and cp_used of the fine engine from the request's fields."""
    g_re, g_im = case["gamma"]
    theta = 0 if (g_re, g_im) == (0, 0) else sum_angle(g_re, g_im)
    d = wrap16(theta - eps_frac)
    weight = case["cp_weight"]
    use = (weight != 0 and burst_mask >> case["listen_ant"] & 1 and not case["cp_clip"]
           and (g_re, g_im) != (0, 0) and abs(d) <= case["cp_limit"] * 64)
    applied = eps_frac + ((d * weight + 8) >> 4) if use else eps_frac
    return applied, int(bool(use)), d


def gamma_at(angle, radius=GAMMA_RADIUS):
    """17-bit Gamma whose CORDIC angle is exactly angle (2^-16 turns)."""
    phi = 2 * math.pi * angle / TURN
    x0 = int(round(radius * math.cos(phi)))
    y0 = int(round(radius * math.sin(phi)))
    for reach in range(8):
        for dx in range(-reach, reach + 1):
            for dy in range(-reach, reach + 1):
                if vector_angle(x0 + dx, y0 + dy) == wrap16(angle):
                    return x0 + dx, y0 + dy
    raise AssertionError(f"no Gamma at angle {angle}")


def contrast_test(case, num, den, sum_num, sum_den):
    """Interface specification 3.6, with the rounding band of the reduced compare."""
    contrast = case["contrast"]
    left = 4 * num * sum_den
    right = contrast * den * sum_num
    passed = contrast == 0 or left >= right
    # Inside the band the reduced operands may reject a pass. Only an exact
    # tie that loses no bit in the reduction is allowed there.
    den_drop = max(0, sum_den.bit_length() - CONTRAST_DEN_BITS)
    num_drop = max(0, (contrast * sum_num).bit_length() - CONTRAST_NUM_BITS)
    lossless = (sum_den % (1 << den_drop) == 0
                and (contrast * sum_num) % (1 << num_drop) == 0)
    if contrast != 0 and right > 0 and passed and (left - right) * (1 << 78) < right:
        assert left == right and lossless, f"{case['name']}: contrast inside the rounding band"
    ratio = 4 * num * sum_den / (den * sum_num) if den * sum_num > 0 else float("inf")
    return int(passed), ratio


def at_final_gain(case, index):
    """Architecture specification 9.5.5: at or after the recorded step, modulo 2^32."""
    if not case.get("step_valid"):
        return True
    return (index - case["step_index"]) % WRAP < WRAP // 2


def before_overdrive(case, index):
    """Interface specification 3.6: before the overdrive boundary, modulo 2^32."""
    if not case.get("overdrive_valid"):
        return False
    return (index - case["overdrive_index"]) % WRAP >= WRAP // 2


def gain_compensate(case, values, base):
    """Conditioning of samples before the recorded step (architecture specification,
    section 9.3): times round(2^14 10^(step_db / 20)), rounded half up, saturated."""
    g = int(round(2 ** 14 * 10 ** (case["step_db"] / 20.0)))
    out = values.copy()
    for i in range(values.shape[1]):
        if not at_final_gain(case, (base + i) % WRAP):
            out[:, i] = np.clip((values[:, i] * g + (1 << 13)) >> 14, -32768, 32767)
    return out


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

    # a zero denominator counts as 0 / 1 in the arg max and the threshold
    def ratio_den(k):
        return max(1, results[k][1])

    best = 0
    for k in range(1, win):
        if results[k][0] * ratio_den(best) > results[best][0] * ratio_den(k):
            best = k
    num, den, p1, r = results[best]
    d = local0 + best
    sum_num = sum(result[0] for result in results)
    sum_den = sum(result[1] for result in results)

    metric = min(0xFFFF, (num << 16) // max(1, den))
    metric_passed = (num << 16) >= case["thresh"] * max(1, den)
    contrast_passed, contrast_ratio = contrast_test(case, num, den, sum_num, sum_den)

    # saturation at the winner, then the dead test against every antenna of
    # the search mask, then fft_exp over the burst mask. An antenna is
    # saturated above SAT_LIMIT clips per 1,023 span samples at the final gain
    # (counting at least 128 such samples), above EARLY_LIMIT clips of
    # d^ - BACKOFF .. d^ + 1023 before the final gain, or above
    # OVERDRIVE_LIMIT clips of that range before the overdrive boundary
    # (the antenna-mask rule of interface specification 3.6).
    power = [0] * NUM_ANT
    clips = [0] * NUM_ANT
    early = [0] * NUM_ANT
    overdrive = [0] * NUM_ANT
    whole_clips = [0] * NUM_ANT
    rate_sat = 0
    early_sat = 0
    overdrive_sat = 0
    span = np.arange(d + 1, d + 1024)
    wide = np.arange(d - case["backoff"], d + 1024)
    assert wide[0] >= 0
    final = np.array([at_final_gain(case, (base + i) % WRAP) for i in span])
    wide_early = np.array([not at_final_gain(case, (base + i) % WRAP) for i in wide], dtype=bool)
    wide_over = np.array([before_overdrive(case, (base + i) % WRAP) for i in wide], dtype=bool)
    rate_span = max(128, int(np.sum(final)))
    for ant in range(NUM_ANT):
        if mask >> ant & 1:
            power[ant] = min(r[ant] >> 20, 0xFFFF)
            clips[ant] = min(1023, int(np.sum(clip[ant, span] & final)))
            early[ant] = int(np.sum(clip[ant, wide] & wide_early))
            overdrive[ant] = int(np.sum(clip[ant, wide] & wide_over))
            whole_clips[ant] = int(np.sum(clip[ant, span]))
            if clips[ant] * 1023 > case["sat_limit"] * rate_span:
                rate_sat |= 1 << ant
            if early[ant] > EARLY_LIMIT:
                early_sat |= 1 << ant
            if overdrive[ant] > OVERDRIVE_LIMIT:
                overdrive_sat |= 1 << ant
    sat = rate_sat | early_sat | overdrive_sat
    reference = max([r[a] for a in range(NUM_ANT) if (mask & ~sat) >> a & 1], default=0)
    dead = 0
    for ant in range(NUM_ANT):
        if mask >> ant & 1 and (r[ant] << case["dead_shift"]) < reference:
            dead |= 1 << ant
    burst_mask = mask & ~dead & ~sat
    if burst_mask == 0:
        fft_exp = -1
    else:
        top = max(r[a] for a in range(NUM_ANT) if burst_mask >> a & 1).bit_length() - 1
        fft_exp = 0 if top <= 22 else min(10, (top - 21) >> 1)

    # one antenna left after a loss, then the metric over the burst mask alone
    # when an antenna is saturated
    lost_antenna = sat != 0 or (case["job_mask"] & ~mask) != 0
    kept = [a for a in range(NUM_ANT) if burst_mask >> a & 1]
    single_cleared = lost_antenna and len(kept) == 1
    kept_num = sum(p1[a][0] ** 2 + p1[a][1] ** 2 for a in kept)
    kept_den = sum(r[a] ** 2 for a in kept)
    kept_margin = 4 * kept_num - 3 * kept_den
    metric_cleared = bool(kept) and sat != 0 and kept_margin < 0
    mask_cleared = int(single_cleared or metric_cleared)

    # fractional offset over the burst mask, over the search mask when that is empty
    angle_mask = burst_mask if burst_mask else mask
    s_re = 0
    s_im = 0
    for ant in range(NUM_ANT):
        if not angle_mask >> ant & 1:
            continue
        ar, ai = re[ant, d + 768 + m], im[ant, d + 768 + m]
        br, bi = re[ant, d + 1024 - m], im[ant, d + 1024 - m]
        qr = int(np.sum(ar * br - ai * bi))
        qi = int(np.sum(ar * bi + ai * br))
        pr, pi = p1[ant]
        s_re += pr * qr + pi * qi
        s_im += pr * qi - pi * qr
    eps = np.arctan2(float(s_im), float(s_re)) / (2 * np.pi) * 65536.0
    eps_exact = sum_angle(s_re, s_im)
    error = abs((eps_exact - eps + 32768) % 65536 - 32768)
    assert error < 1.0, f"{case['name']}: CORDIC model {eps_exact} against {eps:.2f}"
    eps_applied, cp_used, cp_diff = applied_fraction(case, eps_exact, burst_mask)

    timing = (first + best) % WRAP
    # a response flagged lost fails the search, the other fields stay as formed
    lost = int(case.get("lost_pair") is not None)
    passed = int(metric_passed and contrast_passed and not lost)
    return dict(timing=timing, passed=passed, metric=metric,
                power=power, clips=clips, dead=dead, sat=sat, fft_exp=fft_exp, eps=eps,
                best=best, contrast_ratio=contrast_ratio,
                metric_passed=int(metric_passed), contrast_passed=contrast_passed,
                whole_clips=whole_clips, early=early, rate_sat=rate_sat, lost=lost,
                overdrive=overdrive, early_sat=early_sat, overdrive_sat=overdrive_sat,
                eps_exact=eps_exact,
                eps_applied=eps_applied, cp_used=cp_used, cp_diff=cp_diff,
                burst_mask=burst_mask, mask_cleared=mask_cleared,
                single_cleared=int(single_cleared), metric_cleared=int(metric_cleared),
                kept_margin=kept_margin)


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
             start=60004, offset=-2, sat_limit=16, dead_shift=6),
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
        dict(name="all_equal_contrast_4", constant=True, eps=0.0, snr=30, win=64,
             start=110009, offset=0, dead_shift=0, sat_limit=1023, contrast=4),
        dict(name="all_equal_contrast_5", constant=True, eps=0.0, snr=30, win=64,
             start=110009, offset=0, dead_shift=0, sat_limit=1023, contrast=5),
        dict(name="tone_only", gains=[0, 0, 0, 0], eps=0.0, snr=30, win=64, start=140012,
             offset=3, burst=False, tone=0.0),
        dict(name="tone_only_contrast_off", gains=[0, 0, 0, 0], eps=0.0, snr=30, win=64,
             start=140012, offset=3, burst=False, tone=0.0, contrast=0),
        dict(name="burst_no_tone", gains=flat, eps=1.3, snr=25, win=64, start=150013,
             offset=-5),
        dict(name="burst_tone_m10db", gains=flat, eps=1.3, snr=25, win=64, start=150013,
             offset=-5, tone=-10.0),
        dict(name="burst_tone_equal", gains=rayleigh(rng), eps=-0.8, snr=25, win=64,
             start=160014, offset=6, tone=3.0),
        dict(name="clip_in_training", gains=[1, 0.9j, -1.1, 8.0], eps=0.4, snr=30, win=64,
             start=170015, offset=2),
        dict(name="step_inside_training", gains=flat, eps=0.3, snr=30, win=64, start=180016,
             offset=1, hot=[(100, 18.0)], step_db=-18),
        dict(name="steps_two_inside", gains=flat, eps=-0.6, snr=30, win=64, start=190017,
             offset=-3, hot=[(90, 10.0), (231, 8.0)], step_db=-8),
        dict(name="steps_two_strong", gains=flat, eps=-0.6, snr=30, win=64, start=190017,
             offset=-3, hot=[(120, 12.0), (301, 8.0)], step_db=-8),
        dict(name="step_odd_first", gains=flat, eps=0.3, snr=30, win=64, start=180016,
             offset=1, hot=[(100, 18.0)], step_db=-18, step_shift=-3,
             data_of="step_inside_training"),
        dict(name="step_before_window", gains=[1, 0.9j, -1.1, 8.0], eps=0.4, snr=30, win=64,
             start=170015, offset=2, hot=[(-300, 6.0)], step_db=-6),
        dict(name="step_after_training", gains=flat, eps=0.3, snr=30, win=64, start=200018,
             offset=0, hot=[(1030, 12.0)], step_db=-12),
        dict(name="step_final_clip", gains=[1, 0.9j, -1.1, 8.0], eps=0.4, snr=30, win=64,
             start=210019, offset=-1, hot=[(75, 18.0)], step_db=-18),
        dict(name="step_late_clip", gains=[1, 0.9j, -1.1, 8.0], eps=0.4, snr=30, win=64,
             start=230021, offset=1, hot=[(994, 6.0)], step_db=-6),
        dict(name="step_after_clip", gains=[1, 0.9j, -1.1, 8.0], eps=0.4, snr=30, win=64,
             start=240022, offset=0, hot=[(1030, 12.0)], step_db=-12),
        dict(name="step_wrap_2e32", gains=flat, eps=-0.45, snr=30, win=64, start=WRAP - 120,
             offset=0, hot=[(90, 18.0)], step_db=-18),
        dict(name="early_one_antenna", gains=[1, 0.9j, -1.1, 3.0], eps=0.4, snr=30, win=64,
             start=250023, offset=0, hot=[(300, 8.0)], step_db=-8),
        dict(name="early_above_limit", gains=flat, eps=0.3, snr=30, win=64, start=260024,
             offset=0, hot=[(EARLY_LIMIT + 1 - BACKOFF_DEFAULT, 60.0)], step_db=-30),
        dict(name="early_at_limit", gains=flat, eps=0.3, snr=30, win=64, start=260024,
             offset=0, hot=[(EARLY_LIMIT - BACKOFF_DEFAULT, 60.0)], step_db=-30,
             data_of="early_above_limit"),
        dict(name="step_at_range_first", gains=flat, eps=0.3, snr=30, win=64, start=260024,
             offset=0, hot=[(-BACKOFF_DEFAULT, 60.0)], step_db=-30,
             data_of="early_above_limit"),
        dict(name="step_in_head", gains=flat, eps=0.3, snr=30, win=64, start=270025,
             offset=0, hot=[(-10, 30.0)], step_db=-30),
        dict(name="lost_response", gains=flat, eps=0.7, snr=30, win=64, start=220020,
             offset=0, lost_pair=1),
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

    # Refinement by the cyclic-prefix estimate. cp_diff places Gamma at that
    # distance (2^-16 turns) from the exact eps_frac of the data's own case.
    base = "flat_eps0p7_30db"
    cases += [
        dict(cases[0], name="cp_weight16", data_of=base, cp_diff=1000),
        dict(cases[0], name="cp_weight8", data_of=base, cp_diff=-777, cp_weight=8),
        dict(cases[0], name="cp_weight0", data_of=base, cp_diff=1000, cp_weight=0),
        dict(cases[0], name="cp_weight1_round", data_of=base, cp_diff=-8, cp_weight=1),
        dict(cases[0], name="cp_limit_inside", data_of=base, cp_diff=1280, cp_limit=20),
        dict(cases[0], name="cp_limit_inside_neg", data_of=base, cp_diff=-1280, cp_limit=20),
        dict(cases[0], name="cp_limit_outside", data_of=base, cp_diff=1281, cp_limit=20),
        dict(cases[0], name="cp_limit_outside_neg", data_of=base, cp_diff=-1281, cp_limit=20),
        dict(cases[0], name="cp_limit_largest", data_of=base, cp_diff=-16320, cp_limit=255),
        dict(cases[0], name="cp_limit_zero", data_of=base, cp_diff=0, cp_limit=0),
        dict(cases[0], name="cp_clip", data_of=base, cp_diff=1000, cp_clip=1),
        dict(cases[0], name="cp_gamma_zero", data_of=base, gamma=(0, 0)),
        dict(cases[0], name="cp_gamma_zero_near", data_of=base, gamma=(0, -1)),
        dict(name="frac_p0p49", gains=flat, eps=0.49, snr=30, win=64, start=250023, offset=0),
        dict(name="frac_m0p49", gains=flat, eps=-0.49, snr=30, win=64, start=260024, offset=1),
    ]
    cases += [
        dict(cases[-2], name="cp_past_p0p5", data_of="frac_p0p49", cp_diff=900),
        dict(cases[-1], name="cp_past_m0p5", data_of="frac_m0p49", cp_diff=-900),
    ]
    clipped = next(c for c in cases if c["name"] == "dead_and_clipped")
    masked = next(c for c in cases if c["name"] == "mask_0101")
    cases += [
        dict(clipped, name="cp_listen_dead", data_of="dead_and_clipped", cp_diff=500,
             listen_ant=2),
        dict(clipped, name="cp_listen_saturated", data_of="dead_and_clipped", cp_diff=500,
             listen_ant=1),
        dict(clipped, name="cp_listen_kept", data_of="dead_and_clipped", cp_diff=500,
             listen_ant=3),
        dict(masked, name="cp_listen_unmasked", data_of="mask_0101", cp_diff=500, listen_ant=3),
    ]
    return cases + overdrive_cases() + mask_rule_cases()


def overdrive_cases():
    """Third saturation test. overdrive places the boundary that many samples
    after the true start, and clip_at forces full-scale samples (offset from
    the true start, antenna mask)."""
    flat = [1, 1j, -1, -1j]
    limit = OVERDRIVE_LIMIT
    common = dict(gains=flat, eps=0.3, snr=30, win=64, offset=0)
    mid = 500
    # the range d^ - BACKOFF .. d^ + 1023 holds BACKOFF + 1 samples ahead of the span
    edge = limit - BACKOFF_DEFAULT

    def forced(first, last, ants):
        return [(offset, ants) for offset in range(first, last + 1)]

    return [
        # all clipped from d^ - BACKOFF to a boundary in the head map range,
        # even and odd starts
        dict(common, name="overdrive_at_limit", start=280026, hot=[(edge, 60.0), (200, 6.0)],
             step_db=-6, overdrive=edge),
        dict(common, name="overdrive_above_limit", start=280026,
             hot=[(edge + 1, 60.0), (200, 6.0)], step_db=-6, overdrive=edge + 1,
             data_of="overdrive_at_limit"),
        dict(common, name="overdrive_wrap_at_limit", start=WRAP - 5,
             hot=[(edge, 60.0), (200, 6.0)], step_db=-6, overdrive=edge),
        dict(common, name="overdrive_wrap_above_limit", start=WRAP - 5,
             hot=[(edge + 1, 60.0), (200, 6.0)], step_db=-6, overdrive=edge + 1,
             data_of="overdrive_wrap_at_limit"),
        dict(common, name="overdrive_at_range_first", start=280026,
             hot=[(-BACKOFF_DEFAULT, 60.0), (200, 6.0)], step_db=-6, overdrive=-BACKOFF_DEFAULT,
             data_of="overdrive_at_limit"),
        # boundary before the span, inside the head map and beyond it, the
        # latter across 2^32 with clips in the span after it
        dict(common, name="overdrive_in_head_before_span", start=290027,
             hot=[(-10, 60.0), (150, 6.0)], step_db=-6, overdrive=-10,
             clip_at=forced(-9, 0, 0b0001)),
        dict(common, name="overdrive_wrap_before_span", start=WRAP + 10,
             hot=[(-40, 60.0), (150, 6.0)], step_db=-6, overdrive=-40,
             clip_at=forced(20, 31, 0b0001)),
        # boundary disabled, then enabled, on the same 29 clips
        dict(common, name="overdrive_valid_clear", start=300028, hot=[(30, 60.0), (200, 6.0)],
             step_db=-6, overdrive=30, overdrive_valid=0),
        dict(common, name="overdrive_valid_set", start=300028, hot=[(30, 60.0), (200, 6.0)],
             step_db=-6, overdrive=30, data_of="overdrive_valid_clear"),
        # clips between the boundary and the final step count in the early test only
        dict(common, name="overdrive_then_mild", start=310029, hot=[(-4, 60.0), (300, 12.0)],
             step_db=-12, overdrive=-4, clip_at=forced(100, 119, 0b1111)),
        # a mild period ahead of the overdriven one, its clips counted
        dict(common, name="overdrive_mild_first", start=320030,
             hot=[(200, -57.0), (206, 57.0), (400, 3.0)], step_db=-3, overdrive=206,
             clip_at=[(50, 0b1111), (51, 0b1111), (120, 0b1111)]),
        dict(common, name="overdrive_mild_first_at_limit", start=320030,
             hot=[(200, -57.0), (206, 57.0), (400, 3.0)], step_db=-3, overdrive=206,
             clip_at=[(50, 0b1111), (120, 0b1111)], data_of="overdrive_mild_first"),
        # boundary in the middle of the span, at either sample of a pair
        dict(common, name="overdrive_mid_pair_first_at_limit", start=330032, hot=[(700, 3.0)],
             step_db=-3, overdrive=mid, clip_at=forced(mid - 8, mid, 0b1000)),
        dict(common, name="overdrive_mid_pair_second", start=330032, hot=[(700, 3.0)],
             step_db=-3, overdrive=mid + 1, clip_at=forced(mid - 8, mid, 0b1000),
             data_of="overdrive_mid_pair_first_at_limit"),
        dict(common, name="overdrive_mid_pair_second_at_limit", start=330032, hot=[(700, 3.0)],
             step_db=-3, overdrive=mid + 1, clip_at=forced(mid - 7, mid + 1, 0b1000),
             data_of="overdrive_mid_pair_first_at_limit"),
        dict(common, name="overdrive_mid_pair_next", start=330032, hot=[(700, 3.0)],
             step_db=-3, overdrive=mid + 2, clip_at=forced(mid - 7, mid + 1, 0b1000),
             data_of="overdrive_mid_pair_first_at_limit"),
        # boundary in the tail map range, then after the span
        dict(common, name="overdrive_in_tail", start=340034, hot=[(1040, 3.0)], step_db=-3,
             overdrive=1010, clip_at=forced(1001, 1020, 0b0100)),
        dict(common, name="overdrive_in_tail_at_limit", start=340034, hot=[(1040, 3.0)],
             step_db=-3, overdrive=1009, clip_at=forced(1001, 1020, 0b0100),
             data_of="overdrive_in_tail"),
        dict(common, name="overdrive_after_span", start=200018, hot=[(1030, 12.0)], step_db=-12,
             overdrive=1030, data_of="step_after_training"),
    ]


def sparse_samples(case, length, start_local):
    """Samples that are zero but for the listed ones. sparse maps an antenna to
    (offset from the true start, value) pairs, and clips lists (offset,
    antenna mask) clip flags, which leave the values alone."""
    re = np.zeros((NUM_ANT, length), dtype=np.int64)
    im = np.zeros((NUM_ANT, length), dtype=np.int64)
    clip = np.zeros((NUM_ANT, length), dtype=bool)
    for ant, samples in case["sparse"].items():
        for offset, value in samples:
            re[ant, start_local + offset] = int(value.real)
            im[ant, start_local + offset] = int(value.imag)
    for offset, ants in case.get("clips", []):
        for ant in range(NUM_ANT):
            if ants >> ant & 1:
                clip[ant, start_local + offset] = True
    return re, im, clip


# -----------------------------------------------------------------------------
# Sparse cases of the antenna-mask rule
# -----------------------------------------------------------------------------
# Each antenna holds a at d^ + 100 and b at d^ + 668, which pair in P1 at the
# winner only, c at d^ + 151, which adds to R, and e, f at d^ + 800, 992 for
# P2. No other pair of these offsets sums to 768 + 2k for a candidate k of
# the window, so P1 is a x b at d^ and zero elsewhere, and R = |a|^2 + |c|^2.
SPARSE_OFFSETS = (100, 668, 151, 800, 992)


def sparse_antenna(a, b, c=0, ant=0):
    e = complex(300, 120 + 40 * ant)
    f = complex(210 - 30 * ant, -90)
    return list(zip(SPARSE_OFFSETS, (complex(a), complex(b), complex(c), e, f)))


def sparse_case(name, antennas, **fields):
    """antennas maps an antenna to (a, b, c). With a = b and c = 0 its metric
    is 1."""
    case = dict(name=name, eps=0.0, snr=99, win=64, offset=0, thresh=0x1000,
                sparse={ant: sparse_antenna(*values, ant=ant)
                        for ant, values in antennas.items()})
    case.update(fields)
    return case


def clip_run(first, count, ants=0b1000):
    return [(offset, ants) for offset in range(first, first + count)]


# 17 clips at the final gain of the span: the rate test alone saturates
RATE_CLIPS = clip_run(300, 17)
EVEN = {ant: (400 + 20 * ant, 400 + 20 * ant) for ant in range(NUM_ANT)}
# 4 x sum A B - 3 x sum R^2 over antennas 0 to 2 is 0 and -1 (a, b, c)
METRIC_EQUAL = {0: (47, complex(6, 15), 5), 1: (27, complex(19, 36), 1),
                2: (36, complex(37, 39), 8), 3: (50, 50)}
METRIC_SHORT = {0: (20, complex(2, 0), 7), 1: (41, complex(31, 9), 10),
                2: (30, complex(34, 24), 11), 3: (50, 50)}


def mask_rule_cases():
    """Clips of d^ - BACKOFF .. d^ at both limits of the early and the overdrive
    test, at BACKOFF 0, 8 and 128, with the winner first, in the middle and last
    of the window. The dead reference with a saturated antenna. One antenna left
    after a saturated one or one outside the search mask. The metric of the
    burst mask at equality and one short."""
    cases = []
    start = 400041
    for backoff, offset in ((0, 32), (8, 0), (128, -31)):
        # early: clips from d^ - BACKOFF to the step, the one at the step at the final gain
        for count in (EARLY_LIMIT, EARLY_LIMIT + 1):
            first = -backoff
            cases.append(sparse_case(
                f"ra_early_b{backoff}_{count}", EVEN, start=start, offset=offset,
                backoff=backoff, step_valid=1, step_offset=first + count,
                clips=clip_run(first - 5, 5) + clip_run(first, count + 1)))
        # overdrive: the same, before the overdrive boundary, the step later
        for count in (OVERDRIVE_LIMIT, OVERDRIVE_LIMIT + 1):
            first = -backoff
            cases.append(sparse_case(
                f"ra_overdrive_b{backoff}_{count}", EVEN, start=start + 7, offset=offset,
                backoff=backoff, step_valid=1, step_offset=200, overdrive=first + count,
                clips=clip_run(first - 5, 5) + clip_run(first, count + 1)))
        start += 20000
    # step after the span, clips in the tail map and past d^ + 1023
    for count in (EARLY_LIMIT, EARLY_LIMIT + 1):
        cases.append(sparse_case(
            f"ra_tail_b8_{count}", EVEN, start=500043, backoff=8, step_valid=1,
            step_offset=1100, clips=clip_run(-8, count - 24) + clip_run(1000, 31)))
    # one pass, where the clip reads set the search length
    for backoff in (8, 128):
        cases.append(sparse_case(
            f"ra_win32_b{backoff}_early_{EARLY_LIMIT + 1}", EVEN, start=510043, win=32,
            backoff=backoff, step_valid=1, step_offset=EARLY_LIMIT + 1 - backoff,
            clips=clip_run(-backoff, EARLY_LIMIT + 2)))
    # the wide range across 2^32, BACKOFF 128
    for count in (EARLY_LIMIT, EARLY_LIMIT + 1):
        cases.append(sparse_case(
            f"ra_wrap_b128_{count}", EVEN, start=WRAP + 50, offset=5, backoff=128,
            step_valid=1, step_offset=-128 + count, clips=clip_run(-128, count + 1)))

    # Dead reference: R_3 at 16 x R_0 keeps antenna 0 and one more makes it
    # dead, unless antenna 3 is saturated and so sets no reference
    dead_edge = {0: (10, 10), 1: (30, 30), 2: (30, 30)}
    cases += [
        sparse_case("rc_reference_equal", {**dead_edge, 3: (40, 40)}, start=520045,
                    clips=RATE_CLIPS),
        sparse_case("rc_reference_above", {**dead_edge, 3: (40, 40, 1)}, start=520045,
                    clips=RATE_CLIPS),
        sparse_case("rc_reference_no_sat", {**dead_edge, 3: (40, 40, 1)}, start=520045),
    ]

    # One antenna left
    cases += [
        sparse_case("rd_saturated_one_left", EVEN, start=530047, mask=0b1001,
                    clips=RATE_CLIPS),
        sparse_case("rd_saturated_two_left", EVEN, start=530047, mask=0b1011,
                    clips=RATE_CLIPS),
        sparse_case("rd_outside_one_left", EVEN, start=530047, mask=0b0001, job_mask=0b0011),
        sparse_case("rd_outside_two_left", EVEN, start=530047, mask=0b0011, job_mask=0b1111),
        sparse_case("rd_alone_in_job", EVEN, start=530047, mask=0b0100),
        sparse_case("rd_dead_one_left", {0: (400, 400), 1: (40, 40), 2: (40, 40), 3: (40, 40)},
                    start=530047),
        sparse_case("rd_dead_one_left_outside", {0: (400, 400), 1: (40, 40), 2: (40, 40)},
                    start=530047, mask=0b0111, job_mask=0b1111),
    ]

    # Metric of the burst mask with antenna 3 saturated
    cases += [
        sparse_case("rf_metric_equal", METRIC_EQUAL, start=540049, clips=RATE_CLIPS),
        sparse_case("rf_metric_short", METRIC_SHORT, start=540049, clips=RATE_CLIPS),
        sparse_case("rf_metric_short_no_sat", METRIC_SHORT, start=540049),
        sparse_case("rf_metric_short_offset", METRIC_SHORT, start=540049, offset=-20,
                    clips=RATE_CLIPS, backoff=128),
    ]
    return cases


def write_case(outdir, index, case, rng, handle):
    win = case["win"]
    if "hot" in case:
        case["step_valid"] = 1
        case["step_index"] = (case["start"] + case["hot"][-1][0] + case.get("step_shift", 0)) % WRAP
    if "step_offset" in case:
        case["step_index"] = (case["start"] + case["step_offset"]) % WRAP
    if "overdrive" in case:
        case.setdefault("overdrive_valid", 1)
        case["overdrive_index"] = (case["start"] + case["overdrive"]) % WRAP
    case.setdefault("mask", 0xF)
    case.setdefault("thresh", 0x4000)
    case.setdefault("dead_shift", 4)
    case.setdefault("sat_limit", 16)
    case.setdefault("contrast", 8)
    case.setdefault("listen_ant", 0)
    case.setdefault("cp_weight", CP_WEIGHT_DEFAULT)
    case.setdefault("cp_limit", CP_LIMIT_DEFAULT)
    case.setdefault("cp_clip", 0)
    case.setdefault("backoff", BACKOFF_DEFAULT)
    case.setdefault("job_mask", case["mask"])
    # Gamma of a clean cyclic prefix, turned by the true offset
    case.setdefault("gamma", gamma_at(int(round(case["eps"] * TURN))))
    true_start = case["start"] % WRAP
    case["centre"] = (true_start + case["offset"]) % WRAP
    first = (case["centre"] - win // 2) % WRAP
    lead = max(MARGIN, case["backoff"] + 8)
    base = (first - lead) % WRAP & ~1
    length = (win + 1024 + lead + MARGIN + 1) & ~1
    start_local = (true_start - base) % WRAP

    if case.get("full_scale"):
        re = rng.choice([-32768, 32767, -16, 16], (NUM_ANT, length)).astype(np.int64)
        im = rng.choice([-32768, 32767, -32752, 512], (NUM_ANT, length)).astype(np.int64)
        clip = rng.random((NUM_ANT, length)) < 0.3
    elif "sparse" in case:
        re, im, clip = sparse_samples(case, length, start_local)
    elif case.get("constant"):
        re = np.full((NUM_ANT, length), -32768, dtype=np.int64)
        im = np.full((NUM_ANT, length), -32768, dtype=np.int64)
        clip = np.ones((NUM_ANT, length), dtype=bool)
    else:
        signal = burst_samples(rng, case, length, start_local)
        # gain too high before each step of the AGC, lowest step last
        for offset, lift_db in case.get("hot", []):
            signal[:, :start_local + offset] *= 10 ** (lift_db / 20.0)
        re, im, clip = quantize(signal)
        # forced full-scale samples
        for offset, ants in case.get("clip_at", []):
            for ant in range(NUM_ANT):
                if ants >> ant & 1:
                    re[ant, start_local + offset] = RAW_MAX * 16
                    clip[ant, start_local + offset] = True
        if case.get("step_valid"):
            re = gain_compensate(case, re, base)
            im = gain_compensate(case, im, base)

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
    lost_pair = case.get("lost_pair")
    lost_local = -1 if lost_pair is None else (start_local + lost_pair) & ~1
    fields = [
        index, case["centre"], win, case["mask"], case["thresh"], case["dead_shift"],
        case["sat_limit"], case["contrast"], base, length, written, case.get("abort", 0),
        int(case.get("step_valid", 0)), case.get("step_index", 0),
        int(case.get("overdrive_valid", 0)), case.get("overdrive_index", 0), lost_local,
        result["timing"], result["passed"], result["lost"], result["metric"], *result["power"],
        *result["clips"], result["dead"], result["sat"], result["fft_exp"],
        *case["gamma"], case["cp_clip"], case["listen_ant"], case["cp_weight"], case["cp_limit"],
        result["eps_applied"], result["cp_used"], case["backoff"], case["job_mask"],
        result["mask_cleared"],
    ]
    handle.write(" ".join(str(int(v)) for v in fields) + f" {result['eps']:.4f} "
                 + case["name"] + "\n")
    return result


def check_meaning(results, cases):
    """Each special case must show what it was built for."""
    by_name = {case["name"]: result for case, result in zip(cases, results)}
    starts = {case["name"]: case["start"] % WRAP for case in cases}
    tone = by_name["tone_only"]
    assert tone["metric_passed"] and not tone["contrast_passed"] and not tone["passed"]
    assert by_name["tone_only_contrast_off"]["passed"]
    clean = by_name["burst_no_tone"]
    toned = by_name["burst_tone_m10db"]
    assert clean["passed"] and toned["passed"]
    assert clean["timing"] == toned["timing"] == starts["burst_no_tone"]
    assert not by_name["noise_only"]["passed"]
    assert by_name["all_equal_contrast_4"]["passed"]
    assert not by_name["all_equal_contrast_5"]["passed"]
    assert by_name["contrast_at_ratio"]["passed"]
    assert not by_name["contrast_above_ratio"]["passed"]
    # the saturated antenna sets no dead reference, so the others stay
    clipped = by_name["clip_in_training"]
    assert clipped["sat"] == 0b1000 and clipped["dead"] == 0
    assert clipped["passed"] and clipped["timing"] == starts["clip_in_training"]
    assert clipped["burst_mask"] == 0b0111 and not clipped["mask_cleared"]
    assert by_name["all_equal_tie_sat"]["fft_exp"] == -1
    # up to EARLY_LIMIT clips of the span before the final gain keep the antenna
    for name in ("step_inside_training", "steps_two_inside", "step_odd_first",
                 "step_wrap_2e32", "step_after_training"):
        stepped = by_name[name]
        assert 0 < min(stepped["early"]) and max(stepped["early"]) <= EARLY_LIMIT, name
        assert stepped["sat"] == 0, name
    for name in ("step_inside_training", "steps_two_inside", "step_odd_first",
                 "step_wrap_2e32"):
        assert by_name[name]["passed"] and by_name[name]["timing"] == starts[name], name
    # the same samples with the step one earlier, on the second sample of a pair
    assert sum(by_name["step_odd_first"]["clips"]) > sum(by_name["step_inside_training"]["clips"])
    # only the last step is compensated, and a long segment before an earlier
    # step, too strong and clipped, pulls the metric below the threshold. Its
    # clips before the final gain also pass the early limit.
    strong = by_name["steps_two_strong"]
    assert strong["sat"] == 0xF and not strong["metric_passed"]
    before = by_name["step_before_window"]
    assert before["sat"] == 0b1000 and before["early"] == [0] * NUM_ANT
    after = by_name["step_after_training"]
    assert after["clips"] == [0] * NUM_ANT and max(after["whole_clips"]) > 16
    final_clip = by_name["step_final_clip"]
    assert final_clip["rate_sat"] == 0b1000 and final_clip["sat"] == 0b1000
    # a step late in the training symbol leaves a few samples at the final
    # gain, whose clip rate still excludes the antenna
    late = by_name["step_late_clip"]
    assert late["rate_sat"] == 0b1000 and late["sat"] == 0b1000 and 0 < late["clips"][3] <= 16
    # a step after the span leaves no sample at the final gain, and an antenna
    # with more than EARLY_LIMIT clips before it leaves the mask on those alone
    after = by_name["step_after_clip"]
    assert after["clips"] == [0] * NUM_ANT and after["rate_sat"] == 0
    assert after["early"][3] > EARLY_LIMIT >= max(after["early"][:3]) and after["sat"] == 0b1000
    # one antenna above the limit before the step only leaves the mask, the burst stays
    one = by_name["early_one_antenna"]
    assert one["early"][:3] == [0, 0, 0] and one["early"][3] > EARLY_LIMIT
    assert one["rate_sat"] == 0 and one["sat"] == 0b1000
    assert one["passed"] and one["timing"] == starts["early_one_antenna"]
    # limit edge: every sample of d^ - BACKOFF .. d^ + 1023 before the step
    # clipped, EARLY_LIMIT + 1 of them saturate every antenna and EARLY_LIMIT
    # do not, and clips before d^ - BACKOFF count in neither test
    above = by_name["early_above_limit"]
    assert above["timing"] == starts["early_above_limit"]
    assert above["early"] == [EARLY_LIMIT + 1] * NUM_ANT and above["rate_sat"] == 0
    assert above["sat"] == 0xF
    at_limit = by_name["early_at_limit"]
    assert at_limit["timing"] == starts["early_at_limit"]
    assert at_limit["early"] == [EARLY_LIMIT] * NUM_ANT and at_limit["sat"] == 0
    first_edge = by_name["step_at_range_first"]
    assert first_edge["timing"] == starts["step_at_range_first"]
    assert first_edge["early"] == [0] * NUM_ANT and first_edge["sat"] == 0
    head = by_name["step_in_head"]
    assert head["timing"] == starts["step_in_head"]
    assert head["early"] == [0] * NUM_ANT and head["sat"] == 0
    lost = by_name["lost_response"]
    assert lost["lost"] and not lost["passed"] and lost["metric_passed"] and lost["contrast_passed"]

    # third test: the clips before the overdrive boundary as built, and no
    # antenna saturated by the other two tests
    limit = OVERDRIVE_LIMIT
    overdrive = {
        "overdrive_at_limit": ([limit] * NUM_ANT, 0),
        "overdrive_above_limit": ([limit + 1] * NUM_ANT, 0xF),
        "overdrive_wrap_at_limit": ([limit] * NUM_ANT, 0),
        "overdrive_wrap_above_limit": ([limit + 1] * NUM_ANT, 0xF),
        "overdrive_at_range_first": ([0] * NUM_ANT, 0),
        "overdrive_in_head_before_span": ([0] * NUM_ANT, 0),
        "overdrive_wrap_before_span": ([0] * NUM_ANT, 0),
        "overdrive_valid_clear": ([0] * NUM_ANT, 0),
        "overdrive_valid_set": ([29 + BACKOFF_DEFAULT + 1] * NUM_ANT, 0xF),
        "overdrive_then_mild": ([4] * NUM_ANT, 0),
        "overdrive_mild_first": ([limit + 1] * NUM_ANT, 0xF),
        "overdrive_mild_first_at_limit": ([limit] * NUM_ANT, 0),
        "overdrive_mid_pair_first_at_limit": ([0, 0, 0, limit], 0),
        "overdrive_mid_pair_second": ([0, 0, 0, limit + 1], 0b1000),
        "overdrive_mid_pair_second_at_limit": ([0, 0, 0, limit], 0),
        "overdrive_mid_pair_next": ([0, 0, 0, limit + 1], 0b1000),
        "overdrive_in_tail": ([0, 0, limit + 1, 0], 0b0100),
        "overdrive_in_tail_at_limit": ([0, 0, limit, 0], 0),
    }
    named = [case["name"] for case in cases if case["name"].startswith("overdrive_")]
    assert sorted(named) == sorted(list(overdrive) + ["overdrive_after_span"])
    for name in named:
        result = by_name[name]
        assert result["timing"] == starts[name], name
        assert result["rate_sat"] == 0 and result["early_sat"] == 0, name
        assert result["sat"] == result["overdrive_sat"], name
        if name in overdrive:
            assert (result["overdrive"], result["sat"]) == overdrive[name], name
    # the boundary disabled, on the same clips that saturate when it is set
    assert by_name["overdrive_valid_clear"]["early"] == [29 + BACKOFF_DEFAULT + 1] * NUM_ANT
    # the 20 forced clips after the boundary count in the early test only
    assert min(by_name["overdrive_then_mild"]["early"]) > limit
    # the span clips only on the six overdriven samples and the three forced
    # ones of the milder period, which take the count above the limit
    assert by_name["overdrive_mild_first"]["whole_clips"] == [limit + 1] * NUM_ANT
    # a boundary after the span puts every clip of the span before it
    after = by_name["overdrive_after_span"]
    assert after["overdrive"] == after["whole_clips"] == by_name["step_after_training"]["early"]
    assert min(after["overdrive"]) > limit and after["sat"] == 0xF

    # cyclic-prefix refinement: each case lands on the side of its condition
    for case in cases:
        if "cp_diff" in case:
            assert by_name[case["name"]]["cp_diff"] == case["cp_diff"], case["name"]
    used = {name: by_name[name]["cp_used"] for name in by_name}
    for name in ("cp_weight16", "cp_weight8", "cp_weight1_round", "cp_limit_inside",
                 "cp_limit_inside_neg", "cp_limit_largest", "cp_limit_zero", "cp_past_p0p5",
                 "cp_past_m0p5", "cp_listen_kept", "cp_gamma_zero_near"):
        assert used[name], name
    for name in ("cp_weight0", "cp_limit_outside", "cp_limit_outside_neg", "cp_clip",
                 "cp_gamma_zero", "cp_listen_dead", "cp_listen_saturated",
                 "cp_listen_unmasked"):
        assert not used[name], name
    assert by_name["cp_past_p0p5"]["eps_applied"] > 32767
    assert by_name["cp_past_m0p5"]["eps_applied"] < -32768
    assert by_name["cp_listen_dead"]["dead"] >> 2 & 1
    assert by_name["cp_listen_saturated"]["sat"] >> 1 & 1
    assert not by_name["cp_listen_unmasked"]["burst_mask"] >> 3 & 1
    # half a step rounds up: (-8 x 1 + 8) >> 4 = 0
    rounding = by_name["cp_weight1_round"]
    assert rounding["eps_applied"] == rounding["eps_exact"]

    check_mask_rule(by_name, starts)


def check_mask_rule(by_name, starts):
    """Each case of the antenna-mask rule lands on the side it was built for."""
    for name, result in by_name.items():
        if name.startswith(("ra_", "rc_", "rd_", "rf_")):
            assert result["timing"] == starts[name] and result["passed"], name
    # BACKOFF clips: antenna 3 only, at and above each limit
    for name, result in by_name.items():
        if not name.startswith("ra_"):
            continue
        count = int(name.rsplit("_", 1)[1])
        kind = "overdrive" if "_overdrive_" in name else "early"
        limit = OVERDRIVE_LIMIT if kind == "overdrive" else EARLY_LIMIT
        assert result[kind] == [0, 0, 0, count], name
        assert result["rate_sat"] == 0 and result["sat"] == (0b1000 if count > limit else 0), name
        assert result["dead"] == 0 and not result["mask_cleared"], name
    # A saturated antenna sets no dead reference, and equality keeps an antenna
    expect = {"rc_reference_equal": (0, 0b1000), "rc_reference_above": (0, 0b1000),
              "rc_reference_no_sat": (0b0001, 0)}
    for name, (dead, sat) in expect.items():
        assert (by_name[name]["dead"], by_name[name]["sat"]) == (dead, sat), name
        assert not by_name[name]["mask_cleared"], name
    # One antenna left after a loss empties the mask
    expect = {"rd_saturated_one_left": (0b0001, 1), "rd_saturated_two_left": (0b0011, 0),
              "rd_outside_one_left": (0b0001, 1), "rd_outside_two_left": (0b0011, 0),
              "rd_alone_in_job": (0b0100, 0), "rd_dead_one_left": (0b0001, 0),
              "rd_dead_one_left_outside": (0b0001, 1)}
    for name, (burst, cleared) in expect.items():
        result = by_name[name]
        assert (result["burst_mask"], result["mask_cleared"]) == (burst, cleared), name
        assert result["single_cleared"] == cleared and not result["metric_cleared"], name
    # Burst metric: equality passes, one short empties the mask, and only with a
    # saturated antenna
    expect = {"rf_metric_equal": (0, 0), "rf_metric_short": (-1, 1),
              "rf_metric_short_no_sat": (None, 0), "rf_metric_short_offset": (-1, 1)}
    for name, (margin, cleared) in expect.items():
        result = by_name[name]
        if margin is not None:
            assert result["kept_margin"] == margin and result["burst_mask"] == 0b0111, name
        assert result["mask_cleared"] == result["metric_cleared"] == cleared, name
        assert not result["single_cleared"], name


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(1729)
    cases = build_cases(rng)

    # threshold, clip limit and contrast boundaries on the data of earlier cases
    cases.insert(1, dict(cases[0], name="thresh_at_metric", data_of=cases[0]["name"]))
    cases.insert(2, dict(cases[0], name="thresh_above_metric", data_of=cases[0]["name"]))
    clipped = next(i for i, c in enumerate(cases) if c["name"] == "dead_and_clipped")
    cases.insert(clipped + 1, dict(cases[clipped], name="sat_at_limit", data_of="dead_and_clipped"))
    toned = next(i for i, c in enumerate(cases) if c["name"] == "burst_tone_equal")
    cases.insert(toned + 1, dict(cases[toned], name="contrast_at_ratio",
                                 data_of="burst_tone_equal"))
    cases.insert(toned + 2, dict(cases[toned], name="contrast_above_ratio",
                                 data_of="burst_tone_equal"))
    for case, source in (("tone_only_contrast_off", "tone_only"),
                         ("burst_tone_m10db", "burst_no_tone")):
        next(c for c in cases if c["name"] == case)["data_of"] = source

    seeds = {}
    by_name = {}
    results = []
    with open(os.path.join(outdir, "cases.txt"), "w") as handle:
        handle.write(f"{len(cases)}\n")
        for index, case in enumerate(cases):
            seed = seeds.get(case.get("data_of"), 1000 + index)
            seeds[case["name"]] = seed
            case_rng = np.random.default_rng(seed)
            if case["name"] == "thresh_at_metric":
                case["thresh"] = by_name[case["data_of"]]["metric"]
            if case["name"] == "thresh_above_metric":
                case["thresh"] = min(0xFFFF, by_name[case["data_of"]]["metric"] + 1)
            if case["name"] == "sat_at_limit":
                case["sat_limit"] = by_name[case["data_of"]]["clips"][1]
            if "cp_diff" in case:
                source = by_name[case["data_of"]]
                case["gamma"] = gamma_at(source["eps_exact"] + case["cp_diff"])
            if case["name"] in ("contrast_at_ratio", "contrast_above_ratio"):
                ratio = by_name[case["data_of"]]["contrast_ratio"]
                assert 1 <= ratio < 15 and ratio != int(ratio), ratio
                case["contrast"] = int(ratio) + (case["name"] == "contrast_above_ratio")
            result = write_case(outdir, index, case, case_rng, handle)
            by_name[case["name"]] = result
            results.append(result)
            print(f"{index:2d} {case['name']:24s} win {case['win']:2d} best {result['best']:2d} "
                  f"metric {result['metric']:5d} pass {result['passed']} eps {result['eps']:9.1f} "
                  f"dead {result['dead']:x} sat {result['sat']:x} exp {result['fft_exp']:2d} "
                  f"contrast {case['contrast']:2d} ratio {result['contrast_ratio']:.3g} "
                  f"d {result['cp_diff']:6d} used {result['cp_used']} "
                  f"applied {result['eps_applied']:6d} clips {result['clips']} "
                  f"early {result['early']} overdrive {result['overdrive']} "
                  f"cleared {result['mask_cleared']}")
    check_meaning(results, cases)


if __name__ == "__main__":
    main()
