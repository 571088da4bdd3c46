#!/usr/bin/env python3
# =============================================================================
# evm_report.py : EVM loss against the float model by stream or shard group
# =============================================================================

import argparse
import json
import os
import sys


def read_jobs(outdir):
    path = os.path.join(outdir, "evm_float.json")
    with open(path) as handle:
        jobs = json.load(handle)
    if not isinstance(jobs, list) or not jobs:
        raise ValueError(f"{path} holds no job")
    for job in jobs:
        job["outdir"] = outdir
    return jobs


def describe(job):
    snr = "SNR unknown" if job["snr_db"] is None else f"{job['snr_db']:.1f} dB"
    return (f"job {job['job']} of {os.path.basename(job['outdir'].rstrip('/'))}: "
            f"MCS {job['mcs']}, NSYM {job['nsym']}, {snr}, eps {job['eps']:.4f} "
            f"(eps_int {job['eps_int']}, eps_frac {job['eps_frac']:+.4f}), "
            f"T0 {job['t0_in_window']} into a {job['window_len']}-sample window, "
            f"mask {job['burst_mask']:x}, fault {job['fault']}, level {job['level_db']:+.1f} dB, "
            f"ppm {job['ppm']:g}, RTL {job['rtl_db']:.2f} dB, float {job['float_db']:.2f} dB, "
            f"loss {job['loss_db']:+.2f} dB")


def worst(jobs):
    judged = [j for j in jobs if "loss_db" in j]
    return max(judged, key=lambda j: j["loss_db"]) if judged else None


# -----------------------------------------------------------------------------
# One job stream
# -----------------------------------------------------------------------------
def stream_line(name, jobs):
    judged = [j for j in jobs if "loss_db" in j]
    target = [j for j in judged if j["kind"] == "target"]
    failed = [j for j in jobs if j["verdict"] == "fail" or
              (j["kind"] == "target" and j["verdict"] == "not judged")]
    parts = [f"{name} EVM against float:"]
    top = worst(target)
    if top is None:
        parts.append("no 256QAM job of 30 dB or more without fault,")
    else:
        parts.append(f"worst target job {top['job']} loss {top['loss_db']:+.2f} dB "
                     f"(bound {top['bound_db']:.2f} dB, {len(target)} jobs),")
    top = worst(judged)
    if top is not None:
        parts.append(f"worst job {top['job']} ({top['kind']}, MCS {top['mcs']}, "
                     f"fault {top['fault']}) loss {top['loss_db']:+.2f} dB,")
    parts.append(f"{len(judged)} of {len(jobs)} jobs judged, {len(failed)} failed")
    return " ".join(parts), not failed


# -----------------------------------------------------------------------------
# Statistics shards
# -----------------------------------------------------------------------------
def stats_line(name, jobs, min_bursts):
    judged = [j for j in jobs if "loss_db" in j]
    missing = [j for j in jobs if "loss_db" not in j]
    if not judged:
        return f"{name}: no burst judged", False, None
    losses = [j["loss_db"] for j in judged]
    bound = judged[0]["bound_db"]
    over = [j for j in judged if j["loss_db"] > bound]
    mean = sum(losses) / len(losses)
    line = (f"{name}: {len(judged)} bursts, EVM loss against float worst {max(losses):+.2f} dB, "
            f"mean {mean:+.2f} dB, bound {bound:.2f} dB, {len(over)} over, "
            f"{len(missing)} not judged")
    ok = not over and not missing and len(judged) >= min_bursts
    if len(judged) < min_bursts:
        line += f", fewer than {min_bursts} bursts"
    return line, ok, worst(judged)


def main(argv):
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["stream", "stats"])
    parser.add_argument("name")
    parser.add_argument("figure")
    parser.add_argument("outdirs", nargs="+")
    parser.add_argument("--min-bursts", type=int, default=20)
    args = parser.parse_args(argv[1:])

    jobs = []
    try:
        for outdir in args.outdirs:
            jobs += read_jobs(outdir)
    except (OSError, ValueError, KeyError) as error:
        line = f"{args.name} EVM against float: result missing ({error})"
        print(line)
        with open(args.figure, "w") as handle:
            handle.write(line + "\n")
        return 1

    if args.mode == "stream":
        line, ok = stream_line(args.name, jobs)
        lines = [line]
    else:
        line, ok, top = stats_line(args.name, jobs, args.min_bursts)
        lines = [line] + ([f"{args.name} worst burst: {describe(top)}"] if top else [])
        for job in jobs:
            if "loss_db" not in job:
                lines.append(f"{args.name} not judged: job {job['job']} of "
                             f"{os.path.basename(job['outdir'].rstrip('/'))}, {job['reason']}")
            elif job["loss_db"] > job["bound_db"]:
                lines.append(f"{args.name} over: {describe(job)}")
    for line in lines:
        print(line)
    with open(args.figure, "w") as handle:
        handle.write("\n".join(lines[:2]) + "\n")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
