#!/usr/bin/env python3
# =============================================================================
# gen.py : vectors and expected values of the acquisition-front unit test
# =============================================================================
import math
import os
import sys

import numpy as np

MASK32 = (1 << 32) - 1


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def clipped(value):
    return value in (-2048, 2047)


# -----------------------------------------------------------------------------
# Conditioning
# -----------------------------------------------------------------------------
def step_gain(step_db):
    return math.floor((1 << 14) * 10.0 ** (step_db / 20.0) + 0.5)


def condition(vector):
    index, step_valid, step_index, step_db = (vector["index"], vector["step_valid"],
                                              vector["step_index"], vector["step_db"])
    out = []
    for offset, sample in enumerate(vector["raw"]):
        before = ((index + offset - step_index) & MASK32) >= (1 << 31)
        scale = step_gain(step_db) if step_valid and before else 1 << 14
        values = []
        for ant, (re, im) in enumerate(sample):
            dc_re, dc_im = vector["dc_pre" if step_valid and before else "dc"][ant]
            gain, phase = vector["corr"][ant]
            d_re = 16 * re - dc_re
            d_im = 16 * im - dc_im
            re1 = d_re
            im1 = (gain * d_im + phase * d_re + (1 << 13)) >> 14
            re2 = (re1 * scale + (1 << 13)) >> 14
            im2 = (im1 * scale + (1 << 13)) >> 14
            values.append((sat(re2, 16), sat(im2, 16), int(clipped(re) or clipped(im))))
        out.append(values)
    return out


def random_raw(rng):
    if rng.random() < 0.1:
        return int(rng.choice([-2048, 2047]))
    return int(rng.integers(-2048, 2048))


def boundary_vectors(samples):
    """Results at and just past both saturation limits, no gain step."""
    vectors = []
    for raw, dc in ((2047, -15), (2047, -16), (-2048, 0), (-2048, 1)):
        for gain, phase in ((16384, 0), (0, 16384)):
            vectors.append({
                "index": 100, "lost": 0, "step_valid": 0, "step_index": 0, "step_db": 0,
                "dc": [(dc, dc)] * 4,
                "dc_pre": [(dc, dc)] * 4,
                "corr": [(gain, phase)] * 4,
                "raw": [[(raw, raw)] * 4] * samples,
            })
    return vectors


def cond_vectors(rng, samples, count):
    vectors = boundary_vectors(samples)
    for number in range(count):
        wide = rng.random() < 0.3
        index = int(rng.integers(0, 1 << 32))
        if number % 5 == 0:
            index = int(rng.integers(-40, 40)) & MASK32
        near = rng.random() < 0.6
        step_index = (index + int(rng.integers(-3, 4))) & MASK32 if near \
            else int(rng.integers(0, 1 << 32))
        vector = {
            "index": index,
            "lost": int(rng.random() < 0.1),
            "step_valid": int(rng.random() < 0.7),
            "step_index": step_index,
            "step_db": int(rng.integers(-32, 32)),
            "dc": [(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768))) if wide
                   else (int(rng.integers(-3000, 3000)), int(rng.integers(-3000, 3000)))
                   for _ in range(4)],
            "corr": [(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768))) if wide
                     else (16384 + int(rng.integers(-2000, 2000)), int(rng.integers(-1500, 1500)))
                     for _ in range(4)],
            "raw": [[(random_raw(rng), random_raw(rng)) for _ in range(4)] for _ in range(samples)],
            "dc_pre": [(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768))) if wide
                       else (int(rng.integers(-3000, 3000)), int(rng.integers(-3000, 3000)))
                       for _ in range(4)],
        }
        vectors.append(vector)
    return vectors


def write_cond(path, vectors):
    with open(path, "w") as out:
        for vector in vectors:
            fields = [vector["index"], vector["lost"], vector["step_valid"], vector["step_index"],
                      vector["step_db"]]
            for ant in range(4):
                fields += list(vector["dc"][ant]) + list(vector["corr"][ant])
            for sample in vector["raw"]:
                for re, im in sample:
                    fields += [re, im]
            for sample in condition(vector):
                for re, im, clip in sample:
                    fields += [re, im, clip]
            for ant in range(4):
                fields += list(vector["dc_pre"][ant])
            out.write(" ".join(str(value) for value in fields) + "\n")


# -----------------------------------------------------------------------------
# Listen detector scenario
# -----------------------------------------------------------------------------
LISTEN_ANT = 2
THRESH = 0x8000
HOLDOFF = 32
DC_TRACK_SAMPLES = 512
DC_MAX_SHIFT = 10
# I/Q imbalance of the listen antenna, Q' = ALPHA Q + BETA I, and IQ_CORR set
# to its inverse
IQ_ALPHA = 1.3
IQ_BETA = -0.4
IQ_GAIN = round((1 << 14) / IQ_ALPHA)
IQ_PHASE = round(-IQ_BETA / IQ_ALPHA * (1 << 14))
# Symbol whose cyclic prefix starts with this many clipped samples. Its
# pairs span two steps down, as the AGC takes after clipping.
CLIP_SYMBOL = 1
CLIP_SAMPLES = 48
# A stretch of the second noise-only span driven past full scale
QUIET_CLIP = (200, 500)
CORNER_SAMPLES = 1400
# Steps reach the detector this many samples before they reach the antenna,
# as the AGC reports them LATENCY + 1 samples ahead
STEP_LEAD = 5
# Gain steps on the listen antenna: (symbol, place relative to its T0, dB).
# The cyclic prefix spans T0 - 1279 .. T0 - 1024.
LISTEN_STEPS = [
    (1, -1200, -8), (1, -900, -8), (2, -940, 8), (3, -700, 4), (3, -200, -4), (4, -1100, 8),
    (5, -30, -4), (6, -1250, 4), (6, -500, -8), (9, -700, -8), (9, -150, 8), (10, -900, 8),
    (11, -1000, 4), (11, -300, -4),
]
# The step at T0 - 700 of symbol 9 comes before the clear at T0 - 640 and
# still counts for the pairs of that symbol's peak.


class DcEstimator:
    """Growing average: sample n after a restart has gain 2^-floor(log2 n),
    down to 2^-10, on an accumulator of dc x 2^10."""

    def __init__(self):
        self.acc = [0, 0]
        self.count = 0

    def value(self):
        return [a >> DC_MAX_SHIFT for a in self.acc]

    def restart(self):
        self.count = 0

    def update(self, re, im):
        # a sample with a clipped component is skipped
        if any(int(x) in (-2048, 2047) for x in (re, im)):
            return
        shift = min(DC_MAX_SHIFT, (self.count + 1).bit_length() - 1)
        for part, x in enumerate((re, im)):
            diff = 16 * int(x) - (self.acc[part] >> DC_MAX_SHIFT)
            self.acc[part] += diff << (DC_MAX_SHIFT - shift)
        if self.count != 1 << DC_MAX_SHIFT:
            self.count += 1


def ofdm_symbol(rng):
    spectrum = np.zeros(1024, complex)
    used = [f % 1024 for f in list(range(-440, 0)) + list(range(1, 441))]
    spectrum[used] = (rng.choice([-1.0, 1.0], 880) + 1j * rng.choice([-1.0, 1.0], 880)) / np.sqrt(2)
    body = np.fft.ifft(spectrum) * 1024 / np.sqrt(880)
    return np.concatenate([body[-256:], body])


def listen_scenario(rng):
    amplitude = 300.0
    noise_rms = amplitude / np.sqrt(10.0)
    pieces = []
    t0 = []
    cursor = 0

    def noise(length):
        nonlocal cursor
        pieces.append(np.zeros(length, complex))
        cursor += length
        return (cursor - length, cursor)

    def symbols(count):
        nonlocal cursor
        for _ in range(count):
            pieces.append(ofdm_symbol(rng))
            t0.append(cursor + 1279)
            cursor += 1280

    quiet = [noise(3000)]
    symbols(6)
    quiet.append(noise(3000))
    symbols(6)
    quiet.append(noise(1500))
    signal = np.concatenate(pieces) * amplitude
    noise_all = (rng.standard_normal(len(signal)) + 1j * rng.standard_normal(len(signal))) * \
        noise_rms / np.sqrt(2)

    # Gain steps scale signal and noise from their first sample on
    steps = sorted((t0[symbol] + place, db) for symbol, place, db in LISTEN_STEPS)
    level_db = np.zeros(len(signal))
    for index, db in steps:
        level_db[index:] += db
    received = (signal + noise_all) * 10.0 ** (level_db / 20.0)

    # The start of one cyclic prefix is driven past full scale
    clip_start = t0[CLIP_SYMBOL] - 1279
    clip_span = slice(clip_start, clip_start + CLIP_SAMPLES)
    received[clip_span] = 4000.0 * np.exp(1j * np.angle(received[clip_span]))
    quiet_span = slice(quiet[1][0] + QUIET_CLIP[0], quiet[1][0] + QUIET_CLIP[1])
    received[quiet_span] = 4000.0 * np.exp(1j * np.angle(received[quiet_span]))

    # A noise-free constant stretch correlates perfectly: |Gamma| = Phi
    constant = np.full(2000, 250.0 - 180.0j)
    listen = np.concatenate([received, constant]) + (37.0 - 23.0j)
    listen = listen.real + 1j * (IQ_ALPHA * listen.imag + IQ_BETA * listen.real)

    # Stretches stuck at each corner of full scale, long enough that every
    # pair of a window clipped on both samples
    corners = [complex(2047, 2047), complex(-2048, 2047), complex(-2048, -2048),
               complex(2047, -2048)]
    listen = np.concatenate([listen] + [np.full(CORNER_SAMPLES, c) for c in corners])
    length = len(listen)

    # The other antennas sweep their level block by block over the power scale
    raw = np.zeros((length, 4, 2), dtype=np.int64)
    levels = np.repeat(2.0 ** rng.uniform(0.0, 12.0, (length + 63) // 64), 64)[:length]
    for ant in range(4):
        if ant == LISTEN_ANT:
            values = listen
        else:
            values = (rng.standard_normal(length) + 1j * rng.standard_normal(length)) * levels
        raw[:, ant, 0] = np.clip(np.floor(values.real + 0.5), -2048, 2047)
        raw[:, ant, 1] = np.clip(np.floor(values.imag + 0.5), -2048, 2047)

    # A clear during the hold-off of symbol 8 drops that peak; one in the
    # middle of symbol 10 leaves time to refill before its peak
    clears = [t0[7] + 8, t0[9] - 640]
    expected = [(t, int(t != t0[7])) for t in t0]
    return raw, expected, quiet, clears, steps


def iq_correct(re, im):
    return (IQ_GAIN * im + IQ_PHASE * re + (1 << 13)) >> 14


def magnitude(value):
    larger, smaller = max(abs(value[0]), abs(value[1])), min(abs(value[0]), abs(value[1]))
    return max(larger + ((smaller + 3) >> 2), (27 * larger + 19 * smaller + 31) >> 5)


def listen_model(raw, clears, steps, compensate=True, matched=True):
    """Bit-exact detector model on the recorded listen-antenna samples.

    Returns the confirmed peaks with their Gamma and the DC estimate once
    tracking has stopped. Both samples of a pair take the I/Q correction. The
    delayed sample of pair (t, t - 1024) is scaled by G of the steps with
    t - 1024 < index <= t, clears included. A delayed sample from before the
    start of capture is zero, and a pair whose delayed sample clipped takes
    the product of the magnitudes as its energy.
    """
    length = len(raw)
    estimator = DcEstimator()
    dc_before = []
    for t in range(length + 1):
        dc_before.append(tuple(estimator.value()))
        if t < length and t < DC_TRACK_SAMPLES:
            re, im = raw[t][LISTEN_ANT]
            estimator.update(re, im)

    def y_cur(t):
        re, im = raw[t][LISTEN_ANT]
        dc_re, dc_im = dc_before[t]
        c_re, c_im = sat(16 * int(re) - dc_re, 16), sat(16 * int(im) - dc_im, 16)
        return c_re, sat(iq_correct(c_re, c_im), 16)

    def old_clipped(t):
        return matched and t >= 1024 and any(clipped(int(x)) for x in raw[t - 1024][LISTEN_ANT])

    def span_db(t):
        total = sum(db for index, db in steps if t - 1024 < index <= t)
        return max(-32, min(31, total))

    def y_old(t):
        if t < 1024:
            return 0, 0
        re, im = raw[t - 1024][LISTEN_ANT]
        dc_re, dc_im = dc_before[t + 1]
        scale = step_gain(span_db(t)) if compensate else 1 << 14
        d_re = 16 * int(re) - dc_re
        d_im = 16 * int(im) - dc_im
        im1 = iq_correct(d_re, d_im)
        return (sat((d_re * scale + (1 << 13)) >> 14, 16),
                sat((im1 * scale + (1 << 13)) >> 14, 16))

    thresh_square = THRESH * THRESH
    detections = []
    clear_set = set(clears)
    history = [(0, 0, 0)] * 256
    ptr = fill = 0
    gamma_re = gamma_im = phi = 0
    state = "idle"
    peak = None
    hold = 0
    for t in range(2, length):
        if t in clear_set:
            gamma_re = gamma_im = phi = 0
            fill = 0
            state = "idle"
        a = y_cur(t)
        b = y_old(t)
        p_re = sat(a[0] * b[0] + a[1] * b[1], 32)
        p_im = sat(a[1] * b[0] - a[0] * b[1], 32)
        energy = (a[0] ** 2 + a[1] ** 2 + b[0] ** 2 + b[1] ** 2) >> 1
        if old_clipped(t):
            energy = magnitude(a) * magnitude(b)
        expire = history[ptr] if fill == 256 else (0, 0, 0)
        gamma_re += p_re - expire[0]
        gamma_im += p_im - expire[1]
        phi += energy - expire[2]
        assert gamma_re ** 2 + gamma_im ** 2 <= (phi + 128) ** 2, f"|Gamma| above Phi at {t}"
        history[ptr] = (p_re, p_im, energy)
        ptr = (ptr + 1) % 256
        fill = min(fill + 1, 256)
        if fill < 256:
            continue

        shift = max(0, phi.bit_length() - 15)
        gn_re, gn_im, pn = gamma_re >> shift, gamma_im >> shift, phi >> shift
        value_a = gn_re * gn_re + gn_im * gn_im
        value_b = pn * pn
        above = (value_a << 32) > thresh_square * value_b
        greater = peak is not None and value_a * peak[1] > peak[0] * value_b

        take = confirm = False
        if state == "idle":
            take = above
        elif state == "candidate":
            take = greater
            confirm = not greater and hold + 1 >= HOLDOFF
        else:
            take = above and greater
        if take:
            peak = (value_a, value_b, t, gn_re, gn_im)
            hold = 0
            state = "candidate"
            confirm = HOLDOFF == 0
        elif state == "candidate":
            hold += 1
        if confirm:
            state = "confirmed"
            peak_a, peak_b, peak_t, peak_re, peak_im = peak
            metric = 0xFFFF if peak_a >= peak_b else math.isqrt((peak_a << 32) // peak_b)
            detections.append((peak_t, metric, peak_re, peak_im))
        elif state == "confirmed" and not above and not take:
            state = "idle"
    return detections, dc_before[DC_TRACK_SAMPLES]


def lane_powers(raw):
    powers = []
    for block in range(len(raw) // 64):
        chunk = raw[64 * block:64 * block + 64].astype(np.int64)
        powers.append([block_power(int((chunk[:, ant, :] ** 2).sum())) for ant in range(4)])
    return powers


def write_listen(outdir, raw, expected, quiet, clears, steps, detections, dc):
    with open(os.path.join(outdir, "listen_rf.txt"), "w") as out:
        for sample in raw:
            out.write(" ".join(str(int(v)) for v in sample.reshape(-1)) + "\n")
    with open(os.path.join(outdir, "listen_plan.txt"), "w") as out:
        out.write(f"samples {len(raw)}\n")
        out.write(f"listen_ant {LISTEN_ANT}\n")
        out.write(f"dc_track {DC_TRACK_SAMPLES}\n")
        out.write(f"thresh {THRESH}\n")
        out.write(f"holdoff {HOLDOFF}\n")
        out.write(f"iq {IQ_GAIN} {IQ_PHASE}\n")
        out.write(f"dc {dc[0]} {dc[1]}\n")
        out.write(f"search {expected[-3][0] - 1200}\n")
        for start, end in quiet:
            out.write(f"quiet {start} {end}\n")
        for sample in clears:
            out.write(f"clear {sample}\n")
        for index, db in steps:
            out.write(f"step {index} {db} {index - STEP_LEAD}\n")
        for t0, wanted in expected:
            out.write(f"t0 {t0} {wanted}\n")
        for index, metric, gamma_re, gamma_im in detections:
            out.write(f"detect {index} {metric} {gamma_re} {gamma_im}\n")
        for block, values in enumerate(lane_powers(raw)):
            out.write(f"power {block} " + " ".join(str(v) for v in values) + "\n")
        out.write("end\n")


# -----------------------------------------------------------------------------
# AGC scenario
# -----------------------------------------------------------------------------
FRACTION_THRESHOLDS = [math.ceil(128 * 2 ** (k / 8)) for k in range(1, 8)]
STUCK = (2047, -2048)
CLIP_POWER = 180
ATTACK_STEP = 32

CFG_DEFAULT = {
    "ant_mask": 0b1011, "listen_ant": 0, "failover": 1, "agc_en": 1, "target": 144,
    "max_step": 8, "deadband": 2, "min_gain": 0, "max_gain": 127, "settle": 16,
    "latency": 4, "floor": 48, "clip_limit": 32,
}


def block_power(energy):
    if energy < 64:
        return 0
    exponent = energy.bit_length() - 1
    mantissa = (energy << (29 - exponent)) >> 22
    return 8 * (exponent - 6) + sum(1 for t in FRACTION_THRESHOLDS if mantissa >= t)


def rfic_factor(gain):
    return math.floor(65536 * 10.0 ** ((gain - 64) / 20.0) + 0.5)


def agc_scenario(floor_d=0, extra_events=()):
    """Reference signal per antenna in 1/256 LSB at gain word 64, and events."""
    length = 15000
    ref = np.zeros((length, 4, 2), dtype=np.int64)
    stuck = np.zeros((length, 4), dtype=np.int64)
    t = np.arange(length)

    def tone(ant, start, end, level_db, frequency):
        amplitude = 512.0 * 10.0 ** (level_db / 20.0) * 256.0
        phase = 2 * np.pi * frequency * t[start:end]
        ref[start:end, ant, 0] = np.floor(amplitude * np.cos(phase) + 0.5)
        ref[start:end, ant, 1] = np.floor(amplitude * np.sin(phase) + 0.5)

    tone(0, 0, 2000, -10.0, 0.0123)
    tone(0, 2000, 4200, 10.0, 0.0123)
    tone(0, 4200, 6000, -10.0, 0.0123)
    stuck[6000:, 1] = 1
    tone(1, 0, 6000, 0.0, 0.031)
    tone(3, 0, length, 0.0, 0.047)
    tone(2, 0, 13000, -6.0, 0.019)
    tone(2, 13000, length, -50.0, 0.019)

    cfg_b = dict(CFG_DEFAULT, listen_ant=1, failover=0, min_gain=20, max_gain=100)
    cfg_c = dict(CFG_DEFAULT, listen_ant=3, failover=0, min_gain=20, max_gain=100, target=136)
    cfg_d = dict(CFG_DEFAULT, listen_ant=2, failover=0, min_gain=20, max_gain=100, floor=floor_d)
    events = [
        (0, "preroll", dict(CFG_DEFAULT)),
        (4000, "freeze", 1),
        (4600, "freeze", 0),
        (10000, "preroll", cfg_b),
        (11500, "preroll", cfg_c),
        (13000, "preroll", cfg_d),
    ]
    events = sorted(events + list(extra_events), key=lambda event: event[0])
    level_steps = [2200, 4600]
    return ref, stuck, events, level_steps


def agc_model(ref, stuck, events):
    length = len(ref)
    cfg = dict(CFG_DEFAULT)
    gain = last_good = 64
    listen_ant = 0
    hold = False
    frozen = False
    faulted = 0
    blank = 0
    block = None
    done_block = None
    pending = None
    seen = []
    changes = []
    faults = []
    decisions = []
    dc_acc = [DcEstimator() for _ in range(4)]
    dc_started = False
    dc_count = 0
    dc_checks = []
    event_at = {}
    for sample, kind, value in events:
        event_at.setdefault(sample, []).append((kind, value))

    def restart():
        return {"ant": listen_ant, "count": 0, "energy": 0, "clips": 0}

    block = restart()
    for i in range(length):
        for kind, value in event_at.get(i, []):
            if kind == "preroll":
                if not dc_started:
                    for estimator in dc_acc:
                        estimator.restart()
                    dc_started = True
                cfg = dict(value)
                listen_ant = cfg["listen_ant"]
                hold = False
                faulted = 0
                block = restart()
            elif kind == "freeze":
                if frozen and not value:
                    block = restart()
                frozen = bool(value)
        active = not frozen and not hold
        latency = cfg["latency"]

        # Decision on the block that ended with the previous sample
        if done_block is not None:
            n, ant, power, clips = done_block
            done_block = None
            if active and ant == listen_ant:
                decisions.append((n, ant, gain, power))
                dead = gain == cfg["max_gain"] and power < cfg["floor"]
                saturated = gain == cfg["min_gain"] and clips > cfg["clip_limit"]
                if power >= cfg["floor"] and clips <= cfg["clip_limit"]:
                    last_good = gain
                if dead or saturated:
                    faults.append((n + 1, listen_ant, "dead" if dead else "saturated", gain))
                    faulted |= 1 << listen_ant
                    nxt = None
                    for offset in (1, 2, 3):
                        candidate = (listen_ant + offset) % 4
                        if cfg["ant_mask"] >> candidate & 1:
                            nxt = candidate
                            break
                    if cfg["failover"] and nxt is not None and not faulted >> nxt & 1:
                        listen_ant = nxt
                    else:
                        hold = True
                    block = restart()
                    block["skip"] = i
                    if last_good != gain:
                        pending = {"at": n + 2, "gain": last_good, "restore": True}
                elif cfg["agc_en"]:
                    error = cfg["target"] - power
                    db = (error * 1541 + 2048) >> 12
                    if abs(db) > cfg["deadband"]:
                        step = max(-cfg["max_step"], min(cfg["max_step"], db))
                        if power >= CLIP_POWER and db < -cfg["max_step"]:
                            step = -ATTACK_STEP
                        new = max(cfg["min_gain"], min(cfg["max_gain"], gain + step))
                        if new != gain:
                            pending = {"at": n + 2, "gain": new, "restore": False}
        active = not frozen and not hold

        seen.append(gain)
        word = seen[i - latency] if i >= latency else 64
        factor = rfic_factor(word)
        sample = []
        for ant in range(4):
            if stuck[i][ant]:
                sample.append(STUCK)
            else:
                re, im = (int(v) for v in ref[i][ant])
                sample.append((sat((re * factor + (1 << 23)) >> 24, 12),
                               sat((im * factor + (1 << 23)) >> 24, 12)))

        if i % 250 == 0:
            dc_checks.append((i, [v for estimator in dc_acc for v in estimator.value()]))
        if dc_count > 256:
            # the new gain has not reached the antenna yet
            for estimator in dc_acc:
                estimator.restart()
        elif dc_count > 0:
            for ant in range(4):
                dc_acc[ant].update(*sample[ant])

        blanked = blank > 0
        applied = False
        if pending is not None and pending["at"] == i:
            if pending["restore"] or active:
                changes.append((i, pending["gain"], i + 1 + latency,
                                max(-32, min(31, pending["gain"] - gain))))
                gain = pending["gain"]
                applied = True
            pending = None
        if applied:
            blank = latency + cfg["settle"]
            dc_count = latency + 256
            blanked = True
            block = restart()
        else:
            blank = max(0, blank - 1)
            dc_count = max(0, dc_count - 1)

        if blanked or block.get("skip") == i:
            continue
        re, im = sample[block["ant"]]
        block["count"] += 1
        block["energy"] += re * re + im * im
        block["clips"] += int(clipped(re) or clipped(im))
        if block["count"] == 64:
            done_block = (i, block["ant"], block_power(block["energy"]), block["clips"])
            block = restart()
    return changes, faults, decisions, dc_checks


def write_agc(outdir, ref, stuck, events, level_steps, changes, faults, dc_checks):
    with open(os.path.join(outdir, "agc_ref.txt"), "w") as out:
        for i in range(len(ref)):
            fields = [int(v) for v in ref[i].reshape(-1)]
            fields.append(sum(int(stuck[i][ant]) << ant for ant in range(4)))
            out.write(" ".join(str(v) for v in fields) + "\n")
    with open(os.path.join(outdir, "agc_gain.txt"), "w") as out:
        for gain in range(128):
            out.write(f"{rfic_factor(gain)}\n")
    keys = ["ant_mask", "listen_ant", "failover", "agc_en", "target", "max_step", "deadband",
            "min_gain", "max_gain", "settle", "latency", "floor", "clip_limit"]
    with open(os.path.join(outdir, "agc_plan.txt"), "w") as out:
        out.write(f"samples {len(ref)}\n")
        for sample, kind, value in events:
            if kind == "preroll":
                out.write(f"preroll {sample} " + " ".join(str(value[k]) for k in keys) + "\n")
            else:
                out.write(f"freeze {sample} {value}\n")
        for sample in level_steps:
            out.write(f"level {sample}\n")
        for apply_at, gain, step_index, step_db in changes:
            out.write(f"change {apply_at} {gain} {step_index} {step_db}\n")
        for after, ant, kind, gain in faults:
            out.write(f"fault {after} {ant} {int(kind == 'dead')} {gain}\n")
        for sample, values in dc_checks:
            out.write(f"dc {sample} " + " ".join(str(v) for v in values) + "\n")
        out.write("end\n")


def agc_write(outdir):
    """Builds the AGC scenario in passes, each placing an event by the last.

    A freeze lands between the decision on the first block after the level
    step and its apply, and another holds the dead antenna at MAX_GAIN. The
    last segment sits at MAX_GAIN with FLOOR equal to its weakest block.
    """
    ref, stuck, events, level_steps = agc_scenario()
    changes = agc_model(ref, stuck, events)[0]
    first = next(apply_at for apply_at, *_ in changes if apply_at >= 2000)
    extra = [(first, "freeze", 1), (2200, "freeze", 0)]

    ref, stuck, events, level_steps = agc_scenario(extra_events=extra)
    changes = agc_model(ref, stuck, events)[0]
    at_max = next(apply_at for apply_at, gain, *_ in changes if apply_at >= 6000 and gain == 127)
    extra += [(at_max + 9, "freeze", 1), (at_max + 400, "freeze", 0)]

    ref, stuck, events, level_steps = agc_scenario(extra_events=extra)
    decisions = agc_model(ref, stuck, events)[2]
    floor_d = min(power for n, ant, gain, power in decisions if n >= 13000 and gain == 100)

    ref, stuck, events, level_steps = agc_scenario(floor_d, extra)
    changes, faults, decisions, dc_checks = agc_model(ref, stuck, events)
    assert any(n >= 13000 and power == floor_d for n, _, _, power in decisions)
    write_agc(outdir, ref, stuck, events, level_steps, changes, faults, dc_checks)
    print(f"agc: {len(changes)} gain changes, {len(faults)} faults")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(20261221)

    write_cond(os.path.join(outdir, "cond_single.txt"), cond_vectors(rng, 1, 2000))
    write_cond(os.path.join(outdir, "cond_pair.txt"), cond_vectors(rng, 2, 2000))

    raw, expected, quiet, clears, steps = listen_scenario(rng)
    detections, dc = listen_model(raw, clears, steps)
    write_listen(outdir, raw, expected, quiet, clears, steps, detections, dc)
    print(f"listen: {len(detections)} model detections, "
          f"{sum(w for _, w in expected)} peaks expected")

    # The steps must matter: without compensation some peak moves away from T0
    plain, _ = listen_model(raw, clears, steps, compensate=False)
    moved = [(index, min(abs(index - t0) for t0, _ in expected)) for index, *_ in plain]
    print("listen without step compensation: peaks " + ", ".join(
        f"{index} ({offset:+d})" for index, offset in moved))
    assert any(offset > 2 for _, offset in moved) or len(plain) != len(detections)

    # The clipped prefix must take the matched energy for the sums to match
    plain_energy, _ = listen_model(raw, clears, steps, matched=False)
    print(f"listen with the mean energy on clipped pairs: {len(plain_energy)} detections, "
          f"{sum(k != d for k, d in zip(plain_energy, detections))} differ")
    assert plain_energy != detections

    agc_write(outdir)


if __name__ == "__main__":
    main()
