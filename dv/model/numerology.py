# =============================================================================
# numerology.py : constants, sequences, pilots, Gray QAM and job outcomes
# =============================================================================

import numpy as np

# -----------------------------------------------------------------------------
# Fixed numbers
# -----------------------------------------------------------------------------
N = 1024
CP = 256
SYM = N + CP
USED_HALF = 440
NUM_USED = 880
TRAIN_LOW = 72
TRAIN_HIGH = 440
NUM_TRAIN_HALF = 369
NUM_PILOTS = 55
NUM_DATA = 825
NUM_ANT = 4
CYCLES_PER_SAMPLE = 4
CAPTURE_DEPTH = 4096
PREROLL = 1344
LATENCY_LIMIT = 15360
BEATS_PER_SYMBOL = {2: 207, 4: 413, 6: 619, 8: 825}
BITS_PER_MCS = {0: 2, 1: 4, 2: 6, 3: 8}


# -----------------------------------------------------------------------------
# PN sequence
# -----------------------------------------------------------------------------
def lfsr_bits(count=NUM_TRAIN_HALF + NUM_PILOTS):
    state = 0x1FF
    bits = []
    for _ in range(count):
        out = (state >> 8) & 1
        feedback = out ^ ((state >> 4) & 1)
        state = ((state << 1) | feedback) & 0x1FF
        bits.append(out)
    return np.array(bits, dtype=np.int64)


PN_BITS = lfsr_bits()
TRAIN_SIGNS = 1 - 2 * PN_BITS[:NUM_TRAIN_HALF]
PILOT_SIGNS = 1 - 2 * PN_BITS[NUM_TRAIN_HALF:NUM_TRAIN_HALF + NUM_PILOTS]


# -----------------------------------------------------------------------------
# Subcarrier indexing
# -----------------------------------------------------------------------------
def used_freq(u):
    u = np.asarray(u)
    return np.where(u < USED_HALF, u - USED_HALF, u - USED_HALF + 1)


USED_FREQS = used_freq(np.arange(NUM_USED))
PILOT_USED = 16 * np.arange(NUM_PILOTS) + 8
PILOT_FREQS = USED_FREQS[PILOT_USED]
PILOT_OF_FREQ = {int(f): j for j, f in enumerate(PILOT_FREQS)}
DATA_FREQS = np.array([f for f in USED_FREQS if int(f) not in PILOT_OF_FREQ])


def bin_of(f):
    return np.mod(np.asarray(f), N)


# -----------------------------------------------------------------------------
# Training symbol
# -----------------------------------------------------------------------------
def training_spectrum():
    amplitude = np.zeros(N)
    k = np.arange(TRAIN_LOW, TRAIN_HIGH + 1)
    amplitude[k] = TRAIN_SIGNS / 2.0
    amplitude[k + 512] = 2.0 * TRAIN_SIGNS
    bins = np.arange(N)
    return amplitude * np.exp(-1j * 3 * np.pi * bins / 4)


TRAIN_X = training_spectrum()
TRAIN_FREQS = np.concatenate([np.arange(-440, -71), np.arange(72, 441)])
TRAIN_X_OF_FREQ = TRAIN_X[bin_of(TRAIN_FREQS)]


def training_symbol():
    return np.fft.ifft(TRAIN_X)


# -----------------------------------------------------------------------------
# LLR order
# -----------------------------------------------------------------------------
OUTER_PILOTS = [f for f in PILOT_OF_FREQ if abs(f) >= 72]


def start_subcarrier(eps_int):
    """First LLR subcarrier S: one above the outer pilot whose bin leaves the FFT first."""
    first = min(OUTER_PILOTS, key=lambda f: (f + eps_int) % 1024)
    return first + 1


def llr_order(eps_int):
    """Data subcarriers of one symbol in LLR order for an integer offset."""
    start = start_subcarrier(eps_int)
    outer = [f for f in list(range(-440, -71)) + list(range(72, 441)) if f not in PILOT_OF_FREQ]
    outer.sort(key=lambda f: (f - start) % 1024)
    inner = [f for f in list(range(-71, 0)) + list(range(1, 72)) if f not in PILOT_OF_FREQ]
    return np.array(outer + inner)


# -----------------------------------------------------------------------------
# Gray PAM and QAM
# -----------------------------------------------------------------------------
def pam_metrics(y, bits_per_axis):
    metrics = [np.asarray(y, dtype=float)]
    for j in range(1, bits_per_axis):
        metrics.append(np.abs(metrics[-1]) - 2.0 ** (bits_per_axis - j))
    return metrics


def pam_table(bits_per_axis):
    """Level of every bit pattern, b0 first, as an integer 0..2^m-1."""
    table = {}
    for level in range(-(2 ** bits_per_axis - 1), 2 ** bits_per_axis, 2):
        metrics = pam_metrics(level, bits_per_axis)
        pattern = 0
        for j, metric in enumerate(metrics):
            bit = 0 if metric > 0 else 1
            pattern |= bit << (bits_per_axis - 1 - j)
        table[pattern] = level
    assert len(table) == 2 ** bits_per_axis
    return np.array([table[p] for p in range(2 ** bits_per_axis)], dtype=float)


PAM_TABLES = {m: pam_table(m) for m in (1, 2, 3, 4)}


def qam_scale(bits):
    return 1.0 / np.sqrt(2.0 * (2 ** bits - 1) / 3.0)


def map_bits(bits, bits_per_sc):
    """bits: (..., B) array, in-phase bits first. Returns PAM-unit symbols."""
    m = bits_per_sc // 2
    weights = 1 << np.arange(m - 1, -1, -1)
    i_index = (bits[..., :m] * weights).sum(axis=-1)
    q_index = (bits[..., m:] * weights).sum(axis=-1)
    table = PAM_TABLES[m]
    return table[i_index] + 1j * table[q_index]


def hard_bits(values, bits_per_sc):
    m = bits_per_sc // 2
    out = []
    for axis in (np.real(values), np.imag(values)):
        for metric in pam_metrics(axis, m):
            out.append((metric <= 0).astype(np.int64))
    return np.stack(out, axis=-1)


def max_log_metrics(values, bits_per_sc):
    """Max-log bit metrics in LLR order, last axis B."""
    m = bits_per_sc // 2
    out = pam_metrics(np.real(values), m) + pam_metrics(np.imag(values), m)
    return np.stack(out, axis=-1)


# -----------------------------------------------------------------------------
# Job outcomes
# -----------------------------------------------------------------------------
SYNC_OUTCOMES = ("burst", "training_lost", "lost_some", "lossy", "sync_only")
LLR_OUTCOMES = ("burst", "truncated", "training_lost", "lost_some", "lossy")


def expected_outcome(job):
    return job.get("expect", "burst" if job.get("burst") is not None else "timeout")
