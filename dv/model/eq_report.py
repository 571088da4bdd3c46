#!/usr/bin/env python3
# =============================================================================
# eq_report.py : equalizer error by subcarrier region and symbol
# =============================================================================

import json
import os
import sys

import numpy as np

import numerology as nm
import records as rc
import rx_float as rf

PILOT_NEIGHBOURS = {int(p) + d for p in nm.PILOT_FREQS for d in (-1, 1)}
REGIONS = [
    ("outer positive", lambda f: f >= 72),
    ("outer negative", lambda f: f <= -72),
    ("inner |f| < 72", lambda f: abs(f) < 72),
    ("band edge |f| > 424", lambda f: abs(f) > 424),
    ("trained edge 72..87", lambda f: 72 <= abs(f) < 88),
    ("pilot neighbours", lambda f: f in PILOT_NEIGHBOURS),
]


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def decide(values, bits):
    top = 2 ** (bits // 2) - 1

    def nearest_level(x):
        return np.clip(2 * np.floor(x / 2) + 1, -top, top)

    return nearest_level(values.real) + 1j * nearest_level(values.imag)


def figures(values, pam, bits):
    """EVM in dB, complex gain (value over truth) and symbol errors."""
    if values.size == 0:
        return None
    error = np.sum(np.abs(values - pam) ** 2)
    evm = 10 * np.log10(max(error, 1e-30) / np.sum(np.abs(pam) ** 2))
    gain = np.vdot(pam, values) / np.vdot(pam, pam)
    residual = values / gain - pam
    evm_scaled = 10 * np.log10(max(np.sum(np.abs(residual) ** 2), 1e-30) /
                               np.sum(np.abs(pam) ** 2))
    wrong = int(np.sum(decide(values, bits) != pam))
    return evm, abs(gain), np.degrees(np.angle(gain)), evm_scaled, wrong


def line(name, rtl, flt):
    text = f"  {name:<22}"
    if rtl is None:
        return text + " no data"
    text += (f" {rtl[0]:7.2f} {rtl[1]:6.3f} {rtl[2]:7.2f} {rtl[3]:7.2f} {rtl[4]:5d}")
    if flt is not None:
        text += f"   {flt[0]:7.2f} {flt[4]:5d}"
    return text


HEADER = ("  {:<22} {:>7} {:>6} {:>7} {:>7} {:>5}   {:>7} {:>5}".format(
    "region", "EVM dB", "|g|", "deg", "EVM/g", "wrong", "float", "wrong"))


# -----------------------------------------------------------------------------
# One job
# -----------------------------------------------------------------------------
def report_job(outdir, case, truth, eq, job, rec, clip, syncs):
    burst = next((b for b in truth["bursts"] if b["index"] == job.get("burst")), None)
    if burst is None or job.get("tag") is None:
        return
    bits = nm.BITS_PER_MCS[int(job["mcs"])]
    print(f"job {job['index']} tag {job['tag']} MCS {job['mcs']} NSYM {job['nsym']} "
          f"eps {burst['eps']} START_SC {burst['start_sc']}")
    truth_bits = [np.array([int(c) for c in s]).reshape(nm.NUM_DATA, bits)
                  for s in burst["bits"]]
    pam_all = np.array([nm.map_bits(t, bits) for t in truth_bits])

    float_values = None
    sync = syncs[job["index"]] if syncs else None
    if sync is not None:
        y = rf.burst_samples(rec, case, sync)
        _, float_values, _ = rf.receive(y, sync, case["registers"], int(job["mcs"]),
                                        int(job["nsym"]))

    rows = np.nonzero(eq["tag"] == job["tag"])[0]
    rtl = {}
    for row in rows:
        m = int(eq["index"][row])
        if 1 <= m <= int(job["nsym"]) and not eq["lost"][row]:
            rtl.setdefault(m, []).append(row)

    freq_all, rtl_all, pam_sel, flt_all = [], [], [], []
    print("  per symbol (RTL EVM dB, |g|, deg, EVM after gain, wrong; float EVM, wrong)")
    for m in sorted(rtl):
        select = np.array(rtl[m])
        freqs = eq["freq"][select]
        data_rows = np.array([rf.DATA_INDEX[int(f)] for f in freqs])
        values = (eq["re"][select] + 1j * eq["im"][select]) / 256.0
        pam = pam_all[m - 1][data_rows]
        flt = float_values[m - 1][data_rows] if float_values is not None else None
        print(line(f"symbol {m}", figures(values, pam, bits),
                   figures(flt, pam, bits) if flt is not None else None))
        freq_all.append(freqs)
        rtl_all.append(values)
        pam_sel.append(pam)
        if flt is not None:
            flt_all.append(flt)
    if not rtl_all:
        print("  no equalized symbol recorded")
        return
    freqs = np.concatenate(freq_all)
    values = np.concatenate(rtl_all)
    pam = np.concatenate(pam_sel)
    flt = np.concatenate(flt_all) if flt_all else None
    print(HEADER)
    print(line("all", figures(values, pam, bits),
               figures(flt, pam, bits) if flt is not None else None))
    for name, rule in REGIONS:
        select = np.array([rule(int(f)) for f in freqs])
        print(line(name, figures(values[select], pam[select], bits),
                   figures(flt[select], pam[select], bits) if flt is not None else None))

    # Worst subcarriers by RTL error summed over symbols
    error = np.abs(values - pam) ** 2
    per_freq = {}
    for f, e in zip(freqs, error):
        per_freq[int(f)] = per_freq.get(int(f), 0.0) + float(e)
    worst = sorted(per_freq.items(), key=lambda item: -item[1])[:8]
    print("  worst subcarriers: " + ", ".join(f"{f}" for f, _ in worst))


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main(argv):
    if len(argv) != 2:
        print("usage: eq_report.py <outdir>", file=sys.stderr)
        return 2
    outdir = argv[1]
    with open(os.path.join(outdir, "case.json")) as handle:
        case = json.load(handle)
    with open(os.path.join(outdir, "truth.json")) as handle:
        truth = json.load(handle)
    eq = rc.read_eq(outdir)
    rec = rf.load_rec_rf(rc.path_of(outdir, "rec_rf.txt"))
    clip = rf.antenna_clips(rec)
    syncs = rf.acquire_rule(rec, clip, case["jobs"], case, int(rec["sample"][0]))
    for job in case["jobs"]:
        report_job(outdir, case, truth, eq, job, rec, clip, syncs)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
