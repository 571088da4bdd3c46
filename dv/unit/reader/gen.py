#!/usr/bin/env python3
# =============================================================================
# gen.py : bursts, loop updates and NCO phases for the reader
# =============================================================================
import os
import sys

import numpy as np

SEED = 5120
MASK = (1 << 32) - 1
SYMBOL = 1280
FIRST_UPDATED = 4

# Hold modes: how the next burst is presented while this one's last symbol
# waits (tb_reader.sv, hold_mode_e)
HOLD_NONE, HOLD_EARLY, HOLD_ARRIVES, HOLD_DUE_LATE, HOLD_FAILS, HOLD_LATE_BURST = range(6)

# (nsym, lead, backoff, hold, stall_window, stall_cycles, slow_update)
# lead is timing_index minus the written count when the burst is offered.
PLAN = [
    (6, -2000, 8, HOLD_NONE, -1, 0, -1),
    (7, 300, 12, HOLD_EARLY, -1, 0, 3),
    (5, -1500, 8, HOLD_DUE_LATE, 1, 30000, -1),
    (1, 100, 0, HOLD_ARRIVES, -1, 0, -1),
    (8, -900, 40, HOLD_FAILS, -1, 0, 4),
    (4, -500, 8, HOLD_ARRIVES, 2, 13000, -1),
    (3, -700, 8, HOLD_LATE_BURST, -1, 0, -1),
    (1, -1935, 8, HOLD_EARLY, -1, 0, -1),
    (2, -700, 8, HOLD_NONE, -1, 0, -1),
    (1, -1935, 8, HOLD_ARRIVES, -1, 0, -1),
    (1, -700, 8, HOLD_LATE_BURST, -1, 0, -1),
    (1, -700, 8, HOLD_ARRIVES, -1, 0, -1),
    (2, -700, 8, HOLD_NONE, -1, 0, -1),
]


def phase_model(eps_frac, nsym, updates):
    """Phi_m and w_m of every window, 2^-32 turns."""
    rate_offset = (-eps_frac * 64) & MASK
    freq_loop = 0
    phase = 0
    rate = rate_offset
    windows = []
    for m in range(nsym + 1):
        windows.append((phase, rate))
        step = 0
        if m + 1 in updates:
            freq_loop, step = updates[m + 1]
        phase = (phase + SYMBOL * rate + step) & MASK
        rate = (rate_offset + freq_loop) & MASK
    return windows


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    lines = [str(len(PLAN))]
    for number, (nsym, lead, backoff, hold, stall_window, stall_cycles, slow) in enumerate(PLAN):
        tag = (number + 3) % 8
        serial = (number + 14) % 16
        if number == 4:
            eps_frac = -32768
        else:
            eps_frac = int(rng.integers(-32768, 32768))
        lines.append(f"{tag} {serial} {lead} {backoff} {nsym} {eps_frac} {hold} "
                     f"{stall_window} {stall_cycles}")

        # One update per data symbol, applied three windows later
        applied = {}
        for m in range(1, nsym + 1):
            apply_index = m + 3
            freq = int(rng.integers(-(1 << 20), 1 << 20))
            step = int(rng.integers(0, 1 << 32))
            delay = 14000 if m == slow else int(rng.integers(0, 1500))
            lines.append(f"{apply_index} {freq & MASK} {step} {delay}")
            if apply_index <= nsym:
                applied[apply_index] = (freq & MASK, step)
        for phase, rate in phase_model(eps_frac, nsym, applied):
            lines.append(f"{phase} {rate}")

    with open(os.path.join(outdir, "bursts.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
