#!/usr/bin/env python3
# =============================================================================
# clip_scan.py : offsets left by the saturation tests after attack steps
# =============================================================================

import argparse
import multiprocessing
import os
import sys
import time
import traceback

import numpy as np

import bittrue as bt
import channel as ch
import clip_draws as draws
import numerology as nm
import registers as rg
import rx_float as rf
import transmitter as tx

CHANNELS      = ("flat", "multipath")
SETS          = CHANNELS + ("strong", "draws")
LEVEL_DB      = (20.0, 40.0)
SNR_DB        = 30.0
EPS_LIMIT     = 15.0
ATTACK_DB     = -32
ATTACK_SPAN   = (-300, 1000)
CHECK_SPAN    = (-300, -40)
ATTACK_POWER  = 180
GAIN_BEFORE   = 100
DB_PER_UNIT   = 3.01
LEAD          = nm.PREROLL + 256
TAIL          = 512
WRONG_LIMIT   = 0.05

EARLY_BANDS     = ((0, 0), (1, 31), (32, 63), (64, 95), (96, 127), (128, 255), (256, None))
OVERDRIVE_BANDS = ((0, 0), (1, 8), (9, 31), (32, 95), (96, 255), (256, None))
HEIGHT_BANDS    = ((None, 0), (1, 12), (13, 24), (25, 32))
ATTACK_BANDS    = ((None, -1), (0, 8), (9, 20), (21, None))

VARIANTS = ("rule", "previous", "unlimited_rule", "unlimited_previous", "uncharged_rule",
            "uncharged_previous")
VARIANT_LABELS = {"rule":               ("12-bit", "rule"),
                  "previous":           ("12-bit", "previous"),
                  "unlimited_rule":     ("unlimited", "rule"),
                  "unlimited_previous": ("unlimited", "previous"),
                  "uncharged_rule":     ("charge 0", "rule"),
                  "uncharged_previous": ("charge 0", "previous")}
RULE_LABELS = {"rule": "model's rule", "previous": "previous rule"}
SPAN_FIELDS = ("steps", "t0", "timing", "prefix", "early", "overdrive", "height", "antennas",
               "weakest", "window")
FIELDS = ("index", "check", "phase", "channel", "level_db", "eps", "attack", "missed") \
    + SPAN_FIELDS \
    + tuple(f"{name}_{variant}" for variant in VARIANTS
            for name in ("mask", "pass", "total", "wrong"))


def reset_config():
    return {name: {field: value[2] for field, value in rg.FIELDS[name].items()}
            for name in ("RX_CFG", "LISTEN_CFG", "FINE_CFG", "AGC_CFG", "AGC_LIMITS",
                         "RX_TUNE", "ACQ_TUNE", "TRACK_CFG")}


CONFIG = reset_config()
UNCHARGED = reset_config()
UNCHARGED["ACQ_TUNE"]["IFO_CHARGE"] = 0

# Strong multipath bursts under one-dB steps
STRONG_LEVEL_DB  = (38.0, 46.0)
STRONG_WORD      = 64
STRONG_NOISE     = 16.0
STRONG_TAPS      = (3, 6)
STRONG_SPREAD    = (4, 20)
STRONG_FIRST     = (0.5, 0.8)
STRONG_BACKOFF   = 8


def strong_config(backoff, charge=None):
    config = reset_config()
    config["AGC_CFG"]["MAX_STEP"] = 1
    config["AGC_LIMITS"]["MAX_GAIN"] = STRONG_WORD
    config["RX_TUNE"]["BACKOFF"] = backoff
    if charge is not None:
        config["ACQ_TUNE"]["IFO_CHARGE"] = charge
    return config


# -----------------------------------------------------------------------------
# Saturation rules by name
# -----------------------------------------------------------------------------
# Parts of a rule's name: a counts the BACKOFF samples before d^ in the early and
# overdrive tests by gain period, a* counts each of them as early, bN sets the early
# limit to N, c takes the dead reference over every search-mask antenna, d rejects a
# burst left with one antenna after another saturated, d* also after one left out of
# the search mask, e hands the integer-offset search the search mask less the dead
# antennas, and fK asks a metric of K / 4 over the burst mask when an antenna is
# saturated. "previous" is the rule of the three tests alone.
DESIGN_NAME = "a+b48+d*+f3"
RULE_NAMES  = ("previous", "a+d*+f3", "a+b48+c+d*+f3", DESIGN_NAME)
STUDY_NAMES = ("previous", "a", "a*", "b32", "b16", "b8", "c", "d", "d*", "e", "f2", "f3",
               "c+d*+e", "a+c+d*", "a+c+d*+f2", "d*+e+f3", "a+c+d*+f3", "a+b48+c+d*+f3",
               DESIGN_NAME)


def rule_of(name):
    rule = dict(bt.PREVIOUS_RULE)
    if name == "previous":
        return rule
    for part in name.split("+"):
        if part in ("a", "a*"):
            rule["window"] = "period" if part == "a" else "early"
        elif part.startswith("b"):
            rule["early_limit"] = int(part[1:])
        elif part == "c":
            rule["dead_all"] = True
        elif part in ("d", "d*"):
            rule["single"] = "saturated" if part == "d" else "excluded"
        elif part == "e":
            rule["ifo_dead"] = True
        elif part.startswith("f"):
            rule["kept_limit"] = float(part[1:]) / 4.0
        else:
            raise ValueError(f"unknown part {part} of rule {name}")
    return rule


def every_name():
    names = []
    for window in ("", "a", "a*"):
        for limit in ("", "b48", "b32", "b16", "b8"):
            for dead in ("", "c"):
                for single in ("", "d", "d*"):
                    for ifo in ("", "e"):
                        for kept in ("", "f1", "f1.5", "f2", "f3"):
                            parts = (window, limit, dead, single, ifo, kept)
                            names.append("+".join(p for p in parts if p) or "previous")
    return names


if rule_of(DESIGN_NAME) != bt.SATURATION_RULE:
    raise RuntimeError(f"rule {DESIGN_NAME} is not the model's saturation rule")


# -----------------------------------------------------------------------------
# Burst and front end
# -----------------------------------------------------------------------------
def channel_taps(rng, kind):
    """Delays and gains[ant, tap] with unit mean power per antenna."""
    if kind == "flat":
        gains = (rng.standard_normal((nm.NUM_ANT, 1))
                 + 1j * rng.standard_normal((nm.NUM_ANT, 1))) / np.sqrt(2.0)
        return np.array([0]), gains
    return ch.channel_taps(rng, {"type": "multipath4"})


def antenna_input(rng, kind, level_db, eps):
    """Burst of one training and one data symbol at the antennas, in raw LSB at the
    gain before the attack, and the channel power of each antenna. The burst starts
    at sample LEAD."""
    samples, _, _ = tx.make_burst(rng, 0, 1)
    delays, gains = channel_taps(rng, kind)
    rms = np.sqrt(2.0 ** (CONFIG["AGC_CFG"]["TARGET"] / 8.0)) * 10.0 ** (level_db / 20.0)
    length = LEAD + samples.size + int(delays.max()) + TAIL
    x = np.zeros((nm.NUM_ANT, length), dtype=complex)
    for a in range(nm.NUM_ANT):
        for d, g in zip(delays, gains[a]):
            x[a, LEAD + d:LEAD + d + samples.size] += g * rms * samples
    x *= np.exp(2j * np.pi * eps * (np.arange(length) - LEAD) / nm.N)[None, :]
    noise_rms = rms / 10.0 ** (SNR_DB / 20.0)
    x += noise_rms * (rng.standard_normal(x.shape) + 1j * rng.standard_normal(x.shape)) \
        / np.sqrt(2.0)
    return x, np.sum(np.abs(gains) ** 2, axis=1)


def strong_taps(rng):
    """Delays and gains[ant, tap] of a channel drawn for each antenna: 3 to 6 taps over
    the burst's delay spread, the first holding 50 to 80 % of the mean power."""
    spread = int(rng.integers(STRONG_SPREAD[0], STRONG_SPREAD[1] + 1))
    delays = np.arange(spread + 1)
    gains = np.zeros((nm.NUM_ANT, delays.size), dtype=complex)
    for a in range(nm.NUM_ANT):
        count = int(rng.integers(STRONG_TAPS[0], STRONG_TAPS[1] + 1))
        inner = rng.choice(np.arange(1, spread), min(count - 2, spread - 1), replace=False)
        taps = np.concatenate([[0], np.sort(inner), [spread]]).astype(int)
        first = rng.uniform(*STRONG_FIRST)
        rest = rng.exponential(1.0, taps.size - 1)
        power = np.concatenate([[first], (1.0 - first) * rest / rest.sum()])
        gains[a, taps] = (rng.standard_normal(taps.size)
                          + 1j * rng.standard_normal(taps.size)) * np.sqrt(power / 2.0)
    return delays, gains, spread


def strong_input(rng, level_db, eps):
    """Burst on the per-antenna multipath channel with noise of STRONG_NOISE LSB rms,
    both in raw LSB at gain word STRONG_WORD, and the channel power of each antenna
    and the delay spread."""
    samples, _, _ = tx.make_burst(rng, 0, 1)
    delays, gains, spread = strong_taps(rng)
    rms = np.sqrt(2.0 ** (CONFIG["AGC_CFG"]["TARGET"] / 8.0)) * 10.0 ** (level_db / 20.0)
    length = LEAD + samples.size + int(delays.max()) + TAIL
    x = np.zeros((nm.NUM_ANT, length), dtype=complex)
    for a in range(nm.NUM_ANT):
        for d, g in zip(delays, gains[a]):
            x[a, LEAD + d:LEAD + d + samples.size] += g * rms * samples
    x *= np.exp(2j * np.pi * eps * (np.arange(length) - LEAD) / nm.N)[None, :]
    x += STRONG_NOISE * (rng.standard_normal(x.shape) + 1j * rng.standard_normal(x.shape)) \
        / np.sqrt(2.0)
    return x, np.sum(np.abs(gains) ** 2, axis=1), spread


def quantize(x, saturate=True):
    """12-bit raw samples. Returns (raw, clip), where clip marks the samples that
    reach full scale whether or not they are limited there."""
    re = np.round(x.real)
    im = np.round(x.imag)
    clip = (re <= -2048) | (re >= 2047) | (im <= -2048) | (im >= 2047)
    if saturate:
        re = np.clip(re, -2048, 2047)
        im = np.clip(im, -2048, 2047)
    return re + 1j * im, clip


def gain_words(steps, length, before=GAIN_BEFORE):
    """Gain word of every sample, before until the first step."""
    words = np.full(length, before, dtype=np.int64)
    for index, db in steps:
        words[index:] += db
    return words


# -----------------------------------------------------------------------------
# Gain loop after the attack
# -----------------------------------------------------------------------------
def loop_steps(x, attack_index, last_block_end, config=CONFIG, before=GAIN_BEFORE,
               first_block=None):
    """The attack step and the loop's later steps. Blocks of 64 listen-antenna samples
    start SETTLE samples after each step's first sample at the new gain, and the word
    changes two samples after a block and reaches the antenna LATENCY + 1 samples
    later. Without an attack index the loop starts at word before with a block at
    first_block and takes its attack itself. Returns the steps (index, dB) and the
    blocks (start, power)."""
    agc = config["AGC_CFG"]
    limits = config["AGC_LIMITS"]
    listen_ant = config["RX_CFG"]["LISTEN_ANT"]
    if attack_index is None:
        steps = []
        word = before
        start = first_block
    else:
        steps = [(attack_index, ATTACK_DB)]
        word = before + ATTACK_DB
        start = attack_index + limits["SETTLE"]
    blocks = []
    while start + 63 <= last_block_end:
        gain = word - before
        raw, _ = quantize(x[listen_ant, start:start + 64] * 10.0 ** (gain / 20.0))
        power = bt.block_power(int(np.sum(raw.real ** 2 + raw.imag ** 2)))
        blocks.append((start, power))
        error = int(np.floor(DB_PER_UNIT * (agc["TARGET"] - power) / 8.0 + 0.5))
        if abs(error) <= agc["DEADBAND"]:
            start += 64
            continue
        if power >= ATTACK_POWER and -error > agc["MAX_STEP"]:
            step = ATTACK_DB
        else:
            step = min(max(error, -agc["MAX_STEP"]), agc["MAX_STEP"])
        step = min(max(word + step, limits["MIN_GAIN"]), limits["MAX_GAIN"]) - word
        if step == 0:
            start += 64
            continue
        index = start + 63 + 3 + limits["LATENCY"]
        steps.append((index, step))
        word += step
        start = index + limits["SETTLE"]
    return steps, blocks


def received(x, steps, saturate=True, before=GAIN_BEFORE):
    """Raw samples and clips under the gain steps, the gain words, and the samples
    brought to the final gain (no DC, no quadrature error)."""
    words = gain_words(steps, x.shape[1], before)
    gain = (words - before).astype(float)
    raw, clip = quantize(x * 10.0 ** (gain / 20.0)[None, :], saturate)
    at_final = raw * 10.0 ** ((gain[-1] - gain) / 20.0)[None, :]
    return raw, clip, words, at_final


def detection(raw, clip, words, lead=LEAD):
    """First listen peak of the burst starting at sample lead as (t0, metric, gamma,
    candidate), or None."""
    listen_ant = CONFIG["RX_CFG"]["LISTEN_ANT"]
    listen_cfg = CONFIG["LISTEN_CFG"]
    delayed_clip = np.zeros(clip.shape[1], dtype=bool)
    delayed_clip[nm.N:] = clip[listen_ant, :-nm.N]
    y = raw[listen_ant] * 10.0 ** ((words[0] - words) / 20.0)
    peaks = rf.listen(y, lead, lead + nm.SYM + nm.CP, listen_cfg["THRESH"] / 65536.0,
                      listen_cfg["HOLDOFF"], lead - nm.PREROLL, with_gamma=True,
                      delayed_clip=delayed_clip, with_candidate=True,
                      pair_weight=rf.pair_weights(words))
    return peaks[0] if peaks else None


def search_mask(raw, steps, blocks, t0, config=CONFIG):
    """ANT_MASK less the antennas whose block at the current gain reads at least 176.
    Each antenna other than the listen antenna measures the block after the last step,
    the listen antenna keeps the loop's newest one, and an antenna without a block
    ending before the search stays in the mask."""
    settle = config["AGC_LIMITS"]["SETTLE"]
    listen_ant = config["RX_CFG"]["LISTEN_ANT"]
    begin = t0 + config["LISTEN_CFG"]["HOLDOFF"]
    first = steps[-1][0] + settle
    mask = config["RX_CFG"]["ANT_MASK"]
    for a in range(nm.NUM_ANT):
        start = first
        if a == listen_ant:
            current = [s for s, _ in blocks if s >= first and s + 63 < begin]
            start = current[-1] if current else first
        if start + 63 >= begin:
            continue
        block = raw[a, start:start + 64]
        power = bt.block_power(int(np.sum(block.real ** 2 + block.imag ** 2)))
        if power >= bt.SEARCH_POWER_LIMIT:
            mask &= ~(1 << a)
    return mask


# -----------------------------------------------------------------------------
# Clip counts of the span
# -----------------------------------------------------------------------------
def span_counts(clip, log, d):
    """Largest early clip count over the antennas, and the height in dB of the highest
    gain period above the final gain among the span samples."""
    span = np.arange(d + 1, d + 1024)
    flags = clip[:, d + 1:d + 1024]
    final = bt.at_final_gain(span, bool(log), log[-1][0] if log else 0)
    early = int(np.max(np.sum(flags & ~final[None, :], axis=1)))
    periods = bt.period_gains(log)
    earlier = [k for k in np.unique(bt.sample_period(span, log)) if k < len(log)]
    height = max([-periods[k] for k in earlier] + [0])
    return early, height


# -----------------------------------------------------------------------------
# Acquisition
# -----------------------------------------------------------------------------
def acquire(y, clip, words, mask, peak, rule, config=CONFIG, third=True):
    """Fine search and applied fraction of one detection under a saturation rule,
    without its third test when third is clear. Returns the sync and the total offset
    at the config's IFO_CHARGE, None for a rejected burst."""
    fine = config["FINE_CFG"]
    t0, _, gamma, _ = peak
    boundary = rf.overdrive_start(words, t0, config) if third else None
    final_from = rf.final_gain_start(words, t0, config)
    sync = rf.fine_search(y, mask, t0, config["RX_CFG"]["SEARCH_WIN"],
                          fine["THRESH"] / 65536.0, fine["DEAD_SHIFT"], fine["SAT_LIMIT"],
                          clip, config["ACQ_TUNE"]["CONTRAST"], final_from, clip, boundary,
                          rule, config["RX_TUNE"]["BACKOFF"], config["RX_CFG"]["ANT_MASK"])
    if not sync["pass"]:
        return sync, None
    sync["gamma"] = gamma
    listen_ant = config["RX_CFG"]["LISTEN_ANT"]
    rf.apply_cp(sync, rf.track_cfg(config), listen_ant, rf.cp_clipped(clip, listen_ant, t0))
    return sync, total_offset(y, sync, config)


def acquire_rules(y, clip, words, mask, peak, rules, config, uncharged=None):
    """Mask, saturated antennas, pass and total offset of every named rule, with the
    total at IFO_CHARGE 0 as well when an uncharged config is given. The winner and
    the sums are those of every rule, so they are found once."""
    fine = config["FINE_CFG"]
    t0, _, gamma, _ = peak
    boundary = rf.overdrive_start(words, t0, config)
    final_from = rf.final_gain_start(words, t0, config)
    metric = rf.fine_metric(y, mask, t0, config["RX_CFG"]["SEARCH_WIN"])
    listen_ant = config["RX_CFG"]["LISTEN_ANT"]
    clipped = rf.cp_clipped(clip, listen_ant, t0)
    totals = {}
    outcomes = {}
    for name, rule in rules.items():
        sync = rf.fine_search(y, mask, t0, config["RX_CFG"]["SEARCH_WIN"],
                              fine["THRESH"] / 65536.0, fine["DEAD_SHIFT"], fine["SAT_LIMIT"],
                              clip, config["ACQ_TUNE"]["CONTRAST"], final_from, clip,
                              boundary, rule, config["RX_TUNE"]["BACKOFF"],
                              config["RX_CFG"]["ANT_MASK"], metric)
        total = None
        uncharged_total = None
        if sync["pass"]:
            key = (sync["burst_mask"], sync["ifo_mask"])
            if key not in totals:
                sync["gamma"] = gamma
                rf.apply_cp(sync, rf.track_cfg(config), listen_ant, clipped)
                totals[key] = (total_offset(y, sync, config),
                               None if uncharged is None else total_offset(y, sync, uncharged))
            total, uncharged_total = totals[key]
        outcomes[name] = {"mask": sync["burst_mask"], "sat": sync["sat_mask"],
                          "kept_metric": sync["kept_metric"], "metric": sync["metric"],
                          "pass": sync["pass"], "cause": rejection(sync), "total": total,
                          "uncharged": uncharged_total, "sync": sync}
    return outcomes


CAUSES = ("fine search", "saturated or dead", "one antenna", "burst metric")


def rejection(sync):
    """Test that rejected a search, None for a received one."""
    if sync["pass"]:
        return None
    if not (sync["metric_pass"] and sync["contrast_pass"]):
        return "fine search"
    if sync["single_reject"]:
        return "one antenna"
    if sync["kept_reject"]:
        return "burst metric"
    return "saturated or dead"


def total_offset(y, sync, config):
    eps_int, _, _ = rf.receive(y, sync, config, 0, 0)
    return eps_int + sync["eps_applied"]


# -----------------------------------------------------------------------------
# One burst
# -----------------------------------------------------------------------------
SCAN, CHECK, STRONG, DRAWS = 0, 1, 2, 3
SET_NAMES = ("scan", "check", "strong", "draws")


def scan_burst(job):
    """Results of one burst as a list of dicts, one for each block phase of a draw, or
    the traceback of a crash."""
    seed, index, check, names = job
    try:
        if check == DRAWS:
            return scan_draw(seed, index, names)
        return [scan_one(seed, index, check, names)]
    except Exception:
        return [{"index": index, "check": check, "crash": traceback.format_exc()}]


def scan_draw(seed, index, names=STUDY_NAMES):
    """The draw's burst received with the loop's blocks at each of its block phases."""
    burst = draws.draw(seed, index)
    backoff = STRONG_BACKOFF + burst["spread"] // 2
    x, start, truth = draws.stimulus(burst, seed)
    head = {"index": index, "check": DRAWS, "channel": "draws",
            "level_db": burst["level_db"], "eps": truth["eps"]}
    power = np.array(truth["channel_power"])
    return [scan_input(dict(head, phase=phase), x, power, None, strong_config(backoff),
                       strong_config(backoff, 0), draws.MAX_GAIN,
                       start - nm.PREROLL + phase, start, names)
            for phase in draws.phases()]


def scan_one(seed, index, check, names=STUDY_NAMES):
    rng = np.random.default_rng([seed, int(check), index])
    if check == STRONG:
        kind = "strong"
        level_db = float(rng.uniform(*STRONG_LEVEL_DB))
        eps = float(rng.uniform(-EPS_LIMIT, EPS_LIMIT))
        x, power, spread = strong_input(rng, level_db, eps)
        config = strong_config(STRONG_BACKOFF + spread // 2)
        uncharged = strong_config(STRONG_BACKOFF + spread // 2, 0)
        before = STRONG_WORD
        attack_index = None
        first_block = LEAD - 128 - int(rng.integers(64))
    else:
        kind = CHANNELS[index % len(CHANNELS)]
        level_db = float(rng.uniform(*LEVEL_DB))
        eps = float(rng.uniform(-EPS_LIMIT, EPS_LIMIT))
        low, high = CHECK_SPAN if check else ATTACK_SPAN
        attack_index = LEAD + nm.CP + int(rng.integers(low, high + 1))
        x, power = antenna_input(rng, kind, level_db, eps)
        config = CONFIG
        uncharged = UNCHARGED
        before = GAIN_BEFORE
        first_block = None
    head = {"index": index, "check": check, "channel": kind, "level_db": level_db,
            "eps": eps, "phase": None}
    return scan_input(head, x, power, attack_index, config, uncharged, before,
                      first_block, LEAD, names)


def scan_input(head, x, power, attack_index, config, uncharged, before, first_block, lead,
               names):
    """Result of a burst that starts at sample lead of x, under an attack step at
    attack_index or, without one, under the loop's own from word before with its
    first block at first_block."""
    rules = {name: rule_of(name) for name in names}
    body = lead + nm.CP
    t0_true = body + nm.N - 1

    # Loop steps up to the freeze at the candidate. A step whose word changes on the
    # strobe of the candidate or of the three samples after it still reaches the
    # antenna, so the first pass runs the loop unfrozen to find the candidate and the
    # second cuts it there.
    steps, blocks = loop_steps(x, attack_index, t0_true + nm.CP, config, before, first_block)
    raw, clip, words, y = received(x, steps, before=before)
    peak = detection(raw, clip, words, lead) if steps else None
    attack = None if attack_index is None else attack_index - body
    if peak is None:
        if attack is None and steps:
            attack = steps[0][0] - body
        result = dict(head, attack=attack, missed=True, rules={})
        for variant in VARIANTS:
            result.update({f"mask_{variant}": 0, f"pass_{variant}": False,
                           f"total_{variant}": None})
        result.update({name: None for name in SPAN_FIELDS})
        return result
    candidate = peak[3]
    steps, blocks = loop_steps(x, attack_index, candidate + 1, config, before, first_block)
    raw, clip, words, y = received(x, steps, before=before)
    peak = detection(raw, clip, words, lead)
    if peak is None or peak[3] != candidate:
        raise RuntimeError(f"candidate moved from {candidate} once the loop froze there")
    t0 = peak[0]
    if attack is None:
        attack = steps[0][0] - body

    # The boundary that the float chain finds from the gain words must be the one of
    # the burst's gain log
    log, _ = bt.burst_gain_log(steps, t0)
    valid, logged = bt.overdrive_boundary(log, config["AGC_CFG"]["TARGET"])
    logged = logged if valid else None
    boundary = rf.overdrive_start(words, t0, config)
    if boundary != logged:
        raise RuntimeError(f"overdrive boundary {boundary} from the gain words against "
                           f"{logged} from the gain log {log}")

    mask = search_mask(raw, steps, blocks, t0, config)
    result = dict(head, attack=attack, steps=len(log), t0=t0 - t0_true, missed=False,
                  search_mask=mask)
    syncs = {}
    for name, rule in (("rule", bt.SATURATION_RULE), ("previous", bt.PREVIOUS_RULE)):
        sync, total = acquire(y, clip, words, mask, peak, rule, config)
        syncs[name] = sync
        result.update({f"mask_{name}": sync["burst_mask"], f"sat_{name}": sync["sat_mask"],
                       f"dead_{name}": sync["dead_mask"],
                       f"pass_{name}": sync["pass"], f"total_{name}": total,
                       f"mask_uncharged_{name}": sync["burst_mask"],
                       f"pass_uncharged_{name}": sync["pass"],
                       f"total_uncharged_{name}": total_offset(y, sync, uncharged)
                       if sync["pass"] else None})
    sync, _ = acquire(y, clip, words, mask, peak, bt.PREVIOUS_RULE, config, third=False)
    result.update({"mask_basic": sync["burst_mask"], "sat_basic": sync["sat_mask"],
                   "pass_basic": sync["pass"]})
    outcomes = acquire_rules(y, clip, words, mask, peak, rules, config)
    result["rules"] = {name: {key: value for key, value in outcome.items() if key != "sync"}
                       for name, outcome in outcomes.items()}

    # The same detection, gain steps and clip flags on samples that are not limited
    # to 12 bits, so that the saturation tests decide as on the 12-bit samples. The
    # detector's gamma enters the fraction only when no sample of its window clipped.
    _, _, _, free = received(x, steps, saturate=False, before=before)
    for name, rule in (("rule", bt.SATURATION_RULE), ("previous", bt.PREVIOUS_RULE)):
        sync, total = acquire(free, clip, words, mask, peak, rule, config)
        result.update({f"mask_unlimited_{name}": sync["burst_mask"],
                       f"pass_unlimited_{name}": sync["pass"],
                       f"total_unlimited_{name}": total})

    # Span counts, and the circumstances of the offset under each rule
    d = syncs["rule"]["timing_index"]
    early, height = span_counts(clip, log, d)
    backoff = config["RX_TUNE"]["BACKOFF"]
    result.update({
        "timing": d - body, "early": early, "height": height,
        "prefix": int(np.max(np.sum(clip[:, d - nm.CP + 1:d + 1], axis=1))),
        "overdrive": max(syncs["previous"]["overdrive_clip_count"]),
        "counts": syncs["previous"]["overdrive_clip_count"],
        "clean": mask == config["RX_CFG"]["ANT_MASK"] and
        not np.any(clip[:, d - backoff:d + 1024])})
    for name, sync in syncs.items():
        taken = [a for a in range(nm.NUM_ANT) if (sync["burst_mask"] >> a) & 1]
        suffix = "" if name == "rule" else f"_{name}"
        result.update({
            f"antennas{suffix}": len(taken),
            f"weakest{suffix}": float(10.0 * np.log10(min(power[taken]))) if taken else None,
            f"window{suffix}": int(max(np.sum(clip[a, d - backoff:d + 1]) for a in taken))
            if taken else None,
            f"before{suffix}": max(syncs["previous"]["overdrive_clip_count"][a]
                                   for a in taken) if taken else None})
    return result


def label(result):
    """Set letter and burst index, with the block phase of a draw."""
    phase = result.get("phase")
    return f"{result['channel'][0]}{result['index']}" + \
        ("" if phase is None else f"/{phase}")


def offset_error(total, eps):
    return abs((total - eps + nm.N / 2) % nm.N - nm.N / 2)


def result_line(result):
    """One tab-separated line of a result. Raises when a field is missing or not a
    number, so that a burst without a whole result fails the run. A burst that was not
    detected has no span fields, and one with an empty burst mask no weakest antenna
    and no count before the span."""
    values = []
    for name in FIELDS:
        value = result.get(name) if name.startswith("wrong") else result[name]
        if name in SPAN_FIELDS + ("phase", "attack") and value is None and \
                (result["missed"] or name == "phase"):
            values.append("-")
        elif name in ("weakest", "window") and result["antennas"] == 0 and value is None:
            values.append("-")
        elif name.startswith("wrong"):
            variant = name.split("_", 1)[1]
            values.append("-" if result[f"total_{variant}"] is None
                          else str(int(wrong(result, variant))))
        elif name.startswith("total"):
            values.append("-" if value is None else f"{float(value):+.4f}")
            if value is not None and not np.isfinite(value):
                raise ValueError(f"burst {result['index']}: {name} is {value}")
        elif name in ("level_db", "eps", "weakest"):
            values.append(f"{float(value):.3f}")
        elif name.startswith("mask"):
            values.append(f"{int(value):x}")
        elif name == "channel":
            values.append(str(value))
        else:
            values.append(str(int(value)))
    return "\t".join(values)


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------
def wrong(result, variant):
    total = result[f"total_{variant}"]
    return total is not None and offset_error(total, result["eps"]) > WRONG_LIMIT


def integer_wrong(result, variant):
    total = result[f"total_{variant}"]
    return total is not None and offset_error(total, result["eps"]) >= 0.5


def channel_table(results, kinds=SETS):
    lines = ["Bursts by set and variant, with the model's saturation rule (rule) and "
             "with the three tests alone (previous)",
             f"{'set':10} {'samples':12} {'rule':8} {'bursts':>6} {'missed':>6} "
             f"{'rejected':>8} {'empty':>6} {'received':>8} {'wrong':>6} {'wrong %':>7} "
             f"{'integer':>7}"]
    for kind in kinds:
        rows = [r for r in results if kind in ("all", r["channel"])]
        missed = sum(r["missed"] for r in rows)
        for variant in VARIANTS:
            taken = [r for r in rows if r[f"pass_{variant}"]]
            rejected = len(rows) - missed - len(taken)
            empty = sum(not r["missed"] and r[f"mask_{variant}"] == 0 for r in rows)
            bad = sum(wrong(r, variant) for r in taken)
            share = 100.0 * bad / len(taken) if taken else 0.0
            integer = sum(integer_wrong(r, variant) for r in taken)
            samples, tests = VARIANT_LABELS[variant]
            lines.append(f"{kind:10} {samples:12} {tests:8} {len(rows):6d} {missed:6d} "
                         f"{rejected:8d} {empty:6d} {len(taken):8d} {bad:6d} {share:6.1f}% "
                         f"{integer:7d}")
    return lines


def band_label(band):
    low, high = band
    if low is None:
        return "none above" if high == 0 else f"below {high + 1}"
    if high is None:
        return f"{low} and more"
    return f"{low}" if low == high else f"{low} to {high}"


def in_band(value, band):
    low, high = band
    low = -np.inf if low is None else low
    high = np.inf if high is None else high
    return low <= value <= high


def band_table(results, key, bands, title):
    lines = [f"Wrong offsets of received bursts by {title}, wrong of received",
             f"{title:28} {'flat rule':>12} {'flat prev':>12} {'mp rule':>12} {'mp prev':>12}"]
    for band in bands:
        cells = []
        for kind in CHANNELS:
            rows = [r for r in results if r["channel"] == kind and not r["missed"]
                    and in_band(r[key], band)]
            for variant in ("rule", "previous"):
                taken = [r for r in rows if r[f"pass_{variant}"]]
                bad = sum(wrong(r, variant) for r in taken)
                cells.append(f"{bad} of {len(taken)}")
        lines.append(f"{band_label(band):28} " + " ".join(f"{c:>12}" for c in cells))
    return lines


def attack_table(results):
    lines = ["Received bursts by attack position, received of detected",
             f"{'attack, samples into symbol':28} {'flat rule':>12} {'flat prev':>12} "
             f"{'mp rule':>12} {'mp prev':>12}"]
    for band in ATTACK_BANDS:
        cells = []
        for kind in CHANNELS:
            rows = [r for r in results if r["channel"] == kind and not r["missed"]
                    and in_band(r["attack"], band)]
            for variant in ("rule", "previous"):
                taken = sum(r[f"pass_{variant}"] for r in rows)
                cells.append(f"{taken} of {len(rows)}")
        lines.append(f"{band_label(band):28} " + " ".join(f"{c:>12}" for c in cells))
    return lines


def antenna_table(results, variant):
    suffix = "" if variant == "rule" else f"_{variant}"
    lines = [f"Wrong offsets with the {RULE_LABELS[variant]} by antennas in the burst mask, "
             "wrong of received, and wrong on samples not limited to 12 bits",
             f"{'antennas':28} {'flat':>12} {'unlim wrong':>12} {'mp':>12} "
             f"{'unlim wrong':>12}"]
    for count in range(1, nm.NUM_ANT + 1):
        cells = []
        for kind in CHANNELS:
            taken = [r for r in results if r["channel"] == kind and r[f"pass_{variant}"]
                     and r[f"antennas{suffix}"] == count]
            cells.append(f"{sum(wrong(r, variant) for r in taken)} of {len(taken)}")
            cells.append(str(sum(wrong(r, f"unlimited_{variant}") for r in taken)))
        lines.append(f"{count:<28d} " + " ".join(f"{c:>12}" for c in cells))
    return lines


def miss_kind(result, variant):
    """Kind of a wrong offset. A miss under half a spacing has the integer right. An
    integer miss that the same burst avoids on unlimited samples is put down to
    clipping, the others go by the antennas they were received on."""
    antennas = result["antennas" if variant == "rule" else f"antennas_{variant}"]
    if offset_error(result[f"total_{variant}"], result["eps"]) < 0.5:
        return "fraction, integer right"
    if not wrong(result, f"unlimited_{variant}"):
        return "integer, clipping"
    if antennas == 1:
        return "integer, one antenna"
    if antennas == 2:
        return "integer, two antennas"
    return "integer, three or more"


MISS_KINDS = ("fraction, integer right", "integer, clipping", "integer, one antenna",
              "integer, two antennas", "integer, three or more")


def miss_table(results, variant):
    suffix = "" if variant == "rule" else f"_{variant}"
    bad = [r for r in results if r[f"pass_{variant}"] and wrong(r, variant)]
    lines = [f"Wrong offsets with the {RULE_LABELS[variant]} by kind, and of them right on "
             "samples not limited to 12 bits",
             f"{'kind':28} {'flat':>8} {'unlim right':>11} {'mp':>8} {'unlim right':>11} "
             f"{'strong':>8} {'unlim right':>11} {'draws':>8} {'unlim right':>11}"]
    for kind in MISS_KINDS:
        cells = []
        for channel in SETS:
            rows = [r for r in bad if r["channel"] == channel and miss_kind(r, variant) == kind]
            cells.append(f"{len(rows):8d}")
            cells.append(f"{sum(not wrong(r, f'unlimited_{variant}') for r in rows):11d}")
        lines.append(f"{kind:28} " + " ".join(cells))
    lines += ["", f"Wrong offsets with the {RULE_LABELS[variant]}, burst by burst (attack in "
              "samples into the training symbol, antennas received and saturated, weakest antenna "
              "in dB against the mean channel power, largest clip counts of the burst-mask "
              "antennas in d^ - BACKOFF .. d^ and before the overdrive boundary, miss in "
              "spacings, offset on unlimited samples and with IFO_CHARGE 0)",
              f"{'burst':>9} {'set':10} {'attack':>6} {'ant':>3} {'sat':>3} "
              f"{'weakest':>7} {'window':>6} {'before':>6} {'miss':>6} {'unlim':>6} "
              f"{'charge0':>7}  kind"]
    for r in sorted(bad, key=lambda r: (r["check"], r["index"], r.get("phase") or 0)):
        saturated = bin(r[f"sat_{variant}"]).count("1")
        lines.append(f"{label(r)[1:]:>9} {r['channel']:10} {r['attack']:6d} "
                     f"{r['antennas' + suffix]:3d} {saturated:3d} {r['weakest' + suffix]:7.1f} "
                     f"{r['window' + suffix]:6d} {r['before' + suffix]:6d} "
                     f"{offset_error(r[f'total_{variant}'], r['eps']):6.3f} "
                     f"{'wrong' if wrong(r, f'unlimited_{variant}') else 'right':>6} "
                     f"{'wrong' if wrong(r, f'uncharged_{variant}') else 'right':>7}  "
                     f"{miss_kind(r, variant)}")
    return lines


def rule_check(results):
    """The third test only adds antennas, each with more than the limit of clips
    before the overdrive boundary. The rule saturates every antenna that the previous
    rule saturates, and otherwise only takes antennas out of its burst mask or rejects
    the burst. The exception is an antenna that the previous rule found dead, which
    the rule may keep once it has saturated another antenna, because the saturated
    antennas leave the dead test's reference. A burst that both receive on the same
    antennas has the same offset."""
    failures = []
    for r in results:
        if r["missed"]:
            continue
        added = r["sat_previous"] & ~r["sat_basic"]
        dropped = r["sat_basic"] & ~r["sat_previous"]
        light = [a for a in range(nm.NUM_ANT)
                 if (added >> a) & 1 and r["counts"][a] <= bt.OVERDRIVE_CLIP_LIMIT]
        if dropped or light:
            failures.append(f"burst {r['index']} ({r['channel']}): saturated "
                            f"{r['sat_previous']:x} with three tests against "
                            f"{r['sat_basic']:x}, clips before the boundary {r['counts']}")
        cleared = r["sat_previous"] & ~r["sat_rule"]
        widened = r["mask_rule"] & ~r["mask_previous"]
        dropped_reference = widened == (widened & r["dead_previous"]) and \
            (r["sat_rule"] & ~r["sat_previous"]) != 0
        same = r["pass_rule"] and r["pass_previous"] and \
            r["mask_rule"] == r["mask_previous"]
        if cleared or (widened and not dropped_reference) or \
                (r["pass_rule"] and not r["pass_previous"] and not dropped_reference) or \
                (same and r["total_rule"] != r["total_previous"]):
            failures.append(f"burst {r['index']} ({r['channel']}): mask {r['mask_rule']:x} "
                            f"saturated {r['sat_rule']:x} with the rule against "
                            f"{r['mask_previous']:x} saturated {r['sat_previous']:x} dead "
                            f"{r['dead_previous']:x}, pass {r['pass_rule']} against "
                            f"{r['pass_previous']}, offsets {r['total_rule']} and "
                            f"{r['total_previous']}")
    return failures


def revived(results):
    """Bursts that the rule receives on an antenna the previous rule found dead."""
    return [r for r in results if not r["missed"] and r["pass_rule"]
            and r["mask_rule"] & r["dead_previous"]]


def self_check(results):
    """Bursts whose attack step precedes the span leave the overdrive boundary before
    it, so the third test must reject no antenna of them."""
    failures = []
    for r in results:
        if r["missed"]:
            failures.append(f"burst {r['index']}: not detected")
            continue
        if r["overdrive"] != 0:
            failures.append(f"burst {r['index']}: {r['overdrive']} clips before the "
                            f"overdrive boundary with the attack at {r['attack']}")
        if r["mask_previous"] != r["mask_basic"] or r["pass_previous"] != r["pass_basic"]:
            failures.append(f"burst {r['index']}: mask {r['mask_previous']:x} with three "
                            f"tests against {r['mask_basic']:x} with tests 1 and 2")
    return failures


# -----------------------------------------------------------------------------
# Rules compared
# -----------------------------------------------------------------------------
def rule_wrong(result, name, integer=False):
    outcome = result["rules"][name]
    if outcome["total"] is None:
        return False
    miss = offset_error(outcome["total"], result["eps"])
    return miss >= 0.5 if integer else miss > WRONG_LIMIT


def rule_table(results, names):
    """Rejected, received and wrong offsets of received bursts by rule and set, and
    the bursts wrong with the previous rule that each rule still leaves wrong."""
    sets = [(kind, [r for r in results if r["channel"] == kind and not r["missed"]])
            for kind in SETS]
    sets = [(kind, rows) for kind, rows in sets if rows]
    header = f"{'rule':18}" + "".join(f" {kind[:9]:>9} {'rej':>5} {'recv':>5} {'wrong':>5} "
                                      f"{'int':>4}" for kind, _ in sets)
    lines = ["Detected bursts by saturation rule: rejected, received, wrong offsets of those "
             "received (total and integer)", header]
    for name in names:
        cells = []
        for kind, rows in sets:
            taken = [r for r in rows if r["rules"][name]["pass"]]
            cells.append(f" {len(rows):9d} {len(rows) - len(taken):5d} {len(taken):5d} "
                         f"{sum(rule_wrong(r, name) for r in taken):5d} "
                         f"{sum(rule_wrong(r, name, True) for r in taken):4d}")
        lines.append(f"{name:18}" + "".join(cells))
    lines += ["", "Wrong offsets with each rule, burst by burst (miss in spacings)"]
    for name in names:
        if name == "previous":
            continue
        bad = [r for _, rows in sets for r in rows
               if r["rules"][name]["pass"] and rule_wrong(r, name)]
        misses = [f"{label(r)} {offset_error(r['rules'][name]['total'], r['eps']):.3f}"
                  for r in bad]
        lines.append(f"{name:18} " + (", ".join(misses) if misses else "none"))
    lines += ["", "Bursts of the flat, multipath and strong sets wrong with the previous rule "
              "and still wrong with each rule (* rejected)"]
    before = [r for kind, rows in sets for r in rows
              if kind != "draws" and rule_wrong(r, "previous")]
    lines.append(f"{'rule':18} " + " ".join(f"{label(r):>6}" for r in before))
    for name in names:
        marks = []
        for r in before:
            outcome = r["rules"][name]
            marks.append("*" if not outcome["pass"] else
                         "wrong" if rule_wrong(r, name) else "right")
        lines.append(f"{name:18} " + " ".join(f"{m:>6}" for m in marks))
    return lines


def cause_table(results, name):
    """Bursts that the previous rule receives and a rule rejects, by the test that
    rejects them, and of them those the previous rule receives right."""
    lines = [f"Bursts received with the previous rule and rejected with {name}, by test, "
             "and of them right with the previous rule",
             f"{'test':28}" + "".join(f" {kind:>10} {'right':>6}" for kind in SETS)]
    for cause in CAUSES:
        cells = []
        for kind in SETS:
            rows = [r for r in results if r["channel"] == kind and not r["missed"]
                    and r["rules"]["previous"]["pass"] and r["rules"][name]["cause"] == cause]
            cells.append(f" {len(rows):10d} {sum(not rule_wrong(r, 'previous') for r in rows):6d}")
        lines.append(f"{cause:28}" + "".join(cells))
    return lines


def clean_check(results):
    """A burst with no clip in the training symbol's FFT window or span and every
    antenna in the search mask must come out of every rule as of the previous one."""
    failures = []
    count = 0
    for r in results:
        if r["missed"] or not r["clean"]:
            continue
        count += 1
        reference = r["rules"]["previous"]
        for name, outcome in r["rules"].items():
            if (outcome["mask"], outcome["pass"], outcome["total"]) != \
                    (reference["mask"], reference["pass"], reference["total"]):
                failures.append(f"burst {r['index']} ({r['channel']}) without clips: rule "
                                f"{name} gives mask {outcome['mask']:x} against "
                                f"{reference['mask']:x}")
    return count, failures


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
def run(seed, count, check, jobs, names):
    work = [(seed, index, check, names) for index in range(count)]
    with multiprocessing.get_context("fork").Pool(jobs) as pool:
        return [r for results in pool.map(scan_burst, work, chunksize=8) for r in results]


def main(argv):
    parser = argparse.ArgumentParser()
    parser.add_argument("--bursts", type=int, default=2400)
    parser.add_argument("--check-bursts", type=int, default=240)
    parser.add_argument("--strong-bursts", type=int, default=480)
    parser.add_argument("--draws", type=int, default=1600,
                        help="draws of clip_draws.py, each at every block phase")
    parser.add_argument("--rules", default=None,
                        help="comma-separated rules to tabulate, 'study' for the study's "
                        "list, 'all' for every one")
    parser.add_argument("--seed", type=int, default=29)
    parser.add_argument("--draw-seed", type=int, default=draws.SEED)
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--output", default=None, help="folder for the result lines")
    args = parser.parse_args(argv[1:])

    started = time.time()
    names = {None: RULE_NAMES, "study": STUDY_NAMES, "all": tuple(every_name())}.get(
        args.rules) or tuple(args.rules.split(","))
    names = tuple(dict.fromkeys(("previous",) + names))
    results = run(args.seed, args.bursts, SCAN, args.jobs, names)
    checks = run(args.seed, args.check_bursts, CHECK, args.jobs, names)
    strong = run(args.seed, args.strong_bursts, STRONG, args.jobs, names)
    drawn = run(args.draw_seed, args.draws, DRAWS, args.jobs, names)
    crashes = [r for r in results + checks + strong + drawn if "crash" in r]
    failures = [f"burst {r['index']} ({SET_NAMES[r['check']]}) crashed:\n{r['crash']}"
                for r in crashes]
    kept = [r for r in results if "crash" not in r]
    checked = [r for r in checks if "crash" not in r]
    strong = [r for r in strong if "crash" not in r] + \
        [r for r in drawn if "crash" not in r]

    lines = []
    for r in kept + checked + strong:
        try:
            lines.append(result_line(r))
        except (KeyError, TypeError, ValueError) as error:
            failures.append(f"burst {r.get('index')}: no result line ({error!r})")
    if args.output:
        os.makedirs(args.output, exist_ok=True)
        with open(os.path.join(args.output, "bursts.txt"), "w") as handle:
            handle.write("\t".join(FIELDS) + "\n")
            handle.write("\n".join(lines) + "\n")

    margin = bt.overdrive_margin(CONFIG["AGC_CFG"]["TARGET"])
    report = [f"Clip scan of the float model: {args.bursts} bursts, seed {args.seed}, "
              f"{LEVEL_DB[0]:.0f} to {LEVEL_DB[1]:.0f} dB above TARGET at {SNR_DB:.0f} dB SNR, "
              f"eps in -{EPS_LIMIT:.0f}..{EPS_LIMIT:.0f}, attack of {-ATTACK_DB} dB "
              f"{-ATTACK_SPAN[0]} samples before to {ATTACK_SPAN[1]} into the training symbol, "
              f"H {margin} dB, wrong when the total offset misses by more than "
              f"{WRONG_LIMIT} spacings. Strong set: {args.strong_bursts} bursts "
              f"{STRONG_LEVEL_DB[0]:.0f} to {STRONG_LEVEL_DB[1]:.0f} dB above TARGET on a "
              f"channel of {STRONG_TAPS[0]} to {STRONG_TAPS[1]} taps drawn for each antenna "
              f"over {STRONG_SPREAD[0]} to {STRONG_SPREAD[1]} samples, MAX_STEP 1, the loop's "
              f"own attack, BACKOFF {STRONG_BACKOFF} plus half the spread. Draws: "
              f"{args.draws} draws of clip_draws.py, seed {args.draw_seed}, each received "
              f"with the loop's first block at {len(draws.phases())} phases. The rule is the "
              f"model's saturation rule ({DESIGN_NAME}), previous the three tests alone.", ""]
    report += channel_table(kept + strong) + [""]
    report += band_table(kept, "overdrive", OVERDRIVE_BANDS, "largest overdrive count") + [""]
    report += band_table(kept, "height", HEIGHT_BANDS, "highest period above final, dB") + [""]
    report += band_table(kept, "early", EARLY_BANDS, "largest early count") + [""]
    report += attack_table(kept) + [""]
    for variant in ("rule", "previous"):
        report += antenna_table(kept, variant) + [""]
        report += miss_table(kept + strong, variant) + [""]
    report += rule_table(kept + strong, names) + [""]
    for name in RULE_NAMES[1:]:
        if name in names:
            report += cause_table(kept + strong, name) + [""]
    clean, clean_failures = clean_check(kept + checked + strong)
    report.append(f"Bursts without clips in the FFT window and span: {clean}, changed by a "
                  f"rule: {len(clean_failures)}")
    failures += clean_failures
    kept_dead = revived(kept + checked + strong)
    report.append(f"Bursts received by the rule on an antenna dead with the previous rule: "
                  f"{len(kept_dead)}" + "".join(
                      f", {label(r)} on {r['mask_rule']:x} against {r['mask_previous']:x} "
                      f"({'wrong' if wrong(r, 'rule') else 'right'})" for r in kept_dead))
    check_failures = self_check(checked)
    prefixed = sum(not r["missed"] and r["prefix"] > 0 for r in checked)
    report.append(f"Self-check: {len(checked)} bursts with the attack "
                  f"{-CHECK_SPAN[0]} to {-CHECK_SPAN[1]} samples before the training symbol, "
                  f"{prefixed} of them with clips in the cyclic prefix, "
                  f"{len(check_failures)} failures")
    failures += check_failures + rule_check(kept + checked + strong)
    report.append(f"Time {time.time() - started:.1f} s with {args.jobs} processes")
    text = "\n".join(report)
    print(text)
    if args.output:
        with open(os.path.join(args.output, "clip_scan.txt"), "w") as handle:
            handle.write(text + "\n")
    if failures:
        print("\n".join(["FAIL"] + failures))
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
