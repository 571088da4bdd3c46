# =============================================================================
# bittrue.py : bit-true models at the specified unit boundaries
# =============================================================================

import math
from fractions import Fraction

import numpy as np

import numerology as nm

LLR_MAX = 31
VALUE_FRAC_BITS = 8
WEIGHT_FRAC_BITS = 4


# -----------------------------------------------------------------------------
# Rounding and saturation
# -----------------------------------------------------------------------------
def round_shift(value, shift, ties="up"):
    """round(value / 2^shift) on integers. Ties go up or away from zero."""
    value = np.asarray(value, dtype=np.int64)
    if shift == 0:
        return value
    half = np.int64(1) << (shift - 1)
    if ties == "up":
        return (value + half) >> shift
    magnitude = (np.abs(value) + half) >> shift
    return np.where(value < 0, -magnitude, magnitude)


def saturate(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return np.clip(value, low, high)


# -----------------------------------------------------------------------------
# Conditioning
# -----------------------------------------------------------------------------
def gain_table():
    return {s: int(round(2 ** 14 * 10 ** (s / 20.0))) for s in range(-32, 32)}


GAIN_TABLE = gain_table()


GAIN_LOG_DEPTH = 21
LOG_REACH = 1 << 20


def clamp_db(value):
    return int(min(max(int(value), -32), 31))


def in_period_after(index, step_index):
    """Samples at or after a step, compared modulo 2^32."""
    return ((np.asarray(index, dtype=np.int64) - int(step_index)) % (1 << 32)) < (1 << 31)


def period_gains(log):
    """D_k of every gain period 0..K of a log of (step_index, step_db) in sample order:
    the sum of the steps after the period, summed exactly and saturated once."""
    sizes = [int(db) for _, db in log]
    return [clamp_db(sum(sizes[k:])) for k in range(len(sizes) + 1)]


def period_dc(dc, log, dc_scaled=True):
    """dc_k of every gain period: the final estimate, or with DC_SCALED set the final
    estimate times G(min(-D_k, 31)) for the periods before the last step."""
    gains = period_gains(log)
    periods = []
    for k, total in enumerate(gains):
        if k == len(log) or not dc_scaled:
            periods.append([int(v) for v in dc])
        else:
            g = GAIN_TABLE[min(-total, 31)]
            periods.append([int(saturate(round_shift(int(v) * g, 14), 16)) for v in dc])
    return periods


def sample_period(index, log):
    """Gain period of every sample: the number of logged steps at or before it."""
    index = np.asarray(index, dtype=np.int64)
    period = np.zeros(index.shape, dtype=np.int64)
    for step_index, _ in log:
        period += in_period_after(index, step_index)
    return period


def condition(raw_re, raw_im, dc, corr_gain=0x4000, corr_phase=0, step_valid=False,
              step_index=0, step_db=0, index=None, ties="up", dc_pre=None, log=None,
              dc_scaled=True):
    """raw_*: integer arrays of one antenna. dc is the burst's estimate at the final gain
    in raw x 16 units. log holds the burst's gain log, (step_index, step_db) in sample
    order, and each sample takes the DC of its own period and the gain from it to the
    final gain. Without log a single step is given by step_valid, step_index and
    step_db, with dc_pre the estimate of the period before it (dc when not given).
    Returns (re, im, clip)."""
    raw_re = np.asarray(raw_re, dtype=np.int64)
    raw_im = np.asarray(raw_im, dtype=np.int64)
    if log is None:
        log = [(int(step_index), int(step_db))] if step_valid else []
        periods = [list(dc if dc_pre is None else dc_pre), list(dc)] if log else [list(dc)]
    else:
        log = [(int(i), int(db)) for i, db in log]
        periods = period_dc(dc, log, dc_scaled)
    gains = period_gains(log)
    period = np.zeros(raw_re.shape, dtype=np.int64)
    if log:
        period = sample_period(index, log)

    # Period DC, then the I/Q correction
    dc_re = np.array([int(p[0]) for p in periods], dtype=np.int64)[period]
    dc_im = np.array([int(p[1]) for p in periods], dtype=np.int64)[period]
    d_re = 16 * raw_re - dc_re
    d_im = 16 * raw_im - dc_im
    re1 = d_re
    im1 = round_shift(corr_gain * d_im + corr_phase * d_re, 14, ties)

    # Gain from the sample's period to the final gain
    g = np.array([GAIN_TABLE[total] for total in gains], dtype=np.int64)[period]
    early = period < len(log)
    re2 = np.where(early, round_shift(re1 * g, 14, ties), re1)
    im2 = np.where(early, round_shift(im1 * g, 14, ties), im1)
    clip = (raw_re == -2048) | (raw_re == 2047) | (raw_im == -2048) | (raw_im == 2047)
    return saturate(re2, 16), saturate(im2, 16), clip


# -----------------------------------------------------------------------------
# Front-end block power
# -----------------------------------------------------------------------------
POWER_STEPS = [140, 153, 166, 182, 198, 216, 235]
SEARCH_POWER_LIMIT = 176
BURST_LEAD = 1343
SAT_SPAN_MIN = 128
EARLY_CLIP_LIMIT = 48
PREVIOUS_EARLY_CLIP_LIMIT = 96
OVERDRIVE_CLIP_LIMIT = 8
TARGET_RESET = 144
BACKOFF_RESET = 8

# Metric of the winner over the burst mask, at least KEPT_METRIC_NUM / KEPT_METRIC_DEN
# whenever an antenna is saturated
KEPT_METRIC_NUM = 3
KEPT_METRIC_DEN = 4

# Saturation and dead tests. window "period" counts the clips of d^ - BACKOFF .. d^ in
# the early and overdrive tests by their gain period, "early" counts each as early.
# dead_all takes the dead reference over every search-mask antenna. single
# "saturated" rejects a burst left with one antenna while another is saturated,
# "excluded" also while one of ANT_MASK is out of the search mask. ifo_dead hands
# the integer-offset search the search mask less the dead antennas. kept_limit is
# the least metric over the burst mask when an antenna is saturated.
PREVIOUS_RULE = {"window": None, "early_limit": PREVIOUS_EARLY_CLIP_LIMIT, "dead_all": False,
                 "single": None, "ifo_dead": False, "kept_limit": None}
SATURATION_RULE = {"window": "period", "early_limit": EARLY_CLIP_LIMIT, "dead_all": False,
                   "single": "excluded", "ifo_dead": False,
                   "kept_limit": Fraction(KEPT_METRIC_NUM, KEPT_METRIC_DEN)}


def block_power(energy):
    """log2 of the mean of a 64-sample block energy, 2^-3 units."""
    energy = int(energy)
    if energy < 64:
        return 0
    e = energy.bit_length() - 1
    mantissa = energy >> (e - 7) if e >= 7 else energy << (7 - e)
    return 8 * (e - 6) + sum(1 for t in POWER_STEPS if mantissa >= t)


# -----------------------------------------------------------------------------
# Fine timing engine
# -----------------------------------------------------------------------------
def _complex_sum(a_re, a_im, b_re, b_im):
    """Exact sum of a * b over the last axis, as Python integers."""
    re = int(np.sum(a_re * b_re - a_im * b_im))
    im = int(np.sum(a_re * b_im + a_im * b_re))
    return re, im


def fine_sums(y_re, y_im, d):
    """P1, R and P2 of one antenna at candidate d (integer arrays indexed by sample)."""
    n1 = np.arange(1, 384)
    n2 = np.arange(1, 128)
    p1 = _complex_sum(y_re[d + n1], y_im[d + n1], y_re[d + 768 - n1], y_im[d + 768 - n1])
    r = int(np.sum(y_re[d + n1] ** 2 + y_im[d + n1] ** 2))
    p2 = _complex_sum(y_re[d + 768 + n2], y_im[d + 768 + n2],
                      y_re[d + 1024 - n2], y_im[d + 1024 - n2])
    return p1, r, p2


def burst_gain_log(steps, t0, search_start=None, depth=GAIN_LOG_DEPTH):
    """Gain log latched for the burst detected at t0 from the logged steps, each
    (step_index, step_db) in sample order. A step before sample t0 - 1343, or logged
    more than 2^20 samples before the search starts, is dropped, and of the rest the
    depth steps nearest the final gain are kept. Returns (log, log_full).

    The single-step form burst_gain_log(step_valid, step_index, t0) returns (kept,
    step_index) for the last step alone."""
    if isinstance(steps, (bool, np.bool_)):
        step_valid, step_index, t0 = steps, t0, search_start
        kept = step_valid and ((int(step_index) - (t0 - BURST_LEAD)) % (1 << 32)) < (1 << 31)
        return kept, int(step_index)
    kept = []
    for index, db in steps:
        if ((int(index) - (t0 - BURST_LEAD)) % (1 << 32)) >= (1 << 31):
            continue
        if search_start is not None and \
                ((int(search_start) - int(index)) % (1 << 32)) > LOG_REACH and \
                ((int(search_start) - int(index)) % (1 << 32)) < (1 << 31):
            continue
        kept.append((int(index), int(db)))
    return kept[max(len(kept) - depth, 0):], len(kept) > depth


def overdrive_margin(target):
    """H in whole dB, the distance from AGC_CFG.TARGET to a block power of 176. It is
    negative for a TARGET above 176."""
    return (3 * (SEARCH_POWER_LIMIT - int(target)) + 4) // 8


def overdrive_boundary(log, target=TARGET_RESET):
    """(valid, index) of the overdrive boundary of a burst's gain log: the newest step
    j whose preceding period has D_(j-1) < -H."""
    log = [(int(i), int(db)) for i, db in log]
    gains = period_gains(log)
    margin = overdrive_margin(target)
    for j in range(len(log), 0, -1):
        if gains[j - 1] < -margin:
            return True, log[j - 1][0]
    return False, 0


def at_final_gain(index, step_valid, step_index):
    """Samples of the final gain period, at or after step_index, the last step of the
    burst's gain log, compared modulo 2^32."""
    index = np.asarray(index, dtype=np.int64)
    if not step_valid:
        return np.ones(index.shape, dtype=bool)
    return in_period_after(index, step_index)


def fine_search(y_re, y_im, clip, base, t0, search_win=64, mask=0xF, thresh=0x4000,
                dead_shift=4, sat_limit=16, contrast=8, step_valid=False, step_index=0,
                overdrive_valid=False, overdrive_index=0, backoff=BACKOFF_RESET, ant_mask=None,
                rule=None):
    """y_re, y_im, clip: [ant, n] arrays starting at sample index base. mask is the
    search mask, ant_mask ANT_MASK (the search mask when not given). Clips of the span
    from the recorded gain step on count against the rate of SAT_LIMIT. Those of the
    counted range before the step count against the early limit, and those before the
    overdrive boundary against OVERDRIVE_CLIP_LIMIT. rule is SATURATION_RULE when not
    given."""
    rule = dict(SATURATION_RULE if rule is None else rule)
    ant_mask = mask if ant_mask is None else ant_mask
    centre = t0 - 1023
    best = None
    sum_num = 0
    sum_den = 0
    for d in range(centre - search_win // 2, centre + search_win // 2):
        local = d - base
        num = 0
        den = 0
        for a in range(nm.NUM_ANT):
            if not (mask >> a) & 1:
                continue
            p1, r, _ = fine_sums(y_re[a], y_im[a], local)
            num += p1[0] ** 2 + p1[1] ** 2
            den += r * r
        sum_num += num
        sum_den += den
        if best is None or num * best[2] > best[1] * den:
            best = (d, num, den)
    d, num, den = best
    local = d - base
    power = [0] * nm.NUM_ANT
    energy = [0] * nm.NUM_ANT
    clips = [0] * nm.NUM_ANT
    early_clips = [0] * nm.NUM_ANT
    overdrive_clips = [0] * nm.NUM_ANT
    span = np.arange(d + 1, d + 1024)
    final = at_final_gain(span, step_valid, step_index)
    ahead = 0 if rule["window"] is None else backoff + 1
    counted = np.arange(d + 1 - ahead, d + 1024)
    counted_final = at_final_gain(counted, step_valid, step_index)
    if rule["window"] == "early":
        counted_final[:ahead] = False
    overdriven = np.zeros(counted.shape, dtype=bool)
    if overdrive_valid:
        overdriven = ~in_period_after(counted, overdrive_index)
    rate_span = max(int(np.sum(final)), SAT_SPAN_MIN)
    sums = {}
    for a in range(nm.NUM_ANT):
        if not (mask >> a) & 1:
            continue
        p1, r, p2 = fine_sums(y_re[a], y_im[a], local)
        sums[a] = (p1, p2, r)
        energy[a] = r
        power[a] = min(r >> 20, 0xFFFF)
        flags = clip[a, local + 1:local + 1024]
        clips[a] = min(int(np.sum(flags & final)), 1023)
        wide = clip[a, local + 1 - ahead:local + 1024]
        early_clips[a] = int(np.sum(wide & ~counted_final))
        overdrive_clips[a] = int(np.sum(wide & overdriven))
    metric = 0 if den == 0 else min((num << 16) // den, 0xFFFF)
    saturated = 0
    for a in range(nm.NUM_ANT):
        late = clips[a] * 1023 > sat_limit * rate_span
        early = early_clips[a] > rule["early_limit"]
        overdrive = overdrive_clips[a] > OVERDRIVE_CLIP_LIMIT
        if (mask >> a) & 1 and (late or early or overdrive):
            saturated |= 1 << a
    reference = max([energy[a] for a in range(nm.NUM_ANT)
                     if (mask >> a) & 1 and (rule["dead_all"] or not (saturated >> a) & 1)]
                    + [0])
    dead = 0
    for a in range(nm.NUM_ANT):
        if (mask >> a) & 1 and (energy[a] << dead_shift) < reference:
            dead |= 1 << a
    burst_mask = mask & ~dead & ~saturated
    largest = max([energy[a] for a in range(nm.NUM_ANT) if (burst_mask >> a) & 1] + [0])
    ifo_mask = mask & ~dead if rule["ifo_dead"] else burst_mask

    # One antenna left after the others clipped, or a burst mask whose own metric at
    # the winner is low while saturated antennas set the timing
    lost = saturated
    if rule["single"] == "excluded":
        lost |= ant_mask & ~mask
    single_reject = rule["single"] is not None and lost != 0 and \
        bin(burst_mask).count("1") == 1
    kept_num = sum(sums[a][0][0] ** 2 + sums[a][0][1] ** 2 for a in sums
                   if (burst_mask >> a) & 1)
    kept_den = sum(sums[a][2] ** 2 for a in sums if (burst_mask >> a) & 1)
    kept_reject = False
    if rule["kept_limit"] is not None and saturated != 0 and burst_mask != 0:
        limit = Fraction(rule["kept_limit"])
        kept_reject = kept_num * limit.denominator < kept_den * limit.numerator
    if single_reject or kept_reject:
        burst_mask = 0
        ifo_mask = 0

    # fractional offset over the burst mask, over the search mask when that is empty
    angle_mask = burst_mask if burst_mask else mask
    combined_re = 0
    combined_im = 0
    for a, (p1, p2, _) in sums.items():
        if (angle_mask >> a) & 1:
            combined_re += p1[0] * p2[0] + p1[1] * p2[1]
            combined_im += p1[0] * p2[1] - p1[1] * p2[0]
    angle = math.atan2(combined_im, combined_re) / (2 * math.pi)
    eps_frac = int(round(angle * 65536))
    eps_frac = ((eps_frac + 32768) % 65536) - 32768
    contrast_pass = contrast == 0 or 4 * num * sum_den >= contrast * den * sum_num
    top = largest.bit_length() - 1 if largest > 0 else 0
    fft_exp = 0 if top <= 22 else min(10, (top - 21) >> 1)
    return {
        "timing_index": d,
        "metric_pass": num * 65536 >= thresh * den and den > 0,
        "contrast_pass": contrast_pass,
        "pass": num * 65536 >= thresh * den and den > 0 and contrast_pass and burst_mask != 0,
        "metric_peak": metric,
        "eps_frac": eps_frac,
        "power": power,
        "energy": energy,
        "clip_count": clips,
        "early_clip_count": early_clips,
        "overdrive_clip_count": overdrive_clips,
        "rate_span": rate_span,
        "dead_mask": dead,
        "sat_mask": saturated,
        "burst_mask": burst_mask,
        "ifo_mask": ifo_mask,
        "single_reject": single_reject,
        "kept_reject": kept_reject,
        "kept_num": kept_num,
        "kept_den": kept_den,
        "fft_exp": fft_exp,
    }


# -----------------------------------------------------------------------------
# Applied fraction from the cyclic-prefix correlation
# -----------------------------------------------------------------------------
# The angles of the fine engine are modelled in floating point. The design's
# 24-bit CORDIC of 20 iterations agrees within CP_ANGLE_TOLERANCE for a
# correlation whose larger part is at least 2^12.
CP_ANGLE_TOLERANCE = 1
CP_LIMIT_UNIT = 64
CP_WEIGHT_SHIFT = 4


def wrap16(value):
    return ((int(value) + 32768) % 65536) - 32768


def cp_angle(gamma_re, gamma_im):
    """Angle of the correlation Gamma in 2^-16 turns, 0 when Gamma is zero."""
    gamma_re = int(gamma_re)
    gamma_im = int(gamma_im)
    if gamma_re == 0 and gamma_im == 0:
        return 0
    angle = math.atan2(gamma_im, gamma_re) / (2 * math.pi)
    return wrap16(int(round(angle * 65536)))


def combine_fraction(eps_frac, theta_cp, gamma_zero, cp_clip, listen_ant, burst_mask,
                     cp_weight, cp_limit):
    """(eps_applied, cp_used) for a given angle of Gamma."""
    eps_frac = wrap16(eps_frac)
    d = wrap16(theta_cp - eps_frac)
    use = (cp_weight != 0 and (int(burst_mask) >> int(listen_ant)) & 1 == 1 and not cp_clip
           and not gamma_zero and abs(d) <= int(cp_limit) * CP_LIMIT_UNIT)
    if not use:
        return eps_frac, 0
    correction = (d * int(cp_weight) + (1 << (CP_WEIGHT_SHIFT - 1))) >> CP_WEIGHT_SHIFT
    return eps_frac + correction, 1


def applied_fraction(eps_frac, gamma_re, gamma_im, cp_clip, listen_ant, burst_mask, cp_weight,
                     cp_limit):
    """Applied fraction (2^-16 spacings, 18-bit signed) and cp_used of one search."""
    gamma_zero = int(gamma_re) == 0 and int(gamma_im) == 0
    return combine_fraction(eps_frac, cp_angle(gamma_re, gamma_im), gamma_zero, cp_clip,
                            listen_ant, burst_mask, cp_weight, cp_limit)


def applied_fraction_outcomes(eps_frac, gamma_re, gamma_im, cp_clip, listen_ant, burst_mask,
                              cp_weight, cp_limit, tolerance=CP_ANGLE_TOLERANCE):
    """Every (eps_applied, cp_used) that an angle of Gamma within tolerance gives."""
    gamma_zero = int(gamma_re) == 0 and int(gamma_im) == 0
    theta = cp_angle(gamma_re, gamma_im)
    spread = [0] if gamma_zero else range(-tolerance, tolerance + 1)
    return {combine_fraction(eps_frac, wrap16(theta + k), gamma_zero, cp_clip, listen_ant,
                             burst_mask, cp_weight, cp_limit) for k in spread}


# -----------------------------------------------------------------------------
# NCO phase law
# -----------------------------------------------------------------------------
def nco_phases(eps_frac, updates, nsym):
    """Phase (2^-32 turns) of every sample of windows 0..nsym.

    updates maps apply_index to (freq, phase), both in 2^-32 turns.
    """
    mask = (1 << 32) - 1
    base_rate = (-eps_frac * 64) & mask
    f_loop = 0
    phi = 0
    phases = np.zeros((nsym + 1, nm.N), dtype=np.int64)
    u = np.arange(nm.N, dtype=np.int64)
    for m in range(nsym + 1):
        step = 0
        if m in updates:
            f_loop, step = updates[m]
        if m > 0:
            phi = (phi + step) & mask
        w = (base_rate + f_loop) & mask
        phases[m] = (phi + w * u) & mask
        phi = (phi + nm.SYM * w) & mask
    return phases


# -----------------------------------------------------------------------------
# Integer-offset search with a float logarithm
# -----------------------------------------------------------------------------
INNER_FREQS = np.concatenate([np.arange(-71, 0), np.arange(1, 72)])
IFO_CHARGE_DEFAULT = 4


def log_energy(spectra, mask):
    energy = np.zeros(spectra.shape[-1])
    for a in range(nm.NUM_ANT):
        if (mask >> a) & 1:
            energy += np.abs(spectra[a]) ** 2
    return np.log2(np.maximum(energy, 1e-30))


def ifo_terms(log_l, shifts, dc_rule="neighbour"):
    """Lambda(s) and the zero-bin sum Z(s) of every shift. In Z the DC bin takes the
    smaller L of its two neighbours (neighbour), or is left out (drop, the first rule)."""
    shifts = np.asarray(shifts)
    k = np.arange(nm.TRAIN_LOW, nm.TRAIN_HIGH + 1)
    upper = log_l[(k[None, :] + shifts[:, None] + 512) % nm.N]
    lower = log_l[(k[None, :] + shifts[:, None]) % nm.N]
    lam = np.sum(upper - lower, axis=1)
    bins = (INNER_FREQS[None, :] + shifts[:, None]) % nm.N
    dc_value = 0.0 if dc_rule == "drop" else min(log_l[1], log_l[nm.N - 1])
    z = np.sum(np.where(bins != 0, log_l[bins], dc_value), axis=1)
    return lam, z


def ifo_decide(lam, z, shifts, charge):
    """Shift of largest Q = 8 Lambda - W Z; ties to the smaller, then the negative shift."""
    q = 8.0 * np.asarray(lam) - charge * np.asarray(z)
    best = np.max(q)
    winners = [int(s) for s, v in zip(shifts, q) if v == best]
    winners.sort(key=lambda s: (abs(s), s >= 0))
    return winners[0], q


def ifo_shifts(ifo_range):
    return np.arange(-ifo_range, min(ifo_range, 511) + 1)


def ifo_search(spectra, mask, ifo_range, charge=IFO_CHARGE_DEFAULT):
    """spectra: [ant, 1024] training spectrum. Returns (eps_int, Q by shift)."""
    shifts = ifo_shifts(ifo_range)
    lam, z = ifo_terms(log_energy(spectra, mask), shifts)
    eps_int, q = ifo_decide(lam, z, shifts, charge)
    return eps_int, {int(s): float(v) for s, v in zip(shifts, q)}


# -----------------------------------------------------------------------------
# Demapper and beat packing
# -----------------------------------------------------------------------------
def llr_metrics_fixed(value, bits_per_axis):
    """Bit metrics of one axis in 2^-8 PAM units."""
    metrics = [np.asarray(value, dtype=np.int64)]
    for j in range(1, bits_per_axis):
        metrics.append(np.abs(metrics[-1]) - (1 << (bits_per_axis - j + VALUE_FRAC_BITS)))
    return metrics


def demap(value_re, value_im, weight, bits_per_sc, llr_scale):
    """LLRs [n, B] from equalized values in 2^-8 PAM units and weights in 2^-4.

    Ties round away from zero.
    """
    m = bits_per_sc // 2
    weight = np.asarray(weight, dtype=np.int64)
    metrics = llr_metrics_fixed(value_re, m) + llr_metrics_fixed(value_im, m)
    shift = VALUE_FRAC_BITS + WEIGHT_FRAC_BITS + 5
    rounded = [round_shift(mj * weight * llr_scale, shift, "away") for mj in metrics]
    return np.stack([np.clip(saturate(r, 6), -LLR_MAX, LLR_MAX) for r in rounded], axis=-1)


def pack_beats(llrs):
    """One symbol's LLRs in order. Returns [(tdata, tkeep)], tdata as an integer."""
    llrs = [int(v) for v in np.asarray(llrs).reshape(-1)]
    beats = []
    for start in range(0, len(llrs), 8):
        lanes = llrs[start:start + 8]
        data = 0
        for i, v in enumerate(lanes):
            data |= (v & 0xFF) << (8 * i)
        beats.append((data, (1 << len(lanes)) - 1))
    return beats


def lane_mask(tkeep):
    mask = 0
    for i in range(8):
        if (tkeep >> i) & 1:
            mask |= 0xFF << (8 * i)
    return mask


def unpack_lanes(tdata, tkeep):
    values = []
    for i in range(8):
        if (tkeep >> i) & 1:
            byte = (tdata >> (8 * i)) & 0xFF
            values.append(byte - 256 if byte >= 128 else byte)
    return values
