# =============================================================================
# records.py : readers of the testbench record files
# =============================================================================

import os

import numpy as np

import registers as rg


class RecordError(Exception):
    pass


def path_of(outdir, name):
    return os.path.join(outdir, name)


def read_lines(outdir, name):
    path = path_of(outdir, name)
    if not os.path.exists(path):
        raise RecordError(f"{name} missing")
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


def read_apb(outdir):
    """Returns reads, sync snapshots and IRQ records in file order."""
    reads, syncs, irqs = [], [], []
    for words in read_lines(outdir, "rec_apb.txt"):
        try:
            cycle = int(words[0])
            kind = words[1]
            if kind == "RD":
                reads.append({"cycle": cycle, "addr": int(words[2], 16),
                              "data": int(words[3], 16)})
            elif kind == "SYNC":
                # SYNC_APPLIED is the sixth word. A record without it serves the
                # checks that do not need it, and those that do fail.
                values = [int(w, 16) for w in words[2:8]]
                if len(values) not in (5, 6):
                    raise ValueError("five or six registers expected")
                record = rg.decode_sync(*values[:5])
                if len(values) == 6:
                    record.update(decode_applied(values[5]))
                record["cycle"] = cycle
                syncs.append(record)
            elif kind == "IRQ":
                irqs.append({"cycle": cycle, "status": int(words[2], 16)})
            else:
                raise RecordError(f"rec_apb.txt: unknown record {kind}")
        except (IndexError, ValueError) as error:
            raise RecordError(f"rec_apb.txt: bad line {' '.join(words)} ({error})")
    return reads, syncs, irqs


def decode_applied(word):
    fields = rg.unpack("SYNC_APPLIED", word)
    return {"eps_applied": rg.signed(fields["EPS_APPLIED"], 18), "cp_used": fields["CP_USED"],
            "applied_tag": fields["TAG"]}


def read_llr(outdir):
    beats = []
    for words in read_lines(outdir, "rec_llr.txt"):
        try:
            beats.append({"cycle": int(words[0]), "tdata": int(words[1], 16),
                          "tkeep": int(words[2], 16), "tuser": int(words[3], 16),
                          "tlast": int(words[4])})
        except (IndexError, ValueError) as error:
            raise RecordError(f"rec_llr.txt: bad line {' '.join(words)} ({error})")
    for beat in beats:
        tuser = beat["tuser"]
        beat["tag"] = tuser & 7
        beat["job_first"] = (tuser >> 3) & 1
        beat["sym_first"] = (tuser >> 4) & 1
        beat["lost"] = (tuser >> 5) & 1
        beat["start_sc"] = rg.signed((tuser >> 6) & 0x3FF, 10)
    return beats


def read_eq(outdir):
    lines = read_lines(outdir, "rec_eq.txt")
    try:
        table = np.array([[int(w) for w in words[:8]] for words in lines], dtype=np.int64)
    except ValueError as error:
        raise RecordError(f"rec_eq.txt: {error}")
    if table.size == 0:
        table = np.zeros((0, 8), dtype=np.int64)
    if table.shape[1] != 8:
        raise RecordError("rec_eq.txt: expected 8 fields per line")
    return {"cycle": table[:, 0], "tag": table[:, 1], "index": table[:, 2],
            "freq": table[:, 3], "re": table[:, 4], "im": table[:, 5],
            "weight": table[:, 6], "lost": table[:, 7]}


def read_fft(outdir):
    inputs, outputs, starts = [], [], []
    for words in read_lines(outdir, "rec_fft.txt"):
        try:
            if words[1] == "I":
                inputs.append([int(w) for w in (words[2], words[3], words[4], words[5])])
            elif words[1] == "O":
                outputs.append([int(w) for w in words[2:8]])
            elif words[1] == "S":
                starts.append([int(w) for w in words[2:5]])
            else:
                raise ValueError(f"unknown record {words[1]}")
        except (IndexError, ValueError) as error:
            raise RecordError(f"rec_fft.txt: bad line {' '.join(words)} ({error})")
    return (np.array(inputs, dtype=np.int64).reshape(-1, 4),
            np.array(outputs, dtype=np.int64).reshape(-1, 6), starts)


def read_reset(outdir):
    path = path_of(outdir, "rec_reset.txt")
    if not os.path.exists(path):
        return []
    events = []
    for words in read_lines(outdir, "rec_reset.txt"):
        events.append((int(words[0]), words[1]))
    return events


def read_acq(outdir):
    """Listen detections (D), search requests (S) and search results (F) in file order."""
    fields = {"D": ("peak_index", "peak_metric", "gamma_re", "gamma_im", "cp_clip"),
              "S": ("centre", "ant_mask", "listen_ant", "cp_weight", "cp_limit", "gamma_re",
                    "gamma_im", "cp_clip"),
              "F": ("pass", "timing_index", "eps_frac", "eps_applied", "cp_used", "dead_mask",
                    "sat_mask")}
    records = []
    for words in read_lines(outdir, "rec_acq.txt"):
        try:
            names = fields[words[1]]
            if len(words) != len(names) + 2:
                raise ValueError(f"{len(names)} fields expected")
            record = {"cycle": int(words[0]), "kind": words[1]}
            record.update({name: int(w) for name, w in zip(names, words[2:])})
            records.append(record)
        except (IndexError, KeyError, ValueError) as error:
            raise RecordError(f"rec_acq.txt: bad line {' '.join(words)} ({error})")
    return records


def read_nco(outdir):
    """Loop frequency in force for each NCO window: cycle, tag, serial, window, freq."""
    rows = []
    for words in read_lines(outdir, "rec_nco.txt"):
        try:
            if words[1] != "W" or len(words) != 6:
                raise ValueError("W record of four fields expected")
            rows.append({"cycle": int(words[0]), "tag": int(words[2]), "serial": int(words[3]),
                         "window": int(words[4]), "freq": int(words[5])})
        except (IndexError, ValueError) as error:
            raise RecordError(f"rec_nco.txt: bad line {' '.join(words)} ({error})")
    return rows
