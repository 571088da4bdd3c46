#!/usr/bin/env python3
# =============================================================================
# stream_jobs.py : searches of a job stream beside the float model
# =============================================================================

import json
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import check  # noqa: E402
import records as rc  # noqa: E402
import stream_truth  # noqa: E402

CENTRE_TO_T0 = 1023


# -----------------------------------------------------------------------------
# Block side
# -----------------------------------------------------------------------------
def block_searches(outdir):
    """Search requests paired with their results, in file order."""
    searches = []
    request = None
    for record in rc.read_acq(outdir):
        if record["kind"] == "S":
            request = record
        elif record["kind"] == "F" and request is not None:
            searches.append((request, record))
            request = None
    return searches


def block_line(request, result):
    return (f"T0 {request['centre'] + CENTRE_TO_T0} search {request['ant_mask']:x} "
            f"pass {result['pass']} timing {result['timing_index']} "
            f"dead {result['dead_mask']:x} sat {result['sat_mask']:x}")


# -----------------------------------------------------------------------------
# Model side
# -----------------------------------------------------------------------------
def model_line(sync, base):
    front = sync["front"]
    return (f"T0 {sync['t0'] + base} search {sync['search_mask']:x} "
            f"timing {sync['timing_index'] + base} burst {sync['burst_mask']:x} "
            f"dead {sync['dead_mask']:x} sat {sync['sat_mask']:x} "
            f"metric {sync['kept_metric']:.3f}, DC rule {front['rank']} from "
            f"T0{front['pick'] - sync['t0']:+d}")


def rejection_line(outcome, base):
    return f"T0 {outcome['t0'] + base} ended as {outcome['reason']}"


def main(argv):
    if len(argv) != 2:
        print("usage: stream_jobs.py <stream outdir>", file=sys.stderr)
        return 2
    outdir = argv[1]

    # A stream that failed in the simulator has no truth yet
    with open(os.path.join(outdir, "case.json")) as handle:
        if not json.load(handle)["jobs"]:
            status = stream_truth.main(["stream_truth.py", outdir])
            if status != 0:
                return status

    checker = check.Checker(outdir)
    with open(os.path.join(outdir, "case.json")) as handle:
        checker.case = json.load(handle)
    with open(os.path.join(outdir, "truth.json")) as handle:
        checker.truth = json.load(handle)
    syncs = checker.float_receptions()
    outcomes = checker.float_outcomes()
    base = checker.rf_base()
    searches = block_searches(outdir)

    for job in checker.case["jobs"]:
        first = job["window_start"]
        last = first + job["window_len"]
        burst = checker.burst_of(job)
        kind = "no burst" if burst is None else f"burst {burst['index']} ({burst['fault']})"
        print(f"job {job['index']}, {kind}, window {first}..{last - 1}")

        for request, result in searches:
            if first <= request["centre"] + CENTRE_TO_T0 < last:
                print(f"  block  {block_line(request, result)}")
        for outcome in outcomes:
            if outcome.get("job") == job["index"] and not outcome["passed"]:
                print(f"  model  {rejection_line(outcome, base)}")
        sync = syncs[job["index"]]
        print(f"  model  {'no burst accepted' if sync is None else model_line(sync, base)}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
