#!/usr/bin/env python3
# =============================================================================
# acq_stats.py : acquisition statistics of the RTL against float
# =============================================================================

import json
import os
import sys

import numpy as np

import numerology as nm
import records as rc
import rx_float as rf

MIN_BURSTS = 500
POINTS_LIMIT = 2.0
MSE_LIMIT_DB = 1.0


def timing_correct(error, max_delay, backoff):
    """The training FFT window is free of inter-symbol interference."""
    return max_delay + backoff - nm.CP <= error <= backoff


# -----------------------------------------------------------------------------
# Receiver DC as the front end estimates it
# -----------------------------------------------------------------------------
DC_SETTLE = 272
DC_WINDOW = 256
DC_LEAD = nm.PREROLL - 1
DC_LATE_LEAD = 1087


class DcEstimator:
    """Growing average of every antenna in floating point. A value taken at
    sample t holds the samples before t on which the estimators ran."""

    def __init__(self, raw):
        self.raw = raw
        self.value = np.zeros(raw.shape[0], dtype=complex)
        self.count = 0
        self.segments = []
        self.stop = 0
        self.regime = None

    def restart(self, start, kind):
        self.count = 0
        self.regime = {"start": start, "kind": kind}

    def run(self, start, stop):
        start, stop = max(start, 0), min(stop, self.raw.shape[1])
        if start < self.stop:
            raise rc.RecordError(f"DC estimator run at {start} before its last run ended "
                                 f"at {self.stop}")
        trace = np.zeros((self.raw.shape[0], max(stop - start, 0) + 1), dtype=complex)
        trace[:, 0] = self.value
        for t in range(start, stop):
            self.count += 1
            weight = 2.0 ** -min(10, int(np.log2(self.count)))
            self.value = self.value + (self.raw[:, t] - self.value) * weight
            trace[:, t - start + 1] = self.value
        self.segments.append((start, trace))
        self.stop = max(stop, start)

    def at(self, t):
        value = np.zeros(self.raw.shape[0], dtype=complex)
        for start, trace in self.segments:
            if t <= start:
                break
            value = trace[:, min(t - start, trace.shape[1] - 1)]
        return value

    def live(self, first, stop):
        """Values taken at samples first .. stop - 1."""
        values = np.repeat(self.at(first)[:, None], stop - first, axis=1)
        for start, trace in self.segments:
            low = max(start, first)
            high = min(start + trace.shape[1], stop)
            if low >= stop or high <= first:
                continue
            values[:, low - first:high - first] = trace[:, low - start:high - start]
            values[:, high - first:] = trace[:, -1][:, None]
        return values

    def chosen(self, t0, previous):
        """Estimate that the burst with this T0 subtracts: the newest taken at
        T0 - 1343 or earlier after the regime settled. The float model takes it
        at T0 - 1343, the latest sample the rule admits."""
        regime = self.regime
        settled = regime["start"] + DC_SETTLE
        if settled <= t0 - DC_LEAD:
            return self.at(t0 - DC_LEAD)
        if regime["kind"] == "first" and settled <= t0 - DC_LATE_LEAD:
            return self.at(settled)
        if previous is not None:
            return previous
        return self.at(t0)


def acquire_estimated_dc(rec, case, jobs, cfg, base):
    """Float acquisition and integer offset of every job with the receiver DC
    estimated from the recorded samples as the interface specification
    (section 7) defines it, in place of the DC of the case."""
    if np.any(rec["gain"] != rec["gain"][0]):
        raise rc.RecordError("gain steps in the record, which the float DC estimate "
                             "does not follow")
    gain = 10.0 ** ((rec["gain"][0] - 64) / 20.0)
    raw = rec["raw"]
    energy = rf.raw_energy(rec)
    clip = rf.antenna_clips(rec)
    rx_cfg, listen_cfg, fine_cfg = cfg["RX_CFG"], cfg["LISTEN_CFG"], cfg["FINE_CFG"]
    holdoff = listen_cfg["HOLDOFF"]
    estimator = DcEstimator(raw)
    results = []
    previous_t0 = None
    previous_dc = None
    for job in jobs:
        start = job["window_start"] - base
        stop = start + job["window_len"]

        # PREROLL, the first one after reset starts a regime
        if estimator.regime is None:
            estimator.restart(start - nm.PREROLL, "first")
        estimator.run(start - nm.PREROLL, start)

        # Listen detector on the live estimate
        history = start - nm.PREROLL
        if previous_t0 is not None:
            history = max(history, previous_t0 + 1)
        listen_ant = rx_cfg["LISTEN_ANT"]
        first = max(history, 0)
        last = min(stop + holdoff + 1, raw.shape[1])
        y_listen = raw[listen_ant] / gain
        y_listen[first:last] = (raw[listen_ant, first:last]
                                - estimator.live(first, last)[listen_ant]) / gain
        peaks = rf.listen(y_listen, start, stop, listen_cfg["THRESH"] / 65536.0, holdoff,
                          history)

        # Fine search and integer offset on the burst's chosen estimate
        found = None
        for t0, _ in peaks:
            if t0 - 1023 - 64 < 0 or t0 + 64 > raw.shape[1]:
                continue
            dc = estimator.chosen(t0, previous_dc)
            y = (raw - dc[:, None]) / gain
            mask = rf.search_mask(energy, rx_cfg["ANT_MASK"], t0, holdoff)
            sync = rf.fine_search(y, mask, t0, rx_cfg["SEARCH_WIN"],
                                  fine_cfg["THRESH"] / 65536.0, fine_cfg["DEAD_SHIFT"],
                                  fine_cfg["SAT_LIMIT"], clip, rf.acq_tune(cfg)["CONTRAST"])
            if sync["pass"]:
                sync["t0"] = t0
                sync["dc"] = dc
                eps_int, _, _ = rf.receive(y, sync, cfg, 0, 0)
                found = (sync, eps_int)
                break
        results.append(found)

        # DC window after the burst has left the air
        if found is not None:
            sync = found[0]
            previous_t0 = sync["t0"]
            previous_dc = sync["dc"]
            end = sync["timing_index"] + nm.SYM * job["nsym"] + nm.N
            estimator.restart(end, "air")
            estimator.run(end, end + DC_WINDOW)
    return results


def shard_results(outdir):
    with open(os.path.join(outdir, "case.json")) as handle:
        case = json.load(handle)
    with open(os.path.join(outdir, "truth.json")) as handle:
        truth = {b["index"]: b for b in json.load(handle)["bursts"]}
    _, syncs, _ = rc.read_apb(outdir)
    rec = rf.load_rec_rf(os.path.join(outdir, "rec_rf.txt"))
    y = rf.to_float(rec, case)
    clip = rf.antenna_clips(rec)
    base = int(rec["sample"][0])
    cfg = case["registers"]
    backoff = cfg["RX_TUNE"]["BACKOFF"]
    jobs = [j for j in case["jobs"] if j.get("burst") is not None]
    if len(syncs) != len(jobs):
        raise rc.RecordError(f"{outdir}: {len(syncs)} SYNC records for {len(jobs)} jobs")
    rows = []
    float_syncs = rf.acquire_jobs(y, clip, jobs, cfg, base, rf.raw_energy(rec),
                                 rec["gain"])
    estimated = case.get("stats_float_dc", "known") == "estimate"
    if estimated:
        estimated_results = acquire_estimated_dc(rec, case, jobs, cfg, base)
    else:
        estimated_results = [None] * len(jobs)
    for job, status, sync, found in zip(jobs, syncs, float_syncs, estimated_results):
        burst = truth[job["burst"]]
        row = {"eps_int": burst["eps_int"], "eps_frac": burst["eps_frac"],
               "where": f"{case.get('name', outdir)} burst {job['burst']}"}

        # RTL, from the SYNC snapshot of this job
        in_window = 0 <= status["timing_index"] + 1023 - job["window_start"] < job["window_len"]
        if status["tag"] == job["tag"] and in_window:
            error = status["timing_index"] - burst["timing_index"]
            row["rtl"] = {"timing": timing_correct(error, burst["max_delay"], backoff),
                          "ifo": status["eps_int"] == burst["eps_int"],
                          "frac": status["eps_frac"] / 65536.0, "eps_int": status["eps_int"]}
        else:
            row["rtl"] = None

        # Float model, on the recorded samples of the same window
        if sync is not None:
            eps_int, _, _ = rf.receive(y, sync, cfg, 0, 0)
            error = sync["timing_index"] + base - burst["timing_index"]
            row["float"] = {"timing": timing_correct(error, burst["max_delay"], backoff),
                            "ifo": eps_int == burst["eps_int"], "frac": sync["eps_frac"],
                            "eps_int": eps_int}
        else:
            row["float"] = None

        # Float model on the estimated DC, the known DC then only for reference
        if estimated:
            row["known"] = row["float"]
            row["float"] = None
            if found is not None:
                sync, eps_int = found
                error = sync["timing_index"] + base - burst["timing_index"]
                row["float"] = {"timing": timing_correct(error, burst["max_delay"], backoff),
                                "ifo": eps_int == burst["eps_int"], "frac": sync["eps_frac"],
                                "eps_int": eps_int}
        rows.append(row)
    options = {"exact": bool(case.get("stats_ifo_exact", False)),
               "min_bursts": case.get("stats_min_bursts"),
               "paired": bool(case.get("stats_ifo_paired", False))}
    return case.get("stats_group", case.get("name", outdir)), rows, options


def ifo_right(row, side):
    return row[side] is not None and row[side]["timing"] and row[side]["ifo"]


def decision(row, side):
    if row[side] is None:
        return "no burst"
    return f"{row[side]['eps_int']}" + ("" if row[side]["timing"] else " (timing wrong)")


def figures(rows, side):
    count = len(rows)
    found = [r for r in rows if r[side] is not None]
    timing = sum(1 for r in found if r[side]["timing"]) / count
    ifo = sum(1 for r in found if r[side]["timing"] and r[side]["ifo"]) / count
    errors = [((r[side]["frac"] - r["eps_frac"] + 0.5) % 1.0 - 0.5) ** 2
              for r in found if r[side]["timing"]]
    mse = 10 * np.log10(np.mean(errors)) if errors else float("inf")
    return 100 * timing, 100 * ifo, mse


def main(argv):
    minimum = MIN_BURSTS
    if len(argv) > 2 and argv[1] == "--min-bursts":
        minimum = int(argv[2])
        argv = argv[:1] + argv[3:]
    if len(argv) < 2:
        print("usage: acq_stats.py [--min-bursts N] <outdir> ...", file=sys.stderr)
        return 2
    groups = {}
    exact = set()
    paired = set()
    minimums = {}
    failed = 0
    passed = 0
    for outdir in argv[1:]:
        try:
            name, rows, options = shard_results(outdir)
            groups.setdefault(name, []).extend(rows)
            if options["exact"]:
                exact.add(name)
            if options["min_bursts"] is not None:
                minimums[name] = int(options["min_bursts"])
            if options["paired"]:
                paired.add(name)
        except (OSError, ValueError, rc.RecordError) as error:
            print(f"FAIL shard {outdir}: {error}")
            failed += 1

    print(f"{'group':12} {'bursts':>6} {'side':6} {'P_timing %':>10} {'P_ifo %':>8} "
          f"{'MSE dB':>8}")
    for name, rows in sorted(groups.items()):
        table = {side: figures(rows, side) for side in ("rtl", "float")}
        for side in ("rtl", "float"):
            timing, ifo, mse = table[side]
            print(f"{name:12} {len(rows):6d} {side:6} {timing:10.1f} {ifo:8.1f} {mse:8.2f}")
        if all("known" in r for r in rows):
            timing, ifo, mse = figures(rows, "known")
            print(f"{name:12} {len(rows):6d} {'known':6} {timing:10.1f} {ifo:8.1f} {mse:8.2f}"
                  f"  (float, DC of the case removed, not checked)")
        if name in paired or all("known" in r for r in rows):
            for r in rows:
                if ifo_right(r, "rtl") != ifo_right(r, "float"):
                    print(f"     {r['where']}: eps_int {r['eps_int']}, RTL {decision(r, 'rtl')}, "
                          f"float {decision(r, 'float')}")
        checks = [
            ("bursts", len(rows) >= minimums.get(name, minimum),
             f"{len(rows)} of {minimums.get(name, minimum)}"),
            ("timing", table["rtl"][0] >= table["float"][0] - POINTS_LIMIT,
             f"{table['rtl'][0]:.1f} vs {table['float'][0]:.1f} %"),
            ("ifo", table["rtl"][1] >= table["float"][1] - POINTS_LIMIT,
             f"{table['rtl'][1]:.1f} vs {table['float'][1]:.1f} %"),
            ("frac mse", table["rtl"][2] <= table["float"][2] + MSE_LIMIT_DB,
             f"{table['rtl'][2]:.2f} vs {table['float'][2]:.2f} dB"),
        ]
        if name in exact:
            for side in ("rtl", "float"):
                wrong = len(rows) - round(table[side][1] * len(rows) / 100)
                checks.append((f"every {side} decision right", wrong == 0,
                               f"{wrong} of {len(rows)} bursts wrong or missed"))
        if name in paired:
            lost = [r for r in rows if ifo_right(r, "float") and not ifo_right(r, "rtl")]
            checks.append(("every float-right burst right", not lost,
                           f"{len(lost)} of {len(rows)} bursts right in float only"))
        for label, ok, detail in checks:
            print(f"{'PASS' if ok else 'FAIL'} {name} {label}: {detail}")
            passed += ok
            failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
