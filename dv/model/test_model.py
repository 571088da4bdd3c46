#!/usr/bin/env python3
# =============================================================================
# test_model.py : self-test of the reference model
# =============================================================================

import io
import json
import os
import shutil
import sys
import tempfile
from contextlib import redirect_stdout

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import bittrue as bt  # noqa: E402
import check  # noqa: E402
import fft_bittrue as fb  # noqa: E402
import gen_case as gc  # noqa: E402
import numerology as nm  # noqa: E402
import rx_float as rf  # noqa: E402
import synthetic as sy  # noqa: E402

RESULTS = {"passed": 0, "failed": 0}


def result(name, ok, detail=""):
    RESULTS["passed" if ok else "failed"] += 1
    print(f"{'PASS' if ok else 'FAIL'} {name}{': ' + detail if detail else ''}")


def received(case, seed=1):
    """Ideal-RFIC samples of a case built in memory."""
    rng = np.random.default_rng(seed)
    bursts = gc.place_bursts(case)
    jobs = gc.resolve_jobs(case, bursts)
    stim, truth, _ = gc.build_stimulus(case, bursts, jobs, rng)
    re, im = sy.rfic(stim, case)
    return re, im, truth


def base_case(**extra):
    case = {"level_dbfs": -15, "snr_db": 30, "channel": {"type": "flat"},
            "bursts": [{"t0": 4000, "mcs": 0, "nsym": 1}], "jobs": [{"burst": 0}]}
    case.update(extra)
    return case


# -----------------------------------------------------------------------------
# Sequences
# -----------------------------------------------------------------------------
def test_sequences():
    bits = nm.lfsr_bits(1022)
    result("lfsr period 511", np.array_equal(bits[:511], bits[511:]) and
           not np.array_equal(bits[:255], bits[255:510]))
    result("lfsr starts with nine ones", np.all(bits[:9] == 1))
    x = nm.training_symbol()
    n = np.arange(nm.N)
    first = np.max(np.abs(x[(768 - n) % nm.N] - np.conj(x)))
    second = np.max(np.abs(x[(1024 - n) % nm.N] - np.conj(x[(768 + n) % nm.N])))
    result("training x[768-n] = conj(x[n])", first < 1e-12, f"{first:.1e}")
    result("training x[1024-n] = conj(x[768+n])", second < 1e-12, f"{second:.1e}")
    spectrum = np.fft.fft(x)
    inner = np.max(np.abs(spectrum[nm.bin_of(np.arange(-71, 72))]))
    result("no training energy for |f| < 72", inner < 1e-9)
    ratio = np.abs(spectrum[584:953]) / np.abs(spectrum[72:441])
    result("training halves 4:1", np.allclose(ratio, 4.0))
    result("pilot positions", nm.PILOT_FREQS[0] == -432 and nm.PILOT_FREQS[27] == 1 and
           nm.PILOT_FREQS[-1] == 433 and nm.DATA_FREQS.size == nm.NUM_DATA)


# -----------------------------------------------------------------------------
# Gray mapping, LLR order and beats
# -----------------------------------------------------------------------------
def test_mapping():
    for m in (1, 2, 3, 4):
        table = nm.PAM_TABLES[m]
        order = np.argsort(table)
        neighbours = [bin(int(a) ^ int(b)).count("1") for a, b in zip(order[:-1], order[1:])]
        result(f"gray pam {2 * m} bits", all(d == 1 for d in neighbours) and
               np.all(table[: 2 ** (m - 1)] > 0))
    rng = np.random.default_rng(5)
    for mcs, bits in nm.BITS_PER_MCS.items():
        payload = rng.integers(0, 2, size=(nm.NUM_DATA, bits))
        pam = nm.map_bits(payload, bits)
        energy = np.mean(np.abs(pam * nm.qam_scale(bits)) ** 2)
        noisy = pam + 0.05 * (rng.standard_normal(pam.shape) + 1j * rng.standard_normal(pam.shape))
        value_re = np.round(noisy.real * 256).astype(np.int64)
        value_im = np.round(noisy.imag * 256).astype(np.int64)
        llrs = bt.demap(value_re, value_im, np.full(value_re.shape, 16), bits, 64)
        ok = np.array_equal((llrs < 0).astype(int), payload) and np.all(llrs != 0)
        result(f"llr signs mcs {mcs}", ok and abs(energy - 1) < 0.1, f"energy {energy:.3f}")
        beats = bt.pack_beats(llrs)
        last_keep = beats[-1][1]
        result(f"beats mcs {mcs}", len(beats) == nm.BEATS_PER_SYMBOL[bits] and
               last_keep == (1 << ((nm.NUM_DATA * bits) % 8 or 8)) - 1,
               f"{len(beats)} beats, last keep {last_keep:#x}")
    value = np.array([256 * 5])
    llr = bt.demap(value, value, np.array([16]), 6, 64)[0]
    expected = [min(31, 5 * 2), min(31, (5 - 4) * 2), (abs(5 - 4) - 2) * 2]
    result("64QAM metrics m1 = |y| - 4, m2 = ||y| - 4| - 2", list(llr[:3]) == expected,
           f"{list(llr[:3])}")
    for order in (0, 1):
        freqs = nm.LLR_ORDER[order]
        first = 72 if order == 0 else -440
        ok = freqs.size == nm.NUM_DATA and set(freqs) == set(nm.DATA_FREQS) and \
            freqs[0] == first and abs(freqs[-1]) < 72
        result(f"llr order {order}", ok, f"first {freqs[0]}, last {freqs[-1]}")


# -----------------------------------------------------------------------------
# Acquisition
# -----------------------------------------------------------------------------
def test_fine_metric():
    re, im, truth = received(base_case(snr_db=60))
    y = (re + 1j * im).astype(complex)
    sync = rf.fine_search(y, 0xF, truth[0]["t0"])
    result("float fine metric peaks at the start", sync["timing_index"] ==
           truth[0]["timing_index"], f"{sync['timing_index']} vs {truth[0]['timing_index']}")
    base = truth[0]["t0"] - 2200
    cond = [bt.condition(re[a, base:], im[a, base:], (0, 0)) for a in range(nm.NUM_ANT)]
    y_re = np.array([c[0] for c in cond])
    y_im = np.array([c[1] for c in cond])
    clip = np.array([c[2] for c in cond])
    exact = bt.fine_search(y_re, y_im, clip, base, truth[0]["t0"])
    result("bit-true fine search peaks at the start",
           exact["timing_index"] == truth[0]["timing_index"] and exact["pass"],
           f"{exact['timing_index']}, metric {exact['metric_peak']:#x}, "
           f"fft_exp {exact['fft_exp']}")
    gains = [[1, 0], [0, 1], [-1, 0], [0, -1]]
    re, im, truth = received(base_case(channel={"type": "flat", "gains": gains}))
    y = (re + 1j * im).astype(complex)
    sync = rf.fine_search(y, 0xF, truth[0]["t0"])
    result("h = (1, j, -1, -j) acquires", sync["pass"] and
           sync["timing_index"] == truth[0]["timing_index"], f"metric {sync['metric']:.3f}")


def float_offsets(eps, ifo_range, seed=2):
    case = base_case(eps=eps)
    case["bursts"][0]["nsym"] = 0
    re, im, truth = received(case, seed)
    y = (re + 1j * im).astype(complex)
    cfg = {r: gc.rg.field_values(r) for r in gc.rg.CONFIG_REGISTERS}
    sync = rf.acquire(y, None, 3000, 2048, cfg)
    if sync is None:
        return None, None, truth[0]
    eps_int, _, _ = rf.receive(y, sync, cfg, 0, 0, ifo_range)
    return sync, eps_int, truth[0]


def test_offsets():
    sync, eps_int, truth = float_offsets(0.7, 16)
    ok = sync is not None and abs(sync["eps_frac"] + 0.3) < 0.005 and eps_int == 1
    result("eps 0.7 gives eps_frac -0.3 and eps_int 1", ok,
           f"{sync and round(sync['eps_frac'], 4)}, {eps_int}; truth "
           f"{truth['eps_frac_reg']} and {truth['eps_int']}")
    for eps, ifo_range in ((16.0, 16), (-16.0, 16), (-512.0, 512), (512.2, 512), (-3.4, 16)):
        sync, eps_int, truth = float_offsets(eps, ifo_range)
        result(f"ifo search eps {eps}", sync is not None and eps_int == truth["eps_int"],
               f"{eps_int} vs {truth['eps_int']}")


# -----------------------------------------------------------------------------
# Bit-true models
# -----------------------------------------------------------------------------
def test_bittrue():
    result("gain table", bt.GAIN_TABLE[0] == 16384 and bt.GAIN_TABLE[-6] == 8211 and
           bt.GAIN_TABLE[6] == 32690)
    re, im, _ = bt.condition([100, -2048, 2047], [5, 7, -2048], (32, -16), step_valid=True,
                             step_index=1, step_db=-6, index=[0, 1, 2])
    result("conditioning", list(re) == [(1568 * 8211 + 8192) >> 14, -32768, 32720] and
           list(im) == [(96 * 8211 + 8192) >> 14, 128, -32752],
           f"{list(re)} {list(im)}")
    phases = bt.nco_phases(1000, {3: (12345, 777)}, 5)
    continuous = all((phases[m + 1][0] - phases[m][0]
                      - nm.SYM * ((phases[m][1] - phases[m][0]) % 2 ** 32)) % 2 ** 32
                     == (777 if m + 1 == 3 else 0) for m in range(5))
    result("nco phase continuous across windows", continuous)


# -----------------------------------------------------------------------------
# Float chain and the checks on model-made records
# -----------------------------------------------------------------------------
def run_case(case, workdir, fault=None):
    path = os.path.join(workdir, "case_in.json")
    with open(path, "w") as handle:
        json.dump(case, handle)
    outdir = os.path.join(workdir, "out")
    shutil.rmtree(outdir, ignore_errors=True)
    gc.generate(path, outdir)
    sy.make_records(outdir, fault)
    checker = check.Checker(outdir)
    with redirect_stdout(io.StringIO()) as log:
        checker.run()
    return checker, log.getvalue()


def test_chain(workdir):
    gains = [[0.9, 0.3], [-0.2, 0.7], [0.5, -0.6], [-0.8, -0.4]]
    case = base_case(channel={"type": "flat", "gains": gains}, eps=2.3, seed=7)
    case["bursts"] = [{"t0": 4000, "mcs": 3, "nsym": 4}]
    case["checks"] = {"sync": {"timing_tol": [-2, 12]}, "framing": True, "ber": {"max": 0.01},
                      "evm": {"max_db": -30, "vs_float_db": 0.3}, "demap": True,
                      "latency": {}}
    checker, log = run_case(case, workdir)
    evm = [line for line in log.splitlines() if line.startswith("PASS evm") or
           line.startswith("FAIL evm")]
    result("float chain 256QAM at 30 dB", checker.failed == 0,
           "; ".join(evm) if checker.failed == 0 else log)
    for fault in ("flip_llr", "drop_beat", "late"):
        checker, _ = run_case(case, workdir, fault)
        result(f"checks catch {fault}", checker.failed > 0, f"{checker.failed} failures")


def test_fft_check(workdir):
    """The FFT check on a block computed here, then with one wrong bin."""
    outdir = os.path.join(workdir, "fft")
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(4)
    x = rng.integers(-3000, 3000, size=(nm.NUM_ANT, nm.N)) + \
        1j * rng.integers(-3000, 3000, size=(nm.NUM_ANT, nm.N))
    exponent = 5
    y = np.fft.fft(x, axis=1) / 2 ** exponent
    lines = ["10 S 0 0 0"]
    for p, offset in enumerate(fb.BITREV):
        for a in range(nm.NUM_ANT):
            lines.append(f"{100 + p} I {a} {offset} {int(x[a, offset].real)} "
                         f"{int(x[a, offset].imag)}")
    for k in range(nm.N):
        for a in range(nm.NUM_ANT):
            lines.append(f"{9000 + k} O {a} {k} {int(round(y[a, k].real))} "
                         f"{int(round(y[a, k].imag))} {exponent} 0")
    with open(os.path.join(outdir, "rec_fft.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    checker = check.Checker(outdir)
    with redirect_stdout(io.StringIO()) as log:
        checker.check_fft({"sqnr_db": 50})
    result("fft check on an exact block", checker.failed == 0, log.getvalue().strip())
    words = lines[-1].split()
    words[4] = str(int(words[4]) + 3000)
    lines[-1] = " ".join(words)
    with open(os.path.join(outdir, "rec_fft.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    checker = check.Checker(outdir)
    with redirect_stdout(io.StringIO()):
        checker.check_fft({"sqnr_db": 50})
    result("fft check catches a wrong bin", checker.failed > 0)


def test_reset_records(workdir):
    """Model-made records of a reset in mid-job, edited as the block would show it."""
    case = base_case(channel={"type": "flat"}, eps=0.3, seed=9)
    case["bursts"] = [{"t0": 4000, "mcs": 1, "nsym": 4}, {"t0": 11000, "mcs": 0, "nsym": 1}]
    case["jobs"] = [{"burst": 0, "window_len": 1024, "expect": "truncated"},
                    {"burst": 1, "window_len": 1024, "after_reset": True}]
    case["program"] = ["CONFIG", "PUSH 0", "ARM", "SYNC_WAIT", "WAITS 7800", "RESET 10",
                       "CONFIG", "PUSH 1", "ARM", "SYNC_WAIT", "JOB_DONE 1", "END"]
    case["checks"] = {"sync": {"timing_tol": 3}, "framing": True, "ber": {"max": 0.0},
                      "demap": True}
    checker, _ = run_case(case, workdir)
    outdir = os.path.join(workdir, "out")
    beats = open(os.path.join(outdir, "rec_llr.txt")).read().splitlines()
    cut = int(beats[800].split()[0])
    second = [i for i, line in enumerate(beats) if int(line.split()[3], 16) & 8][1]
    with open(os.path.join(outdir, "rec_llr.txt"), "w") as handle:
        handle.write("\n".join(beats[:800] + beats[second:]) + "\n")
    eq = open(os.path.join(outdir, "rec_eq.txt")).read().splitlines()
    first_b = int(beats[second].split()[0]) - 100
    with open(os.path.join(outdir, "rec_eq.txt"), "w") as handle:
        handle.write("\n".join(line for line in eq if int(line.split()[0]) < cut
                               or int(line.split()[0]) >= first_b) + "\n")
    base = (cut + 12 - sy.START_CYCLE + 3) // 4
    apb = open(os.path.join(outdir, "rec_apb.txt")).read().splitlines()
    edited = []
    for line in apb:
        words = line.split()
        if words[1] == "SYNC" and int(words[0]) > cut:
            words[2] = f"{int(words[2], 16) - base:x}"
        edited.append(" ".join(words))
    with open(os.path.join(outdir, "rec_apb.txt"), "w") as handle:
        handle.write("\n".join(edited) + "\n")
    with open(os.path.join(outdir, "rec_reset.txt"), "w") as handle:
        handle.write(f"0 low\n10 high\n{cut} low\n{cut + 10} high\n")
    checker = check.Checker(outdir)
    with redirect_stdout(io.StringIO()) as log:
        checker.run()
    result("checks of a reset in mid-job", checker.failed == 0 and checker.passed >= 10,
           f"{checker.passed} passed" if checker.failed == 0 else log.getvalue())


def test_acq_stats(workdir):
    import acq_stats
    case = {"name": "acq_selftest", "seed": 3, "level_dbfs": -15, "snr_db": 10,
            "channel": {"type": "multipath4"}, "eps": 5.7, "stats": True, "irq_enable": 5,
            "config": {"FINE_CFG": {"THRESH": 0x2000}},
            "series": {"count": 12, "spacing": 6000, "mcs": 0, "nsym": 1, "window_len": 2048},
            "checks": {"acq": True}}
    for fault, expect in ((None, 0), ("frac_noise", 1)):
        checker, _ = run_case(case, workdir, fault)
        with redirect_stdout(io.StringIO()) as log:
            code = acq_stats.main(["acq_stats.py", "--min-bursts", "12",
                                   os.path.join(workdir, "out")])
        table = [line for line in log.getvalue().splitlines() if "acq_selftest" in line]
        result(f"acq_stats {'with ' + fault if fault else 'on model records'}",
               checker.failed == 0 and code == expect, " | ".join(table[:2]))


def main():
    workdir = tempfile.mkdtemp(prefix="pcn_model_")
    try:
        test_sequences()
        test_mapping()
        test_bittrue()
        test_fine_metric()
        test_offsets()
        test_chain(workdir)
        test_fft_check(workdir)
        test_reset_records(workdir)
        test_acq_stats(workdir)
    finally:
        shutil.rmtree(workdir, ignore_errors=True)
    print(f"{RESULTS['passed']} passed, {RESULTS['failed']} failed")
    return 1 if RESULTS["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
