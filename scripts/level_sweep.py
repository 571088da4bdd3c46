#!/usr/bin/env python3
# =============================================================================
# level_sweep.py : gain steps per burst against level and MAX_STEP
# =============================================================================

import argparse
import copy
import json
import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "dv" / "model"))
import registers as rg  # noqa: E402
import rx_float as rf  # noqa: E402

LEVELS = [10, 15, 20, 25, 27, 29, 31, 35, 40, 45]
MAX_STEPS = sorted({4, 6, 8, rg.FIELDS["AGC_CFG"]["MAX_STEP"][2]})
OFFSETS = [0, 32]
TEMPLATE = "dv/tests/cases/level_reset_45.json"
SPAN_LEAD = 1343


def case_name(step, level, offset):
    return f"sweep_m{step:02d}_l{level:02d}_o{offset:02d}"


# -----------------------------------------------------------------------------
# Case files
# -----------------------------------------------------------------------------
def write_cases(folder, max_steps):
    template = json.loads(pathlib.Path(TEMPLATE).read_text())
    folder.mkdir(parents=True, exist_ok=True)
    names = []
    for step in max_steps:
        for level in LEVELS:
            for offset in OFFSETS:
                case = copy.deepcopy(template)
                name = case_name(step, level, offset)
                case["name"] = name
                case["description"] = (f"Level sweep point, {level} dB above the listening level, "
                                       f"MAX_STEP {step}, burst {offset} samples later")
                case["config"]["AGC_CFG"]["MAX_STEP"] = step
                burst = case["bursts"][0]
                burst["level_db"] = level
                burst["t0"] += offset
                case["jobs"][0]["t0_offset"] += offset
                # The burst's gain log is read once the map has the register
                if "SYNC_GAIN" in rg.ADDRESS:
                    program = case["program"]
                    program.insert(program.index("SYNC_OR_TIMEOUT") + 1, "RD SYNC_GAIN")
                (folder / f"{name}.json").write_text(json.dumps(case, indent=1) + "\n")
                names.append(name)
    print(" ".join(names))


# -----------------------------------------------------------------------------
# Results of one run
# -----------------------------------------------------------------------------
EVM_LINE = re.compile(r"evm job 0 vs float: RTL (\S+) dB, float (\S+) dB")


def read_run(folder):
    case = json.loads((folder / "case.json").read_text())
    burst = case["bursts"][0]
    latency = case["registers"]["AGC_LIMITS"]["LATENCY"]
    start, t0 = burst["start"], burst["t0"]

    steps = []
    rows = (folder / "rec_gain.txt").read_text().split()
    for index in range(0, len(rows), 3):
        sample, gain = int(rows[index + 1]), int(rows[index + 2])
        steps.append((sample + latency, gain))
    # A step at the first sample of the span T0 - 1022 .. T0 leaves the whole
    # span at one gain, so it counts with the cyclic prefix.
    prefix = [s for s in steps if start < s[0] <= t0 - 1022]
    training = [s for s in steps if t0 - 1022 < s[0] <= t0]
    span = [s for s in steps if t0 - SPAN_LEAD <= s[0] <= t0 + latency + 1]

    # A burst that is not detected ends the simulation on its time-out, and
    # the checks do not run.
    log = folder / "check.log"
    check = log.read_text() if log.is_file() else "FAIL simulation, no checks run\n"
    match = EVM_LINE.search(check)
    return {
        "prefix": len(prefix),
        "training": len(training),
        "span": len(span),
        "log": gain_log(folder),
        "steps": [(s[0] - start, s[1]) for s in prefix + training],
        "evm": (float(match[1]), float(match[2])) if match else None,
        "listen": listen_peak(folder, case, t0),
        "failed": [line[5:] for line in check.splitlines() if line.startswith("FAIL ")],
    }


def gain_log(folder):
    """SYNC_GAIN.STEPS and LOG_FULL of the burst, when the case read the register."""
    if "SYNC_GAIN" not in rg.ADDRESS:
        return None
    address = f"{rg.ADDRESS['SYNC_GAIN']:03x}"
    for line in (folder / "rec_apb.txt").read_text().splitlines():
        words = line.split()
        if len(words) == 4 and words[1] == "RD" and words[2].lower() == address:
            fields = rg.unpack("SYNC_GAIN", int(words[3], 16))
            return fields["STEPS"], fields["LOG_FULL"]
    return None


def listen_peak(folder, case, t0):
    """Largest float listen metric near T0 on the recorded samples."""
    rec = rf.load_rec_rf(folder / "rec_rf.txt")
    y = rf.to_float(rec, case)
    listen = case["registers"]["RX_CFG"]["LISTEN_ANT"]
    at = t0 - int(rec["sample"][0])
    peaks = rf.listen(y[listen], at - 300, at + 60, thresh=0.0, holdoff=400)
    return max(metric for _, metric in peaks) if peaks else 0.0


def run_line(name, result):
    evm = result["evm"]
    text = f"{evm[0]:7.2f} {evm[1]:7.2f} {evm[0] - evm[1]:6.2f}" if evm else "     no EVM          "
    steps = " ".join(f"{s}:{g}" for s, g in result["steps"])
    verdict = "pass" if not result["failed"] else "FAIL " + "; ".join(result["failed"])
    log = result["log"]
    logged = f"log {log[0]}{' full' if log[1] else ''}" if log else "log -"
    return (f"{name}  prefix {result['prefix']} training {result['training']} "
            f"span {result['span']} {logged}  listen {result['listen']:.2f}  {text}  "
            f"[{steps}]  {verdict}")


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def report(folder, output, max_steps):
    lines = []
    summary = {}
    missing = 0
    for step in max_steps:
        for level in LEVELS:
            for offset in OFFSETS:
                name = case_name(step, level, offset)
                run = folder / name
                if not (run / "rec_gain.txt").is_file():
                    lines.append(f"{name}  no result")
                    missing += 1
                    continue
                result = read_run(run)
                evm = result["evm"]
                loss = evm[0] - evm[1] if evm else None
                lines.append(run_line(name, result))

                entry = summary.setdefault(step, {"most": 0, "span": 0, "several": set(),
                                                  "loss": None, "fail": set(),
                                                  "log": set()})
                entry["most"] = max(entry["most"], result["training"])
                entry["span"] = max(entry["span"], result["span"])
                # The log must hold every step of the span
                if result["log"] is not None and \
                        (result["log"][0] != min(result["span"], 21) or result["log"][1]):
                    entry["log"].add(level)
                if result["training"] > 1:
                    entry["several"].add(level)
                if loss is not None and (entry["loss"] is None or loss > entry["loss"]):
                    entry["loss"] = loss
                if result["failed"]:
                    entry["fail"].add(level)

    lines.append("")
    lines.append(f"{'MAX_STEP':>8}  {'most':>4}  {'span':>4}  {'levels with two or more':<26}"
                 f"{'worst loss':>10}  failing levels  log differs")
    for step, entry in sorted(summary.items()):
        several = ", ".join(str(level) for level in sorted(entry["several"])) or "none"
        fails = ", ".join(str(level) for level in sorted(entry["fail"])) or "none"
        differs = ", ".join(str(level) for level in sorted(entry["log"])) or "none"
        loss = f"{entry['loss']:.2f}" if entry["loss"] is not None else "none"
        lines.append(f"{step:>8}  {entry['most']:>4}  {entry['span']:>4}  {several:<26}"
                     f"{loss:>10}  {fails:<14}  {differs}")

    text = "\n".join(lines) + "\n"
    pathlib.Path(output).write_text(text)
    print(text, end="")
    if missing:
        print(f"{missing} sweep points have no result")
        return 1
    return 0


def report_cases(folders):
    status = 0
    for folder in folders:
        if not (folder / "rec_gain.txt").is_file():
            print(f"{folder.name}  no result")
            status = 1
            continue
        print(run_line(folder.name, read_run(folder)))
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["write", "report", "cases"])
    parser.add_argument("folders", nargs="+")
    parser.add_argument("--output", default="level_sweep.txt")
    parser.add_argument("--steps", default="", help="MAX_STEP values, default all")
    args = parser.parse_args()
    folders = [pathlib.Path(folder) for folder in args.folders]
    max_steps = [int(s) for s in args.steps.split()] or MAX_STEPS
    if args.action == "write":
        write_cases(folders[0], max_steps)
        return 0
    if args.action == "cases":
        return report_cases(folders)
    return report(folders[0], args.output, max_steps)


if __name__ == "__main__":
    sys.exit(main())
