#!/usr/bin/env python3
# =============================================================================
# dc_select.py : DC estimators and the choice of a burst's DC estimates
# =============================================================================

import math

import numpy as np

import bittrue as bt
import numerology as nm

SNAP_PERIOD   = 704
KEPT_DEPTH    = 8
SETTLE_WINDOW = 272
EARLY_TAKE    = 64
BURST_LEAD    = nm.SYM + 64 - 1
PREFIX_LEAD   = nm.SYM - 1
DC_WINDOW     = 256
MAX_SHIFT     = 10
MAX_LENGTH    = 1 << MAX_SHIFT
ACC_BITS      = 28
FULL_SCALE    = (-2048, 2047)


# -----------------------------------------------------------------------------
# Estimators
# -----------------------------------------------------------------------------
def clipped(raw):
    return any(int(v) in FULL_SCALE for v in raw)


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Estimator:
    """Growing average of one antenna, re and im. Bit-true in raw x 16 units, or float
    in the same units."""

    def __init__(self, exact=True):
        self.exact = exact
        self.acc = [0, 0]
        self.value = [0.0, 0.0]
        self.count = 0

    def restart(self):
        self.count = 0

    def dc(self):
        if self.exact:
            return [wrap(a >> MAX_SHIFT, 16) for a in self.acc]
        return list(self.value)

    def update(self, raw):
        if clipped(raw):
            return
        n = self.count + 1
        shift = min(MAX_SHIFT, int(math.floor(math.log2(n))))
        current = self.dc()
        for k in range(2):
            d = 16 * raw[k] - current[k]
            if self.exact:
                self.acc[k] = wrap(self.acc[k] + (d << (MAX_SHIFT - shift)), ACC_BITS)
            else:
                self.value[k] += d * 2.0 ** -shift
        self.count = min(n, 1 << MAX_SHIFT)


def scale(dc, step_db, exact=True):
    """A pre-step estimate times G of the step sum, saturated to 16 bits."""
    step_db = int(min(max(step_db, -32), 31))
    if not exact:
        return [v * 10.0 ** (step_db / 20.0) for v in dc]
    g = bt.GAIN_TABLE[step_db]
    return [int(bt.saturate(bt.round_shift(int(v) * g, 14), 16)) for v in dc]


def before_step(dc, step_db, exact=True, scaled=True):
    """DC of a gain period from the burst's estimates: times G(-step_db), G(31) for
    -32 dB, with step_db the saturated sum of the steps after the period, or the
    estimates themselves when the RFIC's DC does not scale with its gain."""
    if not scaled:
        return scale(dc, 0, exact)
    return scale(dc, min(-int(step_db), 31), exact)


def period_estimates(dc, log, exact=True, scaled=True):
    """DC of every gain period 0..K of a burst's gain log, the last at the final gain.
    dc holds the eight values of the four antennas."""
    totals = bt.period_gains(log)
    return [before_step(dc, total, exact, scaled) if k < len(log) else list(dc)
            for k, total in enumerate(totals)]


# -----------------------------------------------------------------------------
# Kept estimates and the choice of a burst's estimate
# -----------------------------------------------------------------------------
class Selector:
    """Kept estimates of the sequencer. Calls come in sample order, with the sample
    count after the latest sample. Every dc is a list of eight values (re and im of
    four antennas), and every length the samples in which the estimators ran since
    their latest restart, up to MAX_LENGTH. scaled is AGC_CFG.DC_SCALED."""

    def __init__(self, exact=True, scaled=True):
        self.exact = exact
        self.scaled = scaled
        self.kept = []
        self.steps = []
        self.started = False
        self.pending = []
        self.restart_time = None
        self.settled = False
        self.early = False
        self.frozen = False
        self.chosen_time = None
        self.chosen_kept = False

    def restart(self, time, kind):
        self.pending.append((int(time), kind))
        self.pending.sort()

    def preroll(self, time):
        if not self.started:
            self.started = True
            self.restart(time, "preroll")

    def step(self, step_index, step_db):
        """A logged step, called on the sample of its gain-word change. No estimate is
        taken from the next sample count on until its restart at step_index."""
        self.steps.append((int(step_index), int(step_db)))
        self.restart(step_index, "step")
        self.restart_time = None

    def air_end(self, time):
        self.restart(time, "air")

    def passed(self, t0):
        """The search of the detection at t0 passed: later estimates go, and none is
        taken until the burst has left the air."""
        self.kept = [e for e in self.kept if e[0] <= t0 - BURST_LEAD]
        self.frozen = True

    def take(self, time, dc, length):
        if self.kept and self.kept[-1][0] == time:
            return
        self.kept = (self.kept + [(time, list(dc), int(length))])[-KEPT_DEPTH:]

    def tick(self, now, dc, count=None, length=0):
        """Estimates of the sample count now, with the estimators' values dc and their
        length after the sample before it. count is the block's sample count when it
        differs from now."""
        count = now if count is None else count
        while self.pending and self.pending[0][0] < now:
            time, kind = self.pending.pop(0)
            self.restart_time, self.settled, self.early = time, False, True
            if kind == "air":
                self.frozen = False
        if self.restart_time is None or self.frozen:
            return
        age = now - self.restart_time
        if self.early and age == EARLY_TAKE:
            self.early = False
            if not self.kept:
                self.take(now, dc, length)
        if not self.settled and age >= SETTLE_WINDOW:
            self.settled = True
            self.take(now, dc, length)
        elif self.settled and count % SNAP_PERIOD == 0:
            self.take(now, dc, length)

    def since(self, time):
        """Exact sum of the logged steps that reach the antenna after time."""
        return sum(db for index, db in self.steps if index > time)

    def choose(self, t0, live, live_length):
        """The estimate a burst with this T0 takes and the number of its rule. Rule 3
        takes the longest, the newest of equal length, and the current estimate is
        newer than every kept one."""
        earlier = [e for e in self.kept if e[0] <= t0 - BURST_LEAD]
        before_prefix = [e for e in self.kept if e[0] <= t0 - PREFIX_LEAD]
        if earlier:
            chosen, rank = earlier[-1], 1
        elif before_prefix:
            chosen, rank = before_prefix[-1], 2
        else:
            chosen, rank = None, 3
            longest = min(int(live_length), MAX_LENGTH)
            for entry in reversed(self.kept):
                if entry[2] > longest:
                    chosen, longest = entry, entry[2]
        self.chosen_time = None if chosen is None else chosen[0]
        self.chosen_kept = chosen is not None
        if chosen is None:
            return list(live), rank
        if not self.scaled:
            return list(chosen[1]), rank
        return scale(chosen[1], self.since(chosen[0]), self.exact), rank


# -----------------------------------------------------------------------------
# Whole record
# -----------------------------------------------------------------------------
def step_events(rec, latency):
    """(a, step_index, step_db) of every gain change in the record."""
    gain = rec["gain"]
    changes = np.nonzero(np.diff(gain) != 0)[0]
    return [(int(rec["sample"][i]), int(rec["sample"][i]) + 1 + latency,
             int(gain[i + 1] - gain[i])) for i in changes]


def run(rec, case, bursts, exact=True, detect_delay=37):
    """Replays the estimators and the sequencer over a record of one reset.

    bursts: accepted bursts in order, dicts with t0 (sample of the peak), nsym and
    preroll (first sample of the job's PREROLL) and window_start. The record's
    gain word is that seen at the antenna, so a change shows LATENCY samples after
    the word changed. Returns the estimates of every burst, their rules, whether a
    kept estimate was taken, the gain log latched at the detection and the estimate
    of every gain period. Every search passes at once."""
    latency = int(case["registers"]["AGC_LIMITS"]["LATENCY"])
    scaled = bool(case["registers"].get("AGC_CFG", {}).get("DC_SCALED", 0))
    raw = np.stack([rec["raw_re"], rec["raw_im"]], axis=-1)
    samples = rec["sample"]
    steps = {index - latency - 1: (index, db) for _, index, db in
             step_events(rec, 0)}
    logged = []
    estimators = [Estimator(exact) for _ in range(nm.NUM_ANT)]
    selector = Selector(exact, scaled)
    windows = [(b["preroll"], b["window_start"]) for b in bursts]
    chosen = []
    pending = list(bursts)
    dc_count = 0
    length = 0
    track_until = None
    air_ends = []
    for position, n in enumerate(samples):
        n = int(n)

        # Restarts and the sample itself
        in_preroll = any(lo <= n < hi for lo, hi in windows)
        if in_preroll and not selector.started:
            selector.preroll(n)
            for e in estimators:
                e.restart()
            length = 0
        if air_ends and n >= air_ends[0]:
            selector.air_end(air_ends.pop(0))
            for e in estimators:
                e.restart()
            length = 0
            track_until = n + DC_WINDOW
        tracking = in_preroll or (track_until is not None and n < track_until)
        if dc_count > DC_WINDOW:
            for e in estimators:
                e.restart()
            length = 0
        elif tracking or dc_count > 0:
            for a, e in enumerate(estimators):
                e.update((int(raw[a, position, 0]), int(raw[a, position, 1])))
            length = min(length + 1, MAX_LENGTH)
        if dc_count > 0:
            dc_count -= 1

        # A step decided on this sample restarts the estimators and their length
        # until it reaches the antenna, at LATENCY 0 right before STEP_INDEX
        if n in steps:
            index, db = steps[n]
            db = int(min(max(db, -32), 31))
            selector.step(index, db)
            logged.append((index, db))
            for e in estimators:
                e.restart()
            dc_count = latency + DC_WINDOW
            length = 0

        # Estimates of the sample count after this sample
        now = n + 1
        dc = [v for e in estimators for v in e.dc()]
        selector.tick(now, dc, length=length)
        if pending and now == pending[0]["t0"] + detect_delay:
            burst = pending.pop(0)
            value, rank = selector.choose(burst["t0"], dc, length)
            log, full = bt.burst_gain_log(logged, burst["t0"], now)
            chosen.append({"dc": value, "rank": rank, "kept": selector.chosen_kept,
                           "log": log, "log_full": full,
                           "periods": period_estimates(value, log, exact, scaled)})
            selector.passed(burst["t0"])
            air_ends.append(burst["t0"] - (nm.N - 1) + nm.SYM * burst["nsym"] + nm.N)
    return chosen
