#!/usr/bin/env python3
# =============================================================================
# gen.py : gain logs, capture reads and corrected samples
# =============================================================================
import math
import os
import random
import sys

SEED = 7200
MASK = (1 << 32) - 1
HALF = 1 << 31
NUM_ANT = 4
LOG_DEPTH = 21
CLIP_VALUES = (-2048, 2047)


def sat(value, low, high):
    return max(low, min(high, value))


def sat16(value):
    return sat(value, -32768, 32767)


def gain(step_db):
    return math.floor((1 << 14) * 10.0 ** (step_db / 20.0) + 0.5)


# -----------------------------------------------------------------------------
# Gain periods
# -----------------------------------------------------------------------------
def period(t, steps):
    """Number of logged steps at or before sample t, modulo 2^32."""
    return sum(1 for index, _ in steps if ((t - index) & MASK) < HALF)


def period_gain(k, steps):
    """Steps after period k, summed exactly and saturated once."""
    return sat(sum(size for _, size in steps[k:]), -32, 31)


def period_dc(k, steps, dc, dc_scaled):
    if k == len(steps) or not dc_scaled:
        return list(dc)
    scale = gain(min(-period_gain(k, steps), 31))
    return [(sat16((re * scale + (1 << 13)) >> 14), sat16((im * scale + (1 << 13)) >> 14))
            for re, im in dc]


def correct(t, raw, burst):
    steps = burst["steps"]
    k = period(t, steps)
    scale = gain(period_gain(k, steps))
    dc = period_dc(k, steps, burst["dc"], burst["dc_scaled"])
    out = []
    for ant in range(NUM_ANT):
        re, im = raw[ant]
        gain_corr, phase_corr = burst["corr"][ant]
        d_re = 16 * re - dc[ant][0]
        d_im = 16 * im - dc[ant][1]
        im1 = (gain_corr * d_im + phase_corr * d_re + (1 << 13)) >> 14
        re2 = (d_re * scale + (1 << 13)) >> 14
        im2 = (im1 * scale + (1 << 13)) >> 14
        clip = int(re in CLIP_VALUES or im in CLIP_VALUES)
        out.append((sat16(re2), sat16(im2), clip))
    return out


# -----------------------------------------------------------------------------
# Coefficient record of a burst, newest step first
# -----------------------------------------------------------------------------
def junk_dc(rng):
    return [(rng.randrange(-32768, 32768), rng.randrange(-32768, 32768)) for _ in range(NUM_ANT)]


def cond_record(burst, rng):
    steps = burst["steps"]
    count = len(steps)
    dc = burst["dc"]
    scaled = burst["dc_scaled"]
    if count:
        newest = (1, steps[-1][0], period_gain(count - 1, steps),
                  period_dc(count - 1, steps, dc, scaled))
    else:
        newest = (0, rng.randrange(1 << 32), rng.randrange(-32, 32), junk_dc(rng))
    earlier = []
    for entry in range(LOG_DEPTH - 1):
        k = count - 2 - entry
        if k >= 0:
            earlier.append((1, steps[k][0], period_gain(k, steps),
                            period_dc(k, steps, dc, scaled)))
        else:
            # unused entries hold values that would move the samples
            near = steps[0][0] if steps else burst["centre"]
            earlier.append((0, (near + rng.randrange(-50, 50)) & MASK, rng.randrange(-32, 32),
                            junk_dc(rng)))
    fields = [newest[0], newest[1], newest[2]]
    for pair in dc + newest[3] + burst["corr"]:
        fields += list(pair)
    for valid, index, gain_db, entry_dc in earlier:
        fields += [valid, index, gain_db]
        for pair in entry_dc:
            fields += list(pair)
    return fields


# -----------------------------------------------------------------------------
# Bursts
# -----------------------------------------------------------------------------
def raw_value(rng):
    if rng.random() < 0.08:
        return rng.choice(CLIP_VALUES)
    return rng.randrange(-2048, 2048)


def make_burst(rng, name, start, sizes, parity=None, spacing=(66, 300), dc_scaled=1,
               wide=False):
    """Steps in sample order from start, each at an odd or even index as asked."""
    steps = []
    index = start
    for number, size in enumerate(sizes):
        if number:
            index += rng.randrange(*spacing)
        want = parity[number % len(parity)] if parity else None
        if want is not None and index % 2 != want:
            index += 1
        steps.append((index & MASK, size))
    if wide:
        dc = junk_dc(rng)
        corr = [(rng.randrange(-32768, 32768), rng.randrange(-32768, 32768))
                for _ in range(NUM_ANT)]
    else:
        dc = [(rng.randrange(-3000, 3000), rng.randrange(-3000, 3000)) for _ in range(NUM_ANT)]
        corr = [(16384 + rng.randrange(-2000, 2000), rng.randrange(-1500, 1500))
                for _ in range(NUM_ANT)]
    return {"name": name, "steps": steps, "dc": dc, "corr": corr, "dc_scaled": dc_scaled,
            "centre": start & MASK}


def bursts(rng):
    odd, even = (1,), (0,)
    plan = [
        make_burst(rng, "no_step", 5000, []),
        make_burst(rng, "one_odd_scaled", 7001, [8], odd),
        make_burst(rng, "one_even_plain", 9000, [-12], even, dc_scaled=0),
        make_burst(rng, "attack_odd_scaled", 20001, [8, 8, 8, 8, 3], odd),
        make_burst(rng, "attack_even_scaled", 30000, [8, 8, 8, 8, 3], even),
        make_burst(rng, "attack_odd_plain", 40001, [8, 8, 8, 8, 3], odd, dc_scaled=0),
        make_burst(rng, "mixed_plain", 50000, [-6, 4, -32, 9, 31, -3], (0, 1), dc_scaled=0),
        make_burst(rng, "full_log", 60000, [rng.choice((-32, -20, -9, 6, 17, 31))
                                            for _ in range(LOG_DEPTH)], (1, 0, 0, 1)),
        make_burst(rng, "wrap", (1 << 32) - 700, [-5, 7, -9, 11, -13, 15], (1, 0, 1)),
        make_burst(rng, "adjacent", 90000, [3, -4, 5, -6, 7, -8, 9, -10], None, (1, 4)),
        make_burst(rng, "wide_odd", 100001, [-32, 31, 25], odd, wide=True),
        make_burst(rng, "wide_even_plain", 110000, [31, 31, -32], even, dc_scaled=0, wide=True),
    ]
    for number in range(12):
        count = rng.randrange(0, LOG_DEPTH + 1)
        sizes = [rng.randrange(-32, 32) for _ in range(count)]
        plan.append(make_burst(rng, f"random_{number}", rng.randrange(1 << 32), sizes,
                               dc_scaled=rng.randrange(2), wide=rng.random() < 0.3))
    return plan


def sample_indices(rng, burst, pair):
    """Samples at and around every step, across the span and far from it."""
    steps = burst["steps"]
    anchors = [index for index, _ in steps] or [burst["centre"]]
    chosen = []
    for anchor in anchors:
        for offset in range(-4, 4):
            chosen.append((anchor + offset) & MASK)
    first = anchors[0]
    span = (anchors[-1] - first) & MASK
    for _ in range(30):
        chosen.append((first + rng.randrange(-300, span + 300)) & MASK)
    for offset in (-(1 << 30), 1 << 30, -(1 << 20), 1 << 20):
        chosen.append((first + offset) & MASK)
    if pair:
        chosen = sorted(set(index & ~1 & MASK for index in chosen))
    else:
        chosen = sorted(set(chosen))
    rng.shuffle(chosen)
    return chosen


def write(path, plan, rng, samples):
    lines = [str(len(plan))]
    inputs = 0
    for burst in plan:
        indices = sample_indices(rng, burst, samples == 2)
        lines.append(" ".join(str(value) for value in [len(indices)] + cond_record(burst, rng)))
        for index in indices:
            lost = int(rng.random() < 0.1)
            fields = [index, lost]
            expected = []
            for sample in range(samples):
                raw = [(raw_value(rng), raw_value(rng)) for _ in range(NUM_ANT)]
                for pair in raw:
                    fields += list(pair)
                expected += correct((index + sample) & MASK, raw, burst)
            for values in expected:
                fields += list(values)
            lines.append(" ".join(str(value) for value in fields))
        inputs += len(indices)
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")
    return inputs


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = random.Random(SEED)
    plan = bursts(rng)
    for name, samples in (("reader", 1), ("search", 2)):
        inputs = write(os.path.join(outdir, f"condition_{name}.txt"), plan, rng, samples)
        print(f"{name}: {len(plan)} bursts, {inputs} inputs")


if __name__ == "__main__":
    main()
