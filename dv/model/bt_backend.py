# =============================================================================
# bt_backend.py : bit-true estimator, tracking loop and equalizer
# =============================================================================

import math
import os
import sys

import numpy as np

import bittrue as bt
import numerology as nm

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..",
                                "scripts"))
import gen_chest_tables as tables  # noqa: E402

SAMPLE_BITS = 16
CSI_BITS = 32
INV_SQRT2 = 23170
SLOPE_FRAC = 20
ANGLE_BITS = 16
TABLE_ANGLE_BITS = 10
INNER_EDGE = 72
INNER_CENTRE = tables.CENTRE
CSI_REF_FACTOR = 90934
PAM_SCALES = {None: (32768, 15), 0: (46341, 15), 1: (51811, 14), 2: (53090, 13),
              3: (53405, 12)}
OUTER_FREQS = [f for f in range(-440, 441) if abs(f) >= INNER_EDGE]
INNER_FREQS = [f for f in range(-INNER_EDGE + 1, INNER_EDGE) if f != 0]


# -----------------------------------------------------------------------------
# Integer helpers
# -----------------------------------------------------------------------------
def round_up(value, shift):
    """round(value / 2^shift) with ties up, on Python integers."""
    if shift <= 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


def saturate(value, bits):
    high = (1 << (bits - 1)) - 1
    return max(-high - 1, min(high, value))


def wrap(value, bits):
    return ((value + (1 << (bits - 1))) % (1 << bits)) - (1 << (bits - 1))


def quarter_turns(re, im, count):
    """(re + j im) times j^count."""
    for _ in range(count % 4):
        re, im = -im, re
    return re, im


def turn_sample(re, im, count):
    """(re + j im) times j^count on 16-bit parts, where a negated -32768 saturates."""
    def negate(value):
        return saturate(-value, SAMPLE_BITS)

    return [(re, im), (negate(im), re), (negate(re), negate(im)), (im, negate(re))][count % 4]


def pilot_sign(f):
    j = nm.PILOT_OF_FREQ.get(int(f))
    return None if j is None else int(nm.PILOT_SIGNS[j])


# -----------------------------------------------------------------------------
# Table rotator
# -----------------------------------------------------------------------------
QUARTER_SINE = [int(round(tables.SINE_SCALE * math.sin(math.pi / 2 * s / tables.SINE_STEPS)))
                for s in range(tables.SINE_STEPS + 1)]


def cos_sin(angle10):
    quadrant = (angle10 >> 8) & 3
    step = angle10 & 0xFF
    rising = QUARTER_SINE[step]
    falling = QUARTER_SINE[tables.SINE_STEPS - step]
    return [(falling, rising), (-rising, falling), (-falling, -rising), (rising, -falling)][quadrant]


def angle_of(freq, rate):
    """Angle f x rate (2^-20 turns) modulo one turn, rounded to 16 bits."""
    full = (freq * rate) % (1 << SLOPE_FRAC)
    return round_up(full, SLOPE_FRAC - ANGLE_BITS) % (1 << ANGLE_BITS)


def rotate(re, im, angle16):
    """(re + j im) exp(j 2 pi angle / 2^16) on the 10-bit table."""
    angle10 = round_up(angle16, ANGLE_BITS - TABLE_ANGLE_BITS) % (1 << TABLE_ANGLE_BITS)
    cosine, sine = cos_sin(angle10)
    out_re = round_up(re * cosine - im * sine, 15)
    out_im = round_up(re * sine + im * cosine, 15)
    return saturate(out_re, SAMPLE_BITS), saturate(out_im, SAMPLE_BITS)


# -----------------------------------------------------------------------------
# Training symbol
# -----------------------------------------------------------------------------
def twice_estimate(re, im, f):
    """2H of one antenna at training subcarrier f from its spectrum value."""
    k = f % nm.N
    eighths = (3 * k) % 8
    sign = int(nm.TRAIN_SIGNS[(k if k < 512 else k - 512) - nm.TRAIN_LOW])
    re, im = quarter_turns(sign * re, sign * im, eighths // 2)
    if eighths % 2:
        re, im = re - im, re + im
        re = round_up(re * INV_SQRT2, 15)
        im = round_up(im * INV_SQRT2, 15)
    scale = 4 if f > 0 else 1
    return re * scale, im * scale


def csi_of(h, mask):
    total = 0
    for a in range(nm.NUM_ANT):
        if (mask >> a) & 1:
            total += h[a][0] ** 2 + h[a][1] ** 2
    return min(total >> 2, (1 << CSI_BITS) - 1)


def train(spectrum, eps_int, mask):
    """Stored estimate {f: (h, csi)} and CSI_ref from the training spectrum.

    spectrum: (re, im) integer arrays [ant, 1024].
    """
    re, im = spectrum
    store = {}
    for run in (range(-nm.TRAIN_HIGH, -nm.TRAIN_LOW + 1), range(nm.TRAIN_LOW, nm.TRAIN_HIGH + 1)):
        run = list(run)
        per_ant = []
        for a in range(nm.NUM_ANT):
            values = []
            for f in run:
                b = (f + eps_int) % nm.N
                values.append(twice_estimate(int(re[a, b]), int(im[a, b]), f))
            per_ant.append(values)
        for i, f in enumerate(run):
            h = []
            for a in range(nm.NUM_ANT):
                values = per_ant[a]
                if not (mask >> a) & 1:
                    h.append((0, 0))
                    continue
                if i == 0 or i == len(run) - 1:
                    pair = [round_up(values[i][t], 1) for t in (0, 1)]
                else:
                    pair = [round_up(values[i - 1][t] + 2 * values[i][t] + values[i + 1][t], 3)
                            for t in (0, 1)]
                h.append(tuple(saturate(v, SAMPLE_BITS) for v in pair))
            store[f] = (h, csi_of(h, mask))
    total = sum(csi for _, csi in store.values())
    csi_ref = ((total >> 10) * CSI_REF_FACTOR) >> 16
    return store, csi_ref


# -----------------------------------------------------------------------------
# Inner-region interpolator
# -----------------------------------------------------------------------------
INNER_TAPS = {f: tables.interpolator(f) for f in INNER_FREQS}


def backoff_rate(backoff):
    """exp(j 2 pi f (BACKOFF + CENTRE) / 1024) as a rate in 2^-20 turns per subcarrier."""
    return (backoff + INNER_CENTRE) << (SLOPE_FRAC - 10)


# -----------------------------------------------------------------------------
# Walk of the outer subcarriers
# -----------------------------------------------------------------------------
OUTER_PILOTS = [f for f in OUTER_FREQS if f in nm.PILOT_OF_FREQ]
WALK_JUMPS = {(440, -440), (-INNER_EDGE, INNER_EDGE)}


def walk_order(eps_int):
    """Outer subcarriers, pilots included, from the start subcarrier upwards."""
    start = nm.start_subcarrier(eps_int)
    return sorted(OUTER_FREQS, key=lambda f: (f - start) % nm.N)


def walk_runs(walk):
    """Run of every subcarrier of the walk, counted from 0 and raised at each jump."""
    runs = {}
    run = 0
    for before, f in zip([None] + list(walk[:-1]), walk):
        if (before, f) in WALK_JUMPS:
            run += 1
        runs[f] = run
    return runs


# -----------------------------------------------------------------------------
# Running phase
# -----------------------------------------------------------------------------
OBSERVATION_BITS = 24
REFERENCE_BITS = 13


def reference_shift(csi_ref):
    """E, which leaves a reference pilot's observation in [2^14, 2^15)."""
    return max(0, int(csi_ref).bit_length() - REFERENCE_BITS)


def pilot_observation(y, h, mask, sign, csi_ref):
    """r' of one outer pilot from its request's y and h."""
    re, im = combine(y, h, mask)
    if sign < 0:
        re, im = -re, -im
    shift = reference_shift(csi_ref)
    return saturate(re >> shift, OBSERVATION_BITS), saturate(im >> shift, OBSERVATION_BITS)


def prediction_weight(pred_weight, csi_ref, weighted):
    """W, one reference pilot at PRED_WEIGHT = 8, or 0 for an unweighted prediction."""
    if not weighted:
        return 0
    return (pred_weight * csi_ref) >> (reference_shift(csi_ref) + 1)


def running_phases(walk, observations, run_leak, weight):
    """c after every outer pilot of the walk, in 2^-16 turns."""
    runs = walk_runs(walk)
    phases = {}
    run = 0
    sum_re = 0
    sum_im = 0
    for f in walk:
        if f not in observations:
            continue
        if run_leak == 0:
            phases[f] = 0
            continue

        # Restart at the first pilot after a jump
        if runs[f] != run:
            run = runs[f]
            sum_re = 0
            sum_im = 0

        r_re, r_im = observations[f]
        sum_re = saturate(sum_re - (sum_re >> run_leak) + r_re, OBSERVATION_BITS)
        sum_im = saturate(sum_im - (sum_im >> run_leak) + r_im, OBSERVATION_BITS)
        v_re = weight + sum_re
        v_im = sum_im
        phases[f] = 0 if (v_re, v_im) == (0, 0) else vector_angle(*normalize(v_re, v_im))
    return phases


def data_phases(walk, phases, m):
    """c of every outer data subcarrier: after the next pilot of its run, or after the
    last pilot before the jump when its run has no further pilot."""
    runs = walk_runs(walk)
    pilots = [f for f in walk if f in phases]
    out = {}
    passed = 0
    for f in walk:
        if f in phases:
            passed += 1
            continue
        taken = passed
        if passed < len(pilots) and runs[pilots[passed]] == runs[f]:
            taken += 1

        # Nothing taken is the empty sum, whose angle is 0
        if taken == 0 or (m == 1 and passed == 0):
            out[f] = 0
        else:
            out[f] = phases[pilots[taken - 1]]
    return out


# -----------------------------------------------------------------------------
# Data symbols
# -----------------------------------------------------------------------------
NO_PREDICTION = (0, 0, 0)


def symbol_requests(spectrum, m, eps_int, mask, store, csi_ref, prediction, backoff,
                    run_leak, pred_weight, trace=None):
    """Equalizer requests {f: (y, h, csi)} of data symbol m.

    y and h are lists of four (re, im) pairs. prediction is (thp, sgp, weighted)
    with thp in 2^-16 turns and sgp in 2^-20 turns per subcarrier. trace, when
    given, receives the running phase of every outer subcarrier.
    """
    re, im = spectrum
    thp, sgp, weighted = prediction
    out = {}

    def received(f):
        b = (f + eps_int) % nm.N
        return [turn_sample(int(re[a, b]), int(im[a, b]), -eps_int * m)
                for a in range(nm.NUM_ANT)]

    def turned(stored, angle):
        return [rotate(*stored[a], angle % (1 << ANGLE_BITS)) if (mask >> a) & 1 else (0, 0)
                for a in range(nm.NUM_ANT)]

    # Outer pilots turned by the prediction alone
    predicted = {f: (angle_of(f, sgp) + thp) % (1 << ANGLE_BITS) for f in OUTER_FREQS}
    observations = {}
    for f in OUTER_PILOTS:
        y = received(f)
        stored, csi = store[f]
        h = turned(stored, predicted[f])
        out[f] = (y, h, csi)
        observations[f] = pilot_observation(y, h, mask, pilot_sign(f), csi_ref)

    # Running phase in walk order
    walk = walk_order(eps_int)
    weight = prediction_weight(pred_weight, csi_ref, weighted)
    phases = running_phases(walk, observations, run_leak, weight)
    data = data_phases(walk, phases, m)
    if trace is not None:
        trace.update(phases)
        trace.update(data)

    # Outer data bins
    for f, c in data.items():
        stored, csi = store[f]
        out[f] = (received(f), turned(stored, predicted[f] + c), csi)

    # Points of the interpolator
    turn = backoff_rate(backoff)
    points = []
    for f in tables.POINTS:
        if f in tables.ANCHORS:
            stored, _ = store[f]
            angle = (angle_of(f, sgp + turn) + thp + phases[f]) % (1 << ANGLE_BITS)
            values = [rotate(*stored[a], angle) for a in range(nm.NUM_ANT)]
        else:
            sign = pilot_sign(f)
            angle = angle_of(f, turn)
            values = [rotate(*turn_sample(*v, 0 if sign > 0 else 2), angle)
                      for v in received(f)]
        points.append(values)

    # Inner bins
    for f in INNER_FREQS:
        base, coef = INNER_TAPS[f]
        y = received(f)
        h = []
        for a in range(nm.NUM_ANT):
            acc_re = sum(c * points[base + i][a][0] for i, c in enumerate(coef))
            acc_im = sum(c * points[base + i][a][1] for i, c in enumerate(coef))
            value = (saturate(round_up(acc_re, tables.COEF_FRAC), SAMPLE_BITS),
                     saturate(round_up(acc_im, tables.COEF_FRAC), SAMPLE_BITS))
            rotated = rotate(*value, angle_of(f, -turn))
            h.append(rotated if (mask >> a) & 1 else (0, 0))
        out[f] = (y, h, csi_of(h, mask))
    return out


# -----------------------------------------------------------------------------
# Reciprocal unit
# -----------------------------------------------------------------------------
RECIP_SEED_BITS = 8
RECIP_MANTISSA_FRAC = 20
RECIP_SEED_FRAC = 12
RECIP_TERM_FRAC = 24
RECIP_OUT_FRAC = 18


def recip_seed(index):
    return (2 * (1 << 21) + (513 + 2 * index)) // (2 * (513 + 2 * index))


def reciprocal(x):
    """(r, p) with 1/x = r 2^-(18 + p), or None for a zero input."""
    if x <= 0:
        return None
    p = x.bit_length() - 1
    mantissa = (x << RECIP_MANTISSA_FRAC) >> p
    index = (mantissa >> (RECIP_MANTISSA_FRAC - RECIP_SEED_BITS)) & ((1 << RECIP_SEED_BITS) - 1)
    r0 = recip_seed(index)
    frac = RECIP_MANTISSA_FRAC + RECIP_SEED_FRAC
    term = ((2 << frac) - mantissa * r0) >> (frac - RECIP_TERM_FRAC)
    r1 = r0 * term
    r = round_up(r1, RECIP_SEED_FRAC + RECIP_TERM_FRAC - RECIP_OUT_FRAC)
    return r, p


# -----------------------------------------------------------------------------
# Equalizer
# -----------------------------------------------------------------------------
PRESHIFT_BITS = 22


def combine(y, h, mask):
    re = 0
    im = 0
    for a in range(nm.NUM_ANT):
        if (mask >> a) & 1:
            re += h[a][0] * y[a][0] + h[a][1] * y[a][1]
            im += h[a][0] * y[a][1] - h[a][1] * y[a][0]
    return re, im


def scale_value(z, r, p, mantissa, exponent):
    """saturate16(round(z s 2^(4 - p - e))) through the pre-shift and final product."""
    s = (r * mantissa) >> 16
    shift = p + exponent - 24
    if shift >= 0:
        pre = z >> shift
    else:
        pre = z << -shift
    pre = saturate(pre, PRESHIFT_BITS)
    return saturate(round_up(pre * s, 20), SAMPLE_BITS)


def equalize(y, h, csi, csi_ref, mask, mcs, pilot):
    """Equalized value (re, im) in 2^-8 units and weight in 2^-4 units. A pilot is
    scaled by csi_ref instead of its own csi."""
    z_re, z_im = combine(y, h, mask)
    inverse = reciprocal(csi_ref if pilot else csi)
    if inverse is None:
        value = (0, 0)
    else:
        mantissa, exponent = PAM_SCALES[None if pilot else mcs]
        value = tuple(scale_value(z, inverse[0], inverse[1], mantissa, exponent)
                      for z in (z_re, z_im))
    if 16 * csi >= 256 * csi_ref:
        weight = 255
    else:
        weight = (16 * csi) // csi_ref
    return value, weight


# -----------------------------------------------------------------------------
# Vectoring CORDIC of the tracking loop
# -----------------------------------------------------------------------------
LOOP_SUM_BITS = 18
CORDIC_ITERATIONS = 16
CORDIC_ANGLE_GUARD = 6
CORDIC_GUARD = 12


def normalize(x, y, bits=LOOP_SUM_BITS):
    """Truncating right shift that leaves the highest set bit of |x| | |y| at bits - 1."""
    shift = (abs(x) | abs(y)).bit_length() - bits
    if shift <= 0:
        return x, y
    return x >> shift, y >> shift


def vector_angle(x, y, iterations=CORDIC_ITERATIONS, angle_guard=CORDIC_ANGLE_GUARD,
                 guard=CORDIC_GUARD):
    """Angle of (x, y) in 2^-16 turns."""
    unit = 1 << (ANGLE_BITS + angle_guard)
    z = 0
    if x < 0:
        if y >= 0:
            x, y, z = y, -x, unit // 4
        else:
            x, y, z = -y, x, -(unit // 4)
    x <<= guard
    y <<= guard
    for i in range(iterations):
        step = int(round(math.atan(2.0 ** -i) / (2 * math.pi) * unit))
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
    return wrap(round_up(z, angle_guard), ANGLE_BITS)


# -----------------------------------------------------------------------------
# Tracking loop
# -----------------------------------------------------------------------------
def pilot_measure(pilots):
    """theta and alpha (2^-16 turns) from {f: (re, im)} of one symbol's pilots."""
    w = {}
    for f, (re, im) in pilots.items():
        if abs(f) >= INNER_EDGE:
            sign = pilot_sign(f)
            w[f] = (sign * re, sign * im)
    sum_re = sum(v[0] for v in w.values())
    sum_im = sum(v[1] for v in w.values())
    pair_re = 0
    pair_im = 0
    for f, (a_re, a_im) in w.items():
        if f - 16 in w:
            b_re, b_im = w[f - 16]
            pair_re += a_re * b_re + a_im * b_im
            pair_im += a_im * b_re - a_re * b_im
    theta = vector_angle(*normalize(sum_re, sum_im))
    alpha = vector_angle(*normalize(pair_re, pair_im))
    return theta, alpha


STATE_BITS = 32
NCO_DELAY = 3
PREDICTION_DELAY = 2
WINDOW_MEAN_TWICE = nm.N - 1
FREQ_FACTOR = 52429
FREQ_SHIFT = 26
PHASE_SHIFT = 16
SLOPE_SHIFT = 8
WEIGHTED_AFTER = 2


class TrackLoop:
    """Loop with prediction over the data symbols of one burst."""

    def __init__(self, kp_shift, ki_shift, nsym=None):
        self.kp = kp_shift
        self.ki = ki_shift
        self.nsym = nsym
        self.psi = 0
        self.omega = 0
        self.slope = 0
        self.rate = 0
        self.base = 0
        self.measured = 0
        self.weighted = 0
        self.freq_sent = {}
        self.pred_sent = {}

    def loop_freq(self, n):
        """F(n), the loop frequency of window n (2^-32 turns per sample)."""
        return self.freq_sent.get(n, 0)

    def nco_phase(self, n):
        """A(n), the phase that the loop frequency adds to the mean of window n."""
        total = 0
        for k in range(2, n + 1):
            before = self.loop_freq(k - 1)
            total += nm.SYM * before + ((WINDOW_MEAN_TWICE * (self.loop_freq(k) - before)) >> 1)
        return wrap(total, STATE_BITS)

    def phase_at(self, n):
        """th_cur(n) in 2^-32 turns."""
        return wrap(self.psi + (n - self.base) * self.omega + self.nco_phase(n), STATE_BITS)

    def slope_at(self, n):
        """sg_cur(n) in 2^-28 turns per subcarrier."""
        return wrap(self.slope + (n - self.base) * self.rate, STATE_BITS)

    def update(self, m, theta, alpha):
        sent_phase, sent_slope = self.pred_sent.get(m, (0, 0))
        measured = (theta + sent_phase) % (1 << ANGLE_BITS)
        error = wrap((measured << PHASE_SHIFT) - self.phase_at(m), STATE_BITS)
        error_slope = wrap(((alpha + sent_slope) << SLOPE_SHIFT) - self.slope_at(m), STATE_BITS)
        span = m - self.base
        self.psi = wrap(self.psi + span * self.omega + (error >> self.kp), STATE_BITS)
        self.slope = wrap(self.slope + span * self.rate + (error_slope >> self.kp), STATE_BITS)

        # Rates only from consecutive symbols, as a gap would scale their gain
        if span == 1:
            self.omega = wrap(self.omega + (error >> self.ki), STATE_BITS)
            self.rate = wrap(self.rate + (error_slope >> self.ki), STATE_BITS)

        self.base = m
        self.measured += 1
        self.weighted = int(self.measured >= WEIGHTED_AFTER)

    def outputs(self, m):
        """NCO update (apply_index, freq, phase) and prediction (apply_index, thp,
        sgp, weighted) after symbol m. The prediction is None beyond NSYM."""
        freq = wrap(-((self.omega * FREQ_FACTOR) >> FREQ_SHIFT), STATE_BITS)
        self.freq_sent[m + NCO_DELAY] = freq
        nco = (m + NCO_DELAY, freq, 0)
        n = m + PREDICTION_DELAY
        if self.nsym is not None and n > self.nsym:
            return nco, None
        phase = ((self.phase_at(n) + (1 << (PHASE_SHIFT - 1))) % (1 << STATE_BITS)) >> PHASE_SHIFT
        slope = saturate((self.slope_at(n) + (1 << (SLOPE_SHIFT - 1))) >> SLOPE_SHIFT,
                         ANGLE_BITS)
        self.pred_sent[n] = (phase, slope)
        return nco, (n, wrap(phase, ANGLE_BITS), slope, self.weighted)

    def step(self, m, pilots, lost):
        """Updates of data symbol m. A lost symbol leaves the state alone."""
        if not lost:
            self.update(m, *pilot_measure(pilots))
        return self.outputs(m)


# -----------------------------------------------------------------------------
# One burst from its FFT output
# -----------------------------------------------------------------------------
def receive(training, symbols, eps_int, valid, mask, mcs, tune):
    """Equalizer outputs, pilots and loop updates of one burst.

    training: spectrum (re, im) or None when lost. symbols: list of
    (index, spectrum, lost) for data symbols 1..NSYM in order. tune: dict with
    BACKOFF, KP_SHIFT, KI_SHIFT, RUN_LEAK and PRED_WEIGHT. Returns one dict per
    data symbol.
    """
    nsym = len(symbols)
    trained = training is not None and valid
    if trained:
        store, csi_ref = train(training, eps_int, mask)
    loop = TrackLoop(tune["KP_SHIFT"], tune["KI_SHIFT"], nsym)
    predictions = {}
    out = []
    for index, spectrum, lost in symbols:
        lost = lost or not trained
        prediction = predictions.get(index, NO_PREDICTION)
        record = {"index": index, "lost": lost, "data": {}, "pilots": {}, "requests": {},
                  "csi_ref": 0 if lost else csi_ref, "prediction": prediction, "phase": {}}
        if lost:
            # Zero outputs carry zero y, h, csi and csi_ref.
            zero = [(0, 0)] * nm.NUM_ANT
            for f in OUTER_FREQS + INNER_FREQS:
                pilot = f in nm.PILOT_OF_FREQ
                record["requests"][f] = (zero, zero, 0)
                (record["pilots"] if pilot else record["data"])[f] = \
                    equalize(zero, zero, 0, 0, mask, mcs, pilot)
        else:
            requests = symbol_requests(spectrum, index, eps_int, mask, store, csi_ref,
                                       prediction, tune["BACKOFF"], tune["RUN_LEAK"],
                                       tune["PRED_WEIGHT"], record["phase"])
            record["requests"] = requests
            for f, (y, h, csi) in requests.items():
                pilot = f in nm.PILOT_OF_FREQ
                value, weight = equalize(y, h, csi, csi_ref, mask, mcs, pilot)
                (record["pilots"] if pilot else record["data"])[f] = (value, weight)
        pilots = {f: v for f, (v, _) in record["pilots"].items()}
        nco, pred = loop.step(index, pilots, lost)
        record["nco"] = nco
        record["pred"] = pred
        if pred is not None:
            predictions[pred[0]] = (pred[1] % (1 << ANGLE_BITS), pred[2], pred[3])
        out.append(record)
    return out


def symbol_llrs(record, order, mcs, llr_scale):
    """LLRs [825, B] of one data symbol in the given subcarrier order."""
    bits = nm.BITS_PER_MCS[mcs]
    if record["lost"]:
        return np.zeros((nm.NUM_DATA, bits), dtype=np.int64)
    values = [record["data"][int(f)][0] for f in order]
    weights = [record["data"][int(f)][1] for f in order]
    re = np.array([v[0] for v in values], dtype=np.int64)
    im = np.array([v[1] for v in values], dtype=np.int64)
    return bt.demap(re, im, np.array(weights, dtype=np.int64), bits, llr_scale)
