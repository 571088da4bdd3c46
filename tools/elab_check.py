#!/usr/bin/env python3
# =============================================================================
# elab_check.py : judge the elaboration log against its waivers
# =============================================================================
"""Read the log, run record and latch list of the gatesyn elaboration check.

Every log line must be a known banner or note, or a warning that a waiver of
elab_waivers.txt covers. Anything else fails the check, and so does a waiver
that no longer matches, a latch outside the clock gates, or a record that
does not show a complete run.
"""

import argparse
import json
import re
import sys

WARNING = re.compile(r"^Warning: \[(?P<code>[A-Z]+-\d+)\] (?P<file>[^:]+):(?P<line>\d+): (?P<text>.+)$")
BANNER = re.compile(r"^generated-by: gatesyn \S+ source=\S+ build=\S+$")
NOTE = re.compile(r"^Note: \[(BASE-008|BASE-009)\] .+$")

# The clock gate wrapper holds the one intended latch, as every instance of
# it is named u_gate or u_gate_<domain>.
GATE_LATCH = re.compile(r"(^|[./])u_gate(_[a-z]+)?\.enable_latched$")


def read_waivers(path):
    waivers = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 3)
            if len(fields) < 4 or not fields[3].strip():
                sys.exit(f"{path}:{number}: a waiver needs code, file, match and reason")
            code, file_name, match, reason = fields
            waivers.append({"code": code, "file": file_name, "match": match,
                            "reason": reason, "line": number, "used": 0})
    return waivers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True)
    parser.add_argument("--record", required=True)
    parser.add_argument("--latches", required=True)
    parser.add_argument("--waivers", required=True)
    args = parser.parse_args()

    waivers = read_waivers(args.waivers)
    faults = []
    warnings = 0
    waived = 0

    # Log lines
    with open(args.log, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line.strip() or BANNER.match(line) or NOTE.match(line):
                continue
            found = WARNING.match(line)
            if not found:
                faults.append(f"log line {number} not understood: {line}")
                continue
            warnings += 1
            covering = [w for w in waivers
                        if w["code"] == found["code"] and w["file"] == found["file"]
                        and w["match"] in found["text"]]
            if covering:
                covering[0]["used"] += 1
                waived += 1
            else:
                faults.append(f"unwaived warning: {line}")

    for waiver in waivers:
        if not waiver["used"]:
            faults.append(f"waiver on line {waiver['line']} matches no warning: "
                          f"{waiver['code']} {waiver['file']} {waiver['match']}")

    # Run record: a complete run, and every warning shown in the log
    with open(args.record, encoding="utf-8") as handle:
        record = json.load(handle)
    if record.get("end") != "pass" or record.get("exit_code") != 0:
        faults.append(f"run ended {record.get('end')} with code {record.get('exit_code')}")
    counted = record.get("counts", {}).get("warnings")
    if counted != warnings:
        faults.append(f"the run counted {counted} warnings and the log shows {warnings}")

    # Latches other than those of the clock gates
    with open(args.latches, encoding="utf-8") as handle:
        for raw in handle:
            name = raw.strip()
            if name and not GATE_LATCH.search(name):
                faults.append(f"latch outside a clock gate: {name}")

    for fault in faults:
        print(fault)
    print(f"elaboration: {warnings} warnings, {waived} waived, {len(faults)} faults")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
