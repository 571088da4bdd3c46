# =============================================================================
# transmitter.py : burst generator, training and data symbols
# =============================================================================

import numpy as np

import numerology as nm

# Time-domain scale that gives data symbols unit mean power per sample
TIME_SCALE = nm.N / np.sqrt(nm.NUM_USED)


def add_prefix(symbol):
    return np.concatenate([symbol[-nm.CP:], symbol])


def data_spectrum(bits, bits_per_sc):
    """bits: (825, B). Returns the 1,024-bin spectrum and the PAM symbols."""
    pam = nm.map_bits(bits, bits_per_sc)
    spectrum = np.zeros(nm.N, dtype=complex)
    spectrum[nm.bin_of(nm.DATA_FREQS)] = pam * nm.qam_scale(bits_per_sc)
    spectrum[nm.bin_of(nm.PILOT_FREQS)] = nm.PILOT_SIGNS
    return spectrum, pam


def make_burst(rng, mcs, nsym):
    """Training symbol and nsym data symbols, each with its cyclic prefix."""
    bits_per_sc = nm.BITS_PER_MCS[mcs]
    bits = rng.integers(0, 2, size=(nsym, nm.NUM_DATA, bits_per_sc))
    pieces = [add_prefix(nm.training_symbol() * TIME_SCALE)]
    pam = np.zeros((nsym, nm.NUM_DATA), dtype=complex)
    for m in range(nsym):
        spectrum, pam[m] = data_spectrum(bits[m], bits_per_sc)
        pieces.append(add_prefix(np.fft.ifft(spectrum) * TIME_SCALE))
    return np.concatenate(pieces), bits, pam


def training_power():
    """Mean power of the training symbol relative to a data symbol."""
    return float(np.sum(np.abs(nm.TRAIN_X) ** 2) / nm.NUM_USED)
