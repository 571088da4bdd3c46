#!/usr/bin/env python3
# =============================================================================
# rx_float.py : floating-point receiver chain on recorded samples
# =============================================================================

import sys

import numpy as np

import bittrue as bt
import dc_float as dcf
import numerology as nm

SMOOTH_TAPS = np.array([1.0, 2.0, 1.0])
OUTER_PILOTS = np.array([f for f in nm.PILOT_FREQS if abs(f) >= 72])
INNER_PILOTS = np.array([f for f in nm.PILOT_FREQS if abs(f) < 72])
DATA_INDEX = {int(f): i for i, f in enumerate(nm.DATA_FREQS)}


# -----------------------------------------------------------------------------
# Recorded samples
# -----------------------------------------------------------------------------
def load_rec_rf(path):
    table = np.loadtxt(path, dtype=np.int64, ndmin=2)
    raw = table[:, 3::2] + 1j * table[:, 4::2]
    return {"cycle": table[:, 0], "sample": table[:, 1], "gain": table[:, 2],
            "raw": raw.T.astype(complex), "raw_re": table[:, 3::2].T,
            "raw_im": table[:, 4::2].T}


def to_float(rec, case):
    """Undoes the RFIC gain and DC with their known values."""
    gain = 10.0 ** ((rec["gain"] - 64) / 20.0)
    dc = np.array([complex(d[0], d[1]) for d in case.get("dc", [[0, 0]] * 4)])
    dc_scale = gain if case.get("dc_scales_with_gain") else np.ones_like(gain)
    return (rec["raw"] - dc[:, None] * dc_scale[None, :]) / gain[None, :]


def burst_samples(rec, case, sync):
    """Samples that a burst is received from, less the DC estimate it chose, or less
    the known DC for a sync acquired on to_float."""
    if sync.get("front") is None:
        return to_float(rec, case)
    return dcf.burst_samples(rec, sync["front"])


# -----------------------------------------------------------------------------
# Listen detector
# -----------------------------------------------------------------------------
def listen(y, first, stop, thresh=0.5, holdoff=32, history_start=0):
    """Confirmed cyclic-prefix peaks (index, metric) for T0 in [first, stop)."""
    n = y.size
    prod = np.zeros(n, dtype=complex)
    energy = np.zeros(n)
    prod[nm.N:] = y[nm.N:] * np.conj(y[:-nm.N])
    energy[nm.N:] = (np.abs(y[nm.N:]) ** 2 + np.abs(y[:-nm.N]) ** 2) / 2
    gamma = np.cumsum(prod)
    phi = np.cumsum(energy)
    gamma[nm.CP:] = gamma[nm.CP:] - gamma[:-nm.CP]
    phi[nm.CP:] = phi[nm.CP:] - phi[:-nm.CP]
    metric = np.abs(gamma) / np.maximum(phi, 1e-12)
    metric[:max(history_start, 0) + nm.N + nm.CP] = 0
    peaks = []
    peak = None
    armed = True
    for t in range(max(first, 0), min(stop + holdoff + 1, n)):
        value = metric[t]
        if value > thresh and t < stop:
            if peak is None and armed:
                peak = [t, value]
            elif peak is not None and value > peak[1]:
                peak = [t, value]
        if peak is not None and t - peak[0] >= holdoff:
            peaks.append((peak[0], peak[1]))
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
                clip=None, contrast=8, final_from=None):
    """mask is the search mask. The winner passes on M, on its contrast against the
    window and on a non-empty burst mask. Clips before sample final_from, the first
    sample at the burst's final gain, do not count, and the saturation limit is a
    rate over the span samples at the final gain (at least 128 of them)."""
    candidates, metric, p1, p2, r = fine_metric(y, mask, t0, search_win)
    best = int(np.argmax(metric))
    d = int(candidates[best])
    num = np.sum(np.abs(p1) ** 2, axis=0)
    den = np.sum(r ** 2, axis=0)
    contrast_pass = contrast == 0 or \
        4 * num[best] * np.sum(den) >= contrast * den[best] * np.sum(num)

    # Saturated by clip count at the final gain over the training symbol, dead
    # against the healthy ones
    energy = r[:, best]
    in_mask = [(mask >> a) & 1 == 1 for a in range(nm.NUM_ANT)]
    first = d + 1 if final_from is None else min(max(d + 1, final_from), d + 1024)
    rate_span = max(d + 1024 - first, bt.SAT_SPAN_MIN)
    saturated = [in_mask[a] and clip is not None and
                 int(np.sum(clip[a, first:d + 1024])) * 1023 > sat_limit * rate_span
                 for a in range(nm.NUM_ANT)]
    healthy = [energy[a] for a in range(nm.NUM_ANT) if in_mask[a] and not saturated[a]]
    reference = max(healthy) if healthy else 0.0
    burst_mask = 0
    for a in range(nm.NUM_ANT):
        dead = energy[a] * 2 ** dead_shift < reference
        if in_mask[a] and not dead and not saturated[a]:
            burst_mask |= 1 << a

    # Fractional offset over the burst mask, over the search mask when that is empty
    angle_mask = burst_mask if burst_mask else mask
    chosen = [a for a in range(nm.NUM_ANT) if (angle_mask >> a) & 1]
    combined = np.sum(np.conj(p1[chosen, best]) * p2[chosen, best])
    eps_frac = float(np.angle(combined) / (2 * np.pi))
    return {"timing_index": d, "metric": float(metric[best]), "eps_frac": eps_frac,
            "metric_pass": bool(metric[best] >= thresh), "contrast_pass": bool(contrast_pass),
            "pass": bool(metric[best] >= thresh) and bool(contrast_pass) and burst_mask != 0,
            "search_mask": mask, "burst_mask": burst_mask, "metric_curve": metric,
            "candidates": candidates}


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


class Receiver:
    def __init__(self, y, sync, mask, eps_int, mcs, nsym, backoff=8, kp_shift=2, ki_shift=5,
                 track=True):
        self.y = y
        self.start = sync["timing_index"]
        self.eps_frac = sync["eps_frac"]
        self.mask = [a for a in range(nm.NUM_ANT) if (mask >> a) & 1]
        self.eps_int = eps_int
        self.bits = nm.BITS_PER_MCS[mcs]
        self.nsym = nsym
        self.backoff = backoff
        self.kp = 2.0 ** -kp_shift
        self.ki = 2.0 ** -ki_shift
        self.track = track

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

    def inner_estimate(self, h, spectrum, m, slope):
        """Inner region from this symbol's pilots and the nearest trained bins."""
        anchors_f = np.concatenate([[-72], INNER_PILOTS, [72]])
        h_inner = np.zeros((nm.NUM_ANT, 143), dtype=complex)
        inner_f = np.arange(-71, 72)
        pilot_signs = np.array([nm.PILOT_SIGNS[nm.PILOT_OF_FREQ[int(f)]] for f in INNER_PILOTS])
        observed = self.bins(spectrum, INNER_PILOTS, m) / pilot_signs[None, :]
        for a in range(nm.NUM_ANT):
            values = np.concatenate([[h[a, nm.bin_of(-72)]], observed[a], [h[a, 72]]])
            values = values / slope_phase(anchors_f, self.backoff)
            values = values * np.exp(-1j * slope * anchors_f)
            re = np.interp(inner_f, anchors_f, values.real)
            im = np.interp(inner_f, anchors_f, values.imag)
            h_inner[a] = (re + 1j * im) * slope_phase(inner_f, self.backoff) \
                * np.exp(1j * slope * inner_f)
        return inner_f, h_inner

    def run(self):
        scale = nm.qam_scale(self.bits)
        rate0 = -self.eps_frac / nm.N
        f_loop = 0.0
        phase = 0.0
        integral = 0.0
        slope = 0.0
        slope_rate = 0.0
        slope_total = 0.0
        nco_updates = {}
        slope_updates = {}
        spectrum = self.window(0, 0.0, rate0)
        phase += nm.SYM * rate0
        training = spectrum
        h_train = self.estimate_training(training)
        trained = nm.bin_of(nm.TRAIN_FREQS)
        csi_ref = float(np.mean(np.sum(np.abs(h_train[self.mask][:, trained]) ** 2, axis=0)))
        values = np.zeros((self.nsym, nm.NUM_DATA), dtype=complex)
        weights = np.zeros((self.nsym, nm.NUM_DATA))
        for m in range(1, self.nsym + 1):
            if m in nco_updates:
                f_loop, step = nco_updates[m]
                phase += step
            if m in slope_updates:
                slope = slope_updates[m]
            rate = rate0 + f_loop
            spectrum = self.window(m, phase, rate)
            phase += nm.SYM * rate

            h = h_train.copy()
            used = nm.bin_of(nm.USED_FREQS)
            freqs = nm.USED_FREQS
            h[:, used] = h[:, used] * np.exp(1j * slope * freqs)[None, :]
            inner_f, h_inner = self.inner_estimate(h_train, spectrum, m, slope)
            h[:, nm.bin_of(inner_f)] = h_inner

            y_used = self.bins(spectrum, nm.USED_FREQS, m)
            h_used = h[:, nm.bin_of(nm.USED_FREQS)]
            z = np.sum(np.conj(h_used[self.mask]) * y_used[self.mask], axis=0)
            csi = np.sum(np.abs(h_used[self.mask]) ** 2, axis=0)
            equalized = z / np.maximum(csi, 1e-30)
            data_index = np.array([i for i, f in enumerate(nm.USED_FREQS)
                                   if int(f) not in nm.PILOT_OF_FREQ])
            values[m - 1] = equalized[data_index] / scale
            weights[m - 1] = np.minimum(csi[data_index] / csi_ref, 255 / 16)

            # Pilot error on the trained pilots, three-symbol loop delay
            if self.track:
                pilot_index = np.array([i for i, f in enumerate(nm.USED_FREQS)
                                        if int(f) in OUTER_PILOTS])
                signs = np.array([nm.PILOT_SIGNS[nm.PILOT_OF_FREQ[int(nm.USED_FREQS[i])]]
                                  for i in pilot_index])
                pilot_values = z[pilot_index] * signs
                error = float(np.angle(np.sum(pilot_values))) / (2 * np.pi)
                pairs = pilot_values[1:] * np.conj(pilot_values[:-1])
                step_f = np.diff(nm.USED_FREQS[pilot_index])
                same_half = step_f == 16
                slope_error = float(np.angle(np.sum(pairs[same_half]))) / 16.0
                integral += self.ki * error
                nco_updates[m + 3] = (-integral / nm.SYM, -self.kp * error)
                slope_rate += self.ki * slope_error
                slope_total += self.kp * slope_error + slope_rate
                slope_updates[m + 2] = slope_total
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


def acquire(y, clip, window_start, window_len, cfg, history_start=None, energy=None,
            gain=None, replay=None):
    """Float acquisition of one window. Returns the accepted sync or None. energy holds
    the raw sample energies for the search mask, |y|^2 when not given. gain holds the
    gain word at which each sample was taken. With a DC replay, y is not used: the
    listen detector takes the live DC estimate and each search the estimate its
    burst chooses, which the sync keeps as front."""
    if history_start is None:
        history_start = window_start - nm.PREROLL
    if energy is None:
        energy = np.abs(y) ** 2
    rx_cfg = cfg["RX_CFG"]
    listen_cfg = cfg["LISTEN_CFG"]
    fine_cfg = cfg["FINE_CFG"]
    holdoff = listen_cfg["HOLDOFF"]
    if replay is None:
        size = y.shape[1]
        listen_y = y[rx_cfg["LISTEN_ANT"]]
    else:
        size = replay.raw.shape[1]
        listen_y = replay.listen_samples(max(history_start, 0),
                                         window_start + window_len + holdoff + 1)
    peaks = listen(listen_y, window_start, window_start + window_len,
                   listen_cfg["THRESH"] / 65536.0, holdoff, history_start)
    for t0, _ in peaks:
        if t0 - 1023 - 64 < 0 or t0 + 64 > size:
            continue
        front = None
        samples = y
        if replay is not None:
            front = replay.choose(t0)
            samples = replay.samples(front)
        mask = search_mask(energy, rx_cfg["ANT_MASK"], t0, holdoff)
        sync = fine_search(samples, mask, t0, rx_cfg["SEARCH_WIN"],
                           fine_cfg["THRESH"] / 65536.0, fine_cfg["DEAD_SHIFT"],
                           fine_cfg["SAT_LIMIT"], clip, acq_tune(cfg)["CONTRAST"],
                           final_gain_start(gain, t0, cfg))
        if sync["pass"]:
            sync["t0"] = t0
            sync["front"] = front
            return sync
    return None


def acquire_jobs(y, clip, jobs, cfg, base=0, energy=None, gain=None, replay=None):
    """Acquisition of every job in order. A job's detector history starts at its
    PREROLL, and never before the previous burst's peak, because the job is taken
    only after that burst has been handed over. A replay runs the DC estimators over
    each PREROLL and restarts them where each accepted burst leaves the air."""
    results = []
    previous_t0 = None
    taken = None
    for job in jobs:
        start = job["window_start"] - base
        history = start - nm.PREROLL
        if previous_t0 is not None:
            history = max(history, previous_t0 + 1)
        if "preroll_from" in job:
            history = max(history, int(job["preroll_from"]) - base)
        if replay is not None:
            replay.preroll(history if taken is None else max(history, taken), start)
        sync = acquire(y, clip, start, job["window_len"], cfg, history, energy, gain, replay)
        if sync is not None:
            previous_t0 = sync["t0"]
            taken = None
            if replay is not None:
                replay.accept(sync["front"], sync["timing_index"] + nm.SYM * int(job["nsym"])
                              + nm.N)
        else:
            taken = start + job["window_len"] + cfg["LISTEN_CFG"]["HOLDOFF"]
        results.append(sync)
    return results


def acquire_rule(rec, clip, jobs, case, base=0, origin=0):
    """acquire_jobs on the recorded samples with the DC estimates of the interface
    specification (section 7) in place of the known DC."""
    replay = dcf.DcReplay(rec, case, base, origin)
    return acquire_jobs(None, clip, jobs, case["registers"], base, raw_energy(rec),
                        rec["gain"], replay)


def receive(y, sync, cfg, mcs, nsym, ifo_range=None):
    rx_cfg = cfg["RX_CFG"]
    tune = cfg["RX_TUNE"]
    ifo_range = rx_cfg["IFO_RANGE"] if ifo_range is None else ifo_range
    probe = Receiver(y, sync, sync["burst_mask"], 0, mcs, 0, tune["BACKOFF"])
    training = probe.window(0, 0.0, -sync["eps_frac"] / nm.N)
    eps_int, _ = bt.ifo_search(training, sync["burst_mask"], ifo_range,
                               acq_tune(cfg)["IFO_CHARGE"])
    end = sync["timing_index"] + nm.SYM * nsym - tune["BACKOFF"] + nm.N
    if end > y.shape[1] or nsym == 0:
        return eps_int, None, None
    receiver = Receiver(y, sync, sync["burst_mask"], eps_int, mcs, nsym, tune["BACKOFF"],
                        tune["KP_SHIFT"], tune["KI_SHIFT"])
    values, weights = receiver.run()
    return eps_int, values, weights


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
              f"eps_frac {sync['eps_frac']:+.4f} eps_int {eps_int} mask {sync['burst_mask']:x}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
