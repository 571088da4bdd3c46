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


def float_row(rec, case, sync, burst, base, backoff):
    if sync is None:
        return None
    y = rf.burst_samples(rec, case, sync)
    eps_int, _, _ = rf.receive(y, sync, case["registers"], 0, 0)
    error = sync["timing_index"] + base - burst["timing_index"]
    return {"timing": timing_correct(error, burst["max_delay"], backoff),
            "ifo": eps_int == burst["eps_int"], "frac": sync["eps_frac"], "eps_int": eps_int}


def shard_results(outdir):
    with open(os.path.join(outdir, "case.json")) as handle:
        case = json.load(handle)
    with open(os.path.join(outdir, "truth.json")) as handle:
        truth = {b["index"]: b for b in json.load(handle)["bursts"]}
    _, syncs, _ = rc.read_apb(outdir)
    rec = rf.load_rec_rf(os.path.join(outdir, "rec_rf.txt"))
    clip = rf.antenna_clips(rec)
    base = int(rec["sample"][0])
    cfg = case["registers"]
    backoff = cfg["RX_TUNE"]["BACKOFF"]
    jobs = [j for j in case["jobs"] if j.get("burst") is not None]
    if len(syncs) != len(jobs):
        raise rc.RecordError(f"{outdir}: {len(syncs)} SYNC records for {len(jobs)} jobs")
    rows = []
    float_syncs = rf.acquire_rule(rec, clip, jobs, case, base)
    known_syncs = [None] * len(jobs)
    known_dc = bool(case.get("stats_known_dc", False))
    if known_dc:
        y_known = rf.to_float(rec, case)
        known_syncs = rf.acquire_jobs(y_known, clip, jobs, cfg, base, rf.raw_energy(rec),
                                      rec["gain"])
    for job, status, sync, known in zip(jobs, syncs, float_syncs, known_syncs):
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
        row["float"] = float_row(rec, case, sync, burst, base, backoff)
        if known_dc:
            row["known"] = float_row(rec, case, known, burst, base, backoff)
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
