#!/usr/bin/env python3
# =============================================================================
# gen.py : equalizer requests and expected results of the back end
# =============================================================================

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from numerology import NUM_ANT, NUM_DATA, NUM_PILOTS, NUM_TRAIN_HALF, PN_BITS  # noqa: E402

BITS = {0: 2, 1: 4, 2: 6, 3: 8}
PAM_SCALE = {0: math.sqrt(2.0), 1: math.sqrt(10.0), 2: math.sqrt(42.0), 3: math.sqrt(170.0)}
VALUE_MAX = 2 ** 15 - 1
VALUE_MIN = -(2 ** 15)

# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------
# tag, mcs, nsym, antenna mask, start subcarrier, LLR scale, lost symbols,
# amplitude exponent, SNR in dB, reference CSI factor
JOBS = [
    dict(tag=0, mcs=3, nsym=3, mask=0xF, start=82, scale=64, lost=[2], amp=11, snr=30, ref=1.0),
    dict(tag=1, mcs=0, nsym=2, mask=0x5, start=-431, scale=64, lost=[], amp=6, snr=15, ref=0.7),
    dict(tag=2, mcs=2, nsym=3, mask=0x8, start=306, scale=90, lost=[1], amp=13, snr=25, ref=1.3),
    dict(tag=3, mcs=1, nsym=1, mask=0xB, start=-79, scale=255, lost=[], amp=9, snr=20, ref=0.01),
    dict(tag=4, mcs=0, nsym=3, mask=0x6, start=434, scale=200, lost=[], amp=3, snr=-10, ref=2.0),
    dict(tag=5, mcs=2, nsym=2, mask=0xF, start=-223, scale=64, lost=[1, 2], amp=10, snr=30,
         ref=1.0),
    dict(tag=6, mcs=3, nsym=2, mask=0x9, start=98, scale=17, lost=[], amp=14, snr=35, ref=0.0),
    dict(tag=7, mcs=1, nsym=2, mask=0x2, start=-415, scale=1, lost=[], amp=8, snr=12, ref=0.5),
]


def used_index(freq):
    return freq + 440 if freq < 0 else freq + 439


def llr_order(start):
    outer = sorted(list(range(-440, -71)) + list(range(72, 441)), key=lambda f: (f - start) % 1024)
    inner = list(range(-71, 0)) + list(range(1, 72))
    return outer + inner


def equalized(z, csi, factor):
    """Value in 2^-8 units, saturated, before rounding."""
    if csi == 0:
        return 0.0, 0.0
    scale = factor * 256.0 / (4.0 * csi)
    re = min(max(z.real * scale, VALUE_MIN), VALUE_MAX)
    im = min(max(z.imag * scale, VALUE_MIN), VALUE_MAX)
    return re, im


def weight_of(csi, csi_ref):
    if csi_ref == 0:
        return 255
    return min((16 * csi) // csi_ref, 255)


def clip16(value):
    return int(min(max(value, VALUE_MIN), VALUE_MAX))


def main():
    outdir = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(20261220)

    requests = []
    data_rows = []
    pilot_rows = []
    symbol_rows = []
    job_rows = []

    for job in JOBS:
        mcs = job["mcs"]
        levels = 2 ** (BITS[mcs] // 2)
        norm = math.sqrt(2.0 * (levels * levels - 1) / 3.0)
        amplitude = 2.0 ** job["amp"]
        noise = amplitude * 10.0 ** (-job["snr"] / 20.0)
        mask = job["mask"]
        csi_sum_mean = 0.0

        for index in range(1, job["nsym"] + 1):
            lost = index in job["lost"]
            last = index == job["nsym"]
            freqs = llr_order(job["start"])
            channel = (rng.normal(size=(len(freqs), NUM_ANT)) +
                       1j * rng.normal(size=(len(freqs), NUM_ANT))) * amplitude / math.sqrt(2)
            # A few bins without any channel exercise the zero CSI path
            for dead in rng.integers(0, len(freqs), size=3):
                channel[dead, :] = 0
            channel = np.round(channel.real).clip(-32767, 32767) + \
                1j * np.round(channel.imag).clip(-32767, 32767)
            power = (np.abs(channel) ** 2)
            masked_power = np.array([sum(power[k, a] for a in range(NUM_ANT) if mask >> a & 1)
                                     for k in range(len(freqs))])
            if index == 1:
                csi_sum_mean = float(np.mean(masked_power)) / 4.0
            csi_ref = int(csi_sum_mean * job["ref"])

            symbol_rows.append((job["tag"], index, mcs, [207, 413, 619, 825][mcs],
                                int(lost), int(last), job["start"]))
            data_seen = 0
            pilot_seen = 0
            for k, freq in enumerate(freqs):
                u = used_index(freq)
                pilot = u % 16 == 8
                if pilot:
                    bit = int(PN_BITS[NUM_TRAIN_HALF + (u - 8) // 16])
                    symbol = complex(1 - 2 * bit, 0)
                else:
                    bit = 0
                    symbol = complex(2 * rng.integers(levels) - levels + 1,
                                     2 * rng.integers(levels) - levels + 1) / norm
                h = channel[k]
                y = h * symbol + noise * (rng.normal(size=NUM_ANT) +
                                          1j * rng.normal(size=NUM_ANT)) / math.sqrt(2)
                y_re = [clip16(round(v.real)) for v in y]
                y_im = [clip16(round(v.imag)) for v in y]
                h_re = [int(v.real) for v in h]
                h_im = [int(v.imag) for v in h]
                csi_full = 0
                z = 0j
                for a in range(NUM_ANT):
                    if mask >> a & 1:
                        csi_full += h_re[a] ** 2 + h_im[a] ** 2
                        z += complex(h_re[a], -h_im[a]) * complex(y_re[a], y_im[a])
                csi = csi_full >> 2
                first = int(k == 0)
                final = int(k == len(freqs) - 1)
                fields = []
                for a in range(NUM_ANT):
                    fields += [y_re[a], y_im[a]]
                for a in range(NUM_ANT):
                    fields += [h_re[a], h_im[a]]
                fields += [csi, csi_ref, freq, int(pilot), bit, first, final, job["start"],
                           job["tag"], mcs, job["nsym"], mask, job["scale"], index,
                           int(last), int(lost)]
                requests.append(fields)
                if pilot:
                    re, im = equalized(z, csi_ref, 1.0)
                    pilot_rows.append((re, im, int(pilot_seen == 0),
                                       int(pilot_seen == NUM_PILOTS - 1), freq, bit,
                                       int(lost)))
                    pilot_seen += 1
                else:
                    re, im = equalized(z, csi, PAM_SCALE[mcs])
                    data_rows.append((re, im, weight_of(csi, csi_ref), int(data_seen == 0),
                                      int(data_seen == NUM_DATA - 1), freq, job["tag"],
                                      index, mcs, job["scale"], int(lost), int(last),
                                      job["start"]))
                    data_seen += 1
            assert data_seen == NUM_DATA and pilot_seen == NUM_PILOTS
        job_rows.append((job["tag"], int(len(job["lost"]) > 0)))

    with open(os.path.join(outdir, "eq_in.txt"), "w") as handle:
        for fields in requests:
            handle.write(" ".join(str(v) for v in fields) + "\n")
    with open(os.path.join(outdir, "exp_data.txt"), "w") as handle:
        for row in data_rows:
            handle.write("%.6f %.6f " % row[:2] + " ".join(str(v) for v in row[2:]) + "\n")
    with open(os.path.join(outdir, "exp_pilot.txt"), "w") as handle:
        for row in pilot_rows:
            handle.write("%.6f %.6f " % row[:2] + " ".join(str(v) for v in row[2:]) + "\n")
    with open(os.path.join(outdir, "exp_sym.txt"), "w") as handle:
        for row in symbol_rows:
            handle.write(" ".join(str(v) for v in row) + "\n")
    with open(os.path.join(outdir, "exp_job.txt"), "w") as handle:
        for row in job_rows:
            handle.write(" ".join(str(v) for v in row) + "\n")
    with open(os.path.join(outdir, "counts.txt"), "w") as handle:
        handle.write("%d %d %d %d %d\n" % (len(requests), len(data_rows), len(pilot_rows),
                                           len(symbol_rows), len(job_rows)))


if __name__ == "__main__":
    main()
