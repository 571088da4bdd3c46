#!/usr/bin/env python3
# =============================================================================
# clip_draws.py : float-model draws of strong bursts under 1 dB gain steps
# =============================================================================

import argparse
import json
import multiprocessing
import sys

import numpy as np

import bittrue as bt
import clip_scan as cs
import gen_case as gen
import numerology as nm

SEED          = 40
TARGET_DBFS   = -12.041
NOISE_DBFS    = -42.144
LEVEL_DB      = (38.0, 46.0)
EPS_LIMIT     = 15.0
TAPS          = (3, 6)
SPREAD        = (4, 20)
FIRST_SHARE   = (0.5, 0.8)
BURST_T0      = 4000
MAX_GAIN      = 64
PHASES        = 8
LEADS         = range(1400, 1601)


# -----------------------------------------------------------------------------
# Channel and stimulus
# -----------------------------------------------------------------------------
def draw_channel(rng):
    """Independent taps per antenna: 3 to 6 of them over 4 to 20 samples, the first
    with 50 to 80 % of the antenna's power. Returned as a taps channel over the union
    of the delays, with the spread of the longest antenna."""
    rows = []
    for _ in range(nm.NUM_ANT):
        count = int(rng.integers(TAPS[0], TAPS[1] + 1))
        spread = int(rng.integers(SPREAD[0], SPREAD[1] + 1))
        count = min(count, spread + 1)
        inner = rng.choice(np.arange(1, spread), size=count - 2, replace=False)
        delays = np.concatenate([[0], np.sort(inner), [spread]]).astype(int)
        first = float(rng.uniform(*FIRST_SHARE))
        rest = rng.uniform(0.1, 1.0, size=count - 1)
        power = np.concatenate([[first], (1.0 - first) * rest / rest.sum()])
        phase = rng.uniform(0.0, 2 * np.pi, size=count)
        rows.append(dict(zip(delays.tolist(), np.sqrt(power) * np.exp(1j * phase))))
    union = sorted(set().union(*[row.keys() for row in rows]))
    gains = [[[round(float(row.get(d, 0).real), 6), round(float(row.get(d, 0).imag), 6)]
              for d in union] for row in rows]
    return {"type": "taps", "delays": union, "gains": gains}, max(union)


def draw(seed, index):
    rng = np.random.default_rng([seed, index])
    channel, spread = draw_channel(rng)
    return {"index": index, "level_db": round(float(rng.uniform(*LEVEL_DB)), 2),
            "eps": round(float(rng.uniform(-EPS_LIMIT, EPS_LIMIT)), 3),
            "channel": channel, "spread": spread}


def stimulus(burst, seed):
    """Antenna samples of one burst at gain word 64, T0 at BURST_T0. The burst's data
    bits and the noise differ from the case's, the training symbol does not."""
    case = {"seed": seed, "level_dbfs": TARGET_DBFS, "noise_dbfs": NOISE_DBFS,
            "bursts": [{"t0": BURST_T0, "mcs": 3, "nsym": 2, "eps": burst["eps"],
                        "level_db": burst["level_db"], "channel": burst["channel"]}],
            "jobs": []}
    placed = gen.place_bursts(case)
    jobs = gen.resolve_jobs(case, placed)
    stim, truth, _, _ = gen.build_stimulus(case, placed, jobs,
                                           np.random.default_rng(seed))
    return stim, placed[0]["start"], truth[0]


# -----------------------------------------------------------------------------
# One burst at one block phase
# -----------------------------------------------------------------------------
def phases(count=PHASES):
    """First sample of the loop's first block after the burst's PREROLL, one for each
    block phase."""
    return [phase * 64 // count for phase in range(count)]


def acquire(x, start, phase, truth, backoff):
    """Outcome of the burst with its loop blocks starting at start - 1,344 + phase,
    under the model's saturation rule."""
    config = cs.strong_config(backoff)
    first_block = start - nm.PREROLL + phase
    steps, blocks = cs.loop_steps(x, None, truth["t0"] + nm.CP, config, MAX_GAIN,
                                  first_block)
    raw, clip, words, y = cs.received(x, steps, before=MAX_GAIN)
    peak = cs.detection(raw, clip, words, start)
    if peak is None:
        return {"outcome": "missed"}
    candidate = peak[3]
    steps, blocks = cs.loop_steps(x, None, candidate + 1, config, MAX_GAIN, first_block)
    raw, clip, words, y = cs.received(x, steps, before=MAX_GAIN)
    peak = cs.detection(raw, clip, words, start)
    if peak is None or peak[3] != candidate:
        return {"outcome": "moved"}
    mask = cs.search_mask(raw, steps, blocks, peak[0], config)
    sync, total = cs.acquire(y, clip, words, mask, peak, bt.SATURATION_RULE, config)
    attack = [i for i, db in steps if db == cs.ATTACK_DB]
    result = {"attack": attack[0] - (start + nm.CP) if attack else None,
              "steps": len(steps), "mask": sync["burst_mask"], "sat": sync["sat_mask"]}
    if not sync["pass"]:
        result["outcome"] = "rejected"
        return result
    d = sync["timing_index"]
    result.update({"total": total, "timing": d - truth["timing_index"],
                   "window": [int(np.sum(clip[a, d - backoff:d + 1])) for a in range(4)]})
    error = cs.offset_error(total, truth["eps"])
    result["outcome"] = "right" if error <= cs.WRONG_LIMIT else \
        "fraction" if error < 0.5 else "integer"
    return result


def scan(job):
    seed, index, backoff, count = job
    burst = draw(seed, index)
    backoff = cs.STRONG_BACKOFF + burst["spread"] // 2 if backoff is None else backoff
    x, start, truth = stimulus(burst, seed)
    burst["results"] = [acquire(x, start, phase, truth, backoff) for phase in phases(count)]
    return burst


def case_stimulus(case):
    """Antenna samples of a whole case at gain word 64 and the truth of its bursts."""
    placed = gen.place_bursts(case)
    jobs = gen.resolve_jobs(case, placed)
    stim, truth, _, _ = gen.build_stimulus(case, placed, jobs,
                                           np.random.default_rng(int(case["seed"])))
    return stim, {t["index"]: t for t in truth}


def predict_job(case, stim, truth, job):
    """Outcome of one job's burst. The loop's blocks start at the job's PREROLL, where
    the gain is at MAX_GAIN."""
    spec = truth[job["burst"]]
    start = spec["start"]
    low = start - nm.PREROLL - 64
    high = min(start + 3 * nm.SYM + 512, stim.shape[1])
    shifted = dict(spec, t0=spec["t0"] - low, timing_index=spec["timing_index"] - low)
    phase = (job["window_start"] - start) % 64
    return acquire(stim[:, low:high], start - low, phase, shifted,
                   case["config"]["RX_TUNE"]["BACKOFF"])


def predict(path):
    with open(path) as handle:
        case = json.load(handle)
    stim, truth = case_stimulus(case)
    for k, job in enumerate(case["jobs"]):
        if job.get("burst") is None:
            continue
        result = predict_job(case, stim, truth, job)
        total = result.get("total")
        print(f"job {k}: {result['outcome']}, attack {result.get('attack')}, mask "
              f"{result.get('mask', 0):x}, total "
              f"{'-' if total is None else f'{total:+.3f}'} against "
              f"{truth[job['burst']]['eps']:+.3f}")


def leads(path, index):
    """Outcomes of job index over T0 offsets of 1,400 to 1,600 in its window, one
    letter each: X wrong integer, f wrong fraction, r rejected, . right, m missed."""
    with open(path) as handle:
        case = json.load(handle)
    job = case["jobs"][index]
    letters = {"integer": "X", "fraction": "f", "rejected": "r", "right": "."}
    line = []
    for lead in LEADS:
        case["bursts"][job["burst"]]["t0"] = job["window_start"] + lead
        stim, truth = case_stimulus(case)
        line.append(letters.get(predict_job(case, stim, truth, job)["outcome"], "m"))
    print(f"job {index}, T0 offsets {LEADS[0]} to {LEADS[-1]}: {''.join(line)}")


def main(argv):
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--first", type=int, default=0)
    parser.add_argument("--count", type=int, default=160)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--backoff", type=int, default=None)
    parser.add_argument("--indices", type=int, nargs="*", default=None)
    parser.add_argument("--phases", type=int, default=PHASES)
    parser.add_argument("--output", default=None)
    parser.add_argument("--case", default=None, help="case whose jobs are predicted")
    parser.add_argument("--leads", type=int, default=None, help="job of --case to move")
    args = parser.parse_args(argv[1:])
    if args.case and args.leads is not None:
        leads(args.case, args.leads)
        return 0
    if args.case:
        predict(args.case)
        return 0
    indices = args.indices or range(args.first, args.first + args.count)
    work = [(args.seed, index, args.backoff, args.phases) for index in indices]
    with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
        bursts = pool.map(scan, work, chunksize=2)
    for burst in bursts:
        outcomes = [r["outcome"] for r in burst["results"]]
        masks = ",".join(f"{r.get('mask', 0):x}" for r in burst["results"])
        print(f"{burst['index']:4d} {burst['level_db']:6.2f} dB eps {burst['eps']:+8.3f} "
              f"spread {burst['spread']:2d} integer {outcomes.count('integer')} "
              f"rejected {outcomes.count('rejected')} right {outcomes.count('right')} "
              f"masks {masks}")
    if args.output:
        with open(args.output, "w") as handle:
            json.dump(bursts, handle, indent=1, default=float)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
