# =============================================================================
# bt_backend_check.py : bit-true back-end check of one case
# =============================================================================

import numpy as np

import bittrue as bt
import bt_backend as bb
import numerology as nm
import records as rc

LLR_OUTCOMES = ("burst", "lost_some", "lossy", "training_lost")
SYM_TRAINING = 0
SYM_DATA = 1
DETAIL_LIMIT = 4


# -----------------------------------------------------------------------------
# Records
# -----------------------------------------------------------------------------
# Words of a line after the cycle and the kind
LINE_WORDS = {"B": 5, "Q": 27, "P": 8, "N": 4, "L": 5}


def read_backend(outdir):
    """Blocks, requests, pilots and loop updates of rec_backend.txt."""
    found = {kind: [] for kind in LINE_WORDS}
    for words in rc.read_lines(outdir, "rec_backend.txt"):
        try:
            row = [int(w) for w in [words[0]] + words[2:]]
            if len(row) != LINE_WORDS[words[1]] + 1:
                raise ValueError(f"{len(row) - 1} words after the kind, "
                                 f"{LINE_WORDS[words[1]]} expected")
            found[words[1]].append(row)
        except (IndexError, KeyError, ValueError) as error:
            raise rc.RecordError(f"rec_backend.txt: bad line {' '.join(words)} ({error})")
    return found


def read_fft_outputs(outdir):
    """FFT output records as rows of cycle, ant, bin, re, im."""
    rows = []
    for words in rc.read_lines(outdir, "rec_fft.txt"):
        if len(words) > 1 and words[1] == "O":
            try:
                rows.append([int(w) for w in words[:1] + words[2:6]])
            except ValueError as error:
                raise rc.RecordError(f"rec_fft.txt: bad line {' '.join(words)} ({error})")
    return np.array(rows, dtype=np.int64).reshape(-1, 5)


def read_blocks(outdir, backend):
    """FFT output blocks with their descriptors: dicts of cycle, tag, index, kind, lost,
    serial, complete, re, im. A block holds the outputs up to the next block's first."""
    outputs = read_fft_outputs(outdir)
    heads = backend["B"]
    if len(heads) == 0:
        raise rc.RecordError("rec_backend.txt holds no FFT block")
    block = nm.NUM_ANT * nm.N
    cycles = [head[0] for head in heads] + [None]
    blocks = []
    for k, (cycle, tag, index, kind, lost, serial) in enumerate(heads):
        after = outputs[:, 0] >= cycle
        if cycles[k + 1] is not None:
            after &= outputs[:, 0] < cycles[k + 1]
        chunk = outputs[after]
        re = np.zeros((nm.NUM_ANT, nm.N), dtype=np.int64)
        im = np.zeros((nm.NUM_ANT, nm.N), dtype=np.int64)
        re[chunk[:, 1], chunk[:, 2]] = chunk[:, 3]
        im[chunk[:, 1], chunk[:, 2]] = chunk[:, 4]
        # A lost symbol needs no bins, so its job can end before its block leaves the FFT.
        blocks.append({"cycle": cycle, "tag": tag, "index": index, "kind": kind,
                       "lost": bool(lost), "serial": serial, "complete": chunk.shape[0] == block,
                       "re": re, "im": im})
    return blocks


def bursts_of_tag(blocks, tag, after):
    """Training block and following data blocks of each burst with this tag."""
    bursts = []
    for block in blocks:
        if block["tag"] != tag or block["cycle"] <= after:
            continue
        if block["kind"] == SYM_TRAINING:
            bursts.append({"training": block, "data": []})
        elif block["kind"] == SYM_DATA and bursts:
            bursts[-1]["data"].append(block)
    return bursts


# -----------------------------------------------------------------------------
# Model of one job
# -----------------------------------------------------------------------------
def model_job(checker, blocks, job):
    """Model output of a job, or a reason why it cannot be formed."""
    _, syncs, _ = checker.apb()
    after = checker.after_cycle(job)
    nth = checker.occurrence(job, nm.SYNC_OUTCOMES)
    found = [s for s in syncs if s["tag"] == job["tag"] and s["cycle"] > after]
    if len(found) <= nth:
        return None, f"no SYNC snapshot with tag {job['tag']}"
    sync = found[nth]
    bursts = bursts_of_tag(blocks, job["tag"], after)
    if len(bursts) <= nth:
        return None, f"no training block with tag {job['tag']}"
    burst = bursts[nth]
    nsym = int(job["nsym"])
    data = burst["data"][:nsym]
    if [b["index"] for b in data] != list(range(1, nsym + 1)):
        return None, f"data blocks {[b['index'] for b in data]} for NSYM {nsym}"
    short = [b["index"] for b in [burst["training"]] + data if not b["complete"] and not b["lost"]]
    if short:
        return None, f"blocks {short} not complete in rec_fft.txt"
    training = burst["training"]
    spectrum = None if training["lost"] else (training["re"], training["im"])
    symbols = [(b["index"], (b["re"], b["im"]), b["lost"]) for b in data]
    registers = checker.case["registers"]
    tune = dict(registers["RX_TUNE"])
    tune.update({name: registers["TRACK_CFG"][name] for name in ("RUN_LEAK", "PRED_WEIGHT")})
    out = bb.receive(spectrum, symbols, sync["eps_int"], bool(sync["eps_int_valid"]),
                     sync["burst_mask"], int(job["mcs"]), tune)
    later = [b["cycle"] for b in blocks if b["tag"] == job["tag"] and
             b["kind"] == SYM_TRAINING and b["cycle"] > training["cycle"]]
    reused = [b["cycle"] for b in blocks if b["serial"] == training["serial"] and
              b["kind"] == SYM_TRAINING and b["cycle"] > training["cycle"]]
    return {"sync": sync, "symbols": out, "llr_scale": tune["LLR_SCALE"],
            "start": training["cycle"], "end": later[0] if later else None,
            "serial": training["serial"], "serial_end": reused[0] if reused else None}, ""


# -----------------------------------------------------------------------------
# Comparisons
# -----------------------------------------------------------------------------
def compare_eq(checker, job, model):
    """Every equalizer output of the job against the model (value, weight, freq, lost)."""
    eq = checker.eq()
    chunks = checker.eq_symbols(job)
    order = [int(f) for f in nm.llr_order(model["sync"]["eps_int"])]
    faults = []
    compared = 0
    for record in model["symbols"]:
        m = record["index"]
        rows = chunks.get(m)
        if rows is None or rows.size != nm.NUM_DATA:
            faults.append(f"symbol {m}: {0 if rows is None else rows.size} outputs")
            continue
        freqs = [int(f) for f in eq["freq"][rows]]
        if sorted(freqs) != sorted(record["data"]):
            faults.append(f"symbol {m}: subcarrier set differs")
            continue
        if freqs != order:
            faults.append(f"symbol {m}: subcarriers not in LLR order")
        for row, f in zip(rows, freqs):
            value, weight = record["data"][f]
            seen = (int(eq["re"][row]), int(eq["im"][row]))
            bad = seen != tuple(value) or int(eq["weight"][row]) != weight or \
                bool(eq["lost"][row]) != record["lost"]
            compared += 1
            if bad:
                faults.append(f"symbol {m} f {f}: {seen} w {int(eq['weight'][row])} lost "
                              f"{int(eq['lost'][row])}, model {tuple(value)} w {weight} lost "
                              f"{int(record['lost'])}")
    return compared, faults


def rows_of_burst(records, job, model):
    """Records of the job's burst by symbol index, from its training block on."""
    rows = {}
    for row in records:
        if row[1] != job["tag"] or row[0] < model.get("start", 0):
            continue
        if model.get("end") is not None and row[0] >= model["end"]:
            continue
        rows.setdefault(row[2], []).append(row)
    return rows


def compare_requests(job, model, backend):
    """Estimator requests of rec_backend.txt (y, h, csi, csi_ref) against the model."""
    rows = rows_of_burst(backend["Q"], job, model)
    faults = []
    compared = 0
    for record in model["symbols"]:
        seen = rows.get(record["index"], [])[:nm.NUM_USED]
        if len(seen) != nm.NUM_USED:
            faults.append(f"symbol {record['index']}: {len(seen)} requests")
            continue
        for row in seen:
            f = row[4]
            y = [tuple(row[10 + 2 * a:12 + 2 * a]) for a in range(nm.NUM_ANT)]
            h = [tuple(row[18 + 2 * a:20 + 2 * a]) for a in range(nm.NUM_ANT)]
            csi, csi_ref = row[26], row[27]
            expected = record["requests"][f]
            compared += 1
            if (y, h, csi, csi_ref) != (list(expected[0]), list(expected[1]), expected[2],
                                        record["csi_ref"]):
                faults.append(f"symbol {record['index']} f {f}: h {h[0]} csi {csi} csi_ref "
                              f"{csi_ref}, model {tuple(expected[1][0])} csi {expected[2]} "
                              f"csi_ref {record['csi_ref']}")
    return compared, faults


def compare_llr(checker, job, model):
    """Every LLR beat of the job against the model's demapper and packing."""
    packet = checker.packet_of(job)
    if packet is None:
        return 0, ["no packet"]
    symbols = checker.symbols_of(packet, job)
    order = nm.llr_order(model["sync"]["eps_int"])
    faults = []
    compared = 0
    if len(symbols) != len(model["symbols"]):
        faults.append(f"{len(symbols)} LLR symbols, model {len(model['symbols'])}")
    for beats, record in zip(symbols, model["symbols"]):
        llrs = bb.symbol_llrs(record, order, int(job["mcs"]), model["llr_scale"])
        expected = bt.pack_beats(llrs)
        if len(beats) != len(expected):
            faults.append(f"symbol {record['index']}: {len(beats)} beats, model {len(expected)}")
            continue
        for i, (beat, (data, keep)) in enumerate(zip(beats, expected)):
            compared += 1
            if beat["tdata"] != data or beat["tkeep"] != keep or \
                    bool(beat["lost"]) != record["lost"]:
                faults.append(f"symbol {record['index']} beat {i}: {beat['tdata']:016x} "
                              f"{beat['tkeep']:02x} lost {beat['lost']}, model {data:016x} "
                              f"{keep:02x} lost {int(record['lost'])}")
    return compared, faults


def loop_updates(rows, model):
    """Updates with the burst's serial from its training block up to the next
    training block with the same serial."""
    end = model.get("serial_end")
    return [row for row in rows if row[-1] == model["serial"] and row[0] > model["start"] and
            (end is None or row[0] < end)]


def compare_loop(job, model, backend):
    """Pilots, NCO updates and predictions of the job's burst against the model."""
    pilots = rows_of_burst(backend["P"], job, model)
    faults = []
    compared = 0
    for record in model["symbols"]:
        rows = pilots.get(record["index"], [])[:nm.NUM_PILOTS]
        seen = {row[4]: (row[5], row[6]) for row in rows}
        expected = {f: tuple(v) for f, (v, _) in record["pilots"].items()}
        compared += 1
        if seen != expected:
            wrong = [f for f in expected if seen.get(f) != expected[f]]
            faults.append(f"symbol {record['index']}: pilots {wrong[:5]} differ")
    for name, kind, key in (("NCO update", "N", "nco"), ("prediction", "L", "pred")):
        seen = [tuple(row[1:-1]) for row in loop_updates(backend[kind], model)]
        expected = [tuple(record[key]) for record in model["symbols"]
                    if record[key] is not None]
        compared += len(expected)
        if len(seen) != len(expected):
            faults.append(f"{len(seen)} {name}s recorded, model {len(expected)}")
        for a, b in zip(seen, expected):
            if a != b:
                faults.append(f"{name} {b[0]}: {a}, model {b}")
    return compared, faults


def report(checker, name, compared, faults):
    detail = f"{compared} compared, {len(faults)} mismatches"
    if faults:
        detail += ": " + "; ".join(faults[:DETAIL_LIMIT])
    checker.result(name, not faults and compared > 0, detail)


def check(checker, options):
    backend = read_backend(checker.outdir)
    blocks = read_blocks(checker.outdir, backend)
    modelled = 0
    for job, expect in checker.expected_jobs():
        if expect not in LLR_OUTCOMES:
            continue
        name = f"backend job {job['index']}"
        model, reason = model_job(checker, blocks, job)
        if model is None:
            checker.result(name, False, reason)
            continue
        modelled += 1
        report(checker, f"{name} requests", *compare_requests(job, model, backend))
        report(checker, f"{name} eq", *compare_eq(checker, job, model))
        report(checker, f"{name} llr", *compare_llr(checker, job, model))
        report(checker, f"{name} loop", *compare_loop(job, model, backend))
    if not modelled:
        checker.result("backend", False, "no job to model")
