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
SHORT_MARKS   = (8, 16, 32, 64)
BURST_LEAD    = nm.SYM + 64 - 1
PREFIX_LEAD   = nm.SYM - 1
DC_WINDOW     = 256
MAX_SHIFT     = 10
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
    four antennas). scaled is AGC_CFG.DC_SCALED."""

    def __init__(self, exact=True, scaled=True):
        self.exact = exact
        self.scaled = scaled
        self.kept = []
        self.short_times = set()
        self.steps = []
        self.started = False
        self.pending = []
        self.restart_time = None
        self.settled = False
        self.short = False
        self.frozen = False
        self.holding = False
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
        """End of an accepted burst's air time, seen at sample time: the restart
        there."""
        self.restart(time, "air")

    def hold_over(self, time):
        """End of a rejection's period, seen at sample time: the restart there."""
        self.holding = False
        self.restart(time, "hold")

    def discard(self, t0, pick=None, accepted=True):
        """A detection ended: the estimates taken after the later of T0 - 1343 and
        its own pick go. None is taken until air_end when it was accepted, and until
        hold_over when it was not."""
        last = t0 - BURST_LEAD if pick is None else max(t0 - BURST_LEAD, int(pick))
        self.kept = [e for e in self.kept if e[0] <= last]
        if accepted:
            self.frozen = True
        else:
            self.holding = True

    def take(self, time, dc, short=False):
        """Keeps an estimate. short marks the 8, 16 and 32-sample estimates, which
        serve rule 2 only."""
        if self.kept and self.kept[-1][0] == time:
            return
        self.kept = (self.kept + [(time, list(dc))])[-KEPT_DEPTH:]
        if short:
            self.short_times.add(time)
        self.short_times &= {e[0] for e in self.kept}

    def tick(self, now, dc, count=None):
        """Estimates of the sample count now, with the estimators' values dc after the
        sample before it. count is the block's sample count when it differs from now."""
        count = now if count is None else count
        while self.pending and self.pending[0][0] < now:
            time, kind = self.pending.pop(0)
            self.restart_time, self.settled = time, False
            self.short = not self.kept
            if kind == "air":
                self.frozen = False
        if self.restart_time is None or self.frozen or self.holding:
            return
        age = now - self.restart_time
        if self.short and age in SHORT_MARKS:
            self.take(now, dc, short=age < SHORT_MARKS[-1])
        if not self.settled and age >= SETTLE_WINDOW:
            self.settled = True
            self.take(now, dc)
        elif self.settled and count % SNAP_PERIOD == 0:
            self.take(now, dc)

    def since(self, time):
        """Exact sum of the logged steps that reach the antenna after time."""
        return sum(db for index, db in self.steps if index > time)

    def choose(self, t0):
        """The estimate a burst with this T0 takes and the number of its rule, or None
        and None when no kept estimate ends before its cyclic prefix. Such a burst
        fails its search."""
        earlier = [e for e in self.kept
                   if e[0] <= t0 - BURST_LEAD and e[0] not in self.short_times]
        before_prefix = [e for e in self.kept if e[0] <= t0 - PREFIX_LEAD]
        if earlier:
            chosen, rank = earlier[-1], 1
        elif before_prefix:
            chosen, rank = before_prefix[-1], 2
        else:
            chosen, rank = None, None
        self.chosen_time = None if chosen is None else chosen[0]
        self.chosen_kept = chosen is not None
        if chosen is None:
            return None, None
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


def run(rec, case, bursts, exact=True, detect_delay=37, windows=None):
    """Replays the estimators and the sequencer over a record of one reset.

    bursts: the detections that end a search or are dropped as false alarms, in
    order, dicts with t0 (sample of the peak of the detection whose search began in
    LISTEN), nsym, preroll (first sample of the job's PREROLL) and window_start.
    Optional: passed (False for a search that fails), last_t0 (the peak of the last
    search of a restarted chain, t0 when not given), end (sample count at which the
    detection ends, its pick when not given) and search (False for a detection
    dropped at once with an empty search mask, which makes no pick). A search that
    finds no estimate fails whatever passed says. The record's gain word is that
    seen at the antenna, so a change shows LATENCY samples after the word changed.
    Returns, for every burst, its estimate (None without one), its rule, whether a
    kept estimate was taken, the pick's sample count, whether the search passed,
    the gain log latched at the detection and the estimate of every gain period.
    windows lists the (preroll, window_start) of every job when they are not those
    of the bursts."""
    latency = int(case["registers"]["AGC_LIMITS"]["LATENCY"])
    scaled = bool(case["registers"].get("AGC_CFG", {}).get("DC_SCALED", 0))
    raw = np.stack([rec["raw_re"], rec["raw_im"]], axis=-1)
    samples = rec["sample"]
    steps = {index - latency - 1: (index, db) for _, index, db in
             step_events(rec, 0)}
    logged = []
    estimators = [Estimator(exact) for _ in range(nm.NUM_ANT)]
    selector = Selector(exact, scaled)
    if windows is None:
        windows = [(b["preroll"], b["window_start"]) for b in bursts]
    chosen = [None] * len(bursts)
    events = []
    for k, b in enumerate(bursts):
        pick = int(b["t0"]) + detect_delay
        events.append((pick, 0, k))
        events.append((max(int(b.get("end", pick)), pick), 1, k))
    events.sort()
    dc_count = 0
    track_until = None
    air_end = None
    hold_end = None
    for position, n in enumerate(samples):
        n = int(n)

        # Restarts and the sample itself
        in_preroll = any(lo <= n < hi for lo, hi in windows)
        if in_preroll and not selector.started:
            selector.preroll(n)
            for e in estimators:
                e.restart()
        if air_end is not None and n >= air_end:
            selector.air_end(n)
            for e in estimators:
                e.restart()
            track_until = air_end + DC_WINDOW
            air_end = None
        if hold_end is not None and n >= hold_end:
            selector.hold_over(n)
            hold_end = None
            for e in estimators:
                e.restart()
            track_until = n + DC_WINDOW
        tracking = in_preroll or (track_until is not None and n < track_until)
        if dc_count > DC_WINDOW:
            for e in estimators:
                e.restart()
        elif tracking or dc_count > 0:
            for a, e in enumerate(estimators):
                e.update((int(raw[a, position, 0]), int(raw[a, position, 1])))
        if dc_count > 0:
            dc_count -= 1

        # A step decided on this sample restarts the estimators until it reaches
        # the antenna, at LATENCY 0 right before STEP_INDEX
        if n in steps:
            index, db = steps[n]
            db = int(min(max(db, -32), 31))
            selector.step(index, db)
            logged.append((index, db))
            for e in estimators:
                e.restart()
            dc_count = latency + DC_WINDOW

        # Estimates of the sample count after this sample, then the detections'
        # picks and ends
        now = n + 1
        dc = [v for e in estimators for v in e.dc()]
        selector.tick(now, dc)
        while events and events[0][0] <= now:
            _, kind, k = events.pop(0)
            burst = bursts[k]
            t0 = int(burst["t0"])
            if kind == 0:
                value, rank = selector.choose(t0) if burst.get("search", True) \
                    else (None, None)
                log, full = bt.burst_gain_log(logged, t0, now)
                periods = None if value is None else period_estimates(value, log, exact,
                                                                      scaled)
                chosen[k] = {"dc": value, "rank": rank, "kept": value is not None,
                             "pick": selector.chosen_time if value is not None else None,
                             "passed": bool(burst.get("passed", True)) and value is not None,
                             "log": log, "log_full": full, "periods": periods}
                continue
            front = chosen[k]
            selector.discard(t0, front["pick"], front["passed"])
            nsym = int(burst["nsym"])
            if front["passed"]:
                air_end = t0 - (nm.N - 1) + nm.SYM * nsym + nm.N
            else:
                end = int(burst.get("last_t0", t0)) + 1 + nm.SYM * nsym
                hold_end = end if hold_end is None else max(hold_end, end)
    return [c for c in chosen if c is not None]
