#!/usr/bin/env python3
# =============================================================================
# evm_report.py : EVM of streams and of the statistics shards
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
# Statistics shards against the genie chain
# -----------------------------------------------------------------------------
MEDIAN_TARGET_DB = {3: 1.0, 0: 0.5, 1: 0.5}
SPREAD_TARGET_DB = 2.0
SPREAD_SHARE = 0.95
DESIGN_TARGET_DB = 0.3
MCS_NAMES = {0: "QPSK", 1: "16QAM", 2: "64QAM", 3: "256QAM"}


def burst_rows(outdir):
    """Genie, float and design EVM of every burst of one shard, over the data symbols
    that the design delivered whole and without the lost flag."""
    import numpy as np

    import check
    import numerology as nm
    import rx_float as rf

    checker = check.Checker(outdir)
    with open(os.path.join(outdir, "case.json")) as handle:
        checker.case = json.load(handle)
    with open(os.path.join(outdir, "truth.json")) as handle:
        checker.truth = json.load(handle)
    case = checker.case
    rec = checker.rf()
    base = int(rec["sample"][0])
    known = rf.to_float(rec, case)
    syncs = checker.float_receptions()
    eq = checker.eq()
    rows = []
    for job, expect in checker.expected_jobs():
        if expect != "burst":
            continue
        burst = checker.burst_of(job)
        mcs = int(job["mcs"])
        nsym = int(job["nsym"])
        bits = checker.bits_per_sc(job)
        pam = np.array([nm.map_bits(t, bits) for t in checker.truth_bits(burst, bits)])
        row = {"outdir": outdir, "job": job["index"], "mcs": mcs, "nsym": nsym,
               "snr_db": checker.burst_snr(burst), "eps": burst["eps"],
               "ppm": float(case.get("ppm", 0.0)), "notes": []}

        # Design symbols
        kept = []
        design = {}
        for m, chunk in sorted(checker.eq_symbols(job).items()):
            if np.any(eq["lost"][chunk]) or chunk.size != nm.NUM_DATA:
                continue
            order = [rf.DATA_INDEX[int(f)] for f in eq["freq"][chunk]]
            values = np.zeros(nm.NUM_DATA, dtype=complex)
            values[order] = (eq["re"][chunk] + 1j * eq["im"][chunk]) / 256.0
            design[m] = values
            kept.append(m)
        if len(kept) < nsym:
            row["notes"].append(f"design delivered {len(kept)} of {nsym} symbols whole")
        symbols = kept if kept else list(range(1, nsym + 1))
        rows_of = [m - 1 for m in symbols]
        if kept:
            row["design_db"] = rf.evm_db(np.array([design[m] for m in kept]), pam[rows_of])

        # Genie chains on the known gain and DC. The judged one stays on the receiver's
        # clock, as the float model does, and the resampled one is printed only.
        genie, _ = rf.genie_receive(known, case, burst, mcs, nsym, base=base, resample=False)
        row["genie_db"] = rf.evm_db(genie[rows_of], pam[rows_of])
        resampled, _ = rf.genie_receive(known, case, burst, mcs, nsym, base=base)
        row["resampled_db"] = rf.evm_db(resampled[rows_of], pam[rows_of])

        # Float chain with its own acquisition
        sync = syncs[job["index"]]
        if sync is None:
            row["notes"].append("float model found no burst")
        else:
            y = rf.burst_samples(rec, case, sync)
            eps_int, values, _ = rf.receive(y, sync, case["registers"], mcs, nsym)
            total = eps_int + sync["eps_applied"]
            row["eps_error"] = (total - burst["eps"] + 512) % 1024 - 512
            row["cp_used"] = sync["cp_used"]
            if values is None:
                row["notes"].append("float model ran out of samples")
            else:
                row["float_db"] = rf.evm_db(values[rows_of], pam[rows_of])
        rows.append(row)
    return rows


def group_of(row):
    snr = "SNR unknown" if row["snr_db"] is None else f"{row['snr_db']:.0f} dB"
    name = f"{MCS_NAMES[row['mcs']]} {snr}"
    return f"{name} NSYM {row['nsym']}" if row["mcs"] == 3 else name


def percentile_line(rows, key):
    import numpy as np
    values = [r[key] for r in rows if key in r]
    if not values:
        return "none"
    return f"{np.median(values):6.2f} {np.percentile(values, 95):6.2f}"


def judge_group(name, rows, min_bursts):
    """Lines and verdict of one group: the float median against the genie chain's, the
    share of bursts within 2 dB for 256QAM, and the design against the float model on
    every burst."""
    import numpy as np
    lines = []
    ok = True
    mcs = rows[0]["mcs"]
    genie = [r for r in rows if "genie_db" in r]
    floats = [r for r in rows if "float_db" in r]
    lines.append(f"{name}: {len(rows)} bursts; EVM median and worst 5 % (dB): genie "
                 f"{percentile_line(rows, 'genie_db')}, float {percentile_line(rows, 'float_db')}, "
                 f"design {percentile_line(rows, 'design_db')}, resampled genie "
                 f"{percentile_line(rows, 'resampled_db')}")
    if len(rows) < min_bursts:
        ok = False
        lines.append(f"{name}: FAIL fewer than {min_bursts} bursts")

    # Float against genie
    missing = [r for r in rows if "float_db" not in r or "genie_db" not in r]
    gap = float(np.median([r["float_db"] for r in floats]) -
                np.median([r["genie_db"] for r in genie])) if floats and genie else None
    target = MEDIAN_TARGET_DB.get(mcs)
    resampled = [r["resampled_db"] for r in rows if "resampled_db" in r]
    if floats and resampled:
        offset = np.median([r["float_db"] for r in floats]) - np.median(resampled)
        lines.append(f"{name}: float median {offset:+.2f} dB "
                     f"from the resampled genie chain (median "
                     f"{np.median(resampled):.2f} dB), not judged")
    if target is not None:
        passed = gap is not None and gap <= target and not missing
        ok &= passed
        lines.append(f"{name}: {'PASS' if passed else 'FAIL'} float median "
                     f"{'none' if gap is None else f'{gap:+.2f}'} dB from genie's, "
                     f"target {target:.1f} dB, {len(missing)} bursts without a float or "
                     f"genie figure")
    if mcs == 3:
        within = [r for r in rows if "float_db" in r and
                  r["float_db"] - r["genie_db"] <= SPREAD_TARGET_DB]
        passed = len(within) >= SPREAD_SHARE * len(rows) and rows
        ok &= bool(passed)
        lines.append(f"{name}: {'PASS' if passed else 'FAIL'} {len(within)} of {len(rows)} "
                     f"bursts within {SPREAD_TARGET_DB:.0f} dB of genie, target "
                     f"{SPREAD_SHARE:.0%}")

    # Design against float
    losses = [r["design_db"] - r["float_db"] for r in rows
              if "design_db" in r and "float_db" in r]
    unjudged = len(rows) - len(losses)
    over = sum(1 for loss in losses if loss > DESIGN_TARGET_DB)
    passed = not over and not unjudged
    ok &= passed
    worst_text = f"{max(losses):+.2f}" if losses else "none"
    lines.append(f"{name}: {'PASS' if passed else 'FAIL'} design against float worst "
                 f"{worst_text} dB, {over} bursts over {DESIGN_TARGET_DB:.1f} dB, "
                 f"{unjudged} not judged")
    return lines, ok


def describe_row(row):
    parts = [f"job {row['job']} of {os.path.basename(row['outdir'].rstrip('/'))}",
             f"eps {row['eps']:.4f}", f"ppm {row['ppm']:g}"]
    for key in ("genie_db", "resampled_db", "float_db", "design_db"):
        if key in row:
            parts.append(f"{key[:-3]} {row[key]:.2f} dB")
    if "eps_error" in row:
        parts.append(f"float offset error {row['eps_error']:+.4f}, cp_used {int(row['cp_used'])}")
    parts += row["notes"]
    return ", ".join(parts)


def stats_report(name, outdirs, min_bursts, min_other, detail):
    rows = []
    for outdir in outdirs:
        rows += burst_rows(outdir)
    groups = {}
    for row in rows:
        groups.setdefault(group_of(row), []).append(row)
    lines = []
    ok = bool(groups)
    for group in sorted(groups):
        needed = min_bursts if groups[group][0]["mcs"] == 3 else min_other
        group_lines, group_ok = judge_group(f"{name} {group}", groups[group], needed)
        lines += group_lines
        ok &= group_ok
    details = []
    for row in rows:
        flagged = row["notes"] or "float_db" not in row or "design_db" not in row or \
            row["float_db"] - row["genie_db"] > SPREAD_TARGET_DB or \
            row["design_db"] - row["float_db"] > DESIGN_TARGET_DB
        if detail or flagged:
            details.append(f"{name} burst: {describe_row(row)}")
    return lines, details, ok


def main(argv):
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["stream", "stats"])
    parser.add_argument("name")
    parser.add_argument("figure")
    parser.add_argument("outdirs", nargs="+")
    parser.add_argument("--min-bursts", type=int, default=20)
    parser.add_argument("--min-other", type=int, default=None)
    parser.add_argument("--detail", action="store_true")
    args = parser.parse_args(argv[1:])

    if args.mode == "stats":
        min_other = args.min_bursts if args.min_other is None else args.min_other
        try:
            lines, details, ok = stats_report(args.name, args.outdirs, args.min_bursts,
                                              min_other, args.detail)
        except (OSError, ValueError, KeyError) as error:
            lines, details, ok = [f"{args.name} EVM statistics: result missing ({error})"], \
                [], False
        for line in lines + details:
            print(line)
        with open(args.figure, "w") as handle:
            handle.write("\n".join(lines) + "\n")
        return 0 if ok else 1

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
    line, ok = stream_line(args.name, jobs)
    print(line)
    with open(args.figure, "w") as handle:
        handle.write(line + "\n")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
