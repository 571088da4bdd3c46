#!/usr/bin/env python3
# =============================================================================
# gen.py : DC store stimulus and picks from the selector model
# =============================================================================
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import dc_select as ds  # noqa: E402

MASK = (1 << 32) - 1
BURST_LEAD = ds.BURST_LEAD
PREFIX_LEAD = ds.PREFIX_LEAD
SETTLE = ds.SETTLE_WINDOW
SNAP = ds.SNAP_PERIOD
TRACK = ds.DC_WINDOW
LATENCY = 20
DWELL = 64


def saturate_db(value):
    return max(-32, min(31, value))


class Plan:
    """Port-level stimulus. Times are unwrapped sample counts; the port carries
    them modulo 2^32, and the selector model compares them as they are. Every
    reset leaves the count at 0. The store takes its 704-sample estimates on its
    own count of sample changes since reset, which a jump of the count advances
    by one, so the model's snaps follow that count."""

    def __init__(self):
        self.ops = []
        self.probes = 0
        self.reset()

    def emit(self, *fields, note=""):
        text = " ".join(f"{f:08x}" if isinstance(f, int) else f for f in fields)
        self.ops.append(text + (f"   # {note}" if note else ""))

    # Time
    def reset(self):
        self.t = 0
        self.changes = 0
        self.sel = ds.Selector(exact=True, scaled=False)
        self.air_end = None
        self.reject_end = None
        self.latched = None
        self.emit("T")
        self.clear()

    def _air_restart(self):
        # The window ends 256 samples after the air time, also when the end is
        # seen late
        self.sel.air_end(self.t)
        self.restarts.append(self.t)
        self.burst_windows.append((self.t, self.air_end + TRACK - self.t))
        self.air_end = None

    def _reject_restart(self):
        self.sel.hold_over(self.t)
        self.restarts.append(self.t)
        self.reject_windows.append((self.t, TRACK))
        self.reject_end = None

    def _tick(self):
        # The model takes the estimates of a sample count before the ends seen
        # at it, so nothing is taken at the end of a rejection's period
        self.changes += 1
        self.sel.tick(self.t, [self.t], count=self.changes)
        if self.air_end is not None and self.t >= self.air_end:
            self._air_restart()
        if self.reject_end is not None and self.t >= self.reject_end:
            self._reject_restart()

    def advance(self, samples):
        for _ in range(samples):
            self.t += 1
            self._tick()
        self.emit("A", samples)

    def until(self, time):
        assert time >= self.t
        if time > self.t:
            self.advance(time - self.t)

    def jump(self, time):
        """Moves the count at once and holds it. Only used while no estimate that
        a check depends on can be taken (see aging)."""
        assert time > self.t
        self.t = time
        self._tick()
        self.emit("J", time & MASK, DWELL)

    def snap_after(self):
        """First sample count after the current one that the store snaps at."""
        return self.t + SNAP - self.changes % SNAP

    # Inputs
    def preroll(self, level):
        if level:
            self.sel.preroll(self.t)
        self.emit("P", int(level))

    def step(self, lead, db):
        index = self.t + lead
        self.sel.step(index, db)
        self.emit("S", index & MASK, db & 0x3F)
        return index

    def latch(self, t0, note, searching=True):
        """A search starts at T0; the pick comes from the model."""
        value, rank = self.sel.choose(t0)
        pick = self.sel.chosen_time
        db = saturate_db(self.sel.since(pick)) if pick is not None else 0
        self.latched = (t0, pick)
        self.probes += 1
        self.emit("L", t0 & MASK, int(pick is not None), (pick or 0) & MASK, db & 0x3F,
                  int(searching), note=f"{note}: rule {rank}, pick {pick}")
        return pick

    def probe_end(self):
        self.emit("X")

    def accept(self, air_end):
        """An end that has already passed takes effect at once, and the marks
        count from the current sample."""
        assert self.air_end is None
        t0, pick = self.latched
        self.sel.discard(t0, pick, accepted=True)
        self.emit("C", air_end & MASK, (air_end + TRACK) & MASK)
        self.air_end = air_end
        if air_end <= self.t:
            self._air_restart()

    def reject(self, end, listen_t0=None):
        """A detection ends without a burst; listen_t0 is that of one dropped in
        LISTEN with an empty search mask. The later end of two periods holds,
        and an end that has already passed restarts at the current sample."""
        if listen_t0 is None:
            t0, pick = self.latched
            self.sel.discard(t0, pick, accepted=False)
            self.emit("R", end & MASK, 1, 0)
        else:
            self.sel.discard(listen_t0, None, accepted=False)
            self.emit("R", end & MASK, 0, listen_t0 & MASK)
        if self.reject_end is not None:
            self.reject_end = max(self.reject_end, end)
        else:
            self.reject_end = end
            if end <= self.t:
                self._reject_restart()

    # Checks of the restarts and windows since the last clear
    def clear(self):
        self.restarts = []
        self.burst_windows = []
        self.reject_windows = []
        self.emit("Z")

    def check_restarts(self, windows=True):
        self.emit("D", len(self.restarts), *[r & MASK for r in self.restarts])
        if windows:
            for op, runs in (("W", self.burst_windows), ("V", self.reject_windows)):
                self.emit(op, len(runs), *[v for start, size in runs for v in (start & MASK, size)])
        self.clear()


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
def probe(plan, limit, note, lead=PREFIX_LEAD):
    """Latch with T0 such that T0 - lead is the given sample, then end the probe."""
    pick = plan.latch(limit + lead, note)
    plan.probe_end()
    return pick


def mark_lead(mark):
    """Rule 1 for the settling mark, which rule 1 would otherwise take over."""
    return BURST_LEAD if mark >= SETTLE - 1 else PREFIX_LEAD


def short_marks(plan):
    # Empty store before the first PREROLL
    plan.until(100)
    probe(plan, 90, "before the first PREROLL")

    # First PREROLL at 1000: marks at 8, 16, 32, 64 and 272
    plan.until(1000)
    plan.preroll(1)
    plan.until(1300)
    for mark in (7, 8, 15, 16, 31, 32, 63, 64, 271, 272):
        probe(plan, 1000 + mark, f"PREROLL mark {mark}, rule 2 limit")
    for mark in (8, 16, 32, 63):
        probe(plan, 1000 + mark, f"PREROLL mark {mark}, rule 1 limit", BURST_LEAD)
    probe(plan, 1064, "64-sample mark at the rule 1 limit", BURST_LEAD)
    for mark in (271, 272):
        probe(plan, 1000 + mark, f"PREROLL mark {mark}, rule 1 limit", BURST_LEAD)
    plan.until(2000)
    plan.preroll(0)

    # A step with estimates kept: only its 272-sample mark, counted from STEP_INDEX.
    # Its settling mark falls 16 samples before the snap at 2816.
    plan.until(2528 - LATENCY - 1)
    step_index = plan.step(LATENCY + 1, 6)
    assert step_index == 2528
    plan.until(3000)
    for mark in (8, 16, 32, 64, 271, 272):
        probe(plan, step_index + mark, f"kept-store step mark {mark}")
    probe(plan, 2112, "snap before the step", BURST_LEAD)

    # Rule 1 over a newer estimate of rule 2
    probe(plan, 2799, "rule 1 limit before the settling mark, snap for rule 2", BURST_LEAD)
    probe(plan, 2800, "rule 1 limit at the settling mark, snap for rule 2", BURST_LEAD)
    probe(plan, 2815, "rule 1 limit before the snap", BURST_LEAD)
    probe(plan, 2816, "rule 1 limit at the snap", BURST_LEAD)
    plan.check_restarts()

    # Steps since, saturated
    plan.until(3100)
    plan.step(LATENCY + 1, 20)
    plan.until(3200)
    plan.step(LATENCY + 1, 15)
    plan.until(3300)
    plan.step(LATENCY + 1, -32)
    plan.until(3700)
    probe(plan, 2112, "steps since: +6 +20 +15 -32", BURST_LEAD)
    plan.step(LATENCY + 1, -30)
    plan.until(3800)
    probe(plan, 2112, "steps since: 6 + 20 + 15 - 32 - 30", BURST_LEAD)
    probe(plan, 2816, "steps since: 20 + 15 - 32 - 30", BURST_LEAD)
    plan.step(LATENCY + 1, 31)
    plan.until(3900)
    plan.step(LATENCY + 1, 31)
    plan.until(4200)
    probe(plan, 2816, "steps since up to +35", BURST_LEAD)


def late_drop(plan):
    # A detection dropped in LISTEN whose T0 - 1343 lies before every kept
    # estimate empties the store. Its period is already over, so the
    # estimators restart at once, with the short marks from that sample
    now = plan.t
    plan.reject(now - 5, listen_t0=1000 + BURST_LEAD - 1)
    plan.until(now + 2)
    probe(plan, now, "empty after the drop")
    plan.until(now + SETTLE + 10)
    for mark in (7, 8, 16, 32, 63, 64, 271, 272):
        probe(plan, now + mark, f"passed end of a drop, mark {mark}", mark_lead(mark))
    plan.check_restarts()

    # A step with estimates kept adds its settling mark alone
    step_index = plan.step(LATENCY + 1, -4)
    plan.until(step_index + 400)
    for mark in (8, 64, 271, 272):
        probe(plan, step_index + mark, f"kept-store step after the drop, mark {mark}",
              mark_lead(mark))
    plan.check_restarts()

    # A step decided 3 samples after the end of a period that emptied the store
    # ends the marks of that end and restarts on the store still empty, with
    # the short marks from its STEP_INDEX. The window of the end runs on.
    first = plan.sel.kept[0][0]
    end = plan.t + 500
    plan.reject(end, listen_t0=first - 1 + BURST_LEAD)
    plan.until(end + 3)
    step_index = plan.step(LATENCY + 1, 7)
    plan.until(step_index + SETTLE + 10)
    probe(plan, step_index, "no mark of the end before the step")
    for mark in (7, 8, 16, 32, 63, 64, 271, 272):
        probe(plan, step_index + mark, f"empty-store step mark {mark}", mark_lead(mark))
    plan.check_restarts()


def discards(plan):
    # A burst of rule 1 accepted: estimates after T0 - 1343 go
    plan.until(plan.snap_after() + 3 * SNAP + 10)
    newest = plan.sel.kept[-1][0]
    t0 = plan.sel.kept[-3][0] + BURST_LEAD + 5
    plan.latch(t0, "accepted burst, rule 1")
    plan.advance(3)
    air_end = t0 - 1279 + 1280 * 2 + 1024
    plan.accept(air_end)
    plan.advance(10)
    probe(plan, plan.t, "after accept")
    assert newest not in [e[0] for e in plan.sel.kept]

    # No take while on the air, across a snap
    plan.until(air_end - 1)
    probe(plan, air_end - 1, "last sample on the air")
    plan.until(air_end + SETTLE + 2)
    probe(plan, air_end + 8, "no short mark after a kept-store air end")
    probe(plan, air_end + SETTLE - 1, "air end settling mark, 1 before", BURST_LEAD)
    probe(plan, air_end + SETTLE, "air end settling mark", BURST_LEAD)
    plan.check_restarts()

    # A search without a pick is rejected: all after T0 - 1343 go, which
    # empties the store. Nothing is written in its period, across a snap, and
    # its end restarts with the short marks
    plan.until(plan.snap_after() + SNAP + 3)
    first = plan.sel.kept[0][0]
    plan.latch(first - 1 + PREFIX_LEAD, "search without a pick")
    plan.advance(2)
    end = plan.t + 900
    plan.reject(end)
    plan.advance(5)
    probe(plan, plan.t, "store emptied by the rejection")
    plan.until(end + SETTLE + 1)
    probe(plan, end - 1, "nothing written in the rejection's period")
    for mark in (0, 7, 8, 15, 16, 31, 32, 63, 64, 271, 272):
        probe(plan, end + mark, f"rejection's end, empty store, mark {mark}", mark_lead(mark))
    plan.check_restarts()

    # A burst of rule 2 accepted: its own estimate stays, those after it go
    t0 = end + 64 + PREFIX_LEAD
    plan.until(t0 + 50)
    pick = plan.latch(t0, "accepted burst, rule 2")
    assert pick == end + 64
    plan.advance(4)
    air_end = t0 + 1280 + 1024 - 1279
    plan.accept(air_end)
    plan.until(air_end + SETTLE + 2)
    probe(plan, air_end + SETTLE - 1, "rule 2 pick kept, later ones gone")
    probe(plan, end + 40, "short estimates before the pick kept")
    plan.check_restarts()

    # A detection dropped in LISTEN before every estimate empties the store. A
    # step inside its period writes nothing and leaves the period running, and
    # the period's end restarts with the short marks
    plan.until(plan.snap_after() + 50)
    first = plan.sel.kept[0][0]
    end = plan.t + 700
    plan.reject(end, listen_t0=first - 1 + BURST_LEAD)
    plan.advance(3)
    probe(plan, plan.t, "store emptied by the LISTEN drop")
    step_index = plan.step(LATENCY + 1, -2)
    assert step_index + SETTLE < end
    plan.until(end + SETTLE + 1)
    probe(plan, end - 1, "step inside the period, nothing written")
    for mark in (0, 8, 32, 63, 64, 272):
        probe(plan, end + mark, f"end of the LISTEN drop, mark {mark}", mark_lead(mark))

    # A rejected search of rule 2 that picks a 32-sample estimate: estimates
    # after the pick go, and the period's end adds its settling mark alone
    t0 = end + 32 + PREFIX_LEAD + 10
    plan.until(t0 + 30)
    pick = plan.latch(t0, "rejected search, rule 2")
    assert pick == end + 32
    plan.advance(3)
    reject_end = t0 + 1 + 1280 * 3
    plan.reject(reject_end)
    plan.advance(20)
    probe(plan, plan.t, "after the rejection of rule 2")
    plan.until(reject_end - 1)
    probe(plan, reject_end - 1, "last sample of the rejection's period")
    plan.until(reject_end + SETTLE + 70)
    probe(plan, reject_end + 8, "no short mark at a kept-store rejection's end")
    probe(plan, reject_end + SETTLE - 1, "rejection's end, settling mark, 1 before")
    probe(plan, reject_end + SETTLE, "rejection's end, settling mark", BURST_LEAD)
    plan.check_restarts()


def late_accept(plan):
    # A burst accepted after its air time has ended restarts at once, with its
    # marks from that sample
    plan.advance(40)
    pick = plan.latch(plan.t + 5, "burst accepted after its air time")
    assert pick is not None
    plan.advance(2)
    plan.accept(plan.t - 12)
    now = plan.t
    plan.until(now + SETTLE + 5)
    probe(plan, now + SETTLE - 13, "late air end, mark counted from the end", BURST_LEAD)
    probe(plan, now + SETTLE - 1, "late air end, settling mark, 1 before", BURST_LEAD)
    probe(plan, now + SETTLE, "late air end, settling mark", BURST_LEAD)
    plan.check_restarts()


def overlaps(plan):
    # A later end extends the period: a step after the first end writes
    # nothing, and only the later end restarts
    plan.until(plan.snap_after() + 2 * SNAP + 30)
    start = plan.t
    t0 = start - 100
    plan.reject(start + 1500, listen_t0=t0)
    plan.until(start + 1000)
    plan.reject(start + 3000, listen_t0=t0 + 900)
    plan.until(start + 1510)
    step_index = plan.step(LATENCY + 1, 4)
    plan.until(step_index + SETTLE + 10)
    probe(plan, plan.t, "step after the first end, the later end holds", BURST_LEAD)
    plan.until(start + 3000 + SETTLE + 10)
    probe(plan, start + 3000 + SETTLE - 1, "later end, settling mark, 1 before", BURST_LEAD)
    probe(plan, start + 3000 + SETTLE, "later end, settling mark", BURST_LEAD)
    plan.check_restarts()

    # An earlier end does not shorten it
    plan.until(plan.snap_after() + 2 * SNAP + 30)
    start = plan.t
    t0 = start - 50
    plan.reject(start + 3000, listen_t0=t0)
    plan.until(start + 500)
    plan.reject(start + 1200, listen_t0=t0 + 400)
    plan.until(start + 1210)
    step_index = plan.step(LATENCY + 1, 5)
    plan.until(step_index + SETTLE + 10)
    probe(plan, plan.t, "step after the earlier end, the first end holds", BURST_LEAD)
    plan.until(start + 3000 + SETTLE + 10)
    probe(plan, start + 3000 + SETTLE - 1, "first end, settling mark, 1 before", BURST_LEAD)
    probe(plan, start + 3000 + SETTLE, "first end, settling mark", BURST_LEAD)
    plan.check_restarts()

    # A search rejected after its period's end restarts at once, with its
    # marks from that sample
    plan.until(plan.snap_after() + SNAP + 30)
    old = plan.sel.kept[-1][0]
    t0 = old + BURST_LEAD + 2
    plan.latch(t0, "late rejection")
    plan.advance(2)
    now = plan.t
    plan.reject(now - 10)
    plan.until(now + SETTLE + 10)
    probe(plan, now + 8, "late rejection, no short mark with estimates kept")
    probe(plan, now + SETTLE - 1, "late rejection, settling mark, 1 before", BURST_LEAD)
    probe(plan, now + SETTLE, "late rejection, settling mark", BURST_LEAD)
    plan.check_restarts()

    # A period that ends on a snap takes nothing at its end
    end = plan.snap_after() + SNAP
    plan.reject(end, listen_t0=plan.t - 10)
    plan.until(end + SETTLE + 10)
    probe(plan, end, "period ending on a snap", BURST_LEAD)
    probe(plan, end + SETTLE, "period ending on a snap, settling mark", BURST_LEAD)
    plan.check_restarts()


def wrap(plan):
    # After a reset the count jumps to near 2^32 before the first PREROLL and
    # then crosses the wrap
    plan.reset()
    plan.jump((1 << 32) - 5 * SNAP)
    plan.advance(10)
    plan.preroll(1)
    plan.until((1 << 32) - 100 - LATENCY - 1)
    plan.preroll(0)
    step_index = plan.step(LATENCY + 1, 5)
    plan.until((1 << 32) + 800)
    settle = step_index + SETTLE
    snaps = [e[0] for e in plan.sel.kept if e[0] < step_index]
    probe(plan, snaps[-2], "snap before the wrap", BURST_LEAD)
    probe(plan, settle - 1, "across the wrap, before the settling mark", BURST_LEAD)
    probe(plan, settle, "across the wrap, settling mark", BURST_LEAD)
    probe(plan, settle - 1, "across the wrap, rule 2 limit", PREFIX_LEAD)

    # A rejection across the wrap: from T0 - 1343 before it
    t0 = (1 << 32) + 100 + BURST_LEAD
    plan.reject((1 << 32) + 1400, listen_t0=t0)
    plan.until((1 << 32) + 1400 + SETTLE + 10)
    probe(plan, (1 << 32) + 1399, "rejection across the wrap, last sample of its period")
    probe(plan, (1 << 32) + 1400 + SETTLE - 1, "rejection across the wrap, settling mark, 1 before",
          BURST_LEAD)
    probe(plan, (1 << 32) + 1400 + SETTLE, "rejection across the wrap, settling mark",
          BURST_LEAD)
    plan.check_restarts()


def aging(plan):
    # Every burst takes the same estimate; the count moves on in jumps while
    # each burst is on the air, landing after its end
    old = plan.sel.kept[-1][0]
    plan.clear()
    landings = [1 << 29, (1 << 30) + (1 << 28), (1 << 31) - (1 << 28),
                (1 << 31) + 1000 + BURST_LEAD - 3, (1 << 31) + (1 << 30),
                (1 << 32) - 2000, (1 << 32) + 5000, (1 << 32) + (1 << 31) + 10]
    for offset in landings:
        plan.jump(old + offset)
        plan.advance(1)
        t0 = plan.t + 2
        pick = plan.latch(t0, f"burst {plan.t - old} samples after the estimate")
        assert pick == old
        plan.advance(1)
        plan.accept(t0 - 1279 + 1280 * 2 + 1024)
        plan.advance(1)

    # The windows are cut short by the jumps, so only the restarts are checked
    plan.check_restarts(windows=False)


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    plan = Plan()
    short_marks(plan)
    late_drop(plan)
    discards(plan)
    late_accept(plan)
    overlaps(plan)
    wrap(plan)
    aging(plan)
    plan.advance(20)
    plan.emit("E")
    with open(os.path.join(outdir, "ops.txt"), "w") as handle:
        handle.write("\n".join(plan.ops) + "\n")
    print(f"{len(plan.ops)} operations, {plan.probes} picks")


if __name__ == "__main__":
    main()
