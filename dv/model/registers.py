# =============================================================================
# registers.py : register map and field packing
# =============================================================================

ADDRESS = {
    "ID": 0x000,
    "RX_CTRL": 0x004,
    "RX_CFG": 0x008,
    "JOB_START": 0x00C,
    "RX_JOB": 0x010,
    "QUEUE_STATUS": 0x014,
    "IRQ_STATUS": 0x018,
    "IRQ_ENABLE": 0x01C,
    "ERR_STATUS": 0x020,
    "SAMPLE_COUNT": 0x024,
    "GAIN_STATUS": 0x028,
    "STEP_INDEX": 0x02C,
    "JOB_DONE_INFO": 0x030,
    "SYNC_TIMING": 0x040,
    "SYNC_FREQ": 0x044,
    "SYNC_METRIC": 0x048,
    "SYNC_POWER01": 0x04C,
    "SYNC_POWER23": 0x050,
    "SYNC_APPLIED": 0x054,
    "SYNC_GAIN": 0x05C,
    "LISTEN_CFG": 0x080,
    "FINE_CFG": 0x084,
    "AGC_CFG": 0x088,
    "AGC_LIMITS": 0x08C,
    "FAULT_CFG": 0x090,
    "RX_TUNE": 0x094,
    "ACQ_TUNE": 0x098,
    "TRACK_CFG": 0x09C,
    "IQ_CORR0": 0x0A0,
    "IQ_CORR1": 0x0A4,
    "IQ_CORR2": 0x0A8,
    "IQ_CORR3": 0x0AC,
    "CNT_FALSE_ALARM": 0x0C0,
    "CNT_JOB_DONE": 0x0C4,
    "CNT_TIMEOUT": 0x0C8,
    "CNT_LOST_SYMBOL": 0x0CC,
    "CNT_FFT_SAT": 0x0D0,
    "CNT_EXCLUDED": 0x0D4,
}
NAME_OF = {address: name for name, address in ADDRESS.items()}

# Field name: (low bit, width, reset value)
FIELDS = {
    "RX_CTRL": {"ARM": (0, 1, 0), "CNT_CLEAR": (1, 1, 0)},
    "RX_CFG": {"ANT_MASK": (0, 4, 0xF), "LISTEN_ANT": (4, 2, 0), "FAILOVER": (6, 1, 0),
               "SEARCH_WIN": (8, 7, 64), "IFO_RANGE": (16, 10, 16)},
    "JOB_START": {"WINDOW_START": (0, 32, 0)},
    "RX_JOB": {"WINDOW_LEN": (0, 16, 0), "MCS": (16, 2, 0), "NSYM": (18, 10, 0)},
    "IRQ_ENABLE": {"MASK": (0, 5, 0)},
    "LISTEN_CFG": {"THRESH": (0, 16, 0x8000), "HOLDOFF": (16, 8, 32)},
    "FINE_CFG": {"THRESH": (0, 16, 0x4000), "DEAD_SHIFT": (16, 4, 4), "SAT_LIMIT": (20, 10, 16)},
    "AGC_CFG": {"EN": (0, 1, 1), "DC_SCALED": (1, 1, 0), "INIT_GAIN": (8, 7, 64), "TARGET": (16, 8, 144),
                "MAX_STEP": (24, 4, 8), "DEADBAND": (28, 4, 2)},
    "AGC_LIMITS": {"MIN_GAIN": (0, 7, 0), "MAX_GAIN": (8, 7, 127), "SETTLE": (16, 8, 16),
                   "LATENCY": (24, 4, 4)},
    "FAULT_CFG": {"FLOOR": (0, 8, 48), "CLIP_LIMIT": (8, 8, 32)},
    "RX_TUNE": {"BACKOFF": (0, 8, 8), "KP_SHIFT": (8, 4, 1), "KI_SHIFT": (12, 4, 2),
                "LLR_SCALE": (16, 8, 64)},
    "ACQ_TUNE": {"CONTRAST": (0, 4, 8), "IFO_CHARGE": (8, 4, 4)},
    "TRACK_CFG": {"CP_WEIGHT": (0, 5, 16), "CP_LIMIT": (8, 8, 80), "RUN_LEAK": (16, 2, 2),
                  "PRED_WEIGHT": (20, 4, 0)},
    "IQ_CORR0": {"GAIN": (0, 16, 0x4000), "PHASE": (16, 16, 0)},
    "IQ_CORR1": {"GAIN": (0, 16, 0x4000), "PHASE": (16, 16, 0)},
    "IQ_CORR2": {"GAIN": (0, 16, 0x4000), "PHASE": (16, 16, 0)},
    "IQ_CORR3": {"GAIN": (0, 16, 0x4000), "PHASE": (16, 16, 0)},
    "ID": {"ID": (0, 32, 0x50434E01)},
    "QUEUE_STATUS": {"COUNT": (0, 4, 0), "NEXT_TAG": (4, 3, 0), "ACQ_STATE": (8, 3, 0),
                     "RX_STATE": (12, 2, 0), "ACQ_TAG": (16, 3, 0), "RX_TAG": (20, 3, 0),
                     "LISTEN_ANT": (24, 2, 0), "SYNC_PENDING": (28, 1, 0)},
    "IRQ_STATUS": {"SYNC_DONE": (0, 1, 0), "JOB_DONE": (1, 1, 0), "JOB_TIMEOUT": (2, 1, 0),
                   "LISTEN_ANT_FAULT": (3, 1, 0), "ERROR": (4, 1, 0)},
    "ERR_STATUS": {"QUEUE_FULL": (0, 1, 0), "BAD_JOB": (1, 1, 0), "OVERRUN": (2, 1, 0),
                   "STATUS_OVERWRITTEN": (3, 1, 0), "ALL_EXCLUDED": (4, 1, 0),
                   "FFT_SAT": (5, 1, 0)},
    "SAMPLE_COUNT": {"SAMPLE_COUNT": (0, 32, 0)},
    "GAIN_STATUS": {"GAIN": (0, 7, 64), "STEP_DB": (8, 6, 0)},
    "STEP_INDEX": {"STEP_INDEX": (0, 32, 0)},
    "JOB_DONE_INFO": {"TAG": (0, 3, 0), "LOST": (3, 1, 0)},
    "SYNC_TIMING": {"TIMING_INDEX": (0, 32, 0)},
    "SYNC_FREQ": {"EPS_FRAC": (0, 16, 0), "EPS_INT": (16, 11, 0), "EPS_INT_VALID": (27, 1, 0),
                  "TAG": (29, 3, 0)},
    "SYNC_METRIC": {"METRIC_PEAK": (0, 16, 0), "BURST_MASK": (16, 4, 0),
                    "START_SC": (20, 10, 0)},
    "SYNC_POWER01": {"POWER0": (0, 16, 0), "POWER1": (16, 16, 0)},
    "SYNC_POWER23": {"POWER2": (0, 16, 0), "POWER3": (16, 16, 0)},
    "SYNC_APPLIED": {"EPS_APPLIED": (0, 18, 0), "CP_USED": (24, 1, 0), "TAG": (29, 3, 0)},
    "SYNC_GAIN": {"STEPS": (0, 5, 0), "LOG_FULL": (8, 1, 0), "TAG": (29, 3, 0)},
    "CNT_FALSE_ALARM": {"COUNT": (0, 32, 0)},
    "CNT_JOB_DONE": {"COUNT": (0, 32, 0)},
    "CNT_TIMEOUT": {"COUNT": (0, 32, 0)},
    "CNT_LOST_SYMBOL": {"COUNT": (0, 32, 0)},
    "CNT_FFT_SAT": {"COUNT": (0, 32, 0)},
    "CNT_EXCLUDED": {"COUNT": (0, 32, 0)},
}

# Access type of every register
ACCESS = {name: "RW" for name in ("RX_CTRL", "RX_CFG", "JOB_START", "RX_JOB", "IRQ_ENABLE",
                                  "LISTEN_CFG", "FINE_CFG", "AGC_CFG", "AGC_LIMITS",
                                  "FAULT_CFG", "RX_TUNE", "ACQ_TUNE", "TRACK_CFG",
                                  "IQ_CORR0", "IQ_CORR1", "IQ_CORR2", "IQ_CORR3")}
ACCESS.update({name: "W1C" for name in ("IRQ_STATUS", "ERR_STATUS")})
ACCESS.update({name: "RO" for name in ADDRESS if name not in ACCESS})

# Configuration registers written by the firmware sequence
CONFIG_REGISTERS = ["RX_CFG", "LISTEN_CFG", "FINE_CFG", "AGC_CFG", "AGC_LIMITS",
                    "FAULT_CFG", "RX_TUNE", "ACQ_TUNE", "TRACK_CFG", "IQ_CORR0", "IQ_CORR1",
                    "IQ_CORR2", "IQ_CORR3"]

IRQ_BITS = {"SYNC_DONE": 0, "JOB_DONE": 1, "JOB_TIMEOUT": 2, "LISTEN_ANT_FAULT": 3,
            "ERROR": 4}
ERR_BITS = {"QUEUE_FULL": 0, "BAD_JOB": 1, "OVERRUN": 2, "STATUS_OVERWRITTEN": 3,
            "ALL_EXCLUDED": 4, "FFT_SAT": 5}


# Offsets inside the 4 KiB window that hold no register
UNMAPPED_PROBES = [0x034, 0x03C, 0x058, 0x07C, 0x0B0, 0x0BC, 0x0D8, 0x100,
                   0x800, 0xFFC]


def reset_value(register):
    return pack(register, field_values(register))


def field_mask(register):
    return pack(register, {name: (1 << spec[1]) - 1 for name, spec in FIELDS[register].items()})


def field_values(register, overrides=None):
    values = {name: spec[2] for name, spec in FIELDS[register].items()}
    for name, value in (overrides or {}).items():
        if name not in values:
            raise KeyError(f"{register} has no field {name}")
        values[name] = int(value)
    return values


def pack(register, values):
    word = 0
    for name, value in values.items():
        low, width, _ = FIELDS[register][name]
        word |= (int(value) & ((1 << width) - 1)) << low
    return word


def unpack(register, word):
    return {name: (word >> low) & ((1 << width) - 1)
            for name, (low, width, _) in FIELDS[register].items()}


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def decode_sync(timing, freq, metric, power01, power23):
    return {
        "timing_index": timing,
        "eps_frac": signed(freq & 0xFFFF, 16),
        "eps_int": signed((freq >> 16) & 0x7FF, 11),
        "eps_int_valid": (freq >> 27) & 1,
        "tag": (freq >> 29) & 7,
        "metric_peak": metric & 0xFFFF,
        "burst_mask": (metric >> 16) & 0xF,
        "start_sc": signed((metric >> 20) & 0x3FF, 10),
        "power": [power01 & 0xFFFF, power01 >> 16, power23 & 0xFFFF, power23 >> 16],
    }
