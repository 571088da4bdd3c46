#!/usr/bin/env python3
# =============================================================================
# dc_float.py : float DC estimates on the float receiver's own bursts
# =============================================================================

import numpy as np

import bittrue as bt
import dc_select as ds
import numerology as nm

# Detection follows T0 by the listen hold-off and the detector's pipeline
DETECT_EXTRA = 5


class EstimatorState:
    """Growing averages of the four antennas and the windows they run in."""

    def __init__(self, antennas):
        self.now = 0
        self.value = np.zeros(antennas, dtype=complex)
        self.count = np.zeros(antennas, dtype=np.int64)
        self.started = False
        self.step_count = 0
        self.track_until = -1
        self.air_end = None
        self.hold_end = None

    def copy(self):
        other = EstimatorState(self.value.size)
        other.__dict__.update(self.__dict__)
        other.value = self.value.copy()
        other.count = self.count.copy()
        return other

    def hold(self, end):
        """A rejection's period: no takes until end, or until a later pending end."""
        self.hold_end = end if self.hold_end is None else max(self.hold_end, end)


class DcReplay:
    """Replays the DC estimators of every antenna in floating point over a record and
    chooses each burst's estimate by the rule of the interface specification
    (section 7), on the bursts that the float receiver accepts. Times are positions
    in the record. origin is the position of the block's sample 0, after a reset
    inside the record."""

    def __init__(self, rec, case, base=0, origin=0):
        registers = case["registers"]
        self.latency = int(registers["AGC_LIMITS"]["LATENCY"])
        self.delay = int(registers["LISTEN_CFG"]["HOLDOFF"]) + DETECT_EXTRA
        self.scaled = bool(registers.get("AGC_CFG", {}).get("DC_SCALED", 0))
        self.listen_ant = int(registers["RX_CFG"]["LISTEN_ANT"])
        self.raw = rec["raw"]
        self.clipped = np.isin(self.raw.real, ds.FULL_SCALE) | \
            np.isin(self.raw.imag, ds.FULL_SCALE)
        self.word = rec["gain"]
        self.gain = 10.0 ** ((rec["gain"] - 64) / 20.0)
        self.origin = max(int(origin) - int(base), 0)
        size = self.raw.shape[1]

        # Gain changes at the antenna, keyed by the sample on which the AGC decided
        word = np.asarray(rec["gain"], dtype=np.int64)
        changes = np.nonzero(word[1:] != word[:-1])[0]
        self.steps = {int(i) - self.latency: (int(i) + 1, bt.clamp_db(word[i + 1] - word[i]))
                      for i in changes}
        self.step_list = sorted((index, db) for index, db in self.steps.values())

        self.preroll_mask = np.zeros(size, dtype=bool)
        self.live = np.zeros(size, dtype=complex)
        self.paired = np.zeros(size, dtype=complex)
        self.state = EstimatorState(self.raw.shape[0])
        self.selector = ds.Selector(exact=False, scaled=self.scaled)
        self.outcomes = []

    # -------------------------------------------------------------------------
    # Estimators
    # -------------------------------------------------------------------------
    def advance(self, state, stop, live=None, paired=None, feed=False):
        """Runs state up to position stop. live receives the listen antenna's
        estimate before each sample's update, paired the estimate after it, and feed
        passes the estimates and regimes on to the selector."""
        stop = min(stop, self.raw.shape[1])
        selector = self.selector
        for p in range(state.now, stop):
            if p == self.origin and p > 0:
                fresh = EstimatorState(state.value.size)
                fresh.now = p
                state.__dict__.update(fresh.__dict__)
                if feed:
                    self.selector = selector = ds.Selector(exact=False, scaled=self.scaled)

            # Restarts
            in_preroll = self.preroll_mask[p]
            if in_preroll and not state.started:
                state.started = True
                state.count[:] = 0
                if feed:
                    selector.preroll(p)
            if state.air_end is not None and p >= state.air_end:
                state.count[:] = 0
                state.track_until = state.air_end + ds.DC_WINDOW
                state.air_end = None
                if feed:
                    selector.air_end(p)
            if state.hold_end is not None and p >= state.hold_end:
                state.hold_end = None
                state.count[:] = 0
                state.track_until = p + ds.DC_WINDOW
                if feed:
                    selector.hold_over(p)

            if live is not None:
                live[p] = state.value[self.listen_ant]

            # Sample update, held after a step until the first sample at the new gain
            if state.step_count > ds.DC_WINDOW:
                state.count[:] = 0
            elif in_preroll or p < state.track_until or state.step_count > 0:
                used = ~self.clipped[:, p]
                n = state.count[used] + 1
                shift = np.minimum(ds.MAX_SHIFT, np.floor(np.log2(n)))
                state.value[used] += (self.raw[used, p] - state.value[used]) * 2.0 ** -shift
                state.count[used] = np.minimum(n, 1 << ds.MAX_SHIFT)
            if paired is not None:
                paired[p] = state.value[self.listen_ant]
            if state.step_count > 0:
                state.step_count -= 1

            if p in self.steps:
                index, db = self.steps[p]
                state.step_count = self.latency + ds.DC_WINDOW
                state.count[:] = 0
                if feed:
                    selector.step(index, db)

            # Kept estimates, at the sample count after this sample
            if feed:
                selector.tick(p + 1, list(state.value), p + 1 - self.origin)
        state.now = max(state.now, stop)

    def commit(self, stop):
        self.advance(self.state, stop, self.live, self.paired, feed=True)

    # -------------------------------------------------------------------------
    # Job events
    # -------------------------------------------------------------------------
    def preroll(self, start, stop):
        """Estimators run over a job's PREROLL, positions start .. stop - 1."""
        start = max(start, self.state.now, 0)
        if stop > start:
            self.preroll_mask[start:stop] = True

    def listen_samples(self, first, stop):
        """Current and delayed samples of the listen detector's pairs over first ..
        stop - 1, each at the index of the current sample and zero elsewhere. The
        current sample loses the live estimate before its own update, and the
        delayed one, 1,024 samples earlier, the estimate of the pairing cycle, which
        already holds the current sample's update. Runs ahead on a copy, so later
        events still apply."""
        size = self.raw.shape[1]
        first, stop = max(first, 0), min(stop, size)
        live = self.live.copy()
        paired = self.paired.copy()
        self.advance(self.state.copy(), stop, live, paired)
        a = self.listen_ant
        y = np.zeros(size, dtype=complex)
        y[first:stop] = (self.raw[a, first:stop] - live[first:stop]) / self.gain[first:stop]
        delayed = np.zeros(size, dtype=complex)
        old = slice(first, max(stop - nm.N, first))
        late = slice(first + nm.N, max(stop, first + nm.N))
        delayed[late] = (self.raw[a, old] - paired[late]) / self.gain[old]
        return y, delayed

    def choose(self, t0):
        """The burst's estimate at its final gain, chosen at its detection, the gain log
        latched then and the estimate removed from the samples of every gain period.
        Without an estimate free of the burst's samples dc and periods are None."""
        search = t0 + self.delay
        self.commit(search)
        dc, rank = self.selector.choose(t0)
        pick = self.selector.chosen_time
        recorded = [(index, db) for index, db in self.step_list
                    if self.origin <= index - self.latency - 1 < search]
        log, full = bt.burst_gain_log(recorded, t0, search)
        front = {"dc": None, "rank": rank, "kept": dc is not None, "pick": pick, "log": log,
                 "log_full": full, "periods": None, "step_index": log[-1][0] if log else None,
                 "dc_pre": None, "t0": t0}
        if dc is None:
            return front
        front["dc"] = np.array(dc, dtype=complex)
        front["periods"] = [np.array(p, dtype=complex) for p in
                            ds.period_estimates(list(dc), log, exact=False, scaled=self.scaled)]
        front["dc_pre"] = front["periods"][-2] if log else None
        return front

    def restarted(self, first, front):
        """A search restarted on a stronger peak keeps the estimate and the period DCs
        of the first search, and takes the gain log latched for its own T0."""
        log = front["log"]
        periods = None
        if first["dc"] is not None:
            periods = [np.array(p, dtype=complex) for p in
                       ds.period_estimates(list(first["dc"]), log, exact=False,
                                           scaled=self.scaled)]
        return {"dc": first["dc"], "rank": first["rank"], "kept": first["kept"],
                "pick": first["pick"], "log": log, "log_full": front["log_full"],
                "periods": periods, "step_index": log[-1][0] if log else None,
                "dc_pre": periods[-2] if log and periods else None, "restart_of": first,
                "own": front, "t0": first["t0"]}

    def near_full_scale(self, t0):
        """A current sample of the listen correlation ending at t0 that saturates the
        detector's 16-bit input once the live estimate is removed. Call after choose,
        which has run the estimators past t0."""
        first = max(t0 - nm.CP + 1, 0)
        d = 16.0 * (self.raw[self.listen_ant, first:t0 + 1] - self.live[first:t0 + 1])
        low, high = -32768.0, 32767.0
        return bool(np.any((d.real < low) | (d.real > high) | (d.imag < low) | (d.imag > high)))

    def samples(self, front):
        return burst_samples({"raw": self.raw, "gain": self.word}, front)

    def accept(self, front, air_end):
        """A burst accepted with this estimate leaves the air at position air_end."""
        self.selector.discard(front["t0"], front["pick"])
        self.state.air_end = air_end
        self.outcomes.append({"t0": front["t0"], "last_t0": front["t0"], "pick": front["pick"],
                              "passed": True, "reason": "passed", "ended": None,
                              "hold": air_end})

    def reject(self, t0, pick, last_t0, nsym, ended, reason):
        """A detection with this T0 and pick ended without acceptance at position
        ended, the last search of its chain at last_t0: no takes until the air end
        that last_t0 implies for a burst of nsym data symbols. reason is "estimate"
        for a search without an estimate, "mask" for a detection dropped at once with
        an empty search mask and "search" for any other failure."""
        self.commit(ended)
        self.selector.discard(t0, pick, accepted=False)
        end = last_t0 + 1 + nm.SYM * int(nsym)
        self.state.hold(end)
        self.outcomes.append({"t0": t0, "last_t0": last_t0, "pick": pick, "passed": False,
                              "reason": reason, "ended": ended, "hold": end})


def burst_samples(rec, front):
    """Recorded samples less the estimate of each sample's gain period, at gain word 64."""
    gain = 10.0 ** ((rec["gain"] - 64) / 20.0)
    period = bt.sample_period(np.arange(rec["raw"].shape[1]), front["log"])
    estimates = np.stack(front["periods"], axis=1)
    return (rec["raw"] - estimates[:, period]) / gain[None, :]
