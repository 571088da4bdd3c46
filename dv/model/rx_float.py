#!/usr/bin/env python3
# =============================================================================
# rx_float.py : floating-point receiver chain on recorded samples
# =============================================================================

import sys

import numpy as np

import bittrue as bt
import bt_backend as bb
import dc_float as dcf
import numerology as nm
import registers as rg

SMOOTH_TAPS = np.array([1.0, 2.0, 1.0])
TRACK_DEFAULTS = {name: field[2] for name, field in rg.FIELDS["TRACK_CFG"].items()}
TUNE_DEFAULTS = {name: field[2] for name, field in rg.FIELDS["RX_TUNE"].items()}
WALK_JUMPS = {(440, -440), (-72, 72)}
WEIGHTED_AFTER = 2
OUTER_PILOTS = np.array([f for f in nm.PILOT_FREQS if abs(f) >= 72])
INNER_PILOTS = np.array([f for f in nm.PILOT_FREQS if abs(f) < 72])
DATA_INDEX = {int(f): i for i, f in enumerate(nm.DATA_FREQS)}

# Search length, and the T0 distance at which a stronger detection no longer
# aborts a running search
SEARCH_CYCLES  = 3650
SEARCH_SAMPLES = -(-SEARCH_CYCLES // 4)
ABORT_REACH    = nm.N


# -----------------------------------------------------------------------------
# Recorded samples
# -----------------------------------------------------------------------------
def load_rec_rf(path):
    table = np.loadtxt(path, dtype=np.int64, ndmin=2)
    raw = table[:, 3::2] + 1j * table[:, 4::2]
    return {"cycle": table[:, 0], "sample": table[:, 1], "gain": table[:, 2],
            "raw": raw.T.astype(complex), "raw_re": table[:, 3::2].T,
            "raw_im": table[:, 4::2].T}


def iq_corrections(cfg):
    """GAIN and PHASE of every antenna's IQ_CORRa as factors."""
    factors = []
    for a in range(nm.NUM_ANT):
        fields = (cfg or {}).get(f"IQ_CORR{a}", {})
        gain = rg.signed(int(fields.get("GAIN", 0x4000)), 16)
        phase = rg.signed(int(fields.get("PHASE", 0)), 16)
        factors.append((gain / 16384.0, phase / 16384.0))
    return factors


def iq_correct(y, factors):
    """The quadrature correction of interface section 7.2 on samples whose DC is
    removed, one row per antenna (or one antenna's samples with one factor pair)."""
    if isinstance(factors, tuple):
        gain, phase = factors
        return y.real + 1j * (gain * y.imag + phase * y.real)
    out = np.array(y, dtype=complex)
    for a, pair in enumerate(factors[:out.shape[0]]):
        out[a] = iq_correct(out[a], pair)
    return out


def to_float(rec, case):
    """Undoes the RFIC gain and DC with their known values, and applies the I/Q
    correction of the registers."""
    gain = 10.0 ** ((rec["gain"] - 64) / 20.0)
    dc = np.array([complex(d[0], d[1]) for d in case.get("dc", [[0, 0]] * 4)])
    dc_scale = gain if case.get("dc_scales_with_gain") else np.ones_like(gain)
    y = (rec["raw"] - dc[:, None] * dc_scale[None, :]) / gain[None, :]
    return iq_correct(y, iq_corrections(case.get("registers")))


def burst_samples(rec, case, sync):
    """Samples that a burst is received from, less the DC estimate it chose, or less
    the known DC for a sync acquired on to_float, I/Q corrected."""
    if sync.get("front") is None:
        return to_float(rec, case)
    y = dcf.burst_samples(rec, sync["front"])
    return iq_correct(y, iq_corrections(case.get("registers")))


# -----------------------------------------------------------------------------
# Listen detector
# -----------------------------------------------------------------------------
def clip_magnitude(x):
    """The listen detector's magnitude of a clipped pair's sample, never below |x|."""
    re, im = np.abs(x.real), np.abs(x.imag)
    larger, smaller = np.maximum(re, im), np.minimum(re, im)
    return np.maximum(larger + np.ceil(smaller / 4.0), np.ceil((27.0 * larger + 19.0 * smaller) / 32.0))


def listen(y, first, stop, thresh=0.5, holdoff=32, history_start=0, with_gamma=False,
           delayed=None, with_candidate=False, capture_start=None, delayed_clip=None,
           pair_weight=None):
    """Confirmed cyclic-prefix peaks (index, metric) for T0 in [first, stop), with
    with_gamma (index, metric, gamma), gamma being the correlation of the window that
    ends at the peak. with_candidate appends the first candidate of the peak's run, the
    first sample above threshold, from which the AGC is frozen. delayed holds the
    delayed sample of each pair at the index of its current sample, y 1,024 samples
    earlier when not given.

    The sums start empty at history_start (PREROLL), and a sample is tested once they
    hold 256 pairs. A delayed sample from before capture_start (history_start when
    not given) was never written and counts as zero. A pair whose delayed raw sample
    clipped (delayed_clip, at the index of the current sample) adds the product of
    the two magnitudes to Phi in place of the mean of their squares. pair_weight
    scales each pair to the gain of its current sample, as the design's sums are."""
    n = y.size
    history_start = max(int(history_start), 0)
    capture_start = history_start if capture_start is None else max(int(capture_start), 0)
    if delayed is None:
        delayed = np.zeros(n, dtype=complex)
        delayed[nm.N:] = y[:-nm.N]
    delayed = np.array(delayed, dtype=complex)
    delayed[:min(capture_start + nm.N, n)] = 0
    prod = y * np.conj(delayed)
    energy = (np.abs(y) ** 2 + np.abs(delayed) ** 2) / 2
    if delayed_clip is not None:
        energy[delayed_clip] = clip_magnitude(y[delayed_clip]) * \
            clip_magnitude(delayed[delayed_clip])
    if pair_weight is not None:
        prod = prod * pair_weight
        energy = energy * pair_weight
    prod[:history_start] = 0
    energy[:history_start] = 0
    gamma = np.cumsum(prod)
    phi = np.cumsum(energy)
    pairs = np.cumsum(energy > 0)
    gamma[nm.CP:] = gamma[nm.CP:] - gamma[:-nm.CP]
    phi[nm.CP:] = phi[nm.CP:] - phi[:-nm.CP]
    pairs[nm.CP:] = pairs[nm.CP:] - pairs[:-nm.CP]

    # Windows without a pair hold only the rounding of the running sums
    metric = np.where(pairs > 0, np.abs(gamma) / np.maximum(phi, 1e-12), 0.0)
    metric[:min(history_start + nm.CP - 1, n)] = 0
    peaks = []
    peak = None
    candidate = None
    armed = True
    for t in range(max(first, 0), min(stop + holdoff + 1, n)):
        value = metric[t]
        if value > thresh and t < stop:
            if peak is None and armed:
                peak = [t, value]
                candidate = t
            elif peak is not None and value > peak[1]:
                peak = [t, value]
        if peak is not None and t - peak[0] >= holdoff:
            found = (peak[0], peak[1])
            if with_gamma:
                found += (complex(gamma[peak[0]]),)
            if with_candidate:
                found += (candidate,)
            peaks.append(found)
            peak = None
            armed = False
        if value <= thresh:
            armed = True
    return peaks


# -----------------------------------------------------------------------------
# Fine search
# -----------------------------------------------------------------------------
def fine_metric(y, mask, t0, search_win=64):
    """M(d) for the candidates around t0, with P1, P2 and R per antenna."""
    centre = t0 - 1023
    candidates = np.arange(centre - search_win // 2, centre + search_win // 2)
    n1 = np.arange(1, 384)
    n2 = np.arange(1, 128)
    p1 = np.zeros((nm.NUM_ANT, candidates.size), dtype=complex)
    p2 = np.zeros((nm.NUM_ANT, candidates.size), dtype=complex)
    r = np.zeros((nm.NUM_ANT, candidates.size))
    for a in range(nm.NUM_ANT):
        if not (mask >> a) & 1:
            continue
        forward = y[a][candidates[:, None] + n1[None, :]]
        backward = y[a][candidates[:, None] + 768 - n1[None, :]]
        p1[a] = np.sum(forward * backward, axis=1)
        r[a] = np.sum(np.abs(forward) ** 2, axis=1)
        p2[a] = np.sum(y[a][candidates[:, None] + 768 + n2[None, :]]
                       * y[a][candidates[:, None] + 1024 - n2[None, :]], axis=1)
    metric = np.sum(np.abs(p1) ** 2, axis=0) / np.maximum(np.sum(r ** 2, axis=0), 1e-30)
    return candidates, metric, p1, p2, r


def search_mask(energy, ant_mask, t0, holdoff):
    """ANT_MASK less the antennas whose last block before the search is near full scale."""
    if energy is None:
        return ant_mask
    stop = t0 + holdoff + 1
    mask = ant_mask
    for a in range(nm.NUM_ANT):
        block = float(np.sum(energy[a, max(stop - 64, 0):stop]))
        if bt.block_power(int(round(block))) >= bt.SEARCH_POWER_LIMIT:
            mask &= ~(1 << a)
    return mask


def fine_search(y, mask, t0, search_win=64, thresh=0.25, dead_shift=4, sat_limit=16,
                clip=None, contrast=8, final_from=None, early_clip=None, overdrive_from=None,
                rule=None, backoff=bt.BACKOFF_RESET, ant_mask=None, metric=None):
    """mask is the search mask, ant_mask ANT_MASK (the search mask when not given).
    The winner passes on M, on its contrast against the window and on a non-empty
    burst mask. final_from is the first sample at the burst's final gain. The
    saturation limit is a rate over the span samples from it on (at least 128 of
    them), and the clips of early_clip (clip when not given) before it count against
    the rule's early limit. Those before overdrive_from, the overdrive boundary, count
    against bt.OVERDRIVE_CLIP_LIMIT. rule holds the saturation and dead tests of
    bt.SATURATION_RULE when not given, and metric reuses the result of fine_metric."""
    rule = dict(bt.SATURATION_RULE if rule is None else rule)
    ant_mask = mask if ant_mask is None else ant_mask
    if metric is None:
        metric = fine_metric(y, mask, t0, search_win)
    candidates, metric, p1, p2, r = metric
    best = int(np.argmax(metric))
    d = int(candidates[best])
    num = np.sum(np.abs(p1) ** 2, axis=0)
    den = np.sum(r ** 2, axis=0)
    contrast_pass = contrast == 0 or \
        4 * num[best] * np.sum(den) >= contrast * den[best] * np.sum(num)

    # Saturated by clip count over the training symbol, at the final gain and
    # before it, dead against the healthy ones
    energy = r[:, best]
    in_mask = [(mask >> a) & 1 == 1 for a in range(nm.NUM_ANT)]
    first = d + 1 if final_from is None else min(max(d + 1, final_from), d + 1024)
    rate_span = max(d + 1024 - first, bt.SAT_SPAN_MIN)
    early_clip = clip if early_clip is None else early_clip
    start = d + 1 if rule["window"] is None else d - backoff
    early_end = start if final_from is None else min(max(start, final_from), d + 1024)
    boundary = start if overdrive_from is None else \
        min(max(start, overdrive_from), d + 1024)
    saturated = []
    early_clips = []
    overdrive_clips = []
    for a in range(nm.NUM_ANT):
        late = clip is not None and \
            int(np.sum(clip[a, first:d + 1024])) * 1023 > sat_limit * rate_span
        if early_clip is None:
            early_clips.append(0)
            overdrive_clips.append(0)
        else:
            early_clips.append(int(np.sum(early_clip[a, start:early_end])))
            overdrive_clips.append(int(np.sum(early_clip[a, start:boundary])))
            if rule["window"] == "early":
                early_clips[a] += int(np.sum(early_clip[a, max(early_end, start):d + 1]))
        early = early_clips[a] > rule["early_limit"]
        overdrive = overdrive_clips[a] > bt.OVERDRIVE_CLIP_LIMIT
        saturated.append(in_mask[a] and (late or early or overdrive))
    healthy = [energy[a] for a in range(nm.NUM_ANT)
               if in_mask[a] and (rule["dead_all"] or not saturated[a])]
    reference = max(healthy) if healthy else 0.0
    burst_mask = 0
    dead_mask = 0
    sat_mask = 0
    ifo_mask = 0
    for a in range(nm.NUM_ANT):
        dead = energy[a] * 2 ** dead_shift < reference
        if in_mask[a] and not dead and not saturated[a]:
            burst_mask |= 1 << a
        if in_mask[a] and not dead:
            ifo_mask |= 1 << a
        dead_mask |= int(in_mask[a] and dead and not saturated[a]) << a
        sat_mask |= int(saturated[a]) << a

    # One antenna left after the others clipped
    lost = sat_mask
    if rule["single"] == "excluded":
        lost |= ant_mask & ~mask
    single_reject = rule["single"] is not None and lost != 0 and \
        bin(burst_mask).count("1") == 1
    if single_reject:
        burst_mask = 0

    # Metric of the winner over the burst mask alone
    kept = [a for a in range(nm.NUM_ANT) if (burst_mask >> a) & 1]
    kept_den = float(np.sum(r[kept, best] ** 2))
    kept_metric = float(np.sum(np.abs(p1[kept, best]) ** 2)) / kept_den if kept_den else 0.0
    kept_reject = rule["kept_limit"] is not None and sat_mask != 0 and burst_mask != 0 and \
        kept_metric < float(rule["kept_limit"])
    if kept_reject:
        burst_mask = 0
    if not rule["ifo_dead"] or burst_mask == 0:
        ifo_mask = burst_mask

    # Fractional offset over the burst mask, over the search mask when that is empty
    angle_mask = burst_mask if burst_mask else mask
    chosen = [a for a in range(nm.NUM_ANT) if (angle_mask >> a) & 1]
    combined = np.sum(np.conj(p1[chosen, best]) * p2[chosen, best])
    eps_frac = float(np.angle(combined) / (2 * np.pi))
    return {"timing_index": d, "metric": float(metric[best]), "eps_frac": eps_frac,
            "metric_pass": bool(metric[best] >= thresh), "contrast_pass": bool(contrast_pass),
            "pass": bool(metric[best] >= thresh) and bool(contrast_pass) and burst_mask != 0,
            "search_mask": mask, "burst_mask": burst_mask, "dead_mask": dead_mask,
            "sat_mask": sat_mask, "ifo_mask": ifo_mask, "single_reject": single_reject,
            "kept_metric": kept_metric, "kept_reject": kept_reject,
            "early_clip_count": early_clips, "overdrive_clip_count": overdrive_clips,
            "metric_curve": metric,
            "candidates": candidates}


# -----------------------------------------------------------------------------
# Fraction from the cyclic prefix
# -----------------------------------------------------------------------------
def cp_clipped(clip, listen_ant, t0):
    """A raw listen-antenna sample y[t] or y[t - 1024] of the window ending at t0
    at full scale."""
    if clip is None:
        return False
    first = max(t0 - nm.CP + 1, 0)
    late = clip[listen_ant, first:t0 + 1]
    early = clip[listen_ant, max(first - nm.N, 0):max(t0 + 1 - nm.N, 0)]
    return bool(np.any(late) or np.any(early))


def apply_cp(sync, track, listen_ant, clipped):
    """Adds eps_cp, the applied fraction and cp_used to an accepted sync."""
    gamma = sync.get("gamma", 0j)
    eps_cp = float(np.angle(gamma) / (2 * np.pi)) if gamma != 0 else 0.0
    difference = wrap_turn(eps_cp - sync["eps_frac"])
    weight = track["CP_WEIGHT"] / 16.0
    use = track["CP_WEIGHT"] != 0 and bool((sync["burst_mask"] >> listen_ant) & 1) and \
        not clipped and gamma != 0 and abs(difference) <= track["CP_LIMIT"] / 1024.0
    sync["eps_cp"] = eps_cp
    sync["cp_difference"] = difference
    sync["cp_clipped"] = clipped
    sync["cp_used"] = bool(use)
    sync["eps_applied"] = sync["eps_frac"] + (weight * difference if use else 0.0)
    return sync


# -----------------------------------------------------------------------------
# Receive chain
# -----------------------------------------------------------------------------
def smooth(values, taps=SMOOTH_TAPS):
    """[1 2 1] / 4 within a run, the two end bins keep their own value."""
    out = np.convolve(values, taps / np.sum(taps), mode="same")
    out[0] = values[0]
    out[-1] = values[-1]
    return out


def slope_phase(f, backoff):
    return np.exp(-2j * np.pi * np.asarray(f) * backoff / nm.N)


def turns(angle):
    return np.exp(2j * np.pi * np.asarray(angle))


def wrap_turn(value):
    return float((value + 0.5) % 1.0 - 0.5)


def track_cfg(cfg):
    values = dict(TRACK_DEFAULTS)
    values.update(cfg.get("TRACK_CFG", {}))
    return values


def inner_coefficients():
    """Design taps of the inner-region interpolator as {f: (point index, taps)}."""
    return {f: (base, np.array(coef, dtype=float) / (1 << bb.tables.COEF_FRAC))
            for f, (base, coef) in bb.INNER_TAPS.items()}


INNER_COEF = inner_coefficients()
INNER_POINTS = np.array(bb.tables.POINTS)
INNER_ANCHORS = set(bb.tables.ANCHORS)


def walk_plan(eps_int):
    """Outer pilots in walk order, and the outer data subcarriers with the number of
    outer pilots that the walk meets before each."""
    start = nm.start_subcarrier(eps_int)
    outer = sorted((f for f in range(-nm.USED_HALF, nm.USED_HALF + 1) if abs(f) >= 72),
                   key=lambda f: (f - start) % nm.N)
    pilots = []
    data = []
    before = []
    for f in outer:
        if f in nm.PILOT_OF_FREQ:
            pilots.append(f)
        else:
            data.append(f)
            before.append(len(pilots))
    return np.array(pilots), np.array(data), np.array(before)


def plan_runs(plan):
    """Run of every outer pilot and data subcarrier of a walk plan, counted from 0 and
    raised at each of the walk's jumps."""
    pilots_f, data_f, before = plan
    first = data_f[0] if before[0] == 0 else pilots_f[0]
    walk = sorted(list(pilots_f) + list(data_f), key=lambda f: (f - first) % nm.N)
    run_of = {}
    run = 0
    previous = None
    for f in walk:
        if (previous, f) in WALK_JUMPS:
            run += 1
        run_of[int(f)] = run
        previous = f
    return (np.array([run_of[int(f)] for f in pilots_f]),
            np.array([run_of[int(f)] for f in data_f]))


def data_pilot_counts(plan, m):
    """k of every outer data subcarrier of symbol m, whose c is the running phase after
    q_k, or 0 for c = 0: the next pilot counts when it lies in the subcarrier's run."""
    pilots_f, _, before = plan
    pilot_runs, data_runs = plan_runs(plan)
    ahead = np.minimum(before, pilots_f.size - 1)
    taken = before + ((before < pilots_f.size) & (pilot_runs[ahead] == data_runs))
    if m == 1:
        taken = np.where(before == 0, 0, taken)
    return taken


class Loop:
    """Alpha-beta estimator of phase and slope with the predictions in flight. Phases
    in turns, slopes in turns per subcarrier, frequencies in turns per sample."""

    def __init__(self, kp_shift, ki_shift):
        self.kp = 2.0 ** -kp_shift
        self.ki = 2.0 ** -ki_shift
        self.psi = 0.0
        self.omega = 0.0
        self.slope = 0.0
        self.slope_rate = 0.0
        self.base = 0
        self.measured = 0
        self.weighted = False
        self.sent = {}
        self.freq = {}

    def freq_at(self, n):
        applied = [k for k in self.freq if k <= n]
        return self.freq[max(applied)] if applied else 0.0

    def nco_phase(self, n):
        """Phase that the loop frequency adds to the mean of window n."""
        total = 0.0
        for k in range(2, n + 1):
            previous = self.freq_at(k - 1)
            total += nm.SYM * previous + (nm.N - 1) * (self.freq_at(k) - previous) / 2.0
        return total

    def phase_at(self, n):
        return self.psi + (n - self.base) * self.omega + self.nco_phase(n)

    def slope_at(self, n):
        return self.slope + (n - self.base) * self.slope_rate

    def update(self, m, theta, alpha):
        phase_sent, slope_sent = self.sent.get(m, (0.0, 0.0))
        error = wrap_turn(theta + phase_sent - self.phase_at(m))
        slope_error = alpha + slope_sent - self.slope_at(m)
        span = m - self.base
        self.psi += span * self.omega + self.kp * error
        self.slope += span * self.slope_rate + self.kp * slope_error

        # Rates only from consecutive symbols, as a gap would scale their gain
        if span == 1:
            self.omega += self.ki * error
            self.slope_rate += self.ki * slope_error

        self.base = m
        self.measured += 1
        self.weighted = self.measured >= WEIGHTED_AFTER

    def outputs(self, m, nsym):
        """NCO frequency for window m + 3 and the prediction for symbol m + 2."""
        self.freq[m + 3] = -self.omega / nm.SYM
        if m + 2 > nsym:
            return None
        prediction = (self.phase_at(m + 2), self.slope_at(m + 2), self.weighted)
        self.sent[m + 2] = prediction[:2]
        return prediction


class Receiver:
    def __init__(self, y, sync, mask, eps_int, mcs, nsym, backoff=TUNE_DEFAULTS["BACKOFF"],
                 kp_shift=TUNE_DEFAULTS["KP_SHIFT"], ki_shift=TUNE_DEFAULTS["KI_SHIFT"],
                 track=True, run_leak=TRACK_DEFAULTS["RUN_LEAK"],
                 pred_weight=TRACK_DEFAULTS["PRED_WEIGHT"], lost=(), predictions=None):
        self.y = y
        self.start = sync["timing_index"]
        self.eps_frac = sync.get("eps_applied", sync["eps_frac"])
        self.mask = [a for a in range(nm.NUM_ANT) if (mask >> a) & 1]
        self.eps_int = eps_int
        self.bits = nm.BITS_PER_MCS[mcs]
        self.nsym = nsym
        self.backoff = backoff
        self.kp_shift = kp_shift
        self.ki_shift = ki_shift
        self.track = track
        self.leak = 0.0 if run_leak == 0 else 2.0 ** -run_leak
        self.pred_weight = pred_weight / 8.0
        self.lost = set(lost)
        self.fixed = dict(predictions or {})
        self.history = []

    def window(self, m, phase0, rate):
        begin = self.start + nm.SYM * m - self.backoff
        u = np.arange(nm.N)
        rotation = np.exp(2j * np.pi * (phase0 + rate * u))
        samples = self.y[:, begin:begin + nm.N] * rotation[None, :]
        return np.fft.fft(samples, axis=1)

    def bins(self, spectrum, freqs, m):
        index = nm.bin_of(np.asarray(freqs) + self.eps_int)
        return spectrum[:, index] * (1j ** (-self.eps_int * m % 4))

    def estimate_training(self, spectrum):
        h = np.zeros((nm.NUM_ANT, nm.N), dtype=complex)
        runs = [np.arange(-440, -71), np.arange(72, 441)]
        for run in runs:
            ls = self.bins(spectrum, run, 0) / nm.TRAIN_X[nm.bin_of(run)][None, :]
            ls = ls / slope_phase(run, self.backoff)[None, :]
            for a in range(nm.NUM_ANT):
                h[a, nm.bin_of(run)] = smooth(ls[a]) * slope_phase(run, self.backoff)
        return h

    def inner_estimate(self, h_train, spectrum, m, prediction, anchor_phase):
        """Inner region from this symbol's inner pilots and the four anchors, on the
        design's four-tap interpolator after the (BACKOFF + 8) turn."""
        phase, slope, _ = prediction
        turn = (self.backoff + bb.INNER_CENTRE) / nm.N
        points = np.zeros((nm.NUM_ANT, INNER_POINTS.size), dtype=complex)
        for i, f in enumerate(INNER_POINTS):
            if f in INNER_ANCHORS:
                angle = f * (slope + turn) + phase + anchor_phase.get(int(f), 0.0)
                points[:, i] = h_train[:, nm.bin_of(f)] * turns(angle)
            else:
                sign = nm.PILOT_SIGNS[nm.PILOT_OF_FREQ[int(f)]]
                points[:, i] = self.bins(spectrum, [f], m)[:, 0] * sign * turns(f * turn)
        inner_f = np.array(sorted(INNER_COEF))
        h_inner = np.zeros((nm.NUM_ANT, inner_f.size), dtype=complex)
        for i, f in enumerate(inner_f):
            base, coef = INNER_COEF[int(f)]
            h_inner[:, i] = points[:, base:base + coef.size] @ coef * turns(-f * turn)
        return inner_f, h_inner

    def combine(self, h, y):
        z = np.sum(np.conj(h[self.mask]) * y[self.mask], axis=0)
        csi = np.sum(np.abs(h[self.mask]) ** 2, axis=0)
        return z, csi

    def symbol(self, spectrum, m, h_train, csi_ref, prediction, plan):
        """Equalized data values in DATA_FREQS order, their CSI, and the combined
        outer pilots turned by the prediction alone."""
        phase, slope, weighted = prediction
        pilots_f, data_f, before = plan
        result = {}

        # Outer pilots against the prediction, running phase in walk order
        h_pilot = h_train[:, nm.bin_of(pilots_f)] * turns(pilots_f * slope + phase)[None, :]
        y_pilot = self.bins(spectrum, pilots_f, m)
        z_pilot, _ = self.combine(h_pilot, y_pilot)
        signs = nm.PILOT_SIGNS[[nm.PILOT_OF_FREQ[int(f)] for f in pilots_f]]
        observed = z_pilot * signs
        pilot_runs, _ = plan_runs(plan)
        running = np.zeros(pilots_f.size)
        if self.leak:
            weight = self.pred_weight * csi_ref if weighted else 0.0
            total = 0.0 + 0.0j
            for k, value in enumerate(observed):
                if k > 0 and pilot_runs[k] != pilot_runs[k - 1]:
                    total = 0.0 + 0.0j
                total = total - total * self.leak + value
                vector = weight + total
                running[k] = np.angle(vector) / (2 * np.pi) if vector != 0 else 0.0
        anchor_phase = {int(f): running[k] for k, f in enumerate(pilots_f)}

        # Outer data with the running phase of the next pilot of their run, or of the
        # last pilot before the jump
        taken = data_pilot_counts(plan, m)
        c = np.where(taken == 0, 0.0, running[np.maximum(taken, 1) - 1])
        h_data = h_train[:, nm.bin_of(data_f)] * turns(data_f * slope + phase + c)[None, :]
        z_data, csi_data = self.combine(h_data, self.bins(spectrum, data_f, m))
        for f, z, csi in zip(data_f, z_data, csi_data):
            result[int(f)] = (z, csi)

        # Inner data from the interpolator
        inner_f, h_inner = self.inner_estimate(h_train, spectrum, m, prediction, anchor_phase)
        z_inner, csi_inner = self.combine(h_inner, self.bins(spectrum, inner_f, m))
        for f, z, csi in zip(inner_f, z_inner, csi_inner):
            if int(f) not in nm.PILOT_OF_FREQ:
                result[int(f)] = (z, csi)

        z = np.array([result[int(f)][0] for f in nm.DATA_FREQS])
        csi = np.array([result[int(f)][1] for f in nm.DATA_FREQS])
        return z, csi, dict(zip((int(f) for f in pilots_f), observed))

    def measure(self, observed):
        """Common phase (turns) and slope (turns per subcarrier) of the outer pilots."""
        theta = float(np.angle(sum(observed.values()))) / (2 * np.pi)
        pairs = sum(value * np.conj(observed[f - 16]) for f, value in observed.items()
                    if f - 16 in observed)
        alpha = float(np.angle(pairs)) / (2 * np.pi * 16)
        return theta, alpha

    def run(self):
        scale = nm.qam_scale(self.bits)
        rate0 = -self.eps_frac / nm.N
        phase = 0.0
        spectrum = self.window(0, 0.0, rate0)
        phase += nm.SYM * rate0
        h_train = self.estimate_training(spectrum)
        trained = nm.bin_of(nm.TRAIN_FREQS)
        csi_ref = float(np.mean(np.sum(np.abs(h_train[self.mask][:, trained]) ** 2, axis=0)))
        plan = walk_plan(self.eps_int)
        loop = Loop(self.kp_shift, self.ki_shift)
        predictions = dict(self.fixed)
        values = np.zeros((self.nsym, nm.NUM_DATA), dtype=complex)
        weights = np.zeros((self.nsym, nm.NUM_DATA))
        self.history = []
        for m in range(1, self.nsym + 1):
            f_loop = loop.freq_at(m) if self.track else 0.0
            rate = rate0 + f_loop
            spectrum = self.window(m, phase, rate)
            phase += nm.SYM * rate
            prediction = predictions.get(m, (0.0, 0.0, False))
            z, csi, observed = self.symbol(spectrum, m, h_train, csi_ref, prediction, plan)
            values[m - 1] = z / np.maximum(csi, 1e-30) / scale
            weights[m - 1] = np.minimum(csi / csi_ref, 255 / 16)
            theta, alpha = self.measure(observed)
            self.history.append({"index": m, "theta": theta, "alpha": alpha,
                                 "prediction": prediction, "freq": f_loop})
            if not self.track:
                continue
            if m not in self.lost:
                loop.update(m, theta, alpha)
            sent = loop.outputs(m, self.nsym)
            if sent is not None:
                predictions[m + 2] = sent
        return values, weights


# -----------------------------------------------------------------------------
# Whole case
# -----------------------------------------------------------------------------
def antenna_clips(rec):
    re, im = rec["raw_re"], rec["raw_im"]
    return (re == -2048) | (re == 2047) | (im == -2048) | (im == 2047)


def raw_energy(rec):
    return (rec["raw_re"] ** 2 + rec["raw_im"] ** 2).astype(float)


def acq_tune(cfg):
    return cfg.get("ACQ_TUNE", {"CONTRAST": 8, "IFO_CHARGE": bt.IFO_CHARGE_DEFAULT})


def final_gain_start(gain, t0, cfg):
    """First sample of the constant-gain run that holds the gain frozen at the
    detection of the peak at t0. The AGC stops at the detection, HOLDOFF samples after
    T0 and a few cycles more, and its last change reaches the antenna LATENCY + 1
    samples after it was applied, so the gain 16 samples later is the frozen one."""
    if gain is None:
        return None
    latency = cfg.get("AGC_LIMITS", {}).get("LATENCY", 4)
    probe = min(t0 + cfg["LISTEN_CFG"]["HOLDOFF"] + latency + 16, gain.size - 1)
    changes = np.nonzero(gain[1:probe + 1] != gain[:probe])[0]
    return int(changes[-1]) + 1 if changes.size else 0


def overdrive_start(gain, t0, cfg):
    """Overdrive boundary of the burst whose peak is at t0, from the gain word of
    every sample: the first sample at the new gain of the newest step of the burst's
    span whose earlier gain lay more than H dB above the frozen one, or None. Each
    step is the change of the word, saturated to -32..31 before the sum."""
    final_from = final_gain_start(gain, t0, cfg)
    if not final_from:
        return None
    target = cfg.get("AGC_CFG", {}).get("TARGET", bt.TARGET_RESET)
    changes = [i for i in range(max(t0 - bt.BURST_LEAD, 1), final_from + 1)
               if gain[i] != gain[i - 1]][-bt.GAIN_LOG_DEPTH:]
    log = [(i, bt.clamp_db(int(gain[i]) - int(gain[i - 1]))) for i in changes]
    valid, index = bt.overdrive_boundary(log, target)
    return index if valid else None


def listen_inputs(y, clip, cfg, history_start, stop, replay=None, capture_start=None):
    """Current and delayed samples of the listen antenna's pairs, both I/Q corrected,
    and the clip flag of each pair's delayed raw sample at the index of its current
    sample. With a replay the samples carry the DC estimates of the rule, and are
    taken from capture_start on, so that a capture kept running by the receive side
    gives the detector its delayed samples from before PREROLL."""
    listen_ant = cfg["RX_CFG"]["LISTEN_ANT"]
    capture_start = history_start if capture_start is None else capture_start
    if replay is None:
        listen_y = y[listen_ant]
        delayed = None
    else:
        factors = iq_corrections(cfg)[listen_ant]
        listen_y, delayed = replay.listen_samples(max(min(capture_start, history_start), 0),
                                                  stop)
        listen_y = iq_correct(listen_y, factors)
        delayed = iq_correct(delayed, factors)
    delayed_clip = None
    if clip is not None:
        delayed_clip = np.zeros(clip.shape[1], dtype=bool)
        delayed_clip[nm.N:] = clip[listen_ant, :-nm.N]
    return listen_y, delayed, delayed_clip


def pair_weights(gain):
    """Weight of each listen pair, the power of its current sample's gain word."""
    if gain is None:
        return None
    return 10.0 ** ((np.asarray(gain, dtype=float) - 64) / 10.0)


def acquire(y, clip, window_start, window_len, cfg, history_start=None, energy=None,
            gain=None, replay=None, capture_start=None, listen_clip=None, nsym=1):
    """Float acquisition of one window. Returns the accepted sync or None. energy holds
    the raw sample energies for the search mask, |y|^2 when not given. gain holds the
    gain word at which each sample was taken. clip holds the clips that the fine
    search counts, listen_clip (clip when not given) the raw clips of the listen
    detector's pairs and of the cp_clip flag, each whatever the gain after it
    (architecture specification, sections 9.4.2 and 9.4.6). With a DC replay, y is
    not used: the listen detector takes the live DC estimate for the current sample
    of each pair and the estimate of the pairing cycle for its delayed sample, and
    each search the estimate its burst chooses, which the sync keeps as front. A
    search without an estimate free of its burst's samples fails, and every
    detection that ends without acceptance discards estimates and stops their takes
    for the air time of a burst of nsym data symbols."""
    if history_start is None:
        history_start = window_start - nm.PREROLL
    if energy is None:
        energy = np.abs(y) ** 2
    rx_cfg = cfg["RX_CFG"]
    listen_cfg = cfg["LISTEN_CFG"]
    fine_cfg = cfg["FINE_CFG"]
    holdoff = listen_cfg["HOLDOFF"]
    size = y.shape[1] if replay is None else replay.raw.shape[1]
    listen_clip = clip if listen_clip is None else listen_clip
    listen_y, delayed, delayed_clip = listen_inputs(
        y, listen_clip, cfg, history_start, window_start + window_len + holdoff + 1, replay,
        capture_start)
    peaks = listen(listen_y, window_start, window_start + window_len,
                   listen_cfg["THRESH"] / 65536.0, holdoff, history_start, with_gamma=True,
                   delayed=delayed, capture_start=capture_start, delayed_clip=delayed_clip,
                   pair_weight=pair_weights(gain))
    running = None
    capture = history_start if capture_start is None else capture_start
    for t0, listen_metric, gamma in peaks:
        if t0 - 1023 - 64 < 0 or t0 + 64 > size:
            continue

        # A search that reads a sample captured before this run is lost
        overwritten = t0 - 1023 - rx_cfg["SEARCH_WIN"] // 2 + 1 < capture
        if replay is None and overwritten:
            continue
        mask = search_mask(energy, rx_cfg["ANT_MASK"], t0, holdoff)
        front = None
        samples = y
        if replay is not None:
            # A stronger detection during a running search restarts it with the DC
            # that the first search of the chain chose. Any other detection comes
            # after the chain has ended, which discards estimates.
            restart = running is not None and listen_metric > running["metric"] and \
                t0 - running["t0"] < ABORT_REACH and t0 + replay.delay < running["end"]
            if not restart and running is not None:
                replay.reject(running["front"]["t0"], running["front"]["pick"], running["t0"],
                              nsym, running["end"], running["reason"])
                running = None
            if not restart and mask == 0:
                replay.reject(t0, None, t0, nsym, t0 + replay.delay, "mask")
                continue
            front = replay.choose(t0)
            if restart:
                front = replay.restarted(running["front"], front)
            if front["dc"] is not None:
                samples = iq_correct(replay.samples(front), iq_corrections(cfg))
        if replay is not None and (overwritten or front["dc"] is None):
            sync = {"pass": False}
        else:
            sync = fine_search(samples, mask, t0, rx_cfg["SEARCH_WIN"],
                               fine_cfg["THRESH"] / 65536.0, fine_cfg["DEAD_SHIFT"],
                               fine_cfg["SAT_LIMIT"], clip, acq_tune(cfg)["CONTRAST"],
                               final_gain_start(gain, t0, cfg), listen_clip,
                               overdrive_start(gain, t0, cfg),
                               backoff=cfg.get("RX_TUNE", {}).get("BACKOFF", bt.BACKOFF_RESET),
                               ant_mask=rx_cfg["ANT_MASK"])
        if sync["pass"]:
            sync["t0"] = t0
            sync["front"] = front
            sync["gamma"] = gamma
            sync["listen_metric"] = listen_metric
            listen_ant = rx_cfg["LISTEN_ANT"]
            clipped = cp_clipped(listen_clip, listen_ant, t0)
            if replay is not None:
                clipped = clipped or replay.near_full_scale(t0)
            apply_cp(sync, track_cfg(cfg), listen_ant, clipped)
            return sync
        if replay is not None:
            running = {"t0": t0, "metric": listen_metric, "front": front,
                       "end": t0 + replay.delay + SEARCH_SAMPLES,
                       "reason": "search" if overwritten or front["dc"] is not None
                       else "estimate"}
    if running is not None:
        replay.reject(running["front"]["t0"], running["front"]["pick"], running["t0"], nsym,
                      running["end"], running["reason"])
    return None


def acquire_jobs(y, clip, jobs, cfg, base=0, energy=None, gain=None, replay=None,
                 listen_clip=None):
    """Acquisition of every job in order. A job's detector history starts at its
    PREROLL, and never before the previous burst's peak, because the job is taken
    only after that burst has been handed over. Capture starts with the history,
    unless the previous burst was still on the air then, in which case the receive
    side has kept it running. A replay runs the DC estimators over each PREROLL and
    restarts them where an accepted burst leaves the air, or where the air time
    implied by a detection that ended without acceptance ends."""
    results = []
    previous_t0 = None
    previous_end = None
    capture = None
    taken = None
    for job in jobs:
        start = job["window_start"] - base
        history = start - nm.PREROLL
        if previous_t0 is not None:
            history = max(history, previous_t0 + 1)
        if "preroll_from" in job:
            history = max(history, int(job["preroll_from"]) - base)
        if capture is None or previous_end is None or previous_end < history:
            capture = history
        if replay is not None:
            replay.preroll(history if taken is None else max(history, taken), start)
            known = len(replay.outcomes)
        sync = acquire(y, clip, start, job["window_len"], cfg, history, energy, gain, replay,
                       capture, listen_clip, int(job["nsym"]))
        previous_end = None
        if sync is not None:
            previous_t0 = sync["t0"]
            previous_end = sync["timing_index"] + nm.SYM * int(job["nsym"]) + nm.N
            taken = None
            if replay is not None:
                replay.accept(sync["front"], sync["timing_index"] + nm.SYM * int(job["nsym"])
                              + nm.N)
        else:
            taken = start + job["window_len"] + cfg["LISTEN_CFG"]["HOLDOFF"]
        if replay is not None:
            for outcome in replay.outcomes[known:]:
                outcome["job"] = job.get("index")
        results.append(sync)
    return results


def acquire_rule(rec, clip, jobs, case, base=0, origin=0, outcomes=None):
    """acquire_jobs on the recorded samples with the DC estimates of the interface
    specification (section 7) in place of the known DC. clip is the fine search's;
    the listen detector takes every raw clip of the record. outcomes, a list,
    receives the end of every detection (DcReplay.outcomes, with the job's index)."""
    replay = dcf.DcReplay(rec, case, base, origin)
    syncs = acquire_jobs(None, clip, jobs, case["registers"], base, raw_energy(rec),
                         rec["gain"], replay, antenna_clips(rec))
    if outcomes is not None:
        outcomes.extend(replay.outcomes)
    return syncs


def receive(y, sync, cfg, mcs, nsym, ifo_range=None, lost=()):
    """Integer offset, equalized values and weights of a burst. The NCO and the
    integer search take the applied fraction."""
    rx_cfg = cfg["RX_CFG"]
    tune = cfg["RX_TUNE"]
    track = track_cfg(cfg)
    ifo_range = rx_cfg["IFO_RANGE"] if ifo_range is None else ifo_range
    eps_applied = sync.get("eps_applied", sync["eps_frac"])
    probe = Receiver(y, sync, sync["burst_mask"], 0, mcs, 0, tune["BACKOFF"])
    training = probe.window(0, 0.0, -eps_applied / nm.N)
    eps_int, _ = bt.ifo_search(training, sync.get("ifo_mask", sync["burst_mask"]), ifo_range,
                               acq_tune(cfg)["IFO_CHARGE"])
    end = sync["timing_index"] + nm.SYM * nsym - tune["BACKOFF"] + nm.N
    if end > y.shape[1] or nsym == 0:
        return eps_int, None, None
    receiver = Receiver(y, sync, sync["burst_mask"], eps_int, mcs, nsym, tune["BACKOFF"],
                        tune["KP_SHIFT"], tune["KI_SHIFT"], run_leak=track["RUN_LEAK"],
                        pred_weight=track["PRED_WEIGHT"], lost=lost)
    values, weights = receiver.run()
    return eps_int, values, weights


# -----------------------------------------------------------------------------
# Genie chain
# -----------------------------------------------------------------------------
GENIE_HALF = 48
GENIE_BETA = 9.0
GENIE_MARGIN = 2 * nm.SYM


def genie_kernel(frac):
    """Kaiser-windowed sinc taps for the offsets -GENIE_HALF + 1 .. GENIE_HALF."""
    taps = np.arange(-GENIE_HALF + 1, GENIE_HALF + 1)
    x = np.asarray(frac)[..., None] - taps
    window = np.i0(GENIE_BETA * np.sqrt(np.clip(1.0 - (x / GENIE_HALF) ** 2, 0.0, 1.0)))
    return taps, np.sinc(x) * window / np.i0(GENIE_BETA)


def genie_samples(y, start, length, eps, ppm, ref):
    """Samples on the transmitter's clock from start - GENIE_MARGIN for length samples
    more, with the carrier offset eps removed. Receiver sample n holds transmitter time
    ref + (n - ref)(1 + ppm 1e-6), and the carrier turns 2 pi eps / 1024 per receiver
    sample, so the offset is removed first and the clock after."""
    n = np.arange(y.shape[1])
    derotated = y * np.exp(-2j * np.pi * eps * n / nm.N)[None, :]
    t = np.arange(start - GENIE_MARGIN, start + length + GENIE_MARGIN)
    position = ref + (t - ref) / (1.0 + ppm * 1e-6)
    whole = np.floor(position).astype(np.int64)
    taps, kernel = genie_kernel(position - whole)
    index = np.clip(whole[:, None] + taps[None, :], 0, y.shape[1] - 1)
    out = np.zeros((y.shape[0], t.size), dtype=complex)
    for a in range(y.shape[0]):
        out[a] = np.sum(derotated[a][index] * kernel, axis=1)
    return out


def genie_receive(y, case, burst, mcs, nsym, mask=None, base=0, resample=True):
    """Values and weights of a burst with its true offsets, sampling offset and timing,
    tracking and running phase off. burst is the truth record of the burst, and row 0
    of y is sample base. Without resample the samples stay on the receiver's clock and
    each symbol's estimates take the exact slope of its timing drift instead, which
    leaves the interference of the sampling offset within the symbol."""
    placed = case.get("bursts", [])
    ref = (int(placed[0]["start"]) if placed else 0) - base
    ppm = float(case.get("ppm", 0.0))
    cfg = case["registers"]
    mask = cfg["RX_CFG"]["ANT_MASK"] if mask is None else mask
    backoff = cfg["RX_TUNE"]["BACKOFF"]
    start = int(burst["start"]) - base
    if not resample:
        n = np.arange(y.shape[1])
        derotated = y * np.exp(-2j * np.pi * float(burst["eps"]) * n / nm.N)[None, :]
        drift = {m: (0.0, nm.SYM * m * ppm * 1e-6 / nm.N, False) for m in range(1, nsym + 1)}
        sync = {"timing_index": int(burst["timing_index"]) - base, "eps_frac": 0.0}
        receiver = Receiver(derotated, sync, mask, 0, mcs, nsym, backoff, track=False,
                            run_leak=0, predictions=drift)
        return receiver.run()
    samples = genie_samples(y, start, nm.SYM * (nsym + 1), float(burst["eps"]), ppm, ref)
    nominal = ref + (start + nm.SYM - 1 - ref) / (1.0 + ppm * 1e-6)
    first_path = int(burst["t0"]) - base - int(round(nominal))
    sync = {"timing_index": GENIE_MARGIN + nm.CP + first_path, "eps_frac": 0.0}
    receiver = Receiver(samples, sync, mask, 0, mcs, nsym, backoff, track=False, run_leak=0)
    return receiver.run()


def evm_db(values, pam):
    error = np.sum(np.abs(values - pam) ** 2)
    return float(10 * np.log10(error / np.sum(np.abs(pam) ** 2)))


def main(argv):
    import json
    import os
    if len(argv) != 2:
        print("usage: rx_float.py <outdir>", file=sys.stderr)
        return 2
    outdir = argv[1]
    with open(os.path.join(outdir, "case.json")) as handle:
        case = json.load(handle)
    rec = load_rec_rf(os.path.join(outdir, "rec_rf.txt"))
    clip = antenna_clips(rec)
    base = int(rec["sample"][0])
    syncs = acquire_rule(rec, clip, case["jobs"], case, base)
    for job, sync in zip(case["jobs"], syncs):
        if sync is None:
            print(f"job {job['index']}: no burst")
            continue
        eps_int, _, _ = receive(burst_samples(rec, case, sync), sync, case["registers"],
                                job["mcs"], 0)
        print(f"job {job['index']}: timing {sync['timing_index'] + base} "
              f"eps_frac {sync['eps_frac']:+.4f} eps_applied {sync['eps_applied']:+.4f} "
              f"cp_used {int(sync['cp_used'])} eps_int {eps_int} mask {sync['burst_mask']:x}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
