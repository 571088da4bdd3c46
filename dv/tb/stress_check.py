#!/usr/bin/env python3
# =============================================================================
# stress_check.py : decoded jobs of a stress stream against their bursts
# =============================================================================

import json
import os
import sys
from collections import Counter

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import bittrue as bt  # noqa: E402
import gen_case  # noqa: E402
import numerology as nm  # noqa: E402
import records as rc  # noqa: E402

ACQ_NAMES = ["IDLE", "PREROLL", "LISTEN", "SEARCH", "HANDOVER"]
RX_NAMES = ["IDLE", "RECEIVE", "FLUSH"]


class Stress:
    def __init__(self, outdir):
        self.outdir = outdir
        self.passed = 0
        self.failed = 0

    def result(self, name, ok, detail=""):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
        print(f"{'PASS' if ok else 'FAIL'} {name}{': ' + detail if detail else ''}")

    # -------------------------------------------------------------------------
    # Records
    # -------------------------------------------------------------------------
    def read_schedule(self):
        jobs, bursts, events, fired = {}, {}, {}, []
        outcomes, packets, syncs, bases, classes = {}, {}, {}, {0: 0}, []
        shadows, missed, bad = [], [], 0
        with open(os.path.join(self.outdir, "rec_stress.txt")) as handle:
            for line in handle:
                w = line.split()
                if not w:
                    continue
                kind = w[0]
                if kind == "job":
                    jobs[int(w[1])] = {"kind": w[2], "class": w[3], "window_start": int(w[4]),
                                       "window_len": int(w[5]), "mcs": int(w[6]),
                                       "nsym": int(w[7]), "mask": int(w[8]),
                                       "stall": int(w[9]), "shadow": int(w[10]),
                                       "fault_ant": int(w[11]), "fault_kind": int(w[12])}
                elif kind == "burst":
                    bursts[int(w[1])] = {"library": int(w[2]), "start": int(w[3]),
                                         "eps": float(w[4]), "level_db": float(w[5])}
                elif kind == "event":
                    events[int(w[1])] = {"kind": w[2], "phase": w[3], "job": int(w[4]),
                                         "at": int(w[5]), "length": int(w[6])}
                elif kind == "fired":
                    fired.append({"event": int(w[1]), "acq": int(w[2]), "rx": int(w[3]),
                                  "queued": int(w[4]), "packet_open": int(w[5])})
                elif kind == "epoch":
                    bases[int(w[1])] = int(w[3])
                elif kind == "sync":
                    if int(w[1]) >= 0:
                        syncs[int(w[1])] = int(w[3])
                elif kind == "outcome":
                    outcomes[int(w[1])] = {"class": w[2], "seen": w[3], "killed": int(w[4]),
                                           "packet": int(w[5])}
                elif kind == "packet":
                    packets[int(w[1])] = {"index": int(w[1]), "epoch": int(w[2]),
                                          "number": int(w[3]),
                                          "tag": int(w[4]), "first": int(w[5]),
                                          "last": int(w[6]), "llrs": int(w[7]),
                                          "lost": int(w[8]), "closed": int(w[9])}
                elif kind == "class":
                    classes.append((int(w[1]), w[2], " ".join(w[3:])))
                elif kind == "shadow":
                    shadows.append(int(w[1]))
                elif kind == "shadow_missed":
                    missed.append(int(w[1]))
                elif kind == "bad":
                    bad += 1
                elif kind not in ("bp", "push", "killed", "repush"):
                    raise rc.RecordError(f"rec_stress.txt: unknown line {line.strip()}")
        return {"jobs": jobs, "bursts": bursts, "events": events, "fired": fired,
                "bases": bases, "syncs": syncs, "outcomes": outcomes, "packets": packets,
                "classes": classes, "shadows": shadows, "missed": missed, "bad": bad}

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def symbols(self, beats, packet):
        """LLRs of each symbol of a packet, with its lost flag."""
        chosen = [b for b in beats if packet["first"] <= b["cycle"] <= packet["last"]]
        out = []
        for beat in chosen:
            if beat["sym_first"] or not out:
                out.append(([], beat["lost"]))
            out[-1][0].extend(bt.unpack_lanes(beat["tdata"], beat["tkeep"]))
        return out

    def check_ber(self, name, job, burst, entry, symbols, bound):
        bits = nm.BITS_PER_MCS[job["mcs"]]
        eps_int, _ = gen_case.split_eps(burst["eps"])
        rows = [DATA_INDEX[int(f)] for f in nm.llr_order(eps_int)]
        errors = counted = 0
        for m, (values, lost) in enumerate(symbols):
            if lost or m >= len(entry["bits"]):
                continue
            truth = [int(c) for c in entry["bits"][m]]
            truth = [truth[r * bits:(r + 1) * bits] for r in range(nm.NUM_DATA)]
            if len(values) != nm.NUM_DATA * bits:
                errors += nm.NUM_DATA * bits
                counted += nm.NUM_DATA * bits
                continue
            for k, row in enumerate(rows):
                for b in range(bits):
                    decided = 1 if values[k * bits + b] <= 0 else 0
                    errors += decided != truth[row][b]
                    counted += 1
        if counted == 0:
            self.result(name, job["class_final"] != "decode", "every symbol lost")
            return
        ber = errors / counted
        self.result(name, ber <= bound, f"{errors} errors in {counted} bits (BER {ber:.2e}, "
                    f"bound {bound:.1e})")

    def check_sync(self, name, job, burst, status, base, tolerance):
        eps_int, _ = gen_case.split_eps(burst["eps"])
        timing = burst["start"] + nm.SYM - 1 - (nm.N - 1) - base
        error = (status["timing_index"] - timing + 2 ** 31) % 2 ** 32 - 2 ** 31
        faults = []
        if abs(error) > tolerance:
            faults.append(f"timing {status['timing_index']} vs {timing}")
        if not status["eps_int_valid"]:
            faults.append("EPS_INT_VALID clear")
        elif status["eps_int"] != eps_int:
            faults.append(f"eps_int {status['eps_int']} vs {eps_int}")
        if status["burst_mask"] != job["mask"]:
            faults.append(f"BURST_MASK {status['burst_mask']:x} vs {job['mask']:x}")
        self.result(name, not faults, "; ".join(faults) or
                    f"timing error {error}, eps_int {eps_int}, mask {job['mask']:x}")

    def check_lost_training(self, index, job, record, syncs, beats):
        """A status with EPS_INT_VALID clear belongs to a job whose every LLR is lost."""
        cycle = record["syncs"].get(index)
        found = [s for s in syncs if cycle is not None and s["cycle"] <= cycle]
        if not found or found[-1]["eps_int_valid"]:
            return
        packet = record["packets"][record["outcomes"][index]["packet"]]
        symbols = self.symbols(beats, packet)
        every = len(symbols) == job["nsym"] and all(lost for _, lost in symbols) and \
            all(value == 0 for values, _ in symbols for value in values)
        self.result(f"training lost job {index}", every,
                    f"{sum(1 for _, lost in symbols if lost)} of {len(symbols)} symbols lost")

    def run(self):
        with open(os.path.join(self.outdir, "case.json")) as handle:
            case = json.load(handle)
        with open(os.path.join(self.outdir, "library.json")) as handle:
            library = json.load(handle)
        record = self.read_schedule()
        checks = case.get("checks", {})
        bound = float(checks.get("ber", {}).get("max", 0.002))
        tolerance = int(checks.get("sync", {}).get("timing_tol", 2))
        beats = rc.read_llr(self.outdir)
        _, syncs, _ = rc.read_apb(self.outdir)
        jobs, outcomes = record["jobs"], record["outcomes"]
        self.result("stress records", bool(jobs) and len(outcomes) == len(jobs),
                    f"{len(jobs)} jobs drawn, {len(outcomes)} outcomes written")

        judged = Counter()
        for index, job in sorted(jobs.items()):
            outcome = outcomes.get(index)
            if outcome is None:
                continue
            job["class_final"] = outcome["class"]
            if outcome["killed"] or outcome["seen"] not in ("decode", "lossy") or \
                    job["kind"] not in ("burst", "recovery"):
                continue
            self.check_lost_training(index, job, record, syncs, beats)
            if outcome["class"] not in ("decode", "lossy"):
                continue
            burst = record["bursts"][index]
            entry = library[burst["library"]]
            packet = record["packets"][outcome["packet"]]
            self.check_ber(f"ber job {index} ({job['kind']}, {outcome['class']})", job, burst,
                           entry, self.symbols(beats, packet), bound)
            judged[outcome["class"]] += 1
            if outcome["class"] != "decode":
                continue
            cycle = record["syncs"].get(index)
            found = [s for s in syncs if cycle is not None and s["cycle"] <= cycle]
            if not found:
                self.result(f"sync job {index}", False, "no status read for the job")
                continue
            self.check_sync(f"sync job {index}", job, burst, found[-1],
                            record["bases"].get(packet["epoch"], 0), tolerance)

        recovery = [i for i, j in jobs.items() if j["kind"] == "recovery"]
        last = outcomes.get(recovery[0]) if recovery else None
        self.result("recovery job decoded", last is not None and last["seen"] == "decode" and
                    last["class"] == "decode",
                    f"outcome {last}" if last else "no recovery job recorded")

        # Coverage of the events, printed for the record
        for item in record["fired"]:
            event = record["events"][item["event"]]
            print(f"event {event['kind']} aimed at {event['phase']} of job {event['job']}: "
                  f"ACQ_STATE {ACQ_NAMES[item['acq']] if item['acq'] < 5 else item['acq']}, "
                  f"RX_STATE {RX_NAMES[item['rx']] if item['rx'] < 3 else item['rx']}, "
                  f"{item['queued']} queued, packet open {item['packet_open']}")
        kinds = Counter((j["kind"], outcomes[i]["seen"]) for i, j in jobs.items()
                        if i in outcomes)
        print("jobs by kind and outcome: " +
              ", ".join(f"{k} {s} {n}" for (k, s), n in sorted(kinds.items())))
        lost = [p for p in record["packets"].values() if p["lost"]]
        training = [p for p in lost if p["closed"] and
                    p["lost"] == jobs_of_packet(jobs, outcomes, p)]
        print(f"packets with lost symbols {len(lost)}, {len(training)} of them with every "
              f"symbol lost")
        print(f"judged by BER: {dict(judged)}; shadowed writes {len(record['shadows'])}, "
              f"missed {len(record['missed'])}; bad pushes {record['bad']}; "
              f"{len(record['classes'])} jobs reclassed")


DATA_INDEX = {int(f): i for i, f in enumerate(nm.DATA_FREQS)}


def jobs_of_packet(jobs, outcomes, packet):
    """NSYM of the job that owns a packet, or -1."""
    for index, outcome in outcomes.items():
        if outcome["packet"] >= 0 and outcome["packet"] == packet.get("index"):
            return jobs[index]["nsym"]
    return -1


def main(argv):
    if len(argv) != 2:
        print("usage: stress_check.py <outdir>", file=sys.stderr)
        return 2
    stress = Stress(argv[1])
    try:
        stress.run()
    except (OSError, ValueError, KeyError, rc.RecordError) as error:
        stress.result("stress records", False, f"{type(error).__name__}: {error}")
    print(f"{stress.passed} passed, {stress.failed} failed")
    return 0 if stress.failed == 0 and stress.passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
