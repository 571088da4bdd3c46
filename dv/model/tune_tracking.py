#!/usr/bin/env python3
# =============================================================================
# tune_tracking.py : tracking settings of the float chain by measurement
# =============================================================================

import argparse
import copy
import itertools
import json
import multiprocessing
import os
import sys

import numpy as np

import check
import numerology as nm
import rx_float as rf

CP_WEIGHTS   = [0, 4, 8, 12, 16]
CP_LIMITS    = [20, 40, 80, 160, 255]
RUN_LEAKS    = [0, 1, 2, 3]
PRED_WEIGHTS = [0, 4, 8, 15]
KP_SHIFTS    = [0, 1, 2]
KI_SHIFTS    = [1, 2, 3, 5]
PROVISIONAL  = {"CP_WEIGHT": 16, "CP_LIMIT": 80, "RUN_LEAK": 2, "PRED_WEIGHT": 8,
                "KP_SHIFT": 2, "KI_SHIFT": 5}


# -----------------------------------------------------------------------------
# Recorded bursts
# -----------------------------------------------------------------------------
def load_bursts(outdir):
    """Every burst of a simulated shard with its float acquisition, its samples and the
    genie chain's EVM."""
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
    bursts = []
    for job, expect in checker.expected_jobs():
        if expect != "burst":
            continue
        truth = checker.burst_of(job)
        mcs = int(job["mcs"])
        nsym = int(job["nsym"])
        bits = checker.bits_per_sc(job)
        pam = np.array([nm.map_bits(t, bits) for t in checker.truth_bits(truth, bits)])
        genie, _ = rf.genie_receive(known, case, truth, mcs, nsym, base=base, resample=False)
        sync = syncs[job["index"]]
        bursts.append({
            "name": f"{os.path.basename(outdir.rstrip('/'))} job {job['index']}",
            "case": case, "truth": truth, "mcs": mcs, "nsym": nsym, "pam": pam,
            "snr_db": checker.burst_snr(truth), "sync": sync,
            "samples": None if sync is None else rf.burst_samples(rec, case, sync),
            "genie_db": rf.evm_db(genie, pam)})
    return bursts


def group_of(burst):
    name = f"{nm.BITS_PER_MCS[burst['mcs']]}b {burst['snr_db']:.0f}dB"
    return f"{name} n{burst['nsym']}"


# -----------------------------------------------------------------------------
# One setting
# -----------------------------------------------------------------------------
def configured(burst, setting):
    cfg = copy.deepcopy(burst["case"]["registers"])
    cfg.setdefault("TRACK_CFG", dict(rf.TRACK_DEFAULTS))
    for field in ("CP_WEIGHT", "CP_LIMIT", "RUN_LEAK", "PRED_WEIGHT"):
        cfg["TRACK_CFG"][field] = setting[field]
    for field in ("KP_SHIFT", "KI_SHIFT"):
        cfg["RX_TUNE"][field] = setting[field]
    sync = dict(burst["sync"])
    rf.apply_cp(sync, rf.track_cfg(cfg), cfg["RX_CFG"]["LISTEN_ANT"], sync["cp_clipped"])
    return cfg, sync


def fraction_error(burst, setting):
    if burst["sync"] is None:
        return None
    _, sync = configured(burst, setting)
    return rf.wrap_turn(sync["eps_applied"] - burst["truth"]["eps_frac"])


def evm_gap(burst, setting):
    """Float EVM less the genie chain's, in dB; a burst that the float model misses
    counts at 0 dB EVM."""
    if burst["sync"] is None:
        return -burst["genie_db"]
    cfg, sync = configured(burst, setting)
    _, values, _ = rf.receive(burst["samples"], sync, cfg, burst["mcs"], burst["nsym"])
    if values is None:
        return -burst["genie_db"]
    return rf.evm_db(values, burst["pam"]) - burst["genie_db"]


def summary(bursts, setting):
    """Median and 95th percentile of the EVM gap by group, fraction MSE by SNR."""
    gaps = {}
    for burst in bursts:
        gaps.setdefault(group_of(burst), []).append(evm_gap(burst, setting))
    return {group: (float(np.median(values)), float(np.percentile(values, 95)))
            for group, values in gaps.items()}


def fraction_mse(bursts, setting):
    errors = {}
    for burst in bursts:
        error = fraction_error(burst, setting)
        if error is not None:
            errors.setdefault(f"{burst['snr_db']:.0f}dB", []).append(error)
    return {snr: float(10 * np.log10(np.mean(np.square(values))))
            for snr, values in errors.items()}


BURSTS = []


def measured(setting):
    return setting, summary(BURSTS, setting)


def score(result):
    """Largest median gap over the groups, then the largest 95th percentile."""
    return (max(median for median, _ in result.values()),
            max(high for _, high in result.values()))


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def text_of(setting):
    return " ".join(f"{key} {setting[key]}" for key in PROVISIONAL)


def print_result(label, result):
    parts = [f"{group} {median:+.2f}/{high:+.2f}" for group, (median, high) in
             sorted(result.items())]
    print(f"{label}: " + ", ".join(parts), flush=True)


def main(argv):
    parser = argparse.ArgumentParser()
    parser.add_argument("outdirs", nargs="+")
    parser.add_argument("--loop-top", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", action="append", default=[],
                        help="one setting to measure, FIELD=VALUE,... over the provisional "
                             "values, in place of the grids")
    args = parser.parse_args(argv[1:])

    bursts = BURSTS
    for outdir in args.outdirs:
        bursts += load_bursts(outdir)
    if args.only:
        settings = []
        for text in args.only:
            setting = dict(PROVISIONAL)
            setting.update({key: int(value) for key, value in
                            (item.split("=") for item in text.split(","))})
            settings.append(setting)
        with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
            for setting, result in pool.imap(measured, settings):
                print_result(text_of(setting), result)
                mse = fraction_mse(bursts, setting)
                print("  fraction MSE " + ", ".join(f"{snr} {value:.1f} dB"
                                                    for snr, value in sorted(mse.items())))
        return 0
    groups = sorted({group_of(b) for b in bursts})
    print(f"{len(bursts)} bursts in groups {', '.join(groups)}; EVM gap is float less "
          f"genie in dB, median/95th percentile")
    for group in groups:
        genie = [b["genie_db"] for b in bursts if group_of(b) == group]
        print(f"genie {group}: median {np.median(genie):.2f} dB, 95th percentile "
              f"{np.percentile(genie, 95):.2f} dB")

    # Fraction: MSE over the weight and the limit
    print("fraction MSE (dB spacings^2) against the truth")
    best_cp = None
    for weight, limit in itertools.product(CP_WEIGHTS, CP_LIMITS):
        setting = dict(PROVISIONAL, CP_WEIGHT=weight, CP_LIMIT=limit)
        mse = fraction_mse(bursts, setting)
        print(f"  CP_WEIGHT {weight:2d} CP_LIMIT {limit:3d}: " +
              ", ".join(f"{snr} {value:.1f}" for snr, value in sorted(mse.items())))
        worst = max(mse.values())
        if best_cp is None or worst < best_cp[0] - 0.05:
            best_cp = (worst, weight, limit)
    cp = {"CP_WEIGHT": best_cp[1], "CP_LIMIT": best_cp[2]}
    print(f"lowest worst-SNR MSE: CP_WEIGHT {cp['CP_WEIGHT']} CP_LIMIT {cp['CP_LIMIT']}")

    # Loop and running phase over the grid, with the chosen fraction
    print_result(f"provisional ({text_of(PROVISIONAL)})", summary(bursts, PROVISIONAL))
    settings = [dict(PROVISIONAL, RUN_LEAK=leak, PRED_WEIGHT=pred, KP_SHIFT=kp, KI_SHIFT=ki,
                     **cp)
                for leak, pred, kp, ki in itertools.product(RUN_LEAKS, PRED_WEIGHTS, KP_SHIFTS,
                                                            KI_SHIFTS)
                if leak != 0 or pred == PRED_WEIGHTS[0]]
    ranked = []
    with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
        for setting, result in pool.imap(measured, settings):
            ranked.append((score(result), setting, result))
            print_result(text_of(setting), result)
    ranked.sort(key=lambda item: item[0])
    print("best settings")
    for _, setting, result in ranked[:args.loop_top]:
        print_result(f"  {text_of(setting)}", result)

    # The fraction settings again around the best loop
    best = ranked[0][1]
    print("fraction settings with the best loop")
    settings = [dict(best, CP_WEIGHT=weight, CP_LIMIT=limit)
                for weight, limit in itertools.product(CP_WEIGHTS, CP_LIMITS)]
    with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
        for setting, result in pool.imap(measured, settings):
            print_result(f"  CP_WEIGHT {setting['CP_WEIGHT']:2d} CP_LIMIT "
                         f"{setting['CP_LIMIT']:3d}", result)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
