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
import rx_float as rf  # noqa: E402

LEVELS = [10, 15, 20, 25, 27, 29, 31, 35, 40, 45]
MAX_STEPS = [4, 6, 8, 10, 12, 15]
OFFSETS = [0, 32]
TEMPLATE = "dv/tests/cases/level_reset_45.json"


def case_name(step, level, offset):
    return f"sweep_m{step:02d}_l{level:02d}_o{offset:02d}"


# -----------------------------------------------------------------------------
# Case files
# -----------------------------------------------------------------------------
def write_cases(folder):
    template = json.loads(pathlib.Path(TEMPLATE).read_text())
    folder.mkdir(parents=True, exist_ok=True)
    names = []
    for step in MAX_STEPS:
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

    # A burst that is not detected ends the simulation on its time-out, and
    # the checks do not run.
    log = folder / "check.log"
    check = log.read_text() if log.is_file() else "FAIL simulation, no checks run\n"
    match = EVM_LINE.search(check)
    return {
        "prefix": len(prefix),
        "training": len(training),
        "steps": [(s[0] - start, s[1]) for s in prefix + training],
        "evm": (float(match[1]), float(match[2])) if match else None,
        "listen": listen_peak(folder, case, t0),
        "failed": [line[5:] for line in check.splitlines() if line.startswith("FAIL ")],
    }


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
    return (f"{name}  prefix {result['prefix']} training {result['training']}  "
            f"listen {result['listen']:.2f}  {text}  [{steps}]  {verdict}")


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def report(folder, output):
    lines = []
    summary = {}
    missing = 0
    for step in MAX_STEPS:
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

                entry = summary.setdefault(step, {"most": 0, "several": set(), "loss": None,
                                                  "fail": set()})
                entry["most"] = max(entry["most"], result["training"])
                if result["training"] > 1:
                    entry["several"].add(level)
                if loss is not None and (entry["loss"] is None or loss > entry["loss"]):
                    entry["loss"] = loss
                if result["failed"]:
                    entry["fail"].add(level)

    lines.append("")
    lines.append(f"{'MAX_STEP':>8}  {'most':>4}  {'levels with two or more':<26}"
                 f"{'worst loss':>10}  failing levels")
    for step, entry in sorted(summary.items()):
        several = ", ".join(str(level) for level in sorted(entry["several"])) or "none"
        fails = ", ".join(str(level) for level in sorted(entry["fail"])) or "none"
        loss = f"{entry['loss']:.2f}" if entry["loss"] is not None else "none"
        lines.append(f"{step:>8}  {entry['most']:>4}  {several:<26}{loss:>10}  {fails}")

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
    args = parser.parse_args()
    folders = [pathlib.Path(folder) for folder in args.folders]
    if args.action == "write":
        write_cases(folders[0])
        return 0
    if args.action == "cases":
        return report_cases(folders)
    return report(folders[0], args.output)


if __name__ == "__main__":
    sys.exit(main())
