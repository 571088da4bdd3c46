# =============================================================================
# channel.py : multipath, offsets, noise and antenna faults
# =============================================================================

import numpy as np

import numerology as nm

FULL_SCALE = 2048.0
SATURATED_LEVEL = 1.0e5
INTERP_HALF = 16


def level_to_rms(level_dbfs):
    return FULL_SCALE * 10.0 ** (level_dbfs / 20.0)


# -----------------------------------------------------------------------------
# Channel taps
# -----------------------------------------------------------------------------
def channel_taps(rng, spec):
    """Returns (delays, gains[ant, tap]) with unit mean power per antenna."""
    kind = spec.get("type", "flat")
    if kind == "flat":
        gains = np.array([complex(g[0], g[1]) for g in spec.get("gains", [[1, 0]] * 4)])
        delay = int(spec.get("delay", 0))
        return np.array([delay]), gains.reshape(nm.NUM_ANT, 1)
    if kind == "taps":
        delays = np.array([int(d) for d in spec["delays"]])
        gains = np.array([[complex(g[0], g[1]) for g in row] for row in spec["gains"]])
        if gains.shape != (nm.NUM_ANT, delays.size):
            raise ValueError(f"taps channel: gains {gains.shape} for {delays.size} delays")
        return delays, gains
    if kind == "multipath4":
        max_delay = int(spec.get("max_delay", 32))
        decay = float(spec.get("decay", 4.0))
        delays = np.arange(max_delay + 1)
        power = np.exp(-delays / decay)
        power /= power.sum()
        gains = (rng.standard_normal((nm.NUM_ANT, delays.size))
                 + 1j * rng.standard_normal((nm.NUM_ANT, delays.size)))
        gains *= np.sqrt(power / 2.0)
        return delays, gains
    raise ValueError(f"unknown channel type {kind}")


def mean_channel_power(spec, gains):
    if spec.get("type", "flat") == "flat":
        return np.sum(np.abs(gains) ** 2, axis=1)
    return np.ones(nm.NUM_ANT)


# -----------------------------------------------------------------------------
# Fractional resampling
# -----------------------------------------------------------------------------
def resample(signal, positions):
    """Band-limited value of signal at fractional positions (windowed sinc)."""
    base = np.floor(positions).astype(np.int64)
    frac = positions - base
    out = np.zeros(positions.size, dtype=complex)
    taps = np.arange(-INTERP_HALF + 1, INTERP_HALF + 1)
    for t in taps:
        index = base + t
        valid = (index >= 0) & (index < signal.size)
        x = frac - t
        weight = np.sinc(x) * (0.5 + 0.5 * np.cos(np.pi * x / INTERP_HALF))
        out[valid] += signal[index[valid]] * weight[valid]
    return out


# -----------------------------------------------------------------------------
# Received burst on four antennas
# -----------------------------------------------------------------------------
def receive_burst(burst, delays, gains, start_rx, ref, ppm, length):
    """Places a burst through the channel. Returns (first, samples[ant, n])."""
    span = burst.size + int(delays.max()) + 2 * INTERP_HALF + 4
    per_ant = np.zeros((nm.NUM_ANT, burst.size + int(delays.max())), dtype=complex)
    for a in range(nm.NUM_ANT):
        for d, g in zip(delays, gains[a]):
            per_ant[a, d:d + burst.size] += g * burst
    if ppm == 0:
        first = start_rx
        return first, per_ant

    # Receiver sample n sees transmitter time ref + (n - ref)(1 + delta)
    delta = ppm * 1e-6
    first = int(np.floor(ref + (start_rx - ref) / (1 + delta))) - INTERP_HALF
    first = max(first, 0)
    n = np.arange(first, min(first + span, length))
    positions = ref + (n - ref) * (1 + delta) - start_rx
    out = np.zeros((nm.NUM_ANT, n.size), dtype=complex)
    for a in range(nm.NUM_ANT):
        out[a] = resample(per_ant[a], positions)
    return first, out


def rx_position(tx_index, ref, ppm):
    delta = ppm * 1e-6
    return ref + (tx_index - ref) / (1 + delta)
