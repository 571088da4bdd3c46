#!/usr/bin/env python3
# =============================================================================
# ifo_charge.py : integer-offset errors of the float model by charge weight
# =============================================================================

import argparse
import sys

import numpy as np

import bittrue as bt
import channel as ch
import numerology as nm
import rx_float as rf
import transmitter as tx

WEIGHTS = (0, 2, 4, 6, 8)
SNRS_DB = (10, 20, 30)
CHANNELS = ("flat", "multipath4", "edge_fade")
LEVEL_DBFS = -15.0
LEAD = 2048
TAIL = 512
EDGE_FREQS = (72, 440, -72, -440)


# -----------------------------------------------------------------------------
# One burst through the channel
# -----------------------------------------------------------------------------
def edge_faded(delays, gains):
    """Combined channel power at a training run edge at least 6 dB below its mean."""
    response = np.zeros((nm.NUM_ANT, nm.N), dtype=complex)
    for d, g in zip(delays, gains.T):
        response += g[:, None] * np.exp(-2j * np.pi * np.arange(nm.N) * d / nm.N)[None, :]
    combined = np.sum(np.abs(response) ** 2, axis=0)
    edges = np.array(EDGE_FREQS) % nm.N
    return np.min(combined[edges]) < 0.25 * np.mean(combined)


def taps(rng, kind):
    """Delays and gains[ant, tap] with unit mean power per antenna."""
    if kind == "flat":
        gains = (rng.standard_normal((nm.NUM_ANT, 1))
                 + 1j * rng.standard_normal((nm.NUM_ANT, 1))) / np.sqrt(2.0)
        return np.array([0]), gains
    while True:
        delays, gains = ch.channel_taps(rng, {"type": "multipath4"})
        if kind == "multipath4" or edge_faded(delays, gains):
            return delays, gains


def training_spectrum(rng, kind, snr_db, eps):
    """Float training spectrum after fine timing and fractional derotation."""
    samples, _, _ = tx.make_burst(rng, 0, 1)
    level = ch.level_to_rms(LEVEL_DBFS)
    delays, gains = taps(rng, kind)
    length = LEAD + samples.size + int(delays.max()) + TAIL
    y = np.zeros((nm.NUM_ANT, length), dtype=complex)
    for a in range(nm.NUM_ANT):
        for d, g in zip(delays, gains[a]):
            y[a, LEAD + d:LEAD + d + samples.size] += g * level * samples
    n = np.arange(length)
    y *= np.exp(2j * np.pi * eps * (n - LEAD) / nm.N)[None, :]
    noise_rms = level / 10.0 ** (snr_db / 20.0)
    y += noise_rms * (rng.standard_normal(y.shape) + 1j * rng.standard_normal(y.shape)) \
        / np.sqrt(2.0)
    t0 = LEAD + nm.SYM - 1 + int(delays.min())
    sync = rf.fine_search(y, 0xF, t0)
    probe = rf.Receiver(y, sync, sync["burst_mask"], 0, 0, 0)
    return probe.window(0, 0.0, -sync["eps_frac"] / nm.N), sync, t0 - (nm.N - 1)


# -----------------------------------------------------------------------------
# Statistics
# -----------------------------------------------------------------------------
def measure(kind, snr_db, count, seed, ifo_range, dc_rule="neighbour"):
    rng = np.random.default_rng(seed)
    shifts = bt.ifo_shifts(ifo_range)
    wrong = {w: 0 for w in WEIGHTS}
    timing_misses = 0
    high = min(ifo_range, 511)
    for _ in range(count):
        eps_int = int(rng.integers(-ifo_range, high + 1))
        eps = eps_int + float(rng.uniform(-0.5, 0.5))
        spectrum, sync, timing_index = training_spectrum(rng, kind, snr_db, eps)
        if not -216 <= sync["timing_index"] - timing_index <= 8:
            timing_misses += 1
        lam, z = bt.ifo_terms(bt.log_energy(spectrum, sync["burst_mask"]), shifts, dc_rule)

        # Right when the integer step matches the reported fraction, which may wrap near 0.5
        target = eps - sync["eps_frac"]
        for w in WEIGHTS:
            decided, _ = bt.ifo_decide(lam, z, shifts, w)
            wrong[w] += abs((decided - target + 512) % nm.N - 512) >= 0.5
    return wrong, timing_misses


def main(argv):
    parser = argparse.ArgumentParser()
    parser.add_argument("--bursts", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--ifo-range", type=int, default=512)
    parser.add_argument("--dc-rule", choices=("drop", "neighbour"), default="neighbour")
    args = parser.parse_args(argv[1:])

    print(f"Integer-offset wrong decisions of the float model, {args.bursts} bursts per row, "
          f"IFO_RANGE {args.ifo_range}, eps_int uniform over the range, DC bin rule "
          f"{args.dc_rule}")
    print(f"{'channel':11} {'SNR dB':>6} " + " ".join(f"{'W=' + str(w):>8}" for w in WEIGHTS)
          + f" {'timing':>7}")
    for k, kind in enumerate(CHANNELS):
        for snr_db in SNRS_DB:
            wrong, misses = measure(kind, snr_db, args.bursts,
                                    args.seed + 100 * k + snr_db, args.ifo_range,
                                    args.dc_rule)
            print(f"{kind:11} {snr_db:6d} "
                  + " ".join(f"{100.0 * wrong[w] / args.bursts:7.2f}%" for w in WEIGHTS)
                  + f" {misses:7d}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
