#!/usr/bin/env python3
# =============================================================================
# synthetic.py : model-made records for self-tests of the checks
# =============================================================================

import json
import os
import sys

import numpy as np

import bittrue as bt
import gen_case as gc
import numerology as nm
import rx_float as rf

START_CYCLE = 40
FIRST_LLR_DELAY = 14400
GAMMA_SCALE = 1 << 15


def rfic(stim, case, gain=64):
    """Ideal RFIC at a fixed gain word: gain, DC, rounding and 12-bit saturation."""
    g = 10.0 ** ((gain - 64) / 20.0)
    dc = np.array([complex(d[0], d[1]) for d in case.get("dc", [[0, 0]] * 4)])
    dc_scale = g if case.get("dc_scales_with_gain") else 1.0
    signal = stim * g + dc[:, None] * dc_scale
    re = np.clip(np.round(signal.real), -2048, 2047).astype(np.int64)
    im = np.clip(np.round(signal.imag), -2048, 2047).astype(np.int64)
    return re, im


def write_rf(outdir, re, im, gain=64):
    n = re.shape[1]
    table = np.zeros((n, 11), dtype=np.int64)
    table[:, 0] = START_CYCLE + 4 * np.arange(n)
    table[:, 1] = np.arange(n)
    table[:, 2] = gain
    table[:, 3::2] = re.T
    table[:, 4::2] = im.T
    np.savetxt(os.path.join(outdir, "rec_rf.txt"), table, fmt="%d")


def stimulus(case_path):
    """Channel output of a case, drawn as the case generator draws it."""
    with open(case_path) as handle:
        case = json.load(handle)
    rng = np.random.default_rng(int(case.get("seed", 1)))
    gc.expand_series(case)
    gc.expand_mix(case)
    bursts = gc.place_bursts(case)
    jobs = gc.resolve_jobs(case, bursts)
    return gc.build_stimulus(case, bursts, jobs, rng)[0]


def acq_records(sync, frac, t0_cycle, cfg):
    """Detection, search request and passing result of one burst, and its SYNC_APPLIED
    word. Gamma is scaled to the listen metric at 2^15, and the applied fraction follows
    the bit-true rule on the recorded values."""
    gamma = sync["gamma"]
    scale = GAMMA_SCALE * sync["listen_metric"] / abs(gamma) if gamma != 0 else 0.0
    gamma_re = int(round(gamma.real * scale))
    gamma_im = int(round(gamma.imag * scale))
    clip = int(sync["cp_clipped"])
    listen_ant = cfg["RX_CFG"]["LISTEN_ANT"]
    track = cfg["TRACK_CFG"]
    applied, used = bt.applied_fraction(frac, gamma_re, gamma_im, clip, listen_ant,
                                        sync["burst_mask"], track["CP_WEIGHT"],
                                        track["CP_LIMIT"])
    peak = sync["t0"]
    metric = min(int(sync["listen_metric"] * 65536), 0xFFFF)
    detect_cycle = t0_cycle + 4 * (cfg["LISTEN_CFG"]["HOLDOFF"] + 2)
    lines = [
        f"{detect_cycle} D {peak} {metric} {gamma_re} {gamma_im} {clip}",
        f"{detect_cycle + 40} S {(peak - 1023) % 2 ** 32} {sync['search_mask']} {listen_ant} "
        f"{track['CP_WEIGHT']} {track['CP_LIMIT']} {gamma_re} {gamma_im} {clip}",
        f"{detect_cycle + 4000} F 1 {sync['timing_index']} {bt.wrap16(frac)} {applied} "
        f"{used} {sync['dead_mask']} {sync['sat_mask']}"]
    return lines, applied, used


def make_records(outdir, fault=None, case_path=None):
    with open(os.path.join(outdir, "case.json")) as handle:
        case = json.load(handle)
    if case_path is not None:
        stim = stimulus(case_path)
    else:
        stim = np.loadtxt(os.path.join(outdir, "stim.txt")).T
        stim = stim[0::2] + 1j * stim[1::2]
    re, im = rfic(stim, case)
    write_rf(outdir, re, im)
    rec = rf.load_rec_rf(os.path.join(outdir, "rec_rf.txt"))
    clip = rf.antenna_clips(rec)
    cfg = case["registers"]
    scale = cfg["RX_TUNE"]["LLR_SCALE"]

    apb, llr, eq, acq = [], [], [], []
    cycle_llr = 0
    irq_status = 0
    last_sync = None
    syncs = rf.acquire_rule(rec, clip, case["jobs"], case)
    for job, sync in zip(case["jobs"], syncs):
        if job.get("burst") is None:
            continue
        if sync is None:
            if case.get("stats") and last_sync:
                apb.append(f"{last_sync[0] + 4} IRQ 4")
                apb.append(f"{last_sync[0] + 8} {last_sync[1]}")
            continue
        y = rf.burst_samples(rec, case, sync)
        eps_int, values, weights = rf.receive(y, sync, cfg, job["mcs"], job["nsym"])
        t0_cycle = START_CYCLE + 4 * sync["t0"]
        start = nm.start_subcarrier(eps_int)
        order = nm.llr_order(eps_int)
        frac = int(round(sync["eps_frac"] * 65536))
        if fault == "frac_noise":
            frac += int(np.random.default_rng(job["index"]).normal(0, 0.03) * 65536)
        freq = (frac & 0xFFFF) | ((eps_int & 0x7FF) << 16) | (1 << 27) | (job["tag"] << 29)
        metric = min(int(sync["metric"] * 65536), 0xFFFF) | (sync["burst_mask"] << 16) \
            | ((start & 0x3FF) << 20)
        lines, applied, used = acq_records(sync, frac, t0_cycle, cfg)
        acq += lines
        applied_word = (applied & 0x3FFFF) | (used << 24) | (job["tag"] << 29)
        apb.append(f"{t0_cycle + 12000} IRQ {irq_status | 1:x}")
        sync_line = f"SYNC {sync['timing_index']:x} {freq:x} {metric:x} 0 0 {applied_word:x}"
        apb.append(f"{t0_cycle + 12100} {sync_line}")
        last_sync = (t0_cycle + 12100, sync_line)

        bits = nm.BITS_PER_MCS[job["mcs"]]
        positions = [rf.DATA_INDEX[int(f)] for f in order]
        cycle_llr = max(cycle_llr, t0_cycle + FIRST_LLR_DELAY)
        for m in range(job["nsym"]):
            v = values[m][positions] * 256.0
            v_re = np.clip(np.round(v.real), -32768, 32767).astype(np.int64)
            v_im = np.clip(np.round(v.imag), -32768, 32767).astype(np.int64)
            w = np.floor(weights[m][positions] * 16).astype(np.int64)
            for i, f in enumerate(order):
                eq.append(f"{cycle_llr + 4 * i} {job['tag']} {m + 1} {f} {v_re[i]} {v_im[i]} "
                          f"{w[i]} 0")
            llrs = bt.demap(v_re, v_im, w, bits, scale)
            beats = bt.pack_beats(llrs)
            for b, (data, keep) in enumerate(beats):
                tuser = job["tag"] | (int(m == 0 and b == 0) << 3) | (int(b == 0) << 4) \
                    | ((start & 0x3FF) << 6)
                last = int(m == job["nsym"] - 1 and b == len(beats) - 1)
                llr.append([cycle_llr, data, keep, tuser, last])
                cycle_llr += 1
            cycle_llr += 4096
        if not case.get("stats"):
            apb.append(f"{cycle_llr} IRQ 2")

    if fault == "flip_llr" and llr:
        llr[len(llr) // 2][1] ^= 0x3F
    if fault == "drop_beat" and llr:
        del llr[len(llr) // 3]
    if fault == "late":
        for beat in llr:
            beat[0] += 4000
    with open(os.path.join(outdir, "rec_apb.txt"), "w") as handle:
        handle.write("\n".join(apb) + "\n")
    with open(os.path.join(outdir, "rec_llr.txt"), "w") as handle:
        for cycle, data, keep, tuser, last in llr:
            handle.write(f"{cycle} {data:016x} {keep:02x} {tuser:04x} {last}\n")
    with open(os.path.join(outdir, "rec_eq.txt"), "w") as handle:
        handle.write("\n".join(eq) + "\n")
    with open(os.path.join(outdir, "rec_acq.txt"), "w") as handle:
        handle.write("\n".join(acq) + "\n")
    with open(os.path.join(outdir, "rec_reset.txt"), "w") as handle:
        handle.write("0 low\n10 high\n")


def main(argv):
    if len(argv) not in (3, 4):
        print("usage: synthetic.py <case.json> <outdir> [fault]", file=sys.stderr)
        return 2
    make_records(argv[2], argv[3] if len(argv) == 4 else None, argv[1])
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
