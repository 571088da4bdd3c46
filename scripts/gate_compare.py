#!/usr/bin/env python3
# =============================================================================
# gate_compare.py : netlist run against the RTL run of one case
# =============================================================================
"""Usage: gate_compare.py RTL_DIR NETLIST_DIR

Each folder holds sim.log and ports.txt of one run. Both runs must pass the
testbench's own checks and give the same output trace line for line, with no
unknown control output and no unknown payload in a transfer."""

import re
import sys
from pathlib import Path

TRACE_END = re.compile(r"^port trace: (\d+) changes, unknowns in (\d+) control, (\d+) transfer "
                       r"and (\d+) idle cycles$")
TB_END = re.compile(r"^(\d+) passed, (\d+) failed$")


def summary(folder):
    """Return (passed, failed, trace) from a run's log, where trace holds the
    change count and the unknown counts of control, payload in transfers and
    payload outside them; None where a line is missing."""
    passed = failed = trace = None
    log = folder / "sim.log"
    if not log.exists():
        return passed, failed, trace
    for line in log.read_text(errors="replace").splitlines():
        match = TB_END.match(line.strip())
        if match:
            passed, failed = int(match.group(1)), int(match.group(2))
        match = TRACE_END.match(line.strip())
        if match:
            trace = [int(group) for group in match.groups()]
    return passed, failed, trace


def read_trace(folder):
    path = folder / "ports.txt"
    if not path.exists():
        return None
    return path.read_text().splitlines()


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    rtl, netlist = Path(sys.argv[1]), Path(sys.argv[2])
    faults = []

    # Run summaries
    for name, folder in (("RTL", rtl), ("netlist", netlist)):
        passed, failed, trace = summary(folder)
        print(f"{name:8s} testbench: {passed} passed, {failed} failed")
        if passed is None or failed is None:
            faults.append(f"{name} run has no testbench result line")
        elif failed != 0 or passed == 0:
            faults.append(f"{name} run failed {failed} testbench checks")
        if trace is None:
            faults.append(f"{name} run has no port trace summary")
            continue
        changes, control, payload, idle = trace
        print(f"{name:8s} outputs: {changes} changes; cycles with unknowns: {control} control, "
              f"{payload} payload in transfers, {idle} payload outside transfers")
        if control != 0:
            faults.append(f"{name} run has {control} cycles with an unknown control output")
        if payload != 0:
            faults.append(f"{name} run has {payload} transfers with unknown payload")

    # Output traces
    reference, trace = read_trace(rtl), read_trace(netlist)
    if reference is None or trace is None:
        faults.append("a port trace is missing")
    elif not reference:
        faults.append("the RTL port trace is empty")
    else:
        for number, (expected, seen) in enumerate(zip(reference, trace), start=1):
            if expected != seen:
                faults.append(f"trace line {number}: RTL '{expected}', netlist '{seen}'")
                break
        else:
            if len(reference) != len(trace):
                faults.append(f"trace lengths differ: RTL {len(reference)}, "
                              f"netlist {len(trace)} lines")
        if not faults:
            print(f"output traces equal over {len(reference)} changes, "
                  f"last at cycle {reference[-1].split()[0]}")

    for fault in faults:
        print(f"FAIL: {fault}")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
