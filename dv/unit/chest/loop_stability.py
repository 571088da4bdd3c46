#!/usr/bin/env python3
# =============================================================================
# loop_stability.py : tracking loop stability with its update delays
# =============================================================================
"""Checks that the tracking loop gains are stable with the update delays.

usage: loop_stability.py [kp_shift ki_shift]

Both loops are a proportional step plus an integrator. With e_m the error
measured on symbol m and x the correction seen by symbol n,

  x_n = x_(n-1) + I_(n-Di) + kp e_(n-Dp) + w I_(n-Dw) - w I_(n-Dw-1)
  I_m = I_(m-1) + ki e_m

Phase (NCO): the step applies from window m + 3 (Dp = 3), the frequency
from window m + 3 adds a full symbol of phase from window m + 4 (Di = 4)
and w = 511.5 / 1280 of a symbol inside window m + 3 (Dw = 3), because the
pilots see the mean phase of their window. Slope (estimator): the whole
update applies from symbol m + 2 (Di = Dp = 2, w = 0).
Exit status 1 means unstable.
"""

import sys

import numpy as np

LOOPS = (
    ("phase", 4, 3, 3, 511.5 / 1280.0),
    ("slope", 2, 2, 2, 0.0),
)
SYMBOLS = 600


def poles(kp, ki, d_int, d_prop, d_win, window):
    """Roots of (1-x)^2 + ki x^Di + kp x^Dp (1-x) + w ki x^Dw (1-x), x = 1/z."""
    size = max(d_int, d_prop + 1, d_win + 1) + 1
    poly = np.zeros(size + 1)
    poly[0:3] += [1.0, -2.0, 1.0]
    poly[d_int] += ki
    poly[d_prop] += kp
    poly[d_prop + 1] -= kp
    poly[d_win] += window * ki
    poly[d_win + 1] -= window * ki
    while poly[-1] == 0.0:
        poly = poly[:-1]
    return np.roots(poly)


def simulate(kp, ki, d_int, d_prop, d_win, window, offset=0.01, drift=1e-5):
    """Residual of a frequency offset plus a drift of the offset per symbol."""
    correction = np.zeros(SYMBOLS)
    integral = np.zeros(SYMBOLS)
    error = np.zeros(SYMBOLS)

    def past(array, index):
        return array[index] if index >= 0 else 0.0

    for n in range(SYMBOLS):
        correction[n] = (past(correction, n - 1) + past(integral, n - d_int)
                         + kp * past(error, n - d_prop)
                         + window * (past(integral, n - d_win) - past(integral, n - d_win - 1)))
        truth = offset * n + 0.5 * drift * n * n
        error[n] = truth - correction[n]
        integral[n] = past(integral, n - 1) + ki * error[n]
    return error


def check(kp_shift, ki_shift):
    kp = 2.0 ** -kp_shift
    ki = 2.0 ** -ki_shift
    ok = True
    for name, d_int, d_prop, d_win, window in LOOPS:
        radius = float(np.max(np.abs(poles(kp, ki, d_int, d_prop, d_win, window))))
        residual = simulate(kp, ki, d_int, d_prop, d_win, window)
        peak = float(np.max(np.abs(residual)))
        tail = residual[-100:]
        # a drifting offset leaves a constant lag of drift / ki
        settled = float(np.max(tail) - np.min(tail))
        stable = radius < 1.0 and settled < 1e-6
        print(f"{name}: kp 2^-{kp_shift} ki 2^-{ki_shift} pole radius {radius:.4f} "
              f"peak error {peak:.4f} lag {tail[-1]:.2e} spread {settled:.1e} "
              f"{'stable' if stable else 'UNSTABLE'}")
        ok = ok and stable
    return ok


def main():
    if len(sys.argv) == 3:
        kp_shift, ki_shift = int(sys.argv[1]), int(sys.argv[2])
    else:
        kp_shift, ki_shift = 2, 5
    sys.exit(0 if check(kp_shift, ki_shift) else 1)


if __name__ == "__main__":
    main()
