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
import traceback
from contextlib import redirect_stdout
from fractions import Fraction

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import bittrue as bt  # noqa: E402
import check  # noqa: E402
import dc_float as dcf  # noqa: E402
import dc_select as ds  # noqa: E402
import fft_bittrue as fb  # noqa: E402
import gen_case as gc  # noqa: E402
import numerology as nm  # noqa: E402
import registers as rg  # noqa: E402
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
    built = gc.build_stimulus(case, bursts, jobs, rng)
    stim, truth = built[0], built[1]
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
    test_llr_order()


def departure_order(eps_int):
    """Outer data subcarriers by the bin they leave the FFT at, from the first outer pilot."""
    outer = [int(f) for f in nm.DATA_FREQS if abs(f) >= 72]
    pilots = sorted((int(f) + eps_int) % nm.N for f in nm.PILOT_FREQS if abs(f) >= 72)
    first = pilots[0]
    return sorted(outer, key=lambda f: ((f + eps_int) % nm.N - first) % nm.N), first


def test_llr_order():
    examples = {0: (82, list(range(82, 441)) + list(range(-440, -71)) + list(range(72, 81))),
                511: (-431, list(range(-431, -71)) + list(range(72, 441)) +
                      list(range(-440, -432)))}
    for eps_int, (start, outer) in examples.items():
        outer = [f for f in outer if f not in nm.PILOT_OF_FREQ]
        freqs = list(nm.llr_order(eps_int))
        result(f"llr order example eps_int {eps_int}", nm.start_subcarrier(eps_int) == start and
               freqs[:len(outer)] == outer, f"S {nm.start_subcarrier(eps_int)}, first {freqs[:3]}")
    worst = 0
    faults = []
    for eps_int in range(-512, 512):
        freqs = nm.llr_order(eps_int)
        expected, first = departure_order(eps_int)
        worst = max(worst, first)
        inner = [f for f in list(range(-71, 0)) + list(range(1, 72)) if f not in nm.PILOT_OF_FREQ]
        if list(freqs) != expected + inner or set(freqs) != set(int(f) for f in nm.DATA_FREQS):
            faults.append(eps_int)
        if freqs[0] != nm.start_subcarrier(eps_int) or not -512 <= freqs[0] < 512:
            faults.append(eps_int)
    result("llr order from the first outer pilot, every eps_int", not faults and worst <= 160,
           f"wrong at {faults[:5]}, first pilot bin at most {worst}")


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
# Fraction from the cyclic prefix, genie chain, running phase and loop
# -----------------------------------------------------------------------------
def registers():
    cfg = {r: gc.rg.field_values(r) for r in gc.rg.CONFIG_REGISTERS}
    cfg["RX_CFG"]["IFO_RANGE"] = 512
    cfg["FINE_CFG"]["THRESH"] = 0x2000
    return cfg


def burst_record(eps, ppm=0.0, snr_db=30, channel=None, seed=11, mcs=3, nsym=6):
    """Samples, case and truth of one burst at T0 4000 through the ideal RFIC."""
    case = base_case(eps=eps, ppm=ppm, snr_db=snr_db, seed=seed,
                     channel=channel or {"type": "multipath4"})
    case["bursts"] = [{"t0": 4000, "mcs": mcs, "nsym": nsym}]
    re, im, truth = received(case, seed)
    case["bursts"] = gc.place_bursts(case)
    case["registers"] = registers()
    bits = nm.BITS_PER_MCS[mcs]
    pam = np.array([nm.map_bits(np.array([int(c) for c in s]).reshape(nm.NUM_DATA, bits), bits)
                    for s in truth[0]["bits"]])
    return re, im, case, truth[0], pam


def test_cp_fraction():
    sync = {"eps_frac": 0.19, "gamma": np.exp(2j * np.pi * 0.2), "burst_mask": 0xF}
    track = dict(rf.TRACK_DEFAULTS)
    rf.apply_cp(sync, track, 0, False)
    result("cp fraction replaces eps_frac at full weight",
           sync["cp_used"] and abs(sync["eps_applied"] - 0.2) < 1e-12, f"{sync['eps_applied']}")
    sync.update(eps_frac=0.49, gamma=np.exp(2j * np.pi * -0.49))
    rf.apply_cp(sync, dict(track, CP_WEIGHT=8), 0, False)
    result("applied fraction passes +0.5", sync["cp_used"] and
           abs(sync["eps_applied"] - 0.50) < 1e-12, f"{sync['eps_applied']}")
    refused = []
    for name, change, ant, clipped in (("weight 0", {"CP_WEIGHT": 0}, 0, False),
                                       ("listen antenna outside the mask", {}, 2, False),
                                       ("clipped window", {}, 0, True),
                                       ("difference over the limit", {"CP_LIMIT": 20}, 0, False)):
        probe = {"eps_frac": 0.49, "gamma": np.exp(2j * np.pi * -0.47), "burst_mask": 0xB}
        rf.apply_cp(probe, dict(track, **change), ant, clipped)
        if probe["cp_used"] or probe["eps_applied"] != 0.49:
            refused.append(name)
    result("cp fraction refused by weight, mask, clip and limit", not refused,
           f"used despite {refused}")

    # Multipath burst: the prefix correlation against the documents' estimate
    errors = {"eps_frac": [], "eps_applied": []}
    for seed in range(20, 26):
        re, im, case, truth, _ = burst_record(7.0 + 0.07 * seed - 1.5, seed=seed, nsym=0)
        sync = rf.acquire((re + 1j * im).astype(complex), None, 3000, 2048, case["registers"])
        if sync is None:
            errors["eps_applied"].append(1.0)
            continue
        for key in errors:
            errors[key].append(rf.wrap_turn(sync[key] - truth["eps_frac"]))
    rms = {key: float(np.sqrt(np.mean(np.square(v)))) for key, v in errors.items()}
    result("cp fraction recovers the offset in multipath at 30 dB",
           rms["eps_applied"] < 0.004 and rms["eps_applied"] < rms["eps_frac"] / 2,
           f"rms error {rms['eps_applied']:.4f} applied, {rms['eps_frac']:.4f} eps_frac")


# -----------------------------------------------------------------------------
# Listen detector rules
# -----------------------------------------------------------------------------
def listen_peak(y, t0, **options):
    """Listen peak nearest to t0 of one antenna's samples, with its correlation."""
    peaks = rf.listen(y, t0 - 600, t0 + 600, 0.5, 32, 0, with_gamma=True, **options)
    if not peaks:
        return None
    return min(peaks, key=lambda peak: abs(peak[0] - t0))


def test_listen_iq():
    imbalance = [[0.56, 0.5], [1.8, -0.7], [0.9, -0.95], [1.3, 0.0]]
    case = base_case(eps=2.31, snr_db=44, level_dbfs=-20, iq_imbalance=imbalance)
    re, im, truth = received(case, 5)
    cfg = {}
    for a, (alpha, beta) in enumerate(imbalance):
        cfg[f"IQ_CORR{a}"] = {"GAIN": round(2 ** 14 / alpha) & 0xFFFF,
                              "PHASE": round(-beta / alpha * 2 ** 14) & 0xFFFF}
    factors = rf.iq_corrections(cfg)
    raw = (re + 1j * im).astype(complex)
    corrected = rf.iq_correct(raw, factors)
    t0 = truth[0]["t0"]
    frac = truth[0]["eps_frac"]
    errors = {}
    for name, samples in (("corrected", corrected[0]), ("raw", raw[0])):
        peak = listen_peak(samples, t0)
        errors[name] = 1.0 if peak is None else \
            abs(rf.wrap_turn(np.angle(peak[2]) / (2 * np.pi) - frac))
    result("listen correlation on I/Q corrected samples follows the offset",
           errors["corrected"] < 0.002 and errors["raw"] > 0.005,
           f"angle error {errors['corrected']:.4f} corrected, {errors['raw']:.4f} raw")
    identity = rf.iq_corrections({})
    result("reset IQ_CORRa leaves the samples alone",
           np.array_equal(rf.iq_correct(raw, identity), raw) and
           abs(factors[1][1] - 0.7 / 1.8) < 1e-4, f"{factors}")


def test_listen_clipped_pairs():
    case = base_case(eps=0.3, snr_db=40)
    re, im, truth = received(case, 6)
    y = (re[0] + 1j * im[0]).astype(complex)
    t0 = truth[0]["t0"]

    # The prefix's first 69 samples clipped at a gain 41 dB above the final one
    clipped = np.arange(t0 - 1279, t0 - 1210)
    y[clipped] = np.sign(y[clipped].real) * 2047 * 10 ** (-41 / 20) + \
        1j * np.sign(y[clipped].imag) * 2047 * 10 ** (-41 / 20)
    delayed_clip = np.zeros(y.size, dtype=bool)
    delayed_clip[clipped + nm.N] = True
    # The step 3 dB down late in the training symbol weighs the later pairs less
    weight = np.ones(y.size)
    weight[t0 - 206:] = 0.5
    squares = listen_peak(y, t0, pair_weight=weight)
    product = listen_peak(y, t0, delayed_clip=delayed_clip, pair_weight=weight)
    result("clipped pairs weighed by the product of magnitudes keep the listen peak on T0",
           product is not None and abs(product[0] - t0) <= 1 and
           squares is not None and squares[0] - t0 >= 2,
           f"peak {product and product[0] - t0:+d} with the rule, "
           f"{squares and squares[0] - t0:+d} with the mean of squares")

    # Full scale on both samples of every pair keeps the metric at most 1
    stuck = np.full(4000, 2047 + 2047j)
    flags = np.zeros(stuck.size, dtype=bool)
    flags[nm.N:] = True
    peaks = rf.listen(stuck, 1400, 3000, 0.5, 32, 0, delayed_clip=flags)
    top = max((metric for _, metric in peaks), default=0.0)
    result("a stretch stuck at full scale keeps |Gamma| within Phi", 0.9 < top <= 1.0,
           f"metric {top:.4f}")
    # Never below |x|, and within 3.3 % once the larger part reaches 1,024
    grid = np.random.default_rng(5).integers(-32768, 32768, size=(200000, 2))
    values = grid[:, 0] + 1j * grid[:, 1]
    mag = rf.clip_magnitude(values)
    exact = np.abs(values)
    large = np.maximum(np.abs(grid[:, 0]), np.abs(grid[:, 1])) >= 1024
    result("clipped-pair magnitude never below |x|, within 3.3 % above at large inputs",
           np.all(mag >= exact - 1e-9) and np.all(mag[large] <= 1.033 * exact[large]),
           f"largest ratio {np.max(mag[large] / exact[large]):.4f}")


def test_listen_raw_clips():
    """The listen detector and the cp_clip flag take every raw clip of the record,
    whatever clip rule the fine search is given."""
    case = base_case(eps=0.3, snr_db=40)
    re, im, truth = received(case, 6)
    t0 = truth[0]["t0"]

    # The prefix's first 100 samples 20 dB hot on the listen antenna, clipped
    hot = slice(t0 - 1279, t0 - 1179)
    re[0, hot] = np.clip(np.round(re[0, hot] * 10), -2048, 2047)
    im[0, hot] = np.clip(np.round(im[0, hot] * 10), -2048, 2047)
    n = re.shape[1]
    rec = {"cycle": 4 * np.arange(n), "sample": np.arange(n),
           "gain": np.full(n, 64, dtype=np.int64),
           "raw": (re + 1j * im).astype(complex), "raw_re": re.astype(np.int64),
           "raw_im": im.astype(np.int64)}
    case["registers"] = registers()
    jobs = [{"index": 0, "window_start": t0 - 1000, "window_len": 2048, "nsym": 0}]
    raw = rf.antenna_clips(rec)
    seen = {}
    for name, fine_clip in (("raw", raw), ("none", np.zeros_like(raw))):
        sync = rf.acquire_rule(rec, fine_clip, jobs, case)[0]
        seen[name] = None if sync is None else \
            (sync["t0"] - t0, round(sync["listen_metric"], 6), sync["gamma"], sync["cp_clipped"])
    result("listen peak and cp_clip from the raw clips under any fine-search clip rule",
           bool(raw[0, hot].any()) and seen["raw"] is not None and
           seen["raw"] == seen["none"] and abs(seen["raw"][0]) <= 1 and seen["raw"][3],
           f"{seen}")


def test_listen_history():
    rng = np.random.default_rng(8)
    n = 6000
    sigma = 4.0
    error = 4.0 + 0.5j
    noise = sigma * (rng.standard_normal(n) + 1j * rng.standard_normal(n)) / np.sqrt(2)
    y = noise + error
    capture = 1000
    peaks = rf.listen(y, capture, n - 100, 0.2, 32, capture)
    first = peaks[0][0] if peaks else None
    expected = abs(error) ** 2 / (sigma ** 2 + abs(error) ** 2)
    late = [metric for t, metric in peaks if t > capture + nm.N + nm.CP]
    result("no listen peak within 1,024 samples of the start of capture",
           first is not None and first >= capture + nm.N,
           f"first peak {first and first - capture} samples after capture")
    result("DC error common to both samples sets the noise metric",
           bool(late) and abs(np.median(late) - expected) < 0.08,
           f"median {np.median(late) if late else 0:.3f}, expected {expected:.3f}")

    case = base_case(snr_db=30)
    re, im, truth = received(case, 9)
    y = (re[0] + 1j * im[0]).astype(complex)
    t0 = truth[0]["t0"]
    detected = {lead: bool(rf.listen(y, t0 - 50, t0 + 50, 0.5, 32, t0 - lead))
                for lead in (1150, 1090)}
    result("a burst is detected with capture started 1,150 samples before T0, "
           "not 1,090", detected[1150] and not detected[1090], f"{detected}")

    # A detection whose search reaches before the start of capture is a false alarm
    cfg = registers()
    cfg["LISTEN_CFG"]["THRESH"] = 0x1800
    y4 = (re + 1j * im).astype(complex)
    outcome = {lead: rf.acquire(y4, None, t0 - 100, 200, cfg, t0 - lead) is not None
               for lead in (1045, 1100)}
    peaks = rf.listen(y4[0], t0 - 100, t0 + 100, 0x1800 / 65536.0, 32, t0 - 1045)
    result("a search reaching before the start of capture fails",
           bool(peaks) and outcome[1100] and not outcome[1045],
           f"accepted {outcome}, {len(peaks)} listen peaks with capture 1,045 before T0")


def test_genie():
    gains = [[0.9, 0.3], [-0.2, 0.7], [0.5, -0.6], [-0.8, -0.4]]
    flat = {"type": "flat", "gains": gains}
    figures = []
    for eps, ppm in ((0.0, 0.0), (-211.37, -18.0), (402.45, 20.0)):
        re, im, case, truth, pam = burst_record(eps, ppm, snr_db=30, channel=flat)
        values, _ = rf.genie_receive((re + 1j * im).astype(complex), case, truth, 3, 6)
        figures.append(rf.evm_db(values, pam))
    result("genie chain removes carrier and sampling offsets exactly",
           max(figures) - figures[0] < 0.3 and figures[0] < -31.0,
           ", ".join(f"{f:.2f} dB" for f in figures))

    re, im, case, truth, pam = burst_record(402.45, 20.0, snr_db=60, channel=flat)
    y = (re + 1j * im).astype(complex)
    values, _ = rf.genie_receive(y, case, truth, 3, 6)
    sync = {"timing_index": truth["timing_index"], "eps_frac": truth["eps_frac"]}
    plain = rf.Receiver(y, sync, 0xF, truth["eps_int"], 3, 6, track=False, run_leak=0)
    uncorrected = rf.evm_db(plain.run()[0], pam)
    result("genie chain reaches the quantization floor at 60 dB",
           rf.evm_db(values, pam) < -50.0 and uncorrected > -30.0,
           f"{rf.evm_db(values, pam):.2f} dB, {uncorrected:.2f} dB with the true offset alone")


def test_clocked_genie():
    gains = [[0.9, 0.3], [-0.2, 0.7], [0.5, -0.6], [-0.8, -0.4]]
    flat = {"type": "flat", "gains": gains}
    figures = {}
    for eps, ppm in ((0.0, 0.0), (402.45, 20.0)):
        re, im, case, truth, pam = burst_record(eps, ppm, snr_db=60, channel=flat)
        y = (re + 1j * im).astype(complex)
        for resample in (True, False):
            values, _ = rf.genie_receive(y, case, truth, 3, 6, resample=resample)
            figures[(ppm, resample)] = rf.evm_db(values, pam)
    result("genie chain on the receiver's clock at 0 ppm equals the resampled one",
           abs(figures[(0.0, False)] - figures[(0.0, True)]) < 0.01,
           f"{figures[(0.0, False)]:.2f} dB, resampled {figures[(0.0, True)]:.2f} dB")
    result("genie chain on the receiver's clock follows the drift and keeps its ICI",
           figures[(20.0, False)] < -37.0 and
           figures[(20.0, False)] > figures[(20.0, True)] + 10.0,
           f"20 ppm at 60 dB: {figures[(20.0, False)]:.2f} dB, resampled "
           f"{figures[(20.0, True)]:.2f} dB")


def test_walk_runs():
    """Running phase taken by the outer data subcarriers against the bit-true rule,
    and the examples of the walk's jumps."""
    import bt_backend as bb
    wrong = []
    for eps_int in range(-512, 512):
        plan = rf.walk_plan(eps_int)
        pilots_f, data_f, _ = plan
        phases = {int(f): k + 1 for k, f in enumerate(pilots_f)}
        walk = bb.walk_order(eps_int)
        for m in (1, 2):
            taken = rf.data_pilot_counts(plan, m)
            reference = bb.data_phases(walk, phases, m)
            if any(reference[int(f)] != k for f, k in zip(data_f, taken)):
                wrong.append((eps_int, m))
    result("running phase of the data subcarriers by the walk's runs", not wrong,
           f"{len(wrong)} offsets differ, first {wrong[:3]}")

    def source(start, freqs):
        eps_int = next(e for e in range(-512, 512) if nm.start_subcarrier(e) == start)
        plan = rf.walk_plan(eps_int)
        taken = dict(zip(plan[1].tolist(), rf.data_pilot_counts(plan, 2).tolist()))
        return [int(plan[0][taken[f] - 1]) if taken[f] else None for f in freqs]

    positive = source(82, [434, 440, -440, -433, -79, -72, 72, 80])
    empty = source(434, [434, 440]) + source(-79, [-79, -72])
    result("walk jumps take the last pilot before them and restart after them",
           positive == [433, 433, -432, -432, -80, -80, 81, 81] and empty == [None] * 4,
           f"start +82: {positive}, starts +434 and -79: {empty}")


def turned_symbol(phase, slope, seed=4):
    """Training and data spectra of a flat burst whose data symbol turns by phase + f slope."""
    rng = np.random.default_rng(seed)
    gains = np.exp(2j * np.pi * rng.uniform(size=nm.NUM_ANT))
    training = gains[:, None] * nm.TRAIN_X[None, :]
    bits = rng.integers(0, 2, size=(nm.NUM_DATA, 8))
    spectrum, pam = gc.tx.data_spectrum(bits, 8)
    f = np.fft.fftfreq(nm.N, 1.0 / nm.N)
    data = gains[:, None] * spectrum[None, :] * np.exp(2j * np.pi * (phase + f * slope))[None, :]
    return training, data, pam


def symbol_evm(training, data, pam, prediction=(0.0, 0.0, False), m=2, **options):
    receiver = rf.Receiver(np.zeros((nm.NUM_ANT, 1)), {"timing_index": 0, "eps_frac": 0.0},
                           0xF, 0, 3, 1, backoff=0, **options)
    h = receiver.estimate_training(training)
    trained = nm.bin_of(nm.TRAIN_FREQS)
    csi_ref = float(np.mean(np.sum(np.abs(h[:, trained]) ** 2, axis=0)))
    z, csi, observed = receiver.symbol(data, m, h, csi_ref, prediction, rf.walk_plan(0))
    return rf.evm_db(z / csi / nm.qam_scale(8), pam), receiver.measure(observed)


def test_running_phase():
    training, data, pam = turned_symbol(0.0, 0.0)
    still, _ = symbol_evm(training, data, pam, run_leak=2)
    training, data, pam = turned_symbol(0.06, 4e-5)
    off, measured = symbol_evm(training, data, pam, run_leak=0)
    on, _ = symbol_evm(training, data, pam, run_leak=1)
    result("running phase removes a phase ramp and slope", still < -50 and off > -15 and
           on < -33, f"{still:.1f} dB unturned, {off:.1f} dB with RUN_LEAK 0, {on:.1f} dB "
           f"with RUN_LEAK 1")
    result("pilots measure the turn against the prediction alone",
           abs(measured[0] - 0.06) < 1e-3 and abs(measured[1] - 4e-5) < 1e-6,
           f"theta {measured[0]:.5f}, alpha {measured[1]:.2e}")
    predicted, measured = symbol_evm(training, data, pam, (0.06, 4e-5, True), run_leak=2)
    result("prediction turns the estimates", predicted < -50 and abs(measured[0]) < 1e-6,
           f"{predicted:.1f} dB, residual theta {measured[0]:.2e}")


def test_loop():
    """Closed loop on a residual carrier offset and a sampling slope. Window n carries the
    residual phase n w + A(n), the loop's own NCO term."""
    step = 0.0125
    slope_step = 2.5e-5
    loop = rf.Loop(1, 2)
    errors = []
    for m in range(1, 25):
        actual = m * step + loop.nco_phase(m)
        sent_phase, sent_slope = loop.sent.get(m, (0.0, 0.0))
        loop.update(m, rf.wrap_turn(actual - sent_phase), m * slope_step - sent_slope)
        loop.outputs(m, 24)
        if m + 2 in loop.sent:
            ahead = (m + 2) * step + loop.nco_phase(m + 2)
            errors.append((rf.wrap_turn(loop.sent[m + 2][0] - ahead),
                           loop.sent[m + 2][1] - (m + 2) * slope_step))
    late = np.array(errors[-6:])
    residual = step + nm.SYM * loop.freq_at(30)
    result("loop follows a residual offset and slope",
           np.max(np.abs(late[:, 0])) < 1e-4 and np.max(np.abs(late[:, 1])) * 440 < 1e-4 and
           abs(residual) < 1e-4, f"late phase error {np.max(np.abs(late[:, 0])):.1e} turns, "
           f"slope error {np.max(np.abs(late[:, 1])):.1e}, drift left {residual:.1e} turns")

    probe = rf.Loop(1, 2)
    probe.update(1, 0.01, 1e-5)
    first = probe.weighted
    probe.update(2, 0.02, 2e-5)
    rates = (probe.omega, probe.slope_rate)
    phase = probe.psi
    probe.update(5, 0.07, 5e-5)
    result("loop weights the prediction after two symbols and keeps its rates over a gap",
           not first and probe.weighted and (probe.omega, probe.slope_rate) == rates and
           probe.psi != phase and probe.base == 5,
           f"weighted {first} then {probe.weighted}, rates {rates} then "
           f"{(probe.omega, probe.slope_rate)}")

    state = (loop.psi, loop.omega, loop.slope, loop.slope_rate, loop.base)
    loop.outputs(25, 40)
    first = loop.sent[27]
    loop.outputs(26, 40)
    result("lost symbol advances the prediction and keeps the state",
           state == (loop.psi, loop.omega, loop.slope, loop.slope_rate, loop.base) and
           abs(loop.sent[28][1] - first[1] - loop.slope_rate) < 1e-15,
           f"predictions {first} then {loop.sent[28]}")


# -----------------------------------------------------------------------------
# Integer-offset metric with the zero-bin charge
# -----------------------------------------------------------------------------
def ratio_metric(log_l, s):
    k = np.arange(nm.TRAIN_LOW, nm.TRAIN_HIGH + 1)
    return float(np.sum(log_l[(k + s + 512) % nm.N] - log_l[(k + s) % nm.N]))


def training_log_energy(rng, shift, noise=17.0):
    log_l = noise + 0.3 * rng.standard_normal(nm.N)
    k = np.arange(nm.TRAIN_LOW, nm.TRAIN_HIGH + 1)
    log_l[(k + shift) % nm.N] = noise + 10.0
    log_l[(k + 512 + shift) % nm.N] = noise + 14.0
    return log_l


def test_ifo_charge():
    rng = np.random.default_rng(12)
    log_l = rng.uniform(0, 30, nm.N)
    spectra = np.zeros((nm.NUM_ANT, nm.N), dtype=complex)
    spectra[0] = np.sqrt(2.0 ** log_l)
    _, q = bt.ifo_search(spectra, 0x1, 512, charge=0)
    worst = max(abs(q[s] - 8 * ratio_metric(log_l, s)) for s in range(-512, 512))
    result("charge 0 gives the ratio metric", worst < 1e-6, f"largest difference {worst:.1e}")

    shifts = bt.ifo_shifts(512)
    _, z = bt.ifo_terms(log_l, shifts)
    raised = log_l.copy()
    raised[0] += 1000.0
    _, z_raised = bt.ifo_terms(raised, shifts)
    stand_in = min(log_l[1], log_l[nm.N - 1])
    direct = [sum(log_l[(f + s) % nm.N] if (f + s) % nm.N else stand_in for f in bt.INNER_FREQS)
              for s in (-300, -5, 0, 71, 72)]
    result("zero-bin sum takes the DC bin from its smaller neighbour", np.array_equal(z, z_raised)
           and np.allclose(direct, [z[shifts == s][0] for s in (-300, -5, 0, 71, 72)]))

    # Equal noise everywhere: no shift near DC may gain from the DC rule
    _, z = bt.ifo_terms(np.full(nm.N, 17.0), shifts)
    result("every shift has 142 zero-bin terms", np.allclose(z, 142 * 17.0))

    # Neighbour one bin up wins the ratio metric by one unit through a noisy edge bin
    true_shift = 200
    log_l = training_log_energy(rng, true_shift)
    margin = ratio_metric(log_l, true_shift) - ratio_metric(log_l, true_shift + 1)
    log_l[(true_shift + 953) % nm.N] += margin + 1.0
    spectra[0] = np.sqrt(2.0 ** log_l)
    plain, _ = bt.ifo_search(spectra, 0x1, 512, charge=0)
    charged, _ = bt.ifo_search(spectra, 0x1, 512, charge=4)
    result("charge resolves the neighbouring shift", plain == true_shift + 1 and
           charged == true_shift, f"charge 0 gives {plain}, charge 4 gives {charged}")

    flat = np.zeros((nm.NUM_ANT, nm.N), dtype=complex)
    flat[0] = 1.0
    ties = [bt.ifo_search(flat, 0x1, 16, charge=w)[0] for w in (0, 4)]
    lam = np.zeros(5)
    tie_rule = bt.ifo_decide(lam, lam, np.array([-2, -1, 1, 2, 3]), 4)[0]
    result("ties go to the smaller shift, then the negative one", ties == [0, 0] and
           tie_rule == -1, f"{ties}, {tie_rule}")


# -----------------------------------------------------------------------------
# Contrast test and antenna exclusion
# -----------------------------------------------------------------------------
def tone_samples(rng, t0, level=600.0, freq=123.37):
    n = np.arange(t0 + 2000)
    tone = level * np.exp(2j * np.pi * freq * n / nm.N)
    noise = rng.standard_normal((nm.NUM_ANT, n.size)) + 1j * rng.standard_normal((nm.NUM_ANT,
                                                                                    n.size))
    y = tone[None, :] * np.exp(1j * rng.uniform(0, 6.3, (nm.NUM_ANT, 1))) + 5 * noise
    return np.round(y.real).astype(np.int64), np.round(y.imag).astype(np.int64)


def test_contrast():
    rng = np.random.default_rng(21)
    t0 = 4000
    re, im = tone_samples(rng, t0)
    y = (re + 1j * im).astype(complex)
    tone = rf.fine_search(y, 0xF, t0)
    off = rf.fine_search(y, 0xF, t0, contrast=0)
    result("float contrast rejects a tone", tone["metric_pass"] and not tone["pass"] and
           off["pass"], f"M {tone['metric']:.3f}, contrast {tone['contrast_pass']}, "
           f"CONTRAST 0 passes {off['pass']}")
    base = t0 - 2200
    clip = np.zeros(re[:, base:].shape, dtype=bool)
    exact = bt.fine_search(re[:, base:] * 16, im[:, base:] * 16, clip, base, t0)
    result("bit-true contrast rejects a tone", exact["metric_pass"] and not exact["pass"],
           f"metric {exact['metric_peak']:#x}, contrast {exact['contrast_pass']}")

    re, im, truth = received(base_case(snr_db=10, channel={"type": "multipath4"}), seed=4)
    y = (re + 1j * im).astype(complex)
    sync = rf.fine_search(y, 0xF, truth[0]["t0"])
    result("float contrast keeps a burst at 10 dB", sync["pass"] and sync["contrast_pass"],
           f"M {sync['metric']:.3f}")


def test_exclusion():
    strong = [[2.5, 0], [0.7, 0.3], [-0.2, 0.7], [0.5, -0.6]]
    re, im, truth = received(base_case(channel={"type": "flat", "gains": strong}), seed=6)
    t0 = truth[0]["t0"]
    clip = (re == -2048) | (re == 2047) | (im == -2048) | (im == 2047)
    in_burst = int(np.sum(clip[0, t0 - 1022:t0 + 1]))
    before = int(np.sum(clip[0, :t0 - 1300]))
    y = (re + 1j * im).astype(complex)
    energy = np.abs(y) ** 2
    mask = rf.search_mask(energy, 0xF, t0, 32)
    sync = rf.fine_search(y, mask, t0, clip=clip)
    result("float excludes an antenna clipping only in the burst",
           mask == 0xF and sync["burst_mask"] == 0xE and sync["pass"] and before == 0,
           f"{in_burst} clips in the training symbol, {before} before, search mask {mask:x}, "
           f"burst mask {sync['burst_mask']:x}")

    # An antenna that clips more than 12 dB above the others sets no dead reference,
    # so the burst is kept on the others
    strong[0] = [4.0, 0]
    re, im, truth = received(base_case(channel={"type": "flat", "gains": strong}), seed=6)
    clip = (re == -2048) | (re == 2047) | (im == -2048) | (im == 2047)
    y = (re + 1j * im).astype(complex)
    mask = rf.search_mask(np.abs(y) ** 2, 0xF, t0, 32)
    sync = rf.fine_search(y, mask, t0, clip=clip)
    result("float dead reference leaves the saturated antenna out",
           mask == 0xF and sync["sat_mask"] == 0x1 and sync["dead_mask"] == 0 and
           sync["burst_mask"] == 0xE and sync["pass"],
           f"sat {sync['sat_mask']:x}, dead {sync['dead_mask']:x}, burst mask "
           f"{sync['burst_mask']:x}")

    # Stronger still, so that the old dead rule would drop the healthy antennas
    strong[0] = [6.0, 0]
    re, im, truth = received(base_case(channel={"type": "flat", "gains": strong}), seed=6)
    y = (re + 1j * im).astype(complex)
    mask = rf.search_mask(np.abs(y) ** 2, 0xF, t0, 32)
    result("full-scale antenna leaves the search mask", mask == 0xE, f"search mask {mask:x}")
    base = t0 - 2200
    cond = [bt.condition(re[a, base:], im[a, base:], (0, 0)) for a in range(nm.NUM_ANT)]
    cond = [np.array([c[k] for c in cond]) for k in range(3)]
    exact = bt.fine_search(*cond, base, t0)
    ratio = exact["energy"][0] / max(exact["energy"][1:])
    result("bit-true dead reference leaves the saturated antenna out",
           exact["sat_mask"] == 0x1 and exact["dead_mask"] == 0 and exact["burst_mask"] == 0xE
           and exact["pass"] and ratio > 16, f"sat {exact['sat_mask']:x}, dead "
           f"{exact['dead_mask']:x}, burst mask {exact['burst_mask']:x}, energy ratio "
           f"{ratio:.1f}")

    # Every antenna clips until a gain step 95 samples into the training symbol
    re, im, truth = received(base_case(), seed=7)
    t0 = truth[0]["t0"]
    step = t0 - 1022 + 95
    hot = np.arange(re.shape[1]) < step
    lift = 10.0 ** (14 / 20.0)
    re = np.where(hot, np.clip(np.round(re * lift), -2048, 2047), re).astype(np.int64)
    im = np.where(hot, np.clip(np.round(im * lift), -2048, 2047), im).astype(np.int64)
    clip = (re == -2048) | (re == 2047) | (im == -2048) | (im == 2047)
    early = [int(np.sum(clip[a, t0 - 1022:step])) for a in range(nm.NUM_ANT)]
    late = int(np.sum(clip[:, step:t0 + 1]))
    y = np.where(hot, (re + 1j * im) / lift, re + 1j * im)
    whole = rf.fine_search(y, 0xF, t0, clip=clip)
    final = rf.fine_search(y, 0xF, t0, clip=clip, final_from=step)
    result("float counts no clip before the gain step in the rate test",
           max(early) > 16 and max(early) <= bt.EARLY_CLIP_LIMIT and late == 0 and
           whole["burst_mask"] == 0 and final["burst_mask"] == 0xF and final["pass"],
           f"{early} clips before the step, {late} after, burst mask {whole['burst_mask']:x} "
           f"over the whole span, {final['burst_mask']:x} from the step")
    base = t0 - 2200
    index = np.arange(base, re.shape[1])
    cond = [bt.condition(re[a, base:], im[a, base:], (0, 0), step_valid=True,
                         step_index=step, step_db=-14, index=index) for a in range(nm.NUM_ANT)]
    cond_re = np.array([c[0] for c in cond])
    cond_im = np.array([c[1] for c in cond])
    cond_clip = np.array([c[2] for c in cond])
    outcomes = {}
    for name, step_valid, step_index in (("inside", True, step), ("before", True, t0 - 1500),
                                         ("after", True, t0 + 10), ("none", False, 0)):
        outcomes[name] = bt.fine_search(cond_re, cond_im, cond_clip, base, t0,
                                        step_valid=step_valid, step_index=step_index)
    winner = outcomes["inside"]["timing_index"]
    expected = [int(np.sum(cond_clip[a, winner + 1 - base:winner + 1024 - base]
                           & (index[winner + 1 - base:winner + 1024 - base] >= step)))
                for a in range(nm.NUM_ANT)]
    early = [int(np.sum(cond_clip[a, winner - bt.BACKOFF_RESET - base:step - base]))
             for a in range(nm.NUM_ANT)]
    result("bit-true clip count starts at the gain step",
           outcomes["inside"]["clip_count"] == expected and
           outcomes["inside"]["early_clip_count"] == early and
           max(early) <= bt.EARLY_CLIP_LIMIT and outcomes["inside"]["sat_mask"] == 0 and
           outcomes["inside"]["pass"] and outcomes["before"]["sat_mask"] == 0xF and
           outcomes["before"]["early_clip_count"] == [0] * 4 and
           outcomes["none"]["sat_mask"] == 0xF and outcomes["after"]["clip_count"] == [0] * 4
           and outcomes["after"]["sat_mask"] == 0,
           f"counts {outcomes['inside']['clip_count']} against {expected}, sat masks "
           f"{[outcomes[k]['sat_mask'] for k in ('inside', 'before', 'after', 'none')]}")

    # Gain log of a burst: a step before T0 - 1343 is dropped, modulo 2^32
    t0 = 5000
    kept = {offset: bt.burst_gain_log(True, (t0 + offset) % 2 ** 32, t0)[0]
            for offset in (-1343, -1344, 40, -2 ** 31 - 7, 2 ** 31 - 1344, 2 ** 31 - 1343)}
    wrapped = bt.burst_gain_log(True, 2 ** 32 - 100, 1000)[0]
    result("gain log keeps steps from T0 - 1343 on",
           kept == {-1343: True, -1344: False, 40: True, -2 ** 31 - 7: False,
                    2 ** 31 - 1344: True, 2 ** 31 - 1343: False} and wrapped and
           not bt.burst_gain_log(False, t0, t0)[0], f"{kept}, across the wrap {wrapped}")
    index = np.array([2 ** 32 - 2, 2 ** 32 - 1, 0, 1])
    re, _, _ = bt.condition([100] * 4, [0] * 4, (0, 0), step_valid=True, step_index=0,
                            step_db=-6, index=index)
    result("conditioning scales samples before the step modulo 2^32",
           list(re) == [802, 802, 1600, 1600], f"{list(re)}")

    # Saturation as a rate over the span samples at the final gain
    re, im, truth = received(base_case(), seed=7)
    t0 = truth[0]["t0"]
    base = t0 - 2200
    clip = np.zeros(re.shape, dtype=bool)
    clip[1, ::5] = True
    cond = [bt.condition(re[a, base:], im[a, base:], (0, 0)) for a in range(nm.NUM_ANT)]
    cond_re = np.array([c[0] for c in cond])
    cond_im = np.array([c[1] for c in cond])
    outcomes = {}
    for name, step in (("late", t0 - 29), ("small", t0 - 299), ("none", None),
                       ("after", t0 + 20)):
        outcomes[name] = bt.fine_search(cond_re, cond_im, clip[:, base:], base, t0,
                                        step_valid=step is not None,
                                        step_index=0 if step is None else step)
    winner = outcomes["none"]["timing_index"]
    late_span = winner + 1024 - (t0 - 29)
    counted = int(np.sum(clip[1, winner - bt.BACKOFF_RESET:winner + 1024]))
    result("saturation is a clip rate at the final gain",
           outcomes["late"]["sat_mask"] == 0x2 and outcomes["late"]["rate_span"] == 128 and
           outcomes["small"]["sat_mask"] == 0x2 and outcomes["none"]["sat_mask"] == 0x2 and
           outcomes["after"]["clip_count"] == [0] * 4 and
           outcomes["after"]["sat_mask"] == 0x2 and
           outcomes["after"]["early_clip_count"][1] == counted and counted > 205
           and 0 < late_span < 128,
           f"sat masks {[outcomes[k]['sat_mask'] for k in outcomes]}, spans "
           f"{[outcomes[k]['rate_span'] for k in outcomes]}, counts "
           f"{[outcomes[k]['clip_count'][1] for k in outcomes]}")
    sparse = np.zeros(re.shape, dtype=bool)
    sparse[1, t0 - 299:t0 + 1:80] = True
    light = bt.fine_search(cond_re, cond_im, sparse[:, base:], base, t0, step_valid=True,
                           step_index=t0 - 299)
    result("a light clip rate after a late step is kept",
           light["sat_mask"] == 0 and light["clip_count"][1] == 4,
           f"count {light['clip_count'][1]} over {light['rate_span']}, sat {light['sat_mask']:x}")

    result("block power law", bt.block_power(63) == 0 and bt.block_power(64) == 0 and
           bt.block_power(64 * 2 ** 22) == 176 and bt.block_power(2 ** 30 - 1) == 191 and
           bt.block_power(140 * 2 ** 28 // 128) == 177,
           f"{[bt.block_power(v) for v in (64, 64 * 2 ** 22, 2 ** 30 - 1)]}")


def clip_test_burst():
    """A clean burst, its conditioned samples from T0 - 2200 and the fine
    engine's timing on them, for the clip-count tests."""
    re, im, truth = received(base_case(), seed=7)
    t0 = truth[0]["t0"]
    base = t0 - 2200
    cond = [bt.condition(re[a, base:], im[a, base:], (0, 0)) for a in range(nm.NUM_ANT)]
    cond_re = np.array([c[0] for c in cond])
    cond_im = np.array([c[1] for c in cond])
    y = (re + 1j * im).astype(complex)
    d = bt.fine_search(cond_re, cond_im, np.zeros(cond_re.shape, dtype=bool), base,
                       t0)["timing_index"]
    return re, im, t0, base, cond_re, cond_im, y, d


def clip_flags(shape, ants, samples):
    clip = np.zeros(shape, dtype=bool)
    for a in ants:
        clip[a, list(samples)] = True
    return clip


def test_early_clips():
    limit = bt.EARLY_CLIP_LIMIT
    re, im, t0, base, cond_re, cond_im, y, d = clip_test_burst()
    step = d + 501

    def flags(ants, samples):
        return clip_flags(re.shape, ants, samples)

    def both(clip, step_index, step_valid=True, sat_limit=16):
        exact = bt.fine_search(cond_re, cond_im, clip[:, base:], base, t0,
                               sat_limit=sat_limit, step_valid=step_valid,
                               step_index=step_index)
        loose = rf.fine_search(y, 0xF, t0, sat_limit=sat_limit, clip=clip,
                               final_from=step_index if step_valid else None)
        return exact, loose

    # Name, clipped samples of antenna 1, step index or None, early count, saturated.
    # SAT_LIMIT 1023 keeps the rate test out of the way.
    before = range(step - limit - 1, step)
    cases = [("at the limit", range(step - limit, step), step, limit, False),
             ("one over the limit", before, step, limit + 1, True),
             ("one over, odd step", range(step - limit, step + 1), step + 1, limit + 1, True),
             ("last one at the step's first sample", range(step - limit, step + 1), step,
              limit, False),
             ("last one at the odd step's first sample", range(step - limit + 1, step + 2),
              step + 1, limit, False),
             ("first one at the winner itself", range(d, d + limit + 1), step, limit + 1,
              True),
             ("first one at d^ - BACKOFF", range(d - 8, d + limit - 8), step, limit, False),
             ("one over from d^ - BACKOFF", range(d - 8, d + limit - 7), step, limit + 1,
              True),
             ("first one before d^ - BACKOFF", range(d - 9, d + limit - 8), step, limit,
              False),
             ("from the first span sample", range(d + 1, d + limit + 2), step, limit + 1,
              True),
             ("prefix clipped throughout", range(d - 255, d + 1), step, 9, False),
             ("step after the span", range(d + 1023 - limit, d + 1024), d + 1030, limit + 1,
              True),
             ("step at the first span sample", range(d + 1, d + limit + 2), d + 1, 0, False),
             ("step before the span", range(d + 1, d + limit + 2), d - 50, 0, False),
             ("no step", range(d + 1, d + limit + 2), None, 0, False)]
    for name, samples, step_index, count, sat in cases:
        clip = flags([1], samples)
        exact, loose = both(clip, step_index or 0, step_index is not None, sat_limit=1023)
        mask = 0xD if sat else 0xF
        result(f"early clips, {name}",
               exact["timing_index"] == d and exact["early_clip_count"][1] == count and
               exact["sat_mask"] == (0x2 if sat else 0) and exact["burst_mask"] == mask and
               exact["pass"] and loose["burst_mask"] == mask and loose["pass"],
               f"early count {exact['early_clip_count'][1]} against {count}, limit {limit}, "
               f"burst mask {exact['burst_mask']:x}, float {loose['burst_mask']:x}, "
               f"expected {mask:x}")

    # The rate test still counts the samples at the final gain alone
    late = flags([2], range(d + 900, d + 1024))
    exact, loose = both(late, d + 900)
    result("early clips leave the rate test to the final gain",
           exact["clip_count"][2] == 124 and exact["early_clip_count"][2] == 0 and
           exact["sat_mask"] == 0x4 and loose["sat_mask"] == 0x4,
           f"count {exact['clip_count'][2]}, early {exact['early_clip_count'][2]}, sat "
           f"{exact['sat_mask']:x}, float {loose['sat_mask']:x}")

    # Every antenna over the limit: no burst mask, a false alarm
    exact, loose = both(flags(range(nm.NUM_ANT), before), step)
    result("early clips over the limit on every antenna fail the search",
           exact["sat_mask"] == 0xF and exact["burst_mask"] == 0 and not exact["pass"] and
           exact["metric_pass"] and exact["contrast_pass"] and loose["burst_mask"] == 0 and
           not loose["pass"],
           f"sat {exact['sat_mask']:x}, burst mask {exact['burst_mask']:x}, float "
           f"{loose['burst_mask']:x}")

    # Whole float acquisition, the gain step read from the gain words: the job finds
    # no burst, and with the last clip moved to the step's first sample it is whole
    gain = np.full(re.shape[1], 64)
    gain[step:] = 58
    cfg = registers()
    hot = rf.acquire(y, flags(range(nm.NUM_ANT), before), 3000, 2048, cfg, gain=gain)
    cool = rf.acquire(y, flags(range(nm.NUM_ANT), range(step - limit, step + 1)), 3000, 2048,
                      cfg, gain=gain)
    result("float acquisition drops a burst clipped early on every antenna",
           hot is None and cool is not None and cool["burst_mask"] == 0xF,
           f"over the limit {hot is not None}, at the limit "
           f"{None if cool is None else hex(cool['burst_mask'])}")


def test_overdrive_rule():
    # H from TARGET, (3 (176 - TARGET) + 4) / 8 rounded down
    margins = {target: bt.overdrive_margin(target) for target in (0, 92, 93, 144, 147, 176,
                                                                   177, 178, 200, 255)}
    result("overdrive margin H", margins == {0: 66, 92: 32, 93: 31, 144: 12, 147: 11,
                                             176: 0, 177: 0, 178: -1, 200: -9, 255: -30},
           f"{margins}")

    # Boundary of a log: (log, TARGET, expected)
    attack = [(1000, -32), (1100, 4)]
    mild = [(1000, -6), (1100, -4)]
    cases = [("attack then a small step up", attack, 144, (True, 1000)),
             ("mild steps", mild, 144, (False, 0)),
             ("mild steps at TARGET 176", mild, 176, (True, 1100)),
             ("mild steps at TARGET 200", mild, 200, (True, 1100)),
             ("D exactly -H", [(1000, -12), (1100, 0)], 144, (False, 0)),
             ("D one below -H", [(1000, -13)], 144, (True, 1000)),
             ("step up 8 at TARGET 200", [(1000, 8)], 200, (True, 1000)),
             ("step up 9 at TARGET 200", [(1000, 9)], 200, (False, 0)),
             ("step up 5 at TARGET 176", [(1000, 5)], 176, (False, 0)),
             ("full attack at TARGET 92", [(1000, -32)], 92, (False, 0)),
             ("two attacks at TARGET 92", [(1000, -32), (1100, -32)], 92, (False, 0)),
             ("full attack at TARGET 60", [(1000, -32)], 60, (False, 0)),
             ("full attack at TARGET 93", [(1000, -32)], 93, (True, 1000)),
             ("newest of two", [(1000, -32), (1100, -32), (1200, 20)], 147, (True, 1100)),
             ("older one when the newer is at -H", [(1000, -32), (1100, -32), (1200, 20)],
              144, (True, 1000)),
             ("mild period before the overdriven one", [(1000, 30), (1100, -32)], 144,
              (True, 1100)),
             ("sums saturated once", [(1000, -32), (1100, -32), (1200, 31), (1300, 31)], 144,
              (False, 0)),
             ("across the wrap", [(2 ** 32 - 10, -32), (5, 3)], 144, (True, 2 ** 32 - 10)),
             ("empty log", [], 255, (False, 0))]
    for name, log, target, expected in cases:
        seen = bt.overdrive_boundary(log, target)
        result(f"overdrive boundary, {name}", seen == expected, f"{seen} against {expected}")

    # Float boundary from the gain words: attack -32 then +3 before T0
    cfg = registers()
    t0 = 6000
    gain = np.full(9000, 64)
    gain[5000:] = 32
    gain[5300:] = 35
    late = gain.copy()
    late[t0 + 200:] = 20
    old = np.full(9000, 64)
    old[t0 - 1400:] = 40
    old[t0 - 500:] = 38
    swing = np.full(9000, 100)
    swing[5000:] = 60
    swing[5300:] = 70
    ramp = np.full(9000, 100)
    for index, word in ((4800, 68), (5000, 36), (5200, 67), (5400, 98)):
        ramp[index:] = word

    def target(value):
        return dict(cfg, AGC_CFG=dict(cfg["AGC_CFG"], TARGET=value))

    cases = [("attack at the reset TARGET", gain, cfg, 5000),
             ("attack at TARGET 92", gain, target(92), None),
             ("step after the freeze left out", late, cfg, 5000),
             ("step before T0 - 1343 left out", old, cfg, None),
             ("small step at TARGET 176", old, target(176), t0 - 500),
             ("no step", np.full(9000, 64), cfg, None),
             ("steps saturated one by one, TARGET 110", swing, target(110), None),
             ("steps saturated one by one, TARGET 120", swing, target(120), 5000),
             ("sums saturated once", ramp, cfg, None)]
    for name, words, settings, expected in cases:
        seen = rf.overdrive_start(words, t0, settings)
        result(f"float overdrive boundary, {name}", seen == expected,
               f"{seen} against {expected}")


def test_overdrive_clips():
    limit = bt.OVERDRIVE_CLIP_LIMIT
    re, im, t0, base, cond_re, cond_im, y, d = clip_test_burst()
    boundary = d + 301
    step = d + 501

    def flags(ants, samples):
        return clip_flags(re.shape, ants, samples)

    # Name, clipped samples of antenna 1, boundary or None, overdrive count, early
    # count, saturated. The final gain starts at step unless the boundary lies after
    # the span, and SAT_LIMIT 1023 keeps the rate test out of the way.
    cases = [("8 before the boundary", range(boundary - 8, boundary), boundary, 8, 8, False),
             ("9 before the boundary", range(boundary - 9, boundary), boundary, 9, 9, True),
             ("9 with the last at the boundary", range(boundary - 8, boundary + 1), boundary,
              8, 9, False),
             ("9 from the first span sample", range(d + 1, d + 10), boundary, 9, 9, True),
             ("9 at and before the winner", range(d - 8, d + 1), boundary, 9, 9, True),
             ("8 at and before the winner", range(d - 7, d + 1), boundary, 8, 8, False),
             ("9 from one before d^ - BACKOFF", range(d - 9, d), boundary, 8, 8, False),
             ("48 between the boundary and the final gain", range(boundary, boundary + 48),
              boundary, 0, 48, False),
             ("9 with no boundary", range(boundary - 9, boundary), None, 0, 9, False),
             ("9 late in the span, boundary after it", range(d + 1015, d + 1024), d + 1100,
              9, 9, True),
             ("9 before a boundary at the final step", range(step - 9, step), step, 9, 9,
              True)]
    for name, samples, edge, count, early, sat in cases:
        clip = flags([1], samples)
        final = d + 1100 if edge == d + 1100 else step
        exact = bt.fine_search(cond_re, cond_im, clip[:, base:], base, t0, sat_limit=1023,
                               step_valid=True, step_index=final,
                               overdrive_valid=edge is not None,
                               overdrive_index=0 if edge is None else edge)
        loose = rf.fine_search(y, 0xF, t0, sat_limit=1023, clip=clip, final_from=final,
                               overdrive_from=edge)
        mask = 0xD if sat else 0xF
        result(f"overdrive clips, {name}",
               exact["timing_index"] == d and exact["overdrive_clip_count"][1] == count and
               exact["early_clip_count"][1] == early and
               exact["sat_mask"] == (0x2 if sat else 0) and exact["burst_mask"] == mask and
               exact["pass"] and loose["timing_index"] == d and
               loose["overdrive_clip_count"][1] == count and loose["burst_mask"] == mask and
               loose["pass"],
               f"overdrive count {exact['overdrive_clip_count'][1]}, float "
               f"{loose['overdrive_clip_count'][1]}, against {count}, early "
               f"{exact['early_clip_count'][1]}, burst mask {exact['burst_mask']:x}, float "
               f"{loose['burst_mask']:x}, expected {mask:x}")

    # The samples before the span follow RX_TUNE.BACKOFF
    clip = flags([1], range(d - 12, d - 3))
    counts = {}
    for backoff in (8, 12):
        exact = bt.fine_search(cond_re, cond_im, clip[:, base:], base, t0, sat_limit=1023,
                               step_valid=True, step_index=step, overdrive_valid=True,
                               overdrive_index=boundary, backoff=backoff)
        loose = rf.fine_search(y, 0xF, t0, sat_limit=1023, clip=clip, final_from=step,
                               overdrive_from=boundary, backoff=backoff)
        counts[backoff] = (exact["overdrive_clip_count"][1], exact["sat_mask"],
                           loose["overdrive_clip_count"][1], loose["sat_mask"])
    result("overdrive clips from d^ - BACKOFF",
           counts == {8: (5, 0, 5, 0), 12: (9, 0x2, 9, 0x2)},
           f"count, sat mask and float count and sat mask by BACKOFF {counts}")

    # Samples of a mild period before the overdriven one count
    clip = flags([2], range(d + 50, d + 59))
    exact = bt.fine_search(cond_re, cond_im, clip[:, base:], base, t0, sat_limit=1023,
                           step_valid=True, step_index=step, overdrive_valid=True,
                           overdrive_index=boundary)
    result("overdrive clips of a milder earlier period count",
           exact["overdrive_clip_count"] == [0, 0, 9, 0] and exact["sat_mask"] == 0x4,
           f"counts {exact['overdrive_clip_count']}, sat {exact['sat_mask']:x}")

    # Span across 2^32, boundary 101 samples after the wrap
    shift = 2 ** 32 - (d + 200)
    wrapped = boundary + shift - 2 ** 32
    for name, samples, edge, count in (("straddling 2^32", range(d + 195, d + 204), wrapped, 9),
                                       ("at the wrapped boundary", range(boundary - 8,
                                                                         boundary + 1),
                                        wrapped, 8),
                                       ("boundary given unwrapped", range(d + 195, d + 204),
                                        boundary + shift, 9)):
        clip = flags([3], samples)
        exact = bt.fine_search(cond_re, cond_im, clip[:, base:], base + shift, t0 + shift,
                               sat_limit=1023, step_valid=True,
                               step_index=(step + shift) % 2 ** 32, overdrive_valid=True,
                               overdrive_index=edge)
        sat = 0x8 if count > limit else 0
        result(f"overdrive clips modulo 2^32, {name}",
               exact["timing_index"] == d + shift and
               exact["overdrive_clip_count"] == [0, 0, 0, count] and exact["sat_mask"] == sat,
               f"boundary {edge}, counts {exact['overdrive_clip_count']}, sat "
               f"{exact['sat_mask']:x}")

    # Whole float acquisition: an attack of -24 dB 200 samples before the final gain
    gain = np.full(re.shape[1], 64)
    gain[boundary:] = 40
    gain[step:] = 43
    cfg = registers()
    every = range(nm.NUM_ANT)
    hot = rf.acquire(y, flags(every, range(boundary - 9, boundary)), 3000, 2048, cfg,
                     gain=gain)
    cool = rf.acquire(y, flags(every, range(boundary - 8, boundary)), 3000, 2048, cfg,
                      gain=gain)
    calm = rf.acquire(y, flags(every, range(boundary - 9, boundary)), 3000, 2048,
                      dict(cfg, AGC_CFG=dict(cfg["AGC_CFG"], TARGET=92)), gain=gain)
    result("float acquisition drops a burst overdriven on every antenna",
           hot is None and cool is not None and cool["burst_mask"] == 0xF and
           cool["overdrive_clip_count"] == [8] * 4 and calm is not None and
           calm["burst_mask"] == 0xF,
           f"9 clips {hot is not None}, 8 clips "
           f"{None if cool is None else hex(cool['burst_mask'])}, 9 clips at TARGET 92 "
           f"{None if calm is None else hex(calm['burst_mask'])}")


def test_saturation_rule():
    re, im, t0, base, cond_re, cond_im, y, d = clip_test_burst()
    rate = range(d + 1, d + 1024, 10)

    def flags(ants, samples):
        return clip_flags(re.shape, ants, samples)

    def both(clip, mask=0xF, ant_mask=0xF, rule=None, exact_y=None, loose_y=None):
        exact_re, exact_im = (cond_re, cond_im) if exact_y is None else exact_y
        exact = bt.fine_search(exact_re, exact_im, clip[:, base:], base, t0, mask=mask,
                               ant_mask=ant_mask, rule=rule)
        loose = rf.fine_search(y if loose_y is None else loose_y, mask, t0, clip=clip,
                               ant_mask=ant_mask, rule=rule)
        return exact, loose

    # One antenna left: name, clipped antennas, search mask, ANT_MASK, burst mask and
    # pass with the rule, burst mask with the three tests alone
    none = np.zeros(re.shape, dtype=bool)
    cases = [("after three saturated", flags([0, 1, 2], rate), 0xF, 0xF, 0, 0x8),
             ("two after two saturated", flags([0, 1], rate), 0xF, 0xF, 0xC, 0xC),
             ("after three left the search mask", none, 0x8, 0xF, 0, 0x8),
             ("with one antenna in ANT_MASK", none, 0x8, 0x8, 0x8, 0x8)]
    for name, clip, mask, ant_mask, expected, before in cases:
        exact, loose = both(clip, mask, ant_mask)
        previous, _ = both(clip, mask, ant_mask, bt.PREVIOUS_RULE)
        result(f"single antenna, {name}",
               exact["burst_mask"] == expected and exact["pass"] == (expected != 0) and
               exact["single_reject"] == (expected == 0) and
               loose["burst_mask"] == expected and loose["pass"] == (expected != 0) and
               previous["burst_mask"] == before and previous["pass"],
               f"burst mask {exact['burst_mask']:x}, float {loose['burst_mask']:x}, "
               f"expected {expected:x}, with the three tests alone {previous['burst_mask']:x}")

    # One antenna left after dead ones alone is received
    weak_re = cond_re.copy()
    weak_im = cond_im.copy()
    weak_re[:3] //= 8
    weak_im[:3] //= 8
    weak_y = y.copy()
    weak_y[:3] /= 8
    exact, loose = both(none, exact_y=(weak_re, weak_im), loose_y=weak_y)
    result("single antenna after dead ones is received",
           exact["dead_mask"] == 0x7 and exact["burst_mask"] == 0x8 and exact["pass"] and
           loose["burst_mask"] == 0x8 and loose["pass"],
           f"dead {exact['dead_mask']:x}, burst mask {exact['burst_mask']:x}, float "
           f"{loose['burst_mask']:x}")

    # Antennas 2 and 3 on their own delays at half the amplitude, so that the
    # saturated antennas 0 and 1 set d^ where the others hold no correlation peak
    moved_re = cond_re.copy()
    moved_im = cond_im.copy()
    moved_y = y.copy()
    for a, delay in ((2, 40), (3, 60)):
        moved_re[a] = np.roll(cond_re[a], delay) // 2
        moved_im[a] = np.roll(cond_im[a], delay) // 2
        moved_y[a] = np.roll(y[a], delay) / 2
    aligned_re = cond_re.copy()
    aligned_im = cond_im.copy()
    aligned_y = y.copy()
    aligned_re[2:] //= 2
    aligned_im[2:] //= 2
    aligned_y[2:] /= 2
    outcomes = {}
    for name, clip, samples, loose_y in (
            ("moved", flags([0, 1], rate), (moved_re, moved_im), moved_y),
            ("aligned", flags([0, 1], rate), (aligned_re, aligned_im), aligned_y)):
        exact, loose = both(clip, exact_y=samples, loose_y=loose_y)
        previous, _ = both(clip, exact_y=samples, loose_y=loose_y, rule=bt.PREVIOUS_RULE)
        outcomes[name] = (exact, loose, previous)
    moved, moved_float, moved_previous = outcomes["moved"]
    aligned, aligned_float, _ = outcomes["aligned"]

    # A multipath burst without clips whose metric lies under 3/4
    spread_re, spread_im, truth = received(base_case(channel={"type": "multipath4"}), seed=7)
    spread_t0 = truth[0]["t0"]
    spread_base = spread_t0 - 2200
    cond = [bt.condition(spread_re[a, spread_base:], spread_im[a, spread_base:], (0, 0))
            for a in range(nm.NUM_ANT)]
    cond = [np.array([c[k] for c in cond]) for k in range(3)]
    calm = bt.fine_search(*cond, spread_base, spread_t0)
    calm_float = rf.fine_search((spread_re + 1j * spread_im).astype(complex), 0xF, spread_t0,
                                clip=np.zeros(spread_re.shape, dtype=bool))
    outcomes["multipath, none saturated"] = (calm, calm_float, None)
    ratio = {name: round(exact["kept_num"] / max(exact["kept_den"], 1), 3)
             for name, (exact, _, _) in outcomes.items()}
    result("burst-mask metric under 3/4 rejects a burst with saturated antennas",
           moved["sat_mask"] == 0x3 and moved["kept_reject"] and moved["burst_mask"] == 0 and
           not moved["pass"] and moved_float["kept_reject"] and not moved_float["pass"] and
           moved_previous["burst_mask"] == 0xC and moved_previous["pass"] and
           ratio["moved"] < 0.75,
           f"metric over the burst mask {ratio['moved']}, float "
           f"{moved_float['kept_metric']:.3f}, burst mask {moved['burst_mask']:x}, with the "
           f"three tests alone {moved_previous['burst_mask']:x}")
    result("burst-mask metric at 3/4 or more keeps the burst",
           aligned["sat_mask"] == 0x3 and not aligned["kept_reject"] and
           aligned["burst_mask"] == 0xC and aligned["pass"] and aligned_float["pass"] and
           ratio["aligned"] >= 0.75,
           f"metric over the burst mask {ratio['aligned']}, burst mask "
           f"{aligned['burst_mask']:x}, float {aligned_float['burst_mask']:x}")
    result("burst-mask metric is not asked without a saturated antenna",
           calm["sat_mask"] == 0 and not calm["kept_reject"] and calm["burst_mask"] == 0xF and
           calm["pass"] and calm_float["pass"] and ratio["multipath, none saturated"] < 0.75,
           f"metric over the burst mask {ratio['multipath, none saturated']}, burst mask "
           f"{calm['burst_mask']:x}, float {calm_float['burst_mask']:x}")

    # The bit-true comparison is exact, and a metric equal to the limit passes
    limit = bt.SATURATION_RULE["kept_limit"]
    exact_ratio = Fraction(aligned["kept_num"], aligned["kept_den"])
    verdicts = []
    for bound in (exact_ratio, exact_ratio + Fraction(1, aligned["kept_den"])):
        tie = dict(bt.SATURATION_RULE, kept_limit=bound)
        exact, _ = both(flags([0, 1], rate), exact_y=(aligned_re, aligned_im),
                        loose_y=aligned_y, rule=tie)
        verdicts.append(exact["kept_reject"])
    result("burst-mask metric limit is 3/4, ties pass",
           limit == Fraction(3, 4) and verdicts == [False, True],
           f"limit {limit}, rejected at the metric itself and just above it {verdicts}")

    # No clip and no saturated antenna: the rule decides as the three tests alone
    changed = []
    for name, samples, loose_y in (("clean", (cond_re, cond_im), y),
                                   ("dead antennas", (weak_re, weak_im), weak_y),
                                   ("moved antennas", (moved_re, moved_im), moved_y)):
        exact, loose = both(none, exact_y=samples, loose_y=loose_y)
        old_exact, old_loose = both(none, exact_y=samples, loose_y=loose_y,
                                    rule=bt.PREVIOUS_RULE)
        keys = ("timing_index", "burst_mask", "dead_mask", "sat_mask", "pass", "eps_frac",
                "fft_exp", "metric_peak")
        if any(exact[k] != old_exact[k] for k in keys) or \
                any(loose[k] != old_loose[k] for k in ("burst_mask", "pass", "eps_frac")):
            changed.append(name)
    result("saturation rule leaves bursts without clips as they were", not changed,
           f"changed: {changed}")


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
# Gain log of several steps
# -----------------------------------------------------------------------------
def test_gain_log():
    # Three steps: -10 dB at 100, +4 dB at 200, -6 dB at 300
    log = [(100, -10), (200, 4), (300, -6)]
    result("gain table at the period sums", bt.GAIN_TABLE[-12] == 4115 and
           bt.GAIN_TABLE[-2] == 13014 and bt.GAIN_TABLE[12] == 65226 and
           bt.GAIN_TABLE[2] == 20626 and bt.GAIN_TABLE[-32] == 412 and
           bt.GAIN_TABLE[31] == 581326)
    result("three-step sums", bt.period_gains(log) == [-12, -2, -6, 0],
           f"{bt.period_gains(log)}")
    periods = bt.sample_period([99, 100, 199, 200, 299, 300, 5000], log)
    result("three-step periods", periods.tolist() == [0, 1, 1, 2, 2, 3, 3],
           f"{periods.tolist()}")

    # One sample of each period, no DC
    index = [50, 150, 250, 350]
    re, im, _ = bt.condition([1000] * 4, [-500] * 4, (0, 0), index=index, log=log)
    result("three-step scaling of each period",
           re.tolist() == [(16000 * 4115 + 8192) >> 14, (16000 * 13014 + 8192) >> 14,
                        (16000 * 8211 + 8192) >> 14, 16000] and
           im.tolist() == [(-8000 * 4115 + 8192) >> 14, (-8000 * 13014 + 8192) >> 14,
                        (-8000 * 8211 + 8192) >> 14, -8000],
           f"{re.tolist()} {im.tolist()}")

    # DC of each period with DC_SCALED set and clear
    dc = (320, -160)
    scaled = bt.period_dc(dc, log, dc_scaled=True)
    expected = [[(320 * 65226 + 8192) >> 14, (-160 * 65226 + 8192) >> 14],
                [(320 * 20626 + 8192) >> 14, (-160 * 20626 + 8192) >> 14],
                [(320 * 32690 + 8192) >> 14, (-160 * 32690 + 8192) >> 14],
                [320, -160]]
    result("period DC with DC_SCALED set", scaled == expected and
           scaled == [[1274, -637], [403, -201], [638, -319], [320, -160]] and
           ds.period_estimates(list(dc), log, scaled=True) == expected, f"{scaled}")
    fixed = bt.period_dc(dc, log, dc_scaled=False)
    result("period DC with DC_SCALED clear", fixed == [[320, -160]] * 4 and
           ds.period_estimates(list(dc), log, scaled=False) == [[320, -160]] * 4, f"{fixed}")
    high = bt.period_dc((20000, -20000), log, dc_scaled=True)
    result("period DC saturates", high[0] == [32767, -32768] and high[3] == [20000, -20000],
           f"{high}")

    re, im, _ = bt.condition([1000] * 4, [-500] * 4, dc, index=index, log=log)
    result("period DC removed before the scaling",
           re.tolist() == [(14726 * 4115 + 8192) >> 14, (15597 * 13014 + 8192) >> 14,
                        (15362 * 8211 + 8192) >> 14, 15680] and
           im.tolist() == [(-7363 * 4115 + 8192) >> 14, (-7799 * 13014 + 8192) >> 14,
                        (-7681 * 8211 + 8192) >> 14, -7840],
           f"{re.tolist()} {im.tolist()}")
    re, im, _ = bt.condition([1000] * 4, [-500] * 4, dc, index=index, log=log,
                             dc_scaled=False)
    result("final DC in every period with DC_SCALED clear",
           re.tolist() == [(15680 * 4115 + 8192) >> 14, (15680 * 13014 + 8192) >> 14,
                        (15680 * 8211 + 8192) >> 14, 15680] and
           im.tolist() == [(-7840 * 4115 + 8192) >> 14, (-7840 * 13014 + 8192) >> 14,
                        (-7840 * 8211 + 8192) >> 14, -7840],
           f"{re.tolist()} {im.tolist()}")

    # Log boundary at T0 - 1343, also across the wrap of the sample index
    t0 = 5000
    kept, full = bt.burst_gain_log([(3656, -5), (3657, 3), (4990, -2)], t0)
    result("step at T0 - 1343 kept, at T0 - 1344 dropped",
           kept == [(3657, 3), (4990, -2)] and not full, f"{kept} {full}")
    edge = [bt.burst_gain_log([(index, 7)], t0)[0] for index in (3656, 3657)]
    result("single step at the log boundary", edge == [[], [(3657, 7)]], f"{edge}")
    t0 = 100
    wrapped, _ = bt.burst_gain_log([(2 ** 32 - 1244, -4), (2 ** 32 - 1243, 6), (20, -3)], t0)
    result("log boundary across the index wrap", wrapped == [(2 ** 32 - 1243, 6), (20, -3)],
           f"{wrapped}")

    # Steps logged more than 2^20 samples before the search begins
    far, _ = bt.burst_gain_log([(4000, -3)], 5000, search_start=4000 + 2 ** 20 + 8)
    near, _ = bt.burst_gain_log([(4000, -3)], 5000, search_start=4000 + 2 ** 20 - 1)
    result("step 2^20 + 8 before the search dropped, 2^20 - 1 kept",
           far == [] and near == [(4000, -3)], f"{far} {near}")

    # 21 entries fit, a 22nd drops the oldest and sets the overflow flag
    t0 = 5000
    steps = [(t0 - 1300 + 60 * j, (-1) ** j * (j + 1)) for j in range(22)]
    log21, full21 = bt.burst_gain_log(steps[1:], t0)
    log22, full22 = bt.burst_gain_log(steps, t0)
    outside, full_outside = bt.burst_gain_log([(t0 - 1400, 9)] + steps[1:], t0)
    result("21 steps fill the log", log21 == steps[1:] and not full21 and
           len(log21) == bt.GAIN_LOG_DEPTH == 21, f"{len(log21)} {full21}")
    result("22 steps keep the 21 nearest the final gain and flag the overflow",
           log22 == steps[1:] and full22, f"{len(log22)} {full22}")
    result("a step outside the span does not overflow the log",
           outside == steps[1:] and not full_outside, f"{len(outside)} {full_outside}")
    periods = bt.sample_period([t0 - 1343, t0 - 1241, t0 - 1240], log22)
    result("samples before the oldest kept step are of period 0",
           periods.tolist() == [0, 0, 1], f"{periods.tolist()}")

    # Step sums saturate once, after the exact sum, as steps are added
    sizes = [-32, -32, 31, 31]
    sums = [bt.period_gains([(10 * (j + 1), db) for j, db in enumerate(sizes[:count])])
            for count in range(1, 5)]
    result("step sums as each step is added",
           sums == [[-32, 0], [-32, -32, 0], [-32, -1, 31, 0], [-2, 30, 31, 31, 0]],
           f"{sums}")
    saturated = [(10, -20), (20, -20), (30, 3)]
    re, im, _ = bt.condition([100, 100, 100], [0, 0, 0], (0, 0), index=[5, 15, 25],
                             log=saturated)
    result("saturated sum scales the oldest period",
           re.tolist() == [(1600 * 412 + 8192) >> 14, (1600 * 2314 + 8192) >> 14,
                        (1600 * 23143 + 8192) >> 14] and
           bt.GAIN_TABLE[-17] == 2314 and bt.GAIN_TABLE[3] == 23143,
           f"{re.tolist()}")
    dc_low = bt.period_dc((100, -100), [(10, -40), (20, 5)])
    result("period DC gain limited to G(31)",
           bt.period_gains([(10, -40), (20, 5)]) == [-32, 5, 0] and
           dc_low[0] == [(100 * 581326 + 8192) >> 14, (-100 * 581326 + 8192) >> 14],
           f"{dc_low}")

    # Final gain period of the fine engine's clip count
    final = bt.at_final_gain([299, 300, 301], True, 300)
    wrap = bt.at_final_gain([2 ** 32 - 3, 2 ** 32 - 2, 1], True, 2 ** 32 - 2)
    none = bt.at_final_gain([0, 2 ** 31, 2 ** 32 - 1], False, 0)
    result("final gain period", final.tolist() == [False, True, True] and
           wrap.tolist() == [False, True, True] and all(none),
           f"{final.tolist()} {wrap.tolist()} {none.tolist()}")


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
    sy.make_records(outdir, fault, path)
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


def test_offset_total():
    burst = {"eps_int": 432, "eps_frac": -0.49}
    checker = check.Checker(".")
    cases = {(432, -0.49): True, (431, 0.51): True, (431, 0.45): False,
             (431, -0.49): False, (430, 1.51): False, (-512, 0.0): False}
    seen = {key: checker.total_matches(*key, burst) for key in cases}
    result("offset judged by the reported total", seen == cases,
           f"{seen} against {cases}")


def test_fft_check(workdir):
    """The FFT check on a block computed here, then with one wrong bin."""
    outdir = os.path.join(workdir, "fft")
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(4)
    x = rng.integers(-3000, 3000, size=(nm.NUM_ANT, nm.N)) + \
        1j * rng.integers(-3000, 3000, size=(nm.NUM_ANT, nm.N))
    exponent = 5
    y = np.fft.fft(x, axis=1) * 2 / 2 ** exponent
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
    acq = open(os.path.join(outdir, "rec_acq.txt")).read().splitlines()
    edited = []
    for line in acq:
        words = line.split()
        if int(words[0]) > cut:
            field = 3 if words[1] == "F" else 2
            words[field] = str((int(words[field]) - base) % 2 ** 32)
        edited.append(" ".join(words))
    with open(os.path.join(outdir, "rec_acq.txt"), "w") as handle:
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


# -----------------------------------------------------------------------------
# Bit-true back end
# -----------------------------------------------------------------------------
def test_backend():
    import test_bt_backend
    failures = test_bt_backend.main()
    result("bit-true back-end self-test", failures == 0, f"{failures} failed checks")


# -----------------------------------------------------------------------------
# DC estimates
# -----------------------------------------------------------------------------
def dc_record(dc64, steps, bursts, length=16000, seed=3):
    """Noise-free record of an RFIC whose DC scales with its gain. steps holds
    (first sample at the new gain, new word), bursts (first sample, length)."""
    rng = np.random.default_rng(seed)
    samples = np.arange(length)
    gain = np.full(length, 70)
    for index, word in steps:
        gain[index:] = word
    linear = 10.0 ** ((gain - 64) / 20.0)
    signal = np.zeros((nm.NUM_ANT, length), dtype=complex)
    for start, size in bursts:
        signal[:, start:start + size] = 200.0 * (rng.standard_normal((nm.NUM_ANT, size)) +
                                                 1j * rng.standard_normal((nm.NUM_ANT, size)))
    dc = np.array([complex(*d) for d in dc64])[:, None]
    raw = np.round((signal + dc) * linear[None, :])
    return {"sample": samples, "gain": gain, "raw_re": raw.real.astype(np.int64),
            "raw_im": raw.imag.astype(np.int64), "raw": raw}


def float_replay(rec, case, bursts):
    """The float receiver's DC replay on bursts at their true timing, accepted unless
    passed is False or they find no estimate."""
    registers = dict(case["registers"], LISTEN_CFG={"HOLDOFF": 32}, RX_CFG={"LISTEN_ANT": 0})
    replay = dcf.DcReplay(rec, {"registers": registers})
    fronts = []
    for burst in bursts:
        replay.preroll(burst["preroll"], burst["window_start"])
        front = replay.choose(burst["t0"])
        if front["dc"] is None or not burst.get("passed", True):
            replay.reject(front["t0"], front["pick"], burst["t0"], burst["nsym"],
                          burst["t0"] + replay.delay, "search")
        else:
            replay.accept(front, burst["t0"] - (nm.N - 1) + nm.SYM * burst["nsym"] + nm.N)
        fronts.append(front)
    return fronts


def test_dc_select():
    dc64 = [(40, -25), (-30, 10), (15, 35), (-20, -40)]
    case = {"registers": {"AGC_LIMITS": {"LATENCY": 4}, "AGC_CFG": {"DC_SCALED": 1}}}
    fixed = {"registers": {"AGC_LIMITS": {"LATENCY": 4}, "AGC_CFG": {"DC_SCALED": 0}}}
    t0 = 4000
    start = t0 - (nm.SYM - 1)
    first = {"t0": t0, "nsym": 2, "preroll": 1632, "window_start": 2976}
    second = {"t0": start + 3 * nm.SYM + 100 + nm.SYM - 1, "nsym": 2,
              "preroll": 6000, "window_start": 7000}
    bursts = [(start, 3 * nm.SYM), (second["t0"] - (nm.SYM - 1), 3 * nm.SYM)]
    new_dc = [16 * v * 10.0 ** (-14 / 20.0) for d in dc64 for v in d]

    # Steps of -10 dB in the cyclic prefix and in the training symbol
    rec = dc_record(dc64, [(2740, 60), (3010, 50)], bursts)
    exact = ds.run(rec, case, [first, second])
    loose = ds.run(rec, case, [first, second], exact=False)
    # The RFIC rounds its samples, so the estimate at gain 70 is off by up to 8
    # units, 0.8 after the scaling.
    error = max(abs(a - b) for a, b in zip(exact[0]["dc"], new_dc))
    result("step in the training symbol takes the scaled pre-step estimate",
           exact[0]["rank"] == 1 and error <= 1.5, f"rank {exact[0]['rank']}, error {error:.2f}")
    result("burst right behind takes the same estimate", exact[1]["rank"] == 1 and
           exact[1]["dc"] == exact[0]["dc"], f"rank {exact[1]['rank']}")
    gap = max(abs(a - b) for a, b in zip(exact[0]["dc"], loose[0]["dc"]))
    result("float and bit-true estimates agree", gap <= 1.0, f"largest difference {gap:.2f}")

    # Float receiver: same choice as the float replay of the sequencer, and the
    # estimate at the old gain removed before the recorded step only
    fronts = float_replay(rec, case, [first, second])
    flat = [[v for c in f["dc"] for v in (16 * c.real, 16 * c.imag)] for f in fronts]
    gap = max(abs(a - b) for f, c in zip(flat, loose) for a, b in zip(f, c["dc"]))
    result("float receiver takes the estimates of the rule",
           [f["rank"] for f in fronts] == [1, 1] and gap < 1e-6 and
           fronts[0]["step_index"] == 3010 and fronts[1]["step_index"] is None,
           f"ranks {[f['rank'] for f in fronts]}, difference {gap:.1e}")
    y = dcf.burst_samples(dc_record(dc64, [(2740, 60), (3010, 50)], []), fronts[0])
    truth = np.array([complex(*d) for d in dc64])
    residual = [np.max(np.abs(y[:, 2800:3000].mean(axis=1))),
                np.max(np.abs(y[:, 3100:3300].mean(axis=1)))]
    pre = fronts[0]["dc_pre"] / fronts[0]["dc"]
    # The record rounds its DC to whole units, which leaves up to 0.8 at gain 60.
    result("float receiver removes the estimate at the old gain before the step",
           np.allclose(pre, 10.0 ** (10 / 20.0)) and max(residual) < 1.0 and
           np.max(np.abs(fronts[0]["dc"] / 10.0 ** (-14 / 20.0) - truth)) < 1.0,
           f"dc_pre / dc {np.round(pre[0], 3)}, residual DC {max(residual):.2f}")

    # A search restarted on a later, stronger peak keeps the first peak's estimate
    # and takes the gain log of its own T0
    registers = dict(case["registers"], LISTEN_CFG={"HOLDOFF": 32}, RX_CFG={"LISTEN_ANT": 0})
    replay = dcf.DcReplay(rec, {"registers": registers})
    replay.preroll(first["preroll"], first["window_start"])
    decoy = replay.choose(3600)
    own = replay.choose(4100)
    late = replay.choose(5000)
    front = replay.restarted(decoy, own)
    periods = [np.asarray(p) for p in front["periods"]]
    result("restarted search keeps the first estimate and takes its own log",
           [i for i, _ in decoy["log"]] == [2740, 3010] and
           [i for i, _ in front["log"]] == [3010] and
           np.array_equal(front["dc"], decoy["dc"]) and len(periods) == 2 and
           np.allclose(periods[0], decoy["dc"] * 10.0 ** (10 / 20.0)) and
           np.allclose(periods[1], decoy["dc"]) and front["own"] is own,
           f"logs {decoy['log']} and {front['log']}, ranks {decoy['rank']} and {own['rank']}")
    front = replay.restarted(decoy, late)
    result("restarted search ignores the estimate of its own T0",
           not np.array_equal(late["dc"], decoy["dc"]) and
           np.array_equal(front["dc"], decoy["dc"]) and front["log"] == [] and
           len(front["periods"]) == 1, f"ranks {decoy['rank']} and {late['rank']}")

    # With DC_SCALED clear the entry from before the steps is taken as it is
    chosen = ds.run(rec, fixed, [first, second])[0]
    unscaled = [16 * v * 10.0 ** (6 / 20.0) for d in dc64 for v in d]
    error = max(abs(a - b) for a, b in zip(chosen["dc"], unscaled))
    result("no scaling while DC_SCALED is clear", chosen["rank"] == 1 and error <= 8,
           f"rank {chosen['rank']}, error {error:.2f}")

    # Step 300 samples before T0, entries 700, 1404 and 2108 samples before T0
    late_t0 = 6 * ds.SNAP_PERIOD + 700
    late_burst = {"t0": late_t0, "nsym": 2, "preroll": 1000, "window_start": 3600}
    rec = dc_record(dc64, [(late_t0 - 300, 60)], [(late_t0 - (nm.SYM - 1), 3 * nm.SYM)])
    chosen = ds.run(rec, case, [late_burst])[0]
    target = [16 * v * 10.0 ** (-4 / 20.0) for d in dc64 for v in d]
    error = max(abs(a - b) for a, b in zip(chosen["dc"], target))
    result("step late in the training symbol takes the entry before the cyclic prefix",
           chosen["rank"] == 1 and error <= 1.5, f"rank {chosen['rank']}, error {error:.2f}")

    # Steps in the cyclic prefix and late in the training symbol, the regime
    # between them settled before the second
    rec = dc_record(dc64, [(late_t0 - 1200, 66), (late_t0 - 300, 60)],
                    [(late_t0 - (nm.SYM - 1), 3 * nm.SYM)])
    chosen = ds.run(rec, case, [late_burst])[0]
    error = max(abs(a - b) for a, b in zip(chosen["dc"], target))
    result("two steps far apart in one burst keep the entries from before the first",
           chosen["rank"] == 1 and error <= 1.5, f"rank {chosen['rank']}, error {error:.2f}")

    # PREROLL 1,350 samples before T0, steps at 2740 and 3010: the estimate 64
    # samples in, at 2714, ends before the prefix and is scaled by both steps
    late = dict(first, preroll=2650, window_start=3994)
    rec = dc_record(dc64, [(2740, 60), (3010, 50)], [])
    chosen = ds.run(rec, case, [late])[0]
    error = max(abs(a - b) for a, b in zip(chosen["dc"], new_dc))
    result("without an estimate before T0 - 1343 the one before the prefix is taken",
           chosen["rank"] == 2 and chosen["kept"] and error <= 1.5,
           f"rank {chosen['rank']}, kept {chosen['kept']}, error {error:.2f}")

    # No step: a periodic estimate of the PREROLL regime
    rec = dc_record(dc64, [], bursts[:1])
    chosen = ds.run(rec, case, [first])[0]
    rounded = [16 * round(v * 10.0 ** (6 / 20.0)) for d in dc64 for v in d]
    error = max(abs(a - b) for a, b in zip(chosen["dc"], rounded))
    result("without a step a periodic estimate is taken", chosen["rank"] == 1 and error <= 1,
           f"rank {chosen['rank']}, error {error}")

    # Full-scale samples inside the PREROLL window leave the estimates as they were
    clean = dc_record(dc64, [], bursts[:1])
    clipped = dc_record(dc64, [], bursts[:1])
    clipped["raw_re"][1, 1700:1760] = 2047
    clipped["raw_im"][2, 2000:2050] = -2048
    clipped["raw"] = clipped["raw_re"] + 1j * clipped["raw_im"]
    chosen = ds.run(clipped, case, [first])[0]
    reference = ds.run(clean, case, [first])[0]
    fronts = float_replay(clipped, case, [first])
    gap = np.max(np.abs(fronts[0]["dc"] - float_replay(clean, case, [first])[0]["dc"]))
    result("clipped samples stay out of the estimates",
           chosen == reference and fronts[0]["rank"] == 1 and gap < 1e-9,
           f"rank {chosen['rank']}, bit-true {chosen['dc'][2:6]} against "
           f"{reference['dc'][2:6]}, float difference {gap:.1e}")

    # Ramp of -3 dB steps, then a step late in the training symbol. The RFIC's DC
    # moves during the ramp, so only the entries settled at the ramp's last gain fit.
    ramp = [(3050, 67), (3150, 64), (3250, 61), (late_t0 - 300, 58)]
    moved = [(v + 30, w - 20) for v, w in dc64]
    burst = [(late_t0 - (nm.SYM - 1), 3 * nm.SYM)]
    rec = dc_record(dc64, ramp, burst)
    after = dc_record(moved, ramp, burst)
    for key in ("raw_re", "raw_im", "raw"):
        rec[key][:, 3050:] = after[key][:, 3050:]
    chosen = ds.run(rec, case, [late_burst])[0]
    front = float_replay(rec, case, [late_burst])[0]
    # The record rounds its DC to whole units, so the target is its own value at gain 61
    target = [16 * v * 10.0 ** (-3 / 20.0) for a in range(nm.NUM_ANT)
              for v in (rec["raw_re"][a, 3500], rec["raw_im"][a, 3500])]
    error = max(abs(a - b) for a, b in zip(chosen["dc"], target))
    flat = [v for c in front["dc"] for v in (16 * c.real, 16 * c.imag)]
    loose = max(abs(a - b) for a, b in zip(flat, target))
    result("step after a settled ramp takes the entries at the ramp's last gain",
           chosen["rank"] == 1 and error <= 1.5 and front["rank"] == 1 and loose <= 1.5,
           f"rank {chosen['rank']}, error {error:.2f}, float rank {front['rank']}, "
           f"error {loose:.2f}")

    # Scaling rounds and saturates as the conditioning does
    values = [32767, -32768, 1000, -1000, 3, -3, 0, 1]
    scaled = ds.scale(values, 31)
    expected = [int(bt.saturate(bt.round_shift(v * bt.GAIN_TABLE[31], 14), 16)) for v in values]
    result("pre-step scaling", scaled == expected and scaled[0] == 32767 and
           scaled[1] == -32768 and ds.scale([1000], -40) == ds.scale([1000], -32))

    # Samples before the step lose the estimate at the old gain
    dc_pre = ds.before_step([32, -16], -6)
    re, im, _ = bt.condition([100, 100], [5, 5], (32, -16), step_valid=True, step_index=1,
                             step_db=-6, index=[0, 1], dc_pre=dc_pre)
    result("estimates before the step", dc_pre == [(32 * 32690 + 8192) >> 14,
                                                   (-16 * 32690 + 8192) >> 14] and
           list(re) == [((1600 - dc_pre[0]) * 8211 + 8192) >> 14, 1568] and
           ds.before_step([1000], -32) == ds.scale([1000], 31) and
           ds.before_step([32, -16], -6, scaled=False) == [32, -16], f"dc_pre {dc_pre}")


def dc_spy(rec, case, bursts):
    """ds.run with the kept estimates and the pick seen at every choice."""
    seen = []
    original = ds.Selector.choose

    def spy(self, t0):
        value = original(self, t0)
        seen.append({"kept": [time for time, _ in self.kept],
                     "values": {time: list(dc) for time, dc in self.kept},
                     "time": self.chosen_time})
        return value
    ds.Selector.choose = spy
    try:
        return ds.run(rec, case, bursts), seen
    finally:
        ds.Selector.choose = original


def test_dc_store():
    dc64 = [(40, -25), (-30, 10), (15, 35), (-20, -40)]
    case = {"registers": {"AGC_LIMITS": {"LATENCY": 4}, "AGC_CFG": {"DC_SCALED": 1}}}

    def at_gain(db):
        return [16 * v * 10.0 ** (db / 20.0) for d in dc64 for v in d]

    def error(chosen, target):
        return max(abs(a - b) for a, b in zip(chosen["dc"], target))

    # The record rounds its DC to whole units at gain 70, up to 8 in raw x 16 units
    def bound(db):
        return 8.0 * 10.0 ** (db / 20.0) + 0.5

    def replay(rec, bursts):
        chosen, seen = dc_spy(rec, case, bursts)
        return chosen, {"times": [s["time"] for s in seen],
                        "kept": seen[-1]["kept"] if seen else []}

    # Prefix 360 samples after the earlier burst has left the air, steps in the
    # 64 samples before the prefix and in it
    t0 = 4000
    first = {"t0": t0, "nsym": 2, "preroll": 1632, "window_start": 2976}
    end = t0 - (nm.N - 1) + 2 * nm.SYM + nm.N
    second = {"t0": end + 360 + nm.SYM - 1, "nsym": 2, "preroll": end - 380,
              "window_start": end - 380 + nm.PREROLL}
    t1 = second["t0"]
    bursts = [(t0 - (nm.SYM - 1), 3 * nm.SYM), (t1 - (nm.SYM - 1), 3 * nm.SYM)]
    steps = [(t1 - 1313, 76), (t1 - 1227, 68), (t1 - 1141, 65)]
    chosen, seen = replay(dc_record(dc64, steps, bursts), [first, second])
    result("estimate settled after a burst end serves steps just before the prefix",
           chosen[1]["rank"] == 1 and seen["times"][1] == end + ds.SETTLE_WINDOW and
           error(chosen[1], at_gain(1)) <= bound(-5),
           f"rank {chosen[1]['rank']}, taken at {seen['times'][1]} (end {end}), "
           f"error {error(chosen[1], at_gain(1)):.2f}")

    # Ramp with an attack step, then a late step: the sum is saturated once
    late = {"t0": 6000, "nsym": 2, "preroll": 3500, "window_start": 4844}
    steps = [(6000 - 1252, 62), (6000 - 1166, 30), (6000 - 1080, 38), (6000 - 98, 41)]
    burst = [(6000 - (nm.SYM - 1), 3 * nm.SYM)]
    chosen, seen = replay(dc_record(dc64, steps, burst), [late])
    result("steps since an estimate are summed exactly and saturated once",
           chosen[0]["rank"] == 1 and error(chosen[0], at_gain(41 - 64)) <= bound(-29),
           f"rank {chosen[0]['rank']}, error {error(chosen[0], at_gain(41 - 64)):.2f}")

    # Prefix right after the earlier burst, one step in the training symbol
    second = {"t0": end + nm.SYM - 1, "nsym": 2, "preroll": end - 380,
              "window_start": end - 380 + nm.PREROLL}
    t1 = second["t0"]
    bursts = [(t0 - (nm.SYM - 1), 3 * nm.SYM), (t1 - (nm.SYM - 1), 3 * nm.SYM)]
    chosen, seen = replay(dc_record(dc64, [(t1 - 301, 75)], bursts), [first, second])
    result("burst right behind with a step in its training symbol scales the same estimate",
           chosen[1]["rank"] == 1 and seen["times"][1] == seen["times"][0] and
           error(chosen[1], at_gain(11)) <= bound(5) and
           error(chosen[0], at_gain(6)) <= bound(0),
           f"ranks {chosen[0]['rank']} and {chosen[1]['rank']}, taken at {seen['times']}, "
           f"errors {error(chosen[0], at_gain(6)):.2f} and {error(chosen[1], at_gain(11)):.2f}")

    # First PREROLL 126 samples before T0 - 1343: the estimate 64 samples in
    early = {"t0": 4000, "nsym": 2, "preroll": 4000 - 1469, "window_start": 4000 - 125}
    chosen, seen = replay(dc_record(dc64, [], bursts[:1]), [early])
    result("first PREROLL takes the estimate 64 samples in, before the prefix",
           chosen[0]["rank"] == 1 and seen["times"][0] == early["preroll"] + 64 and
           error(chosen[0], at_gain(6)) <= bound(0),
           f"rank {chosen[0]['rank']}, taken at {seen['times'][0]}, "
           f"error {error(chosen[0], at_gain(6)):.2f}")

    # Kept store: eight newest, the later ones dropped when a search passes
    selector = ds.Selector(exact=True, scaled=True)
    selector.preroll(100)
    for now in range(101, 8000):
        selector.tick(now, [now] * 8)
    times = [time for time, _ in selector.kept]
    result("eight newest estimates kept", len(times) == ds.KEPT_DEPTH and
           times == [704 * k for k in range(4, 12)], f"{times}")
    selector.discard(6000)
    selector.tick(8448, [0] * 8)
    times = [time for time, _ in selector.kept]
    result("a passed search drops the estimates after its T0 - 1343 and takes none",
           times == [704 * k for k in range(4, 7)], f"{times}")

    # Step with STEP_INDEX 2818 at LATENCY 4, the gain word changing at count 2814:
    # the multiple of 704 at 2816 is not taken
    selector = ds.Selector(exact=True, scaled=False)
    selector.preroll(100)
    for now in range(101, 3200):
        if now == 2814:
            selector.step(2818, -6)
        selector.tick(now, [now] * 8)
    times = [time for time, _ in selector.kept]
    result("no estimate while a step is on its way to the antenna",
           times == [116, 132, 164, 372, 704, 1408, 2112, 2818 + ds.SETTLE_WINDOW], f"{times}")

    # Restart 1,400 samples before T0 5000 with an empty ring: the 8, 16 and
    # 32-sample estimates end before T0 - 1343 but serve rule 2 only, which
    # takes the 64-sample one before the prefix
    selector = ds.Selector(exact=True, scaled=False)
    selector.preroll(3600)
    for now in range(3601, 5000):
        selector.tick(now, [now] * 8)
    value, rank = selector.choose(5000)
    result("short estimates serve rule 2 only, which takes the longest before the prefix",
           rank == 2 and value[0] == 3664 and
           [time for time, _ in selector.kept][:4] == [3608, 3616, 3632, 3664],
           f"took {value and value[0]} by rule {rank}")
    selector = ds.Selector(exact=True, scaled=False)
    selector.preroll(3500)
    for now in range(3501, 5000):
        selector.tick(now, [now] * 8)
    value, rank = selector.choose(5000)
    result("the 64-sample estimate serves rule 1", rank == 1 and value[0] == 3564,
           f"took {value and value[0]} by rule {rank}")

    # Two estimates on one sample count: the first is kept
    selector = ds.Selector(exact=True, scaled=False)
    selector.take(1408, [1] * 8)
    selector.take(1408, [2] * 8)
    result("one estimate per sample count, the first",
           selector.kept == [(1408, [1] * 8)], f"{selector.kept}")


def test_dc_pick():
    # Picks on a store set by hand, DC_SCALED clear so that values pass unchanged
    def pick(kept, t0=5000):
        selector = ds.Selector(exact=True, scaled=False)
        selector.kept = [(time, [time] * 8) for time in kept]
        value, rank = selector.choose(t0)
        return (None if value is None else value[0]), rank, selector.chosen_kept

    # T0 5000: rule 1 up to 3657, rule 2 up to 3721
    cases = [("rule 1 over a newer one", [3600, 4200], 3600, 1),
             ("rule 1 at T0 - 1343", [3657, 3700], 3657, 1),
             ("rule 2 over a newer one", [3700, 4200], 3700, 2),
             ("rule 2 at T0 - 1279", [3721], 3721, 2),
             ("rule 2 takes the newest", [3680, 3721], 3721, 2),
             ("one sample after T0 - 1279 is no estimate", [3722], None, None),
             ("estimates after the prefix alone are no estimate", [3800, 3900, 4200], None,
              None),
             ("empty store is no estimate", [], None, None)]
    for name, kept, expected, rank in cases:
        value, seen_rank, from_store = pick(kept)
        result(f"DC pick, {name}",
               value == expected and seen_rank == rank and from_store == (expected is not None),
               f"took {value} by rule {seen_rank}, expected {expected} by rule {rank}")
    value, rank, _ = pick([3657, 3658], t0=4999)
    result("DC pick, one sample after T0 - 1343 is rule 2", value == 3658 and rank == 2,
           f"took {value} by rule {rank}")

    # Whole records, the DC scaling with the gain and no burst in the air, so that
    # every estimate is 16 times the record's constant raw value
    dc64 = [(40, -25), (-30, 10), (15, 35), (-20, -40)]
    case = {"registers": {"AGC_LIMITS": {"LATENCY": 4}, "AGC_CFG": {"DC_SCALED": 1}}}
    fixed = {"registers": {"AGC_LIMITS": {"LATENCY": 4}, "AGC_CFG": {"DC_SCALED": 0}}}

    def raw_at(rec, position):
        return [16 * int(rec[key][a, position]) for a in range(nm.NUM_ANT)
                for key in ("raw_re", "raw_im")]

    def replay(rec, bursts, setting=case):
        chosen, seen = dc_spy(rec, setting, bursts)
        chosen, seen = chosen[0], seen[0]
        front = float_replay(rec, setting, bursts)[0]
        agree = front["rank"] == chosen["rank"] and front["kept"] == chosen["kept"]
        if chosen["dc"] is not None and front["dc"] is not None:
            flat = [v for c in front["dc"] for v in (16 * c.real, 16 * c.imag)]
            agree = agree and max(abs(a - b) for a, b in zip(flat, chosen["dc"])) < 1.0
        return chosen, seen, agree

    # Late job, PREROLL 2700 .. 3799 and T0 4000 (the prefix begins at 2721)
    late = {"t0": 4000, "nsym": 1, "preroll": 2700, "window_start": 3800}
    rec = dc_record(dc64, [], [])
    chosen, seen, agree = replay(rec, [late])
    result("late job takes the 16-sample mark before the prefix by rule 2",
           seen["kept"] == [2708, 2716, 2732, 2764, 2972, 3520] and chosen["rank"] == 2 and
           seen["time"] == 2716 and chosen["dc"] == raw_at(rec, 3000) and agree,
           f"kept {seen['kept']}, took {seen['time']} by rule {chosen['rank']}, float "
           f"agrees {agree}")

    # PREROLL from T0 - 1364: the 16-sample mark ends before T0 - 1343, but only
    # rule 2 takes a short one, the 64-sample mark before the prefix
    early = dict(late, preroll=2636)
    chosen, seen, agree = replay(rec, [early])
    result("PREROLL from T0 - 1364 takes the 64-sample mark by rule 2",
           seen["kept"] == [2644, 2652, 2668, 2700, 2908, 3520] and chosen["rank"] == 2 and
           seen["time"] == 2700 and chosen["dc"] == raw_at(rec, 3000) and agree,
           f"kept {seen['kept']}, took {seen['time']} by rule {chosen['rank']}")

    # PREROLL from 1000: the ring holds the eight newest
    long_run = {"t0": 4000, "nsym": 1, "preroll": 1000, "window_start": 3000}
    chosen, seen, agree = replay(rec, [long_run])
    result("long PREROLL keeps the eight newest and takes the newest before T0 - 1343",
           seen["kept"] == [1016, 1032, 1064, 1272, 1408, 2112, 2816, 3520] and
           chosen["rank"] == 1 and seen["time"] == 2112 and agree,
           f"kept {seen['kept']}, took {seen['time']} by rule {chosen['rank']}")

    # A step at 3700, after the prefix: the estimate of rule 2 is scaled by it
    rec = dc_record(dc64, [(3700, 64)], [])
    chosen, seen, agree = replay(rec, [late])
    expected = ds.scale(raw_at(rec, 3000), -6)
    result("step after the prefix scales the estimate of rule 2",
           seen["kept"] == [2708, 2716, 2732, 2764, 2972, 3520, 3972] and
           seen["time"] == 2716 and chosen["dc"] == expected and agree,
           f"kept {seen['kept']}, took {seen['time']}, {chosen['dc'][:2]} against "
           f"{expected[:2]}")
    chosen, seen, agree = replay(rec, [late], fixed)
    result("the same with DC_SCALED clear takes it as it is",
           seen["time"] == 2716 and chosen["dc"] == raw_at(rec, 3000) and agree,
           f"took {seen['time']}, {chosen['dc'][:2]} against {raw_at(rec, 3000)[:2]}")

    # At LATENCY 0 the estimators restart at the step, so the estimate settled after
    # it holds the new gain's DC alone
    zero = {"registers": {"AGC_LIMITS": {"LATENCY": 0}, "AGC_CFG": {"DC_SCALED": 1}}}
    rec = dc_record(dc64, [(3500, 64)], [])
    chosen, seen, agree = replay(rec, [late], zero)
    settled = seen["values"].get(3500 + ds.SETTLE_WINDOW)
    result("at LATENCY 0 the estimators restart at the step",
           settled == raw_at(rec, 3600) and seen["time"] == 2716 and
           chosen["dc"] == ds.scale(raw_at(rec, 3000), -6) and agree,
           f"settled {settled and settled[:2]} against {raw_at(rec, 3600)[:2]}, took "
           f"{seen['time']}")

    # PREROLL 20 samples before T0: nothing kept when the search begins, which fails
    short = {"t0": 4000, "nsym": 1, "preroll": 3980, "window_start": 3990}
    rec = dc_record(dc64, [], [])
    chosen, seen, agree = replay(rec, [short])
    result("empty store gives no estimate and the search fails",
           seen["kept"] == [3988, 3996, 4012] and chosen["dc"] is None and
           chosen["rank"] is None and not chosen["kept"] and not chosen["passed"] and agree,
           f"kept {seen['kept']}, rule {chosen['rank']}, passed {chosen['passed']}")


def test_dc_rules():
    dc64 = [(40, -25), (-30, 10), (15, 35), (-20, -40)]
    moved = [(v + 30, w - 20) for v, w in dc64]
    case = {"registers": {"AGC_LIMITS": {"LATENCY": 4}, "AGC_CFG": {"DC_SCALED": 1}}}

    def raw_at(rec, position):
        return [16 * int(rec[key][a, position]) for a in range(nm.NUM_ANT)
                for key in ("raw_re", "raw_im")]

    def ticked(selector, first, stop, steps=()):
        for now in range(first, stop):
            for word_change, index in steps:
                if now == word_change:
                    selector.step(index, -6)
            selector.tick(now, [now] * 8)
        return [time for time, _ in selector.kept]

    # Short marks
    selector = ds.Selector(exact=True, scaled=False)
    selector.preroll(1000)
    times = ticked(selector, 1001, 1300)
    result("restart with an empty ring takes the marks 8, 16, 32 and 64",
           times == [1008, 1016, 1032, 1064, 1272], f"{times}")
    times = ticked(selector, 1300, 2400, [(1995, 2000)])
    result("restart with kept estimates takes no short mark",
           times == [1008, 1016, 1032, 1064, 1272, 1408, 2272], f"{times}")

    # Late job: PREROLL from T0 - 1287 gives the 8-sample mark at T0 - 1279, one
    # sample later none
    rec = dc_record(dc64, [], [])
    picks = {}
    for lead in (1287, 1286):
        late = {"t0": 4000, "nsym": 1, "preroll": 4000 - lead, "window_start": 3800}
        chosen, seen = dc_spy(rec, case, [late])
        front = float_replay(rec, case, [late])[0]
        picks[lead] = (chosen[0]["rank"], seen[0]["time"], chosen[0]["passed"], front["rank"],
                       front["pick"])
    result("8-sample mark at T0 - 1279 is rule 2, one sample later no estimate",
           picks[1287] == (2, 2721, True, 2, 2721) and
           picks[1286] == (None, None, False, None, None), f"{picks}")

    # No rule 3: a store of estimates after the prefix, or an empty one, gives none
    selector = ds.Selector(exact=True, scaled=False)
    selector.kept = [(3800, [1] * 8), (4200, [2] * 8)]
    value, rank = selector.choose(5000)
    empty = ds.Selector(exact=True, scaled=False).choose(5000)
    result("no estimate without one before the prefix", (value, rank) == (None, None) and
           empty == (None, None) and not selector.chosen_kept, f"{value}, {rank}, {empty}")

    # Discard on a pass keeps the pick and the estimates before it
    selector = ds.Selector(exact=True, scaled=False)
    selector.kept = [(time, [time] * 8) for time in (1000, 2000, 2650, 2700, 2716, 3000)]
    selector.discard(4000, 2716)
    times = [time for time, _ in selector.kept]
    result("discard keeps the estimates up to the burst's own pick",
           times == [1000, 2000, 2650, 2700, 2716] and selector.frozen, f"{times}")

    # A burst one cyclic prefix behind a late burst takes that burst's pick of rule 2
    t0 = 4000
    end = t0 - (nm.N - 1) + nm.SYM + nm.N
    first = {"t0": t0, "nsym": 1, "preroll": 2700, "window_start": 3800}
    second = {"t0": end + nm.SYM - 1, "nsym": 1, "preroll": 2700, "window_start": 3800}
    bursts = [(t0 - (nm.SYM - 1), 2 * nm.SYM), (second["t0"] - (nm.SYM - 1), 2 * nm.SYM)]
    rec = dc_record(dc64, [], bursts)
    chosen, seen = dc_spy(rec, case, [first, second])
    result("burst one prefix behind a burst of rule 2 takes the same estimate",
           [c["rank"] for c in chosen] == [2, 2] and seen[0]["time"] == 2716 and
           seen[1]["time"] == 2716 and chosen[1]["dc"] == chosen[0]["dc"] and
           seen[1]["kept"][:2] == [2708, 2716] and seen[1]["kept"][2] == end + 272,
           f"ranks {[c['rank'] for c in chosen]}, picks {[s['time'] for s in seen]}, "
           f"kept {seen[1]['kept']}")

    # Rejected strong burst S at 4000 (NSYM 2) in a long window, the RFIC's DC moved
    # while S is on the air, then a burst B at 9000 in the same window
    strong = {"t0": 4000, "nsym": 2, "preroll": 1000, "window_start": 2344, "passed": False}
    later = {"t0": 9000, "nsym": 1, "preroll": 1000, "window_start": 2344}
    hold = strong["t0"] + 1 + 2 * nm.SYM
    bursts = [(strong["t0"] - (nm.SYM - 1), 3 * nm.SYM),
              (later["t0"] - (nm.SYM - 1), 2 * nm.SYM)]
    rec = dc_record(dc64, [], bursts)
    after = dc_record(moved, [], bursts)
    for key in ("raw_re", "raw_im", "raw"):
        rec[key][:, 5000:] = after[key][:, 5000:]
    chosen, seen = dc_spy(rec, case, [strong, later])
    kept = seen[1]["kept"]
    inside = [time for time in kept if strong["t0"] - ds.BURST_LEAD < time <=
              hold + ds.SETTLE_WINDOW - 1]
    result("rejected search discards the estimates after its pick and takes none until "
           "its air time ends",
           chosen[0]["rank"] == 1 and seen[0]["time"] == 2112 and not chosen[0]["passed"] and
           not inside and hold + ds.SETTLE_WINDOW in kept and
           kept[:kept.index(hold + ds.SETTLE_WINDOW)] == [1064, 1272, 1408, 2112],
           f"pick {seen[0]['time']}, kept at B {kept}, inside the period {inside}")
    fronts = float_replay(rec, case, [strong, later])
    flat = [v for c in fronts[1]["dc"] for v in (16 * c.real, 16 * c.imag)]
    result("estimators restart where the rejected burst's air time ends",
           chosen[1]["rank"] == 1 and seen[1]["time"] == 7040 and
           chosen[1]["dc"] == raw_at(rec, 7000) and
           seen[1]["values"][hold + ds.SETTLE_WINDOW] == raw_at(rec, 7000) and
           fronts[1]["pick"] == 7040 and max(abs(a - b) for a, b in
                                             zip(flat, chosen[1]["dc"])) < 1.0,
           f"B took {seen[1]['time']} by rule {chosen[1]['rank']}, {chosen[1]['dc'][:2]} "
           f"against {raw_at(rec, 7000)[:2]}, float pick {fronts[1]['pick']}")

    # Overlapping periods: the later end holds, whichever detection ends last
    def first_after(bursts):
        chosen, seen = dc_spy(rec, case, bursts + [{"t0": 12000, "nsym": 1, "preroll": 1000,
                                                    "window_start": 2344}])
        return [time for time in seen[-1]["kept"] if time > 4000][:1]
    long_one = dict(strong, nsym=3)
    short_one = dict(strong, t0=5000, nsym=1)
    accepted = dict(strong, t0=5500, nsym=1, passed=True)
    ends = {"rejected, then a shorter rejection": first_after([long_one, short_one]),
            "rejected, then an accepted burst": first_after([long_one, accepted]),
            "two rejections": first_after([short_one, dict(long_one, t0=5200)])}
    wanted = {"rejected, then a shorter rejection": [4000 + 1 + 3 * nm.SYM + 272],
              "rejected, then an accepted burst": [4000 + 1 + 3 * nm.SYM + 272],
              "two rejections": [5200 + 1 + 3 * nm.SYM + 272]}
    result("overlapping periods without takes end at the later end", ends == wanted,
           f"first estimates after them {ends}, expected {wanted}")

    # Float acquisition of a late job: PREROLL from T0 - 1300 receives the burst by
    # rule 2, from T0 - 1250 the search fails for lack of an estimate
    case_float = base_case(eps=0.3, snr_db=40)
    re, im, truth = received(case_float, 6)
    t0 = truth[0]["t0"]
    n = re.shape[1]
    rec = {"cycle": 4 * np.arange(n), "sample": np.arange(n),
           "gain": np.full(n, 64, dtype=np.int64),
           "raw": (re + 1j * im).astype(complex), "raw_re": re.astype(np.int64),
           "raw_im": im.astype(np.int64)}
    case_float["registers"] = registers()
    seen = {}
    for lead in (1300, 1250):
        jobs = [{"index": 0, "window_start": t0 - 200, "window_len": 1000, "nsym": 1,
                 "preroll_from": t0 - lead}]
        outcomes = []
        sync = rf.acquire_rule(rec, rf.antenna_clips(rec), jobs, case_float,
                               outcomes=outcomes)[0]
        seen[lead] = (None if sync is None else sync["front"]["rank"],
                      [(o["reason"], o["passed"]) for o in outcomes])
    result("float acquisition fails a late burst without an estimate before its prefix",
           seen[1300] == (2, [("passed", True)]) and seen[1250][0] is None and
           ("estimate", False) in seen[1250][1], f"{seen}")

    # Capture from T0 - 1036 and the listen peak at T0 + 15: the search reads samples
    # from before capture, which decides its outcome ahead of the missing estimate
    case_float["registers"]["LISTEN_CFG"]["THRESH"] = 0x0C00
    jobs = [{"index": 0, "window_start": t0 - 100, "window_len": 200, "nsym": 1,
             "preroll_from": t0 - 1036}]
    outcomes = []
    sync = rf.acquire_rule(rec, rf.antenna_clips(rec), jobs, case_float, outcomes=outcomes)[0]
    reasons = [o["reason"] for o in outcomes]
    result("a search reaching before capture fails as overwritten, not for its estimate",
           sync is None and "search" in reasons and "estimate" not in reasons, f"{reasons}")


def test_false_alarm_checks():
    """The checker's outcome of a burst job and its false-alarm checks, on records
    and float-model results set by hand."""
    def checker(reason, received, irq, alarms, errors):
        c = check.Checker("")
        c.case = {"jobs": [{"index": 0, "burst": 0, "tag": 0}]}
        c.cache["rf"] = {"sample": np.array([0])}
        c.cache[("float_receptions", False)] = [{"t0": 4000} if received else None]
        c.cache["float_outcomes"] = [{"job": 0, "t0": 4000, "reason": reason}]
        reads = [{"cycle": 900, "addr": rg.ADDRESS["CNT_FALSE_ALARM"], "data": alarms},
                 {"cycle": 901, "addr": rg.ADDRESS["ERR_STATUS"], "data": errors}]
        c.cache["apb"] = (reads, [], [{"cycle": 800, "status": irq}])
        return c

    timeout = 1 << rg.IRQ_BITS["JOB_TIMEOUT"]
    done = 1 << rg.IRQ_BITS["SYNC_DONE"] | 1 << rg.IRQ_BITS["JOB_DONE"]
    excluded = 1 << rg.ERR_BITS["ALL_EXCLUDED"]
    outcomes = {}
    for name, reason, received in (("no estimate", "estimate", False),
                                   ("other failure", "search", False),
                                   ("later detection received", "estimate", True)):
        with redirect_stdout(io.StringIO()):
            outcomes[name] = checker(reason, received, 0, 0, 0).outcome({"index": 0,
                                                                           "burst": 0})
    result("burst job without an estimate is expected to time out",
           outcomes == {"no estimate": "timeout", "other failure": "burst",
                        "later detection received": "burst"}, f"{outcomes}")
    counts = {}
    for name, irq, alarms, errors in (("false alarm", timeout, 1, 0),
                                      ("received", done, 0, 0),
                                      ("excluded", timeout, 1, excluded)):
        c = checker("estimate", False, irq, alarms, errors)
        with redirect_stdout(io.StringIO()):
            c.check_false_alarm(c.case["jobs"][0])
        counts[name] = (c.passed, c.failed)
    result("false-alarm checks pass a timed-out job and fail a received or excluded one",
           counts == {"false alarm": (3, 0), "received": (1, 2), "excluded": (2, 1)},
           f"{counts}")


def guarded(test):
    """Runs one group of self-tests, an exception counting as one failure."""
    try:
        test()
    except Exception as error:
        traceback.print_exc()
        result(f"{test.__name__} ran to its end", False, f"{type(error).__name__}: {error}")


def main():
    workdir = tempfile.mkdtemp(prefix="pcn_model_")
    try:
        test_sequences()
        test_mapping()
        test_bittrue()
        test_gain_log()
        for test in (test_dc_select, test_dc_store, test_dc_pick, test_dc_rules,
                     test_false_alarm_checks):
            guarded(test)
        test_fine_metric()
        test_offsets()
        test_cp_fraction()
        test_listen_iq()
        test_listen_clipped_pairs()
        test_listen_raw_clips()
        test_listen_history()
        test_genie()
        test_clocked_genie()
        test_walk_runs()
        test_offset_total()
        test_running_phase()
        test_loop()
        test_ifo_charge()
        test_contrast()
        test_exclusion()
        test_early_clips()
        test_overdrive_rule()
        test_overdrive_clips()
        test_saturation_rule()
        test_chain(workdir)
        test_fft_check(workdir)
        test_reset_records(workdir)
        test_acq_stats(workdir)
        test_backend()
    finally:
        shutil.rmtree(workdir, ignore_errors=True)
    print(f"{RESULTS['passed']} passed, {RESULTS['failed']} failed")
    return 1 if RESULTS["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
