#!/usr/bin/env python3
# =============================================================================
# gen.py : CORDIC test vectors and float expectations
# =============================================================================

import os
import sys

import numpy as np

TURN = 1 << 16


# -----------------------------------------------------------------------------
# Input sets
# -----------------------------------------------------------------------------
def inputs(rng, width, count):
    full = (1 << (width - 1)) - 1
    edge = [(full, 0), (0, full), (-full - 1, 0), (0, -full - 1), (full, full),
            (-full - 1, -full - 1), (-full - 1, full), (full, -full - 1), (1, 0),
            (-1, 0), (0, 1), (0, -1), (-5, 3), (7, -2), (full, 1), (-full - 1, -1),
            (-full - 1, 1)]
    vectors = list(edge)
    while len(vectors) < count:
        scale = 2.0 ** rng.uniform(width / 2, width - 1)
        phase = rng.uniform(0, 2 * np.pi)
        x = int(np.clip(np.round(scale * np.cos(phase)), -full - 1, full))
        y = int(np.clip(np.round(scale * np.sin(phase)), -full - 1, full))
        vectors.append((x, y))
    angles = [int(a) for a in rng.integers(0, TURN, len(vectors))]
    angles[:8] = [0, 0x2000, 0x4000, 0x6000, 0x8000, 0xA000, 0xC000, 0xE000]
    return vectors, angles


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def write(path, width, vectoring, vectors, angles, shift=0):
    full = (1 << (width - 1)) - 1
    with open(path, "w") as out:
        for (x, y), a in zip(vectors, angles):
            if vectoring:
                ex = np.hypot(x, y)
                ey = 0.0
                ea = np.arctan2(y, x) / (2 * np.pi) * TURN
            else:
                phi = 2 * np.pi * a / TURN
                ex = (x * np.cos(phi) - y * np.sin(phi)) / 2 ** shift
                ey = (x * np.sin(phi) + y * np.cos(phi)) / 2 ** shift
                ea = 0.0
            ex = min(max(ex, -full - 1), full)
            ey = min(max(ey, -full - 1), full)
            out.write(f"{x} {y} {a} {ex:.6f} {ey:.6f} {ea:.6f}\n")


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(20261220)
    for name, width, vectoring, shift in (("rot16", 16, 0, 0), ("rot18", 18, 0, 0),
                                          ("vec16", 16, 1, 0), ("vec24", 24, 1, 0),
                                          ("rot16_shift1", 16, 0, 1)):
        vectors, angles = inputs(rng, width, 2000)
        write(os.path.join(outdir, f"cordic_{name}.txt"), width, vectoring,
              vectors, angles, shift)


if __name__ == "__main__":
    main()
