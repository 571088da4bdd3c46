#!/usr/bin/env python3
# =============================================================================
# gen.py : FFT test blocks, bit-true and NumPy expectations
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import fft_bittrue  # noqa: E402
from numerology import NUM_ANT  # noqa: E402
from numerology import N as FFT_SIZE  # noqa: E402

FULL = 32767
TRAINING, DATA, FLUSH = 0, 1, 2


# -----------------------------------------------------------------------------
# Antenna content
# -----------------------------------------------------------------------------
def quantize(samples):
    re = np.clip(np.round(samples.real), -FULL - 1, FULL).astype(np.int64)
    im = np.clip(np.round(samples.imag), -FULL - 1, FULL).astype(np.int64)
    return re, im


def gaussian(rng, dbfs):
    sigma = (FULL + 1) * 10.0 ** (dbfs / 20.0) / np.sqrt(2.0)
    return quantize(rng.normal(0.0, sigma, FFT_SIZE) + 1j * rng.normal(0.0, sigma, FFT_SIZE))


def full_scale(rng):
    return (rng.integers(-FULL - 1, FULL + 1, FFT_SIZE), rng.integers(-FULL - 1, FULL + 1, FFT_SIZE))


def impulse(position, re, im):
    x_re = np.zeros(FFT_SIZE, dtype=np.int64)
    x_im = np.zeros(FFT_SIZE, dtype=np.int64)
    x_re[position] = re
    x_im[position] = im
    return x_re, x_im


def tone(bins, amplitude, phase=0.3):
    n = np.arange(FFT_SIZE)
    signal = np.zeros(FFT_SIZE, dtype=complex)
    for frequency in bins:
        signal += amplitude * np.exp(1j * (2.0 * np.pi * frequency * n / FFT_SIZE + phase))
    return quantize(signal)


def zeros():
    return (np.zeros(FFT_SIZE, dtype=np.int64), np.zeros(FFT_SIZE, dtype=np.int64))


# -----------------------------------------------------------------------------
# Block list
# -----------------------------------------------------------------------------
def blocks(rng):
    """(kind, fft_exp, sqnr_min, four antennas); sqnr_min 0 means report only."""
    def g12():
        return gaussian(rng, -12.0)

    return [
        (TRAINING, 6, 60.0, [g12() for _ in range(NUM_ANT)]),
        (DATA, 10, 0.0, [full_scale(rng) for _ in range(NUM_ANT)]),
        (DATA, 0, 0.0, [impulse(0, 1000, -2000), impulse(37, FULL, FULL),
                        impulse(1023, -FULL - 1, 12345), impulse(512, -7, 3)]),
        (DATA, 10, 0.0, [tone([5], 8000.0), tone([300], 12000.0, 1.1),
                         tone([1000, 17], 6000.0, -0.4), tone([512], 16000.0, 2.0)]),
        (DATA, 2, 0.0, [g12(), gaussian(rng, -30.0), g12(), gaussian(rng, -40.0)]),
        (DATA, 9, 0.0, [gaussian(rng, -40.0), gaussian(rng, -40.0), gaussian(rng, -40.0),
                        tone([1023], 20000.0, 0.0)]),
        (FLUSH, 0, 0.0, [zeros() for _ in range(NUM_ANT)]),
        (TRAINING, 6, 60.0, [g12() for _ in range(NUM_ANT)]),
        (DATA, 7, 0.0, [g12(), gaussian(rng, -6.0), g12(), gaussian(rng, -20.0)]),
        (DATA, 9, 0.0, [tone([3.5], 10000.0), tone([200.25], 9000.0), tone([-40], 20000.0),
                        tone([700.7], 5000.0)]),
        (FLUSH, 0, 0.0, [zeros() for _ in range(NUM_ANT)]),
        (FLUSH, 0, 0.0, [zeros() for _ in range(NUM_ANT)]),
        (DATA, 6, 60.0, [g12() for _ in range(NUM_ANT)]),
        (FLUSH, 0, 0.0, [zeros() for _ in range(NUM_ANT)]),
    ]


def descriptor(rng, kind, fft_exp, index):
    """Fields in the order the testbench reads them."""
    return [
        int(rng.integers(0, 8)),      # tag
        int(rng.integers(0, 4)),      # mcs
        int(rng.integers(1, 1024)),   # nsym
        int(rng.integers(1, 16)),     # ant_mask
        int(rng.integers(-32768, 32768)),  # eps_frac
        fft_exp,
        int(rng.integers(0, 256)),    # backoff
        int(rng.integers(0, 513)),    # ifo_range
        int(rng.integers(0, 16)),     # kp shift
        int(rng.integers(0, 16)),     # ki shift
        int(rng.integers(0, 256)),    # llr scale
        index,
        kind,
        int(rng.integers(0, 2)),      # last
        int(rng.integers(0, 2)),      # lost
    ]


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(20261220)
    block_list = blocks(rng)

    with open(os.path.join(outdir, "fft_blocks.txt"), "w") as desc_file, \
         open(os.path.join(outdir, "fft_in.txt"), "w") as in_file, \
         open(os.path.join(outdir, "fft_out.txt"), "w") as out_file:
        desc_file.write(f"{len(block_list)}\n")
        for number, (kind, fft_exp, sqnr_min, antennas) in enumerate(block_list):
            results = []
            for x_re, x_im in antennas:
                out_re, out_im, sat = fft_bittrue.fft_block(x_re, x_im, fft_exp)
                reference = np.fft.fft(x_re + 1j * x_im) * 2.0 / float(1 << fft_exp)
                results.append((out_re, out_im, sat, reference))
            fields = descriptor(rng, kind, fft_exp, number)
            any_sat = int(any(r[2].any() for r in results))
            # Only antennas of the burst mask raise the saturation event
            mask = fields[3]
            event = int(any(r[2].any() for ant, r in enumerate(results) if (mask >> ant) & 1))
            desc_file.write(" ".join(str(v) for v in fields) +
                            f" {sqnr_min:.1f} {any_sat} {event}\n")

            for p in range(FFT_SIZE * NUM_ANT):
                ant = p % NUM_ANT
                offset = fft_bittrue.BITREV[p // NUM_ANT]
                x_re, x_im = antennas[ant]
                in_file.write(f"{x_re[offset]} {x_im[offset]}\n")

            for q in range(FFT_SIZE * NUM_ANT):
                ant = q % NUM_ANT
                k = q // NUM_ANT
                out_re, out_im, sat, reference = results[ant]
                out_file.write(f"{out_re[k]} {out_im[k]} {int(sat[k])} "
                               f"{reference[k].real:.4f} {reference[k].imag:.4f}\n")


if __name__ == "__main__":
    main()
