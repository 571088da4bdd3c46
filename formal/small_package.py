# =============================================================================
# small_package.py : shared package at the reduced proof size
# =============================================================================
# Read by the proof scripts, which write the result as their own copy of the
# package. The buffer, symbol, window and preroll keep their ratios to the
# FFT size, and the sample counter is cut to 10 bits, so it wraps within a
# few hundred samples.
import re

SMALL_SIZES = {
    "FftSize": 16,
    "CpLen": 4,
    "SymSamples": 20,
    "SymCycles": 80,
    "CaptureDepth": 64,
    "PrerollSamples": 21,
    "BinWidth": 4,
    "TimeWidth": 10,
    "NsymWidth": 2,
    "WinLenWidth": 8,
}


def small_package(path, sizes=SMALL_SIZES):
    text = open(path).read()
    for name, value in sizes.items():
        pattern = r"(localparam\s+int\s+%s\s*=\s*)\d+;" % name
        text, count = re.subn(pattern, r"\g<1>%d;" % value, text)
        if count != 1:
            raise SystemExit("%s: %s found %d times" % (path, name, count))
    return text.splitlines()
