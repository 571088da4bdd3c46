#!/usr/bin/env python3
# =============================================================================
# stream_truth.py : case and truth files of a random job stream
# =============================================================================

import json
import math
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import gen_case  # noqa: E402
import numerology as nm  # noqa: E402

# Level of a clipping antenna above the library level, as the testbench draws it
CLIP_DB = 20.0


def read_schedule(path):
    bursts, jobs, masks = {}, [], {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "burst":
                bursts[int(words[1])] = {"library": int(words[2]), "start": int(words[3]),
                                         "eps": float(words[4]), "level_db": float(words[5]),
                                         "fault": int(words[6])}
            elif words[0] == "job":
                jobs.append({"index": int(words[1]), "window_start": int(words[2]),
                             "window_len": int(words[3]), "mcs": int(words[4]),
                             "nsym": int(words[5]), "burst": int(words[6]),
                             "expect": words[7], "tag": int(words[8])})
            elif words[0] == "mask":
                masks[int(words[1])] = int(words[2])
            elif words[0] not in ("bp", "poison"):
                raise ValueError(f"rec_stream.txt: unknown line {line.strip()}")
    return bursts, jobs, masks


def burst_snr(case, gains, mask):
    """Mean data power of the antennas in the burst mask over the noise power, in dB.
    The library carries the stream's signal level, and data symbols have unit power."""
    used = [power for a, power in enumerate(gains) if (mask >> a) & 1]
    if not used:
        return None
    ratio = case["level_dbfs"] - case["noise_dbfs"]
    return ratio + 10.0 * math.log10(sum(used) / len(used))


def main(argv):
    if len(argv) != 2:
        print("usage: stream_truth.py <outdir>", file=sys.stderr)
        return 2
    outdir = argv[1]
    with open(os.path.join(outdir, "case.json")) as handle:
        case = json.load(handle)
    with open(os.path.join(outdir, "library.json")) as handle:
        library = json.load(handle)
    bursts, jobs, masks = read_schedule(os.path.join(outdir, "rec_stream.txt"))
    if not jobs:
        print("rec_stream.txt holds no job", file=sys.stderr)
        return 1

    truth = []
    for job in sorted(jobs, key=lambda j: j["index"]):
        if job["burst"] < 0:
            job.pop("burst")
            continue
        burst = bursts[job["burst"]]
        entry = library[burst["library"]]
        eps_int, frac = gen_case.split_eps(burst["eps"])
        t0 = burst["start"] + nm.SYM - 1
        gains = []
        for a, (re, im) in enumerate(entry["gains"]):
            scale = 10.0 ** (burst["level_db"] / 20.0)
            if burst["fault"] > 0 and burst["fault"] == a:
                scale = 0.0
            if burst["fault"] < 0 and -burst["fault"] == a:
                scale = 10.0 ** (CLIP_DB / 20.0)
            gains.append((re * re + im * im) * scale * scale)
        job["burst_mask"] = masks[job["index"]]
        fault = "none"
        if burst["fault"] > 0:
            fault = f"dead {burst['fault']}"
        elif burst["fault"] < 0:
            fault = f"clip {-burst['fault']}"
        truth.append({
            "index": job["burst"], "t0": t0, "timing_index": t0 - (nm.N - 1),
            "start": burst["start"], "mcs": entry["mcs"], "nsym": entry["nsym"],
            "eps": burst["eps"], "eps_int": eps_int, "eps_frac": frac,
            "eps_frac_reg": gen_case.frac_register(frac),
            "start_sc": nm.start_subcarrier(eps_int), "max_delay": 0,
            "channel_power": gains, "bits": entry["bits"], "tag": job["tag"],
            "job": job["index"], "level_db": burst["level_db"], "fault": fault,
            "snr_db": burst_snr(case, gains, job["burst_mask"])})

    case["jobs"] = sorted(jobs, key=lambda j: j["index"])
    case["bursts"] = [{"index": b["index"], "start": b["start"], "t0": b["t0"],
                       "mcs": b["mcs"], "nsym": b["nsym"], "eps": b["eps"]} for b in truth]
    with open(os.path.join(outdir, "case.json"), "w") as handle:
        json.dump(case, handle, indent=1)
    with open(os.path.join(outdir, "truth.json"), "w") as handle:
        json.dump({"bursts": truth, "dut_base": 0}, handle)
    print(f"{len(case['jobs'])} jobs, {len(truth)} bursts")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
