# =============================================================================
# fft_bittrue.py : bit-true model of the 1,024-point FFT unit
# =============================================================================

import numpy as np

import bittrue as bt
import numerology as nm

FFT_SIZE = nm.N
STAGES = 10
TWIDDLE_FRACTION = 14
QUARTER = FFT_SIZE // 4
OUTPUT_WIDTH = 16


def bit_reverse(value, bits=STAGES):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


BITREV = np.array([bit_reverse(p) for p in range(FFT_SIZE)], dtype=np.int64)


def quarter_table():
    index = np.arange(QUARTER)
    angle = 2.0 * np.pi * index / FFT_SIZE
    scale = float(1 << TWIDDLE_FRACTION)
    cosine = np.floor(np.cos(angle) * scale + 0.5).astype(np.int64)
    sine = np.floor(np.sin(angle) * scale + 0.5).astype(np.int64)
    return cosine, sine


COS_TABLE, SIN_TABLE = quarter_table()


def twiddle(exponent):
    """exp(-j 2 pi e / 1024) as Q1.14 integers (re, im), e in 0..1023."""
    exponent = np.asarray(exponent, dtype=np.int64)
    quadrant = exponent >> 8
    index = exponent & 0xFF
    cosine = COS_TABLE[index]
    minus_sine = -SIN_TABLE[index]
    re = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [cosine, minus_sine, -cosine], -minus_sine)
    im = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [minus_sine, -cosine, -minus_sine], cosine)
    return re, im


def twiddle_exponent(stage):
    """Exponent in 1/1024 turns ahead of odd stage 3, 5, 7 or 9."""
    position = np.arange(FFT_SIZE)
    low = position & ((1 << (stage - 1)) - 1)
    bit_low = (position >> (stage - 1)) & 1
    bit_high = (position >> stage) & 1
    return (low * (2 * bit_low + bit_high)) << (9 - stage)


def multiply(re, im, stage):
    tw_re, tw_im = twiddle(twiddle_exponent(stage))
    half = 1 << (TWIDDLE_FRACTION - 1)
    out_re = (re * tw_re - im * tw_im + half) >> TWIDDLE_FRACTION
    out_im = (re * tw_im + im * tw_re + half) >> TWIDDLE_FRACTION
    return out_re, out_im


def butterfly(re, im, stage):
    span = 1 << (stage - 1)
    position = np.arange(FFT_SIZE)
    upper = position[(position & span) == 0]
    lower = upper + span
    a_re, a_im = re[upper], im[upper]
    b_re, b_im = re[lower], im[lower]
    if stage % 2 == 0:
        rotate = ((lower >> (stage - 2)) & 1) == 1
        b_re, b_im = np.where(rotate, b_im, b_re), np.where(rotate, -b_re, b_im)
    out_re = np.empty_like(re)
    out_im = np.empty_like(im)
    out_re[upper], out_im[upper] = a_re + b_re, a_im + b_im
    out_re[lower], out_im[lower] = a_re - b_re, a_im - b_im
    return out_re, out_im


def transform(x_re, x_im):
    """Y before output scaling, in natural order.

    Decimation in time on bit-reversed input. A twiddle multiply precedes
    odd stages 3 to 9, and even stages rotate their lower input by -j.
    Only the multiplies round.
    """
    re = np.asarray(x_re, dtype=np.int64)[BITREV]
    im = np.asarray(x_im, dtype=np.int64)[BITREV]
    for stage in range(1, STAGES + 1):
        if stage % 2 == 1 and stage >= 3:
            re, im = multiply(re, im, stage)
        re, im = butterfly(re, im, stage)
    return re, im


def scale(value, exponent):
    """saturate16(round(value / 2^exponent)), round half up; returns value, sat."""
    rounded = bt.round_shift(value, exponent)
    limited = bt.saturate(rounded, OUTPUT_WIDTH)
    return limited, limited != rounded


def fft_block(x_re, x_im, exponent):
    """Output of one antenna block: (re, im, sat) per bin.

    The output scaling doubles Y, which undoes the halving in the NCO.
    """
    y_re, y_im = transform(x_re, x_im)
    out_re, sat_re = scale(2 * y_re, exponent)
    out_im, sat_im = scale(2 * y_im, exponent)
    return out_re, out_im, sat_re | sat_im
