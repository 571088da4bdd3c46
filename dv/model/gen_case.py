#!/usr/bin/env python3
# =============================================================================
# gen_case.py : stimulus, APB program and truth of one case
# =============================================================================

import json
import math
import os
import sys

import numpy as np

import channel as ch
import numerology as nm
import registers as rg
import transmitter as tx

DEFAULT_FIRST_T0 = 4096
DEFAULT_WINDOW = 2048
DEFAULT_TAIL = 1024

# Fields whose larger values a write may not set: the write is refused whole
# with PSLVERR and the register keeps its value
REFUSED_ABOVE = {"TRACK_CFG": ("CP_WEIGHT", 16)}


# -----------------------------------------------------------------------------
# Offsets
# -----------------------------------------------------------------------------
def split_eps(eps):
    eps_int = int(math.floor(eps + 0.5))
    frac = eps - eps_int
    eps_int = ((eps_int + 512) % 1024) - 512
    return eps_int, frac


def frac_register(frac):
    value = int(round(frac * 65536))
    return rg.signed(value, 16)


# -----------------------------------------------------------------------------
# Burst placement
# -----------------------------------------------------------------------------
def expand_series(case):
    """A series is a run of equal bursts, one job each, at random window offsets."""
    series = case.get("series")
    if not series:
        return
    rng = np.random.default_rng(int(case.get("seed", 1)) + 1000003)
    first = int(series.get("first_t0", DEFAULT_FIRST_T0))
    window = int(series.get("window_len", DEFAULT_WINDOW))
    margin = int(series.get("edge_margin", 128))
    bursts = case.setdefault("bursts", [])
    jobs = case.setdefault("jobs", [])
    eps_ints = series.get("eps_int_range")
    frac_max = float(series.get("eps_frac_max", 0.4))
    for i in range(int(series["count"])):
        burst = {"t0": first + i * int(series["spacing"]), "mcs": int(series.get("mcs", 0)),
                 "nsym": int(series.get("nsym", 1))}
        if eps_ints:
            burst["eps"] = int(rng.integers(eps_ints[0], eps_ints[1] + 1)) + \
                float(rng.uniform(-frac_max, frac_max))
        jobs.append({"burst": len(bursts), "window_len": window,
                     "t0_offset": int(rng.integers(margin, window - margin))})
        bursts.append(burst)


def expand_mix(case):
    """A mix is a random queue of bursts and empty windows drawn from the seed."""
    mix = case.get("mix")
    if not mix:
        return
    rng = np.random.default_rng(int(case.get("seed", 1)) + 2000003)
    bursts = case.setdefault("bursts", [])
    jobs = case.setdefault("jobs", [])
    position = int(mix.get("first_t0", DEFAULT_FIRST_T0)) - (nm.SYM - 1)
    empty_share = float(mix.get("empty_share", 0.25))
    for _ in range(int(mix["count"])):
        window = int(rng.integers(1024, 2049))
        if rng.random() < empty_share:
            start = position + nm.PREROLL + int(rng.integers(0, 512))
            jobs.append({"window_start": start, "window_len": window})
            position = start + window + int(mix.get("gap", 2000))
            continue
        nsym = int(rng.integers(1, int(mix.get("max_nsym", 4)) + 1))
        mcs = int(rng.choice(mix.get("mcs", [0, 1, 2, 3])))
        t0 = position + nm.SYM - 1
        jobs.append({"burst": len(bursts), "window_len": window,
                     "t0_offset": int(rng.integers(128, min(window - 128, 1024) + 1))})
        bursts.append({"t0": t0, "mcs": mcs, "nsym": nsym})
        position += nm.SYM * (nsym + 1) + int(mix.get("gap", 2000)) + int(rng.integers(0, 1500))


def place_bursts(case):
    bursts = []
    previous_end = None
    for index, spec in enumerate(case.get("bursts", [])):
        spec = dict(spec)
        nsym = int(spec.get("nsym", 1)) if spec.get("kind", "burst") == "burst" else 0
        length = nm.SYM * (nsym + 1)
        delay0 = int(spec.get("delay", 0))
        if "t0" in spec:
            t0 = int(spec["t0"])
        elif "gap" in spec and previous_end is not None:
            t0 = previous_end + int(spec["gap"]) + nm.SYM - 1 + delay0
        elif index == 0:
            t0 = DEFAULT_FIRST_T0
        else:
            raise ValueError(f"burst {index} needs t0 or gap")
        spec["t0"] = t0
        spec["start"] = t0 - delay0 - (nm.SYM - 1)
        spec["length"] = length
        spec["nsym"] = nsym
        previous_end = spec["start"] + length
        bursts.append(spec)
    return bursts


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def build_stimulus(case, bursts, jobs, rng):
    level = ch.level_to_rms(case.get("level_dbfs", -15.0))
    snr_db = case.get("snr_db", 30.0)
    ppm = float(case.get("ppm", 0.0))
    default_channel = case.get("channel", {"type": "flat"})

    ends = [b["start"] + b["length"] + 64 for b in bursts]
    ends += [j["window_start"] + j["window_len"] + 256 for j in jobs if j.get("in_stim", True)]
    length = int(case.get("length", max(ends + [0]) + case.get("tail", DEFAULT_TAIL)))
    stim = np.zeros((nm.NUM_ANT, length), dtype=complex)
    ref = bursts[0]["start"] if bursts else 0
    channel = {"length": length, "ppm": ppm, "ref": ref,
               "seed": int(case.get("noise_seed", case.get("seed", 1))),
               "bursts": [], "tones": [], "faults": [], "spans": [], "library": [],
               "noise": [], "iq": [], "boosts": []}
    build_library(case, rng, level, channel)

    truth_bursts = []
    burst_noise = []
    for index, spec in enumerate(bursts):
        kind = spec.get("kind", "burst")
        mcs = int(spec.get("mcs", 0))
        if kind == "burst":
            samples, bits, pam = tx.make_burst(rng, mcs, spec["nsym"])
        else:
            bits_one = rng.integers(0, 2, size=(nm.NUM_DATA, 2))
            spectrum, _ = tx.data_spectrum(bits_one, 2)
            samples = tx.add_prefix(np.fft.ifft(spectrum) * tx.TIME_SCALE)
            bits, pam = None, None
        channel_spec = spec.get("channel", default_channel)
        delays, gains = ch.channel_taps(rng, channel_spec)
        amplitude = level * 10.0 ** (spec.get("level_db", 0.0) / 20.0)
        if "peak_at_gain" in spec:
            amplitude = full_scale_amplitude(samples, delays, gains, int(spec["peak_at_gain"]))
        if "level_step" in spec:
            step = spec["level_step"]
            at = nm.CP + int(step["at"])
            samples = samples.copy()
            samples[at:] *= 10.0 ** (step["db"] / 20.0)
        channel["bursts"].append({"start": spec["start"], "samples": samples * amplitude,
                                  "eps": float(spec.get("eps", case.get("eps", 0.0))),
                                  "delays": delays, "gains": gains})
        first, rx = ch.receive_burst(samples * amplitude, delays, gains, spec["start"], ref,
                                     ppm, length)
        stop = min(first + rx.shape[1], length)
        stim[:, first:stop] += rx[:, :stop - first]
        if "snr_db" in spec:
            burst_noise.append((first, stop, amplitude / 10.0 ** (spec["snr_db"] / 20.0)))

        if kind != "burst":
            continue
        eps = float(spec.get("eps", case.get("eps", 0.0)))
        eps_int, frac = split_eps(eps)
        delay0 = int(delays.min())
        t0 = int(round(ch.rx_position(spec["start"] + nm.SYM - 1, ref, ppm))) + delay0
        truth_bursts.append({
            "index": index,
            "t0": t0,
            "timing_index": t0 - (nm.N - 1),
            "start": spec["start"],
            "mcs": mcs,
            "nsym": spec["nsym"],
            "eps": eps,
            "eps_int": eps_int,
            "eps_frac": frac,
            "eps_frac_reg": frac_register(frac),
            "start_sc": nm.start_subcarrier(eps_int),
            "max_delay": int(delays.max()),
            "level_db": float(20.0 * np.log10(amplitude / level)),
            "channel_power": [float(p) for p in np.sum(np.abs(gains) ** 2, axis=1)],
            "bits": ["".join(str(int(b)) for b in bits[m].reshape(-1))
                     for m in range(spec["nsym"])],
        })

    # Carrier offset, one law for the whole record
    if bursts:
        eps_all = np.zeros(length)
        for spec in bursts:
            eps = float(spec.get("eps", case.get("eps", 0.0)))
            lo = max(spec["start"] - 64, 0)
            eps_all[lo:] = eps
        phase = 2 * np.pi * np.cumsum(eps_all) / nm.N
        stim *= np.exp(1j * phase)[None, :]

    # Tone interferers, not rotated by the carrier offset
    for tone in case.get("tones", []):
        start = int(tone.get("start", 0))
        stop = int(tone.get("stop", length))
        n = np.arange(start, stop)
        phase0 = rng.uniform(0.0, 2 * np.pi, size=(nm.NUM_ANT, 1))
        channel["tones"].append({"freq": float(tone["freq"]), "start": start, "stop": stop,
                                 "rms": ch.level_to_rms(tone["level_dbfs"]),
                                 "phase": phase0[:, 0]})
        stim[:, start:stop] += ch.level_to_rms(tone["level_dbfs"]) * \
            np.exp(1j * (2 * np.pi * float(tone["freq"]) * n[None, :] / nm.N + phase0))

    # Noise, relative to the mean received data power
    if "noise_dbfs" in case:
        noise_rms = ch.level_to_rms(case["noise_dbfs"])
    elif bursts:
        noise_rms = level / 10.0 ** (snr_db / 20.0)
    else:
        noise_rms = ch.level_to_rms(-45.0)
    noise = (rng.standard_normal(stim.shape) + 1j * rng.standard_normal(stim.shape))
    stim += noise * noise_rms / np.sqrt(2.0)
    channel["noise_rms"] = noise_rms

    # Noise that comes with a burst, so that its own SNR holds at any level
    for start, stop, total_rms in burst_noise:
        rms = math.sqrt(max(total_rms ** 2 - noise_rms ** 2, 0.0))
        channel["noise"].append((start, stop, rms))
        extra = rng.standard_normal((2, nm.NUM_ANT, stop - start))
        stim[:, start:stop] += (extra[0] + 1j * extra[1]) * rms / np.sqrt(2.0)

    # Quadrature imbalance of the RFIC
    for a, (alpha, beta) in enumerate(case.get("iq_imbalance", [])):
        stim[a] = stim[a].real + 1j * (alpha * stim[a].imag + beta * stim[a].real)
        channel["iq"].append(f"iq {a} {float(alpha):.9f} {float(beta):.9f}")

    # Antenna faults
    for a in case.get("dead", []):
        stim[a] = 0
        channel["faults"].append(f"dead {int(a)}")
    for a in case.get("saturated", []):
        channel["faults"].append(f"saturated {int(a)}")
        signs = rng.integers(0, 2, size=(2, length)) * 2 - 1
        stim[a] = ch.SATURATED_LEVEL * (signs[0] + 1j * signs[1])
    for boost in case.get("boosts", []):
        a, start, stop = int(boost["ant"]), int(boost["from"]), int(boost["to"])
        channel["boosts"].append(f"boost {a} {start} {stop} {float(boost['db']):.3f}")
        stim[a, start:stop] *= 10.0 ** (float(boost["db"]) / 20.0)
    for span in case.get("spans", []):
        a, start, stop = int(span["ant"]), int(span["from"]), int(span["to"])
        channel["spans"].append(f"span {span['kind']} {a} {start} {stop}")
        if span["kind"] == "dead":
            stim[a, start:stop] = 0
        else:
            signs = rng.integers(0, 2, size=(2, stop - start)) * 2 - 1
            stim[a, start:stop] = ch.SATURATED_LEVEL * (signs[0] + 1j * signs[1])
    for a, value in case.get("stuck", {}).items():
        stim[int(a)] = complex(value[0], value[1])
        channel["faults"].append(f"stuck {int(a)} {float(value[0])} {float(value[1])}")
    return stim, truth_bursts, noise_rms, channel


def full_scale_amplitude(samples, delays, gains, gain_word):
    """Amplitude at which the strongest antenna's largest magnitude is just full scale
    at gain_word."""
    _, rx = ch.receive_burst(samples, delays, gains, 0, 0, 0.0, samples.size)
    linear = 10.0 ** ((gain_word - 64) / 20.0)
    return (ch.FULL_SCALE - 1.0) / (linear * float(np.max(np.abs(rx))))


def build_library(case, rng, level, channel):
    """Bursts that the testbench places itself in a random job stream."""
    stream = case.get("stream")
    if not stream:
        return
    nsym_choices = stream.get("nsym", [1, 2, 3, 4, 6, 8, 12, 16, 24, 32])
    for index in range(int(stream.get("library", 16))):
        mcs = index % 4
        nsym = int(rng.choice(nsym_choices))
        samples, bits, _ = tx.make_burst(rng, mcs, nsym)
        gains = np.exp(2j * np.pi * rng.uniform(size=nm.NUM_ANT)) * \
            rng.uniform(0.6, 1.2, size=nm.NUM_ANT)
        channel["library"].append({
            "mcs": mcs, "nsym": nsym, "samples": samples * level,
            "gains": gains.reshape(nm.NUM_ANT, 1), "delays": np.array([0]),
            "bits": ["".join(str(int(b)) for b in bits[m].reshape(-1)) for m in range(nsym)]})


def write_library(path, channel):
    with open(path, "w") as handle:
        json.dump([{"mcs": entry["mcs"], "nsym": entry["nsym"], "bits": entry["bits"],
                    "gains": [[g.real, g.imag] for g in entry["gains"][:, 0]]}
                   for entry in channel["library"]], handle)


def write_channel(path, channel):
    """Transmitted bursts and channel settings for the testbench's RFIC model."""
    lines = [f"length {channel['length']}", f"seed {channel['seed']}",
             f"noise_rms {channel['noise_rms']:.6f}", f"ppm {channel['ppm']:.6f}",
             f"ref {channel['ref']}"]
    lines += [f"fault {fault}" for fault in channel["faults"]]
    lines += channel.get("spans", [])
    lines += channel.get("iq", [])
    lines += channel.get("boosts", [])
    lines += [f"noise {start} {stop} {rms:.6f}" for start, stop, rms in channel["noise"]]
    for tone in channel["tones"]:
        phases = " ".join(f"{p:.9f}" for p in tone["phase"])
        lines.append(f"tone {tone['freq']:.9f} {tone['rms']:.6f} {tone['start']} "
                     f"{tone['stop']} {phases}")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
        for burst in channel["bursts"]:
            samples = burst["samples"]
            handle.write(f"burst {burst['start']} {samples.size} {burst['eps']:.9f} "
                         f"{burst['delays'].size}\n")
            for delay, gains in zip(burst["delays"], burst["gains"].T):
                values = " ".join(f"{g.real:.9f} {g.imag:.9f}" for g in gains)
                handle.write(f"tap {int(delay)} {values}\n")
            np.savetxt(handle, np.column_stack([samples.real, samples.imag]), fmt="%.4f")
        for index, entry in enumerate(channel["library"]):
            samples = entry["samples"]
            handle.write(f"library {index} {samples.size} {entry['delays'].size} "
                         f"{entry['mcs']} {entry['nsym']}\n")
            for delay, gains in zip(entry["delays"], entry["gains"].T):
                values = " ".join(f"{g.real:.9f} {g.imag:.9f}" for g in gains)
                handle.write(f"tap {int(delay)} {values}\n")
            np.savetxt(handle, np.column_stack([samples.real, samples.imag]), fmt="%.4f")


# -----------------------------------------------------------------------------
# AGC target from the stimulus
# -----------------------------------------------------------------------------
def log2_power_db(power):
    return 10.0 * math.log10(power)


def resolve_agc_target(case, stim, bursts):
    """TARGET = "auto" or "noise" is set from the levels at gain word 64."""
    agc = case.get("config", {}).get("AGC_CFG", {})
    if agc.get("TARGET") not in ("auto", "noise"):
        return
    listen = int(case.get("config", {}).get("RX_CFG", {}).get("LISTEN_ANT", 0))
    first = bursts[0]["start"] if bursts else stim.shape[1]
    noise = np.median(np.mean(np.abs(stim[:, :max(first - 64, 256)]) ** 2, axis=1))
    if agc["TARGET"] == "noise":
        target_db = log2_power_db(noise)
    elif "agc_target_offset_db" in case:
        t0 = bursts[0]["t0"]
        training = np.mean(np.abs(stim[listen, t0 - 1023:t0 + 1]) ** 2)
        target_db = log2_power_db(training) + case["agc_target_offset_db"]
    else:
        target_db = log2_power_db(noise) - case.get("agc_noise_offset_db", 0.0)
    agc["TARGET"] = int(round(8.0 * target_db / (10.0 * math.log10(2.0))))


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------
def resolve_jobs(case, bursts):
    jobs = []
    for index, spec in enumerate(case.get("jobs", [])):
        job = dict(spec)
        burst = job.get("burst")
        if burst is not None:
            b = bursts[burst]
            job.setdefault("mcs", b.get("mcs", 0))
            job.setdefault("nsym", b["nsym"])
            job.setdefault("window_len", DEFAULT_WINDOW)
            if "window_start" not in job:
                offset = int(job.get("t0_offset", job["window_len"] // 2))
                job["window_start"] = b["t0"] - offset
        job.setdefault("mcs", 0)
        job.setdefault("nsym", 1)
        job.setdefault("window_len", DEFAULT_WINDOW)
        if "window_start" not in job:
            raise ValueError(f"job {index} needs window_start or burst")
        job["index"] = index
        jobs.append(job)
    return jobs


# -----------------------------------------------------------------------------
# APB program
# -----------------------------------------------------------------------------
class Program:
    def __init__(self, case, jobs, max_cycles):
        self.case = case
        self.jobs = jobs
        self.lines = []
        self.tag = 0
        self.queued = 0
        self.timeout = max_cycles
        self.dut_base = 0
        self.waited = 0

    def address(self, token):
        if token in rg.ADDRESS:
            return f"{rg.ADDRESS[token]:03X}"
        return token

    def write(self, register, value):
        self.lines.append(f"W {rg.ADDRESS[register]:03X} {value & 0xFFFFFFFF:08X}")

    def config(self):
        overrides = self.case.get("config", {})
        for register in rg.CONFIG_REGISTERS:
            values = rg.field_values(register, overrides.get(register))
            if register == "AGC_CFG" and "EN" not in overrides.get(register, {}):
                values["EN"] = 0
            if register == "AGC_LIMITS" and "LATENCY" not in overrides.get(register, {}):
                values["LATENCY"] = int(self.case.get("rf_latency", 4))
            self.write(register, rg.pack(register, values))
        self.write("IRQ_ENABLE", int(self.case.get("irq_enable", 0x1F)))

    def check_read(self, register, value, mask=0xFFFFFFFF):
        self.lines.append(f"R {rg.ADDRESS[register]:03X} {value & mask:08X} {mask:08X}")

    def register_map(self):
        """Reset values, then every access type of the map while the block is idle."""
        live = {"SAMPLE_COUNT"}
        for register in rg.ADDRESS:
            mask = 0 if register in live else 0xFFFFFFFF
            self.check_read(register, rg.reset_value(register), mask)

        for register, access in rg.ACCESS.items():
            address = rg.ADDRESS[register]
            reset = rg.reset_value(register)
            if access == "RO":
                self.lines.append(f"E {address:03X} 1 FFFFFFFF")
                if register not in live:
                    self.check_read(register, reset)
            elif access == "W1C":
                self.write(register, 0xFFFFFFFF)
                self.check_read(register, 0)
            elif register not in ("RX_CTRL", "RX_JOB"):
                if register in REFUSED_ABOVE:
                    self.refusal(register)
                else:
                    self.write(register, 0xFFFFFFFF)
                    self.check_read(register, rg.field_mask(register))
                self.write(register, 0)
                self.check_read(register, 0)
                self.write(register, reset)
                self.check_read(register, reset)

        # ARM with an empty queue, CNT_CLEAR reads as zero
        self.write("RX_CTRL", 1)
        self.check_read("RX_CTRL", 1)
        self.write("RX_CTRL", 2)
        self.check_read("RX_CTRL", 0)

        # Push while disarmed, then a push with zero fields is dropped
        self.write("RX_JOB", 0xFFFFFFFF)
        self.check_read("RX_JOB", rg.field_mask("RX_JOB"))
        self.check_read("QUEUE_STATUS", 0x11, 0x7F)
        self.write("RX_JOB", 0)
        self.check_read("QUEUE_STATUS", 0x11, 0x7F)
        self.check_read("ERR_STATUS", 1 << rg.ERR_BITS["BAD_JOB"])
        self.check_read("IRQ_STATUS", 1 << rg.IRQ_BITS["ERROR"])
        self.write("ERR_STATUS", 0xFFFFFFFF)
        self.write("IRQ_STATUS", 0xFFFFFFFF)
        self.check_read("ERR_STATUS", 0)
        self.check_read("IRQ_STATUS", 0)

        # Offsets outside the map
        for address in rg.UNMAPPED_PROBES:
            self.lines.append(f"E {address:03X} 0 0")
            self.lines.append(f"E {address:03X} 1 FFFFFFFF")
        self.check_read("ID", rg.reset_value("ID"))

    def refusal(self, register):
        """Writes past the largest value of a field end with PSLVERR and change nothing,
        the largest value itself is taken."""
        address = rg.ADDRESS[register]
        field, largest = REFUSED_ABOVE[register]
        low = rg.FIELDS[register][field][0]
        self.lines.append(f"E {address:03X} 1 FFFFFFFF")
        self.check_read(register, rg.reset_value(register))
        full = rg.pack(register, dict(rg.unpack(register, rg.field_mask(register)),
                                      **{field: largest}))
        self.write(register, full)
        self.check_read(register, full)
        above = rg.pack(register, dict(rg.unpack(register, full), **{field: largest + 1}))
        self.lines.append(f"E {address:03X} 1 {above:08X}")
        self.check_read(register, full)
        self.lines.append(f"E {address:03X} 1 {(largest + 1) << low:08X}")
        self.check_read(register, full)

    def push(self, index, accepted=True):
        job = self.jobs[index]
        start = (job["window_start"] - self.dut_base) & 0xFFFFFFFF
        job["sample_base"] = self.dut_base
        self.write("JOB_START", start)
        self.write("RX_JOB", rg.pack("RX_JOB", {"WINDOW_LEN": job["window_len"],
                                                 "MCS": job["mcs"], "NSYM": job["nsym"]}))
        if accepted and job["window_len"] > 0 and job["nsym"] > 0 and not job.get("dropped"):
            job["tag"] = self.tag
            self.tag = (self.tag + 1) % 8
        else:
            job["tag"] = None

    def step(self, text):
        words = text.split()
        op = words[0]
        if op == "CONFIG":
            self.config()
        elif op == "PUSH":
            self.push(int(words[1]))
        elif op == "ARM":
            self.write("RX_CTRL", 1)
        elif op == "DISARM":
            self.write("RX_CTRL", 0)
        elif op == "SYNC_WAIT":
            self.lines.append(f"IRQ 1 {self.timeout}")
            self.lines.append("SYNC")
        elif op in ("JOB_DONE", "DONE_WAIT"):
            job = self.jobs[int(words[1])]
            self.lines.append(f"DONE {job['tag']:X} {self.timeout:X}")
            if op == "JOB_DONE":
                self.lines.append(f"IRQ 2 {self.timeout}")
        elif op == "SYNC_OR_TIMEOUT":
            self.lines.append(f"IRQ 5 {self.timeout}")
            self.lines.append("SYNC")
        elif op == "JOB_TIMEOUT":
            self.lines.append(f"IRQ 4 {self.timeout}")
        elif op == "IRQ_WAIT":
            mask = 0
            for name in words[1:]:
                mask |= 1 << rg.IRQ_BITS[name]
            self.lines.append(f"IRQ {mask:X} {self.timeout}")
        elif op == "ERR":
            bits = int(words[1], 16)
            self.lines.append(f"R 020 {bits:08X} {bits:08X}")
            self.lines.append(f"W 020 {bits:08X}")
            self.lines.append(f"IRQ 10 {self.timeout}")
        elif op == "REGMAP":
            self.register_map()
        elif op == "COUNTERS":
            for name in ("CNT_FALSE_ALARM", "CNT_JOB_DONE", "CNT_TIMEOUT",
                         "CNT_LOST_SYMBOL", "CNT_FFT_SAT", "CNT_EXCLUDED", "ERR_STATUS",
                         "IRQ_STATUS", "JOB_DONE_INFO", "GAIN_STATUS", "STEP_INDEX",
                         "QUEUE_STATUS"):
                self.lines.append(f"RD {rg.ADDRESS[name]:03X}")
        elif op == "RESET":
            self.lines.append(text)
            self.tag = 0
            cycles = int(words[1])
            self.dut_base = self.waited + (cycles + 3 + 3) // 4
        elif op == "WAITS":
            self.waited = int(words[1])
            self.lines.append(text)
        elif op in ("W", "R", "E", "RD"):
            self.lines.append(" ".join([op, self.address(words[1])] + words[2:]))
        else:
            self.lines.append(text)

    def default_steps(self):
        steps = ["CONFIG"]
        if self.case.get("bp", 0):
            steps.append(f"BP {int(self.case['bp'])}")
        first = min(len(self.jobs), 8)
        steps += [f"PUSH {i}" for i in range(first)]
        steps.append("ARM")
        if self.case.get("listen_fault"):
            steps.append("IRQ_WAIT LISTEN_ANT_FAULT")
        for i, job in enumerate(self.jobs):
            if self.case.get("stats"):
                steps.append("SYNC_OR_TIMEOUT")
            elif nm.expected_outcome(job) in nm.SYNC_OUTCOMES:
                steps.append("SYNC_WAIT")
            else:
                steps.append("JOB_TIMEOUT")
            if i + 8 < len(self.jobs):
                steps.append(f"PUSH {i + 8}")
        # JOB_DONE is one sticky bit, so only the last wait clears it.
        done = [job["index"] for job in self.jobs
                if nm.expected_outcome(job) in nm.LLR_OUTCOMES and not self.case.get("stats")]
        steps += [f"DONE_WAIT {index}" for index in done[:-1]]
        steps += [f"JOB_DONE {index}" for index in done[-1:]]
        steps += ["COUNTERS", "END"]
        return steps


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def estimate_cycles(case, length, jobs):
    bp = min(float(case.get("bp", 0)) / 100.0, 0.95)
    symbols = sum(j["nsym"] for j in jobs if j.get("burst") is not None)
    receive = 4 * nm.SYM * (symbols + 4) / (1.0 - bp)
    return int(4 * (length + 2048) + receive + case.get("extra_cycles", 0))


def generate(case_path, outdir):
    with open(case_path) as handle:
        case = json.load(handle)
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(int(case.get("seed", 1)))

    expand_series(case)
    expand_mix(case)
    bursts = place_bursts(case)
    jobs = resolve_jobs(case, bursts)
    stim, truth_bursts, noise_rms, channel = build_stimulus(case, bursts, jobs, rng)
    resolve_agc_target(case, stim, bursts)
    max_cycles = int(case.get("max_cycles", estimate_cycles(case, stim.shape[1], jobs)))

    program = Program(case, jobs, max_cycles)
    for text in case.get("program", None) or program.default_steps():
        program.step(text)
    if program.lines[-1] != "END":
        program.lines.append("END")

    burst_of_index = {b["index"]: b for b in truth_bursts}
    for job in jobs:
        if job.get("burst") is not None and job["burst"] in burst_of_index:
            burst_of_index[job["burst"]]["tag"] = job.get("tag")
            burst_of_index[job["burst"]]["job"] = job["index"]

    dc = case.get("dc", [[0.0, 0.0]] * nm.NUM_ANT)
    derived = dict(case)
    derived.update({
        "dc": dc,
        "dc_scales_with_gain": bool(case.get("dc_scales_with_gain", False)),
        "rf_latency": int(case.get("rf_latency", 4)),
        "max_cycles": max_cycles,
        "stim_length": int(stim.shape[1]),
        "noise_rms": float(noise_rms),
        "jobs": jobs,
        "bursts": [{k: v for k, v in b.items()} for b in bursts],
        "registers": {r: rg.field_values(r, case.get("config", {}).get(r))
                      for r in rg.CONFIG_REGISTERS},
    })
    derived["registers"]["AGC_CFG"]["EN"] = int(
        case.get("config", {}).get("AGC_CFG", {}).get("EN", 0))

    write_channel(os.path.join(outdir, "channel.txt"), channel)
    if channel["library"]:
        write_library(os.path.join(outdir, "library.json"), channel)
    with open(os.path.join(outdir, "case.json"), "w") as handle:
        json.dump(derived, handle, indent=1)
    with open(os.path.join(outdir, "tb_args.txt"), "w") as handle:
        handle.write("dc " + " ".join(f"{v:.3f}" for pair in dc for v in pair) + "\n")
        handle.write(f"dc_scales_with_gain {int(derived['dc_scales_with_gain'])}\n")
        handle.write(f"rf_latency {derived['rf_latency']}\n")
        handle.write(f"max_cycles {max_cycles}\n")
        rec_fft = case.get("rec_fft", False) or bool(case.get("checks", {}).get("fft"))
        handle.write(f"rec_fft {int(bool(rec_fft))}\n")
    with open(os.path.join(outdir, "prog.txt"), "w") as handle:
        handle.write("\n".join(program.lines) + "\n")
    with open(os.path.join(outdir, "truth.json"), "w") as handle:
        json.dump({"bursts": truth_bursts, "dut_base": program.dut_base}, handle)


def main(argv):
    if len(argv) != 3:
        print("usage: gen_case.py <case.json> <outdir>", file=sys.stderr)
        return 2
    generate(argv[1], argv[2])
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
