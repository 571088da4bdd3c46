#!/usr/bin/env python3
# =============================================================================
# block_table.py : slack of the routed units timed together
# =============================================================================
"""Usage: block_table.py SUMMARY UNITS

Reads the summary that the timing of the whole block writes and the list of
unit instances it timed, prints the slack of each kind at each corner and
that of each clock gate's enable, and exits 1 if the summary is missing, a
line cannot be parsed, a figure, an instance or a gate that clocks a unit is
absent, a slack is negative, or a released clear or set outside the reset
synchronizer has no recovery or removal check.
"""

import os
import re
import sys

NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"
SLACK = rf"({NUMBER}|none)"
LINES = [
    ("design", re.compile(r"^design (\S+)$")),
    ("clock", re.compile(rf"^clock (\S+) (\S+) (\S+) early {NUMBER} late {NUMBER}$")),
    ("insertion", re.compile(rf"^insertion (\S+) (\S+) {NUMBER} from (\S+)$")),
    ("top_latency", re.compile(rf"^top_latency (\S+) {NUMBER} scale {NUMBER} longest (\S+) "
                               rf"root {NUMBER}$")),
    ("gate", re.compile(rf"^gate (\S+) (\S+) latency {NUMBER} delay {NUMBER} units ([0-9]+) "
                        rf"setup_slack {SLACK} hold_slack {SLACK}$")),
    ("corner", re.compile(rf"^corner (\S+) setup_slack {SLACK} hold_slack {SLACK}$")),
    ("reset", re.compile(rf"^reset (\S+) recovery_slack {SLACK} recovery_checked ([0-9]+) "
                         rf"removal_slack {SLACK} removal_checked ([0-9]+) released ([0-9]+)$")),
    ("unchecked", re.compile(r"^unchecked (\S+) (recovery|removal) (\S+)$")),
    ("between", re.compile(rf"^between (\S+) setup_slack {SLACK} setup_paths ([0-9]+) "
                           rf"hold_slack {SLACK} hold_paths ([0-9]+)$")),
]
CORNERS = ("WC", "BC")
# Driver named for a unit clocked straight from the block's clock pin
BLOCK_CLOCK = "clk_i"
# The reset pin's path into the synchronizer is a false path, so its stages
# carry no recovery or removal check.
SYNCHRONIZER = "u_reset_sync/"


class SummaryError(Exception):
    pass


def slack(text):
    return None if text == "none" else float(text)


def read_summary(path):
    if not os.path.isfile(path):
        raise SummaryError(f"missing summary {path}")
    figures = {"clock": {}, "insertion": {}, "driver": {}, "top_latency": {}, "gate": {},
               "corner": {}, "reset": {}, "unchecked": [], "between": {}}
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            for kind, pattern in LINES:
                found = pattern.match(line)
                if found:
                    break
            else:
                raise SummaryError(f"{path}:{number}: cannot parse '{line}'")
            if kind == "design":
                figures["design"] = found[1]
            elif kind == "clock":
                figures["clock"][(found[1], found[2])] = (float(found[4]), float(found[5]))
            elif kind == "insertion":
                figures["insertion"][(found[1], found[2])] = float(found[3])
                figures["driver"][(found[1], found[2])] = found[4]
            elif kind == "top_latency":
                figures["top_latency"][found[1]] = (float(found[2]), float(found[3]), found[4])
            elif kind == "gate":
                figures["gate"][(found[1], found[2])] = {
                    "latency": float(found[3]), "delay": float(found[4]),
                    "units": int(found[5]), "setup": slack(found[6]), "hold": slack(found[8])}
            elif kind == "corner":
                figures["corner"][found[1]] = {"setup": slack(found[2]), "hold": slack(found[4])}
            elif kind == "reset":
                figures["reset"][found[1]] = {
                    "recovery": slack(found[2]), "recovery_checked": int(found[4]),
                    "removal": slack(found[5]), "removal_checked": int(found[7]),
                    "released": int(found[8])}
            elif kind == "unchecked":
                figures["unchecked"].append((found[1], found[2], found[3]))
            else:
                figures["between"][found[1]] = {
                    "setup": slack(found[2]), "setup_paths": int(found[4]),
                    "hold": slack(found[5]), "hold_paths": int(found[7])}
    return figures


def read_instances(path):
    if not os.path.isfile(path):
        raise SummaryError(f"missing unit list {path}")
    # An escaped Verilog name (\g_search_cond[0].u_cond_search) is named by
    # the timer without its backslash.
    with open(path, encoding="utf-8") as handle:
        instances = [line.split()[0].removeprefix("\\") for line in handle if line.strip()]
    if not instances:
        raise SummaryError(f"{path}: no unit instance")
    return instances


def faults_of(figures, instances):
    faults = []
    if figures.get("design") != "pcn_rx_top":
        faults.append("no design line for pcn_rx_top")
    for corner in CORNERS:
        for instance in instances:
            for kind in ("clock", "insertion"):
                if (corner, instance) not in figures[kind]:
                    faults.append(f"{corner}: no {kind} line for {instance}")
        for kind in ("top_latency", "corner", "reset", "between"):
            if corner not in figures[kind]:
                faults.append(f"{corner}: no {kind} line")
        if faults:
            continue
        for check in ("setup", "hold"):
            for kind in ("corner", "between"):
                value = figures[kind][corner][check]
                if value is None:
                    faults.append(f"{corner} {kind} {check}: no path checked")
                elif value < 0:
                    faults.append(f"{corner} {kind} {check} {value:+.1f} ps")
        gates = {figures["driver"][(corner, instance)] for instance in instances} - {BLOCK_CLOCK}
        for gate in sorted(gates):
            if (corner, gate) not in figures["gate"]:
                faults.append(f"{corner}: no gate line for {gate}")
                continue
            for check in ("setup", "hold"):
                value = figures["gate"][(corner, gate)][check]
                if value is None:
                    faults.append(f"{corner} enable of {gate} {check}: no path checked")
                elif value < 0:
                    faults.append(f"{corner} enable of {gate} {check} {value:+.1f} ps")
        reset = figures["reset"][corner]
        for check in ("recovery", "removal"):
            value = reset[check]
            if value is None:
                faults.append(f"{corner} {check}: no check")
            elif value < 0:
                faults.append(f"{corner} {check} {value:+.1f} ps")
            missing = [pin for where, kind, pin in figures["unchecked"]
                       if where == corner and kind == check]
            if reset[f"{check}_checked"] + len(missing) != reset["released"]:
                faults.append(f"{corner} {check}: {reset[f'{check}_checked']} checked and "
                              f"{len(missing)} listed of {reset['released']}")
            faults += [f"{corner} {check}: no check at {pin}" for pin in missing
                       if not pin.startswith(SYNCHRONIZER)]
    return faults


def print_rows(rows):
    widths = [max(len(row[i]) for row in rows) for i in range(len(rows[0]))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    try:
        figures = read_summary(sys.argv[1])
        instances = read_instances(sys.argv[2])
    except SummaryError as error:
        print(f"block timing: {error}")
        return 1
    faults = faults_of(figures, instances)
    if not faults:
        rows = [("corner", "setup", "hold", "recovery", "removal", "between setup",
                 "between hold", "top latency")]
        for corner in CORNERS:
            reset = figures["reset"][corner]
            between = figures["between"][corner]
            rows.append((corner, f"{figures['corner'][corner]['setup']:+.1f}",
                         f"{figures['corner'][corner]['hold']:+.1f}",
                         f"{reset['recovery']:+.1f}", f"{reset['removal']:+.1f}",
                         f"{between['setup']:+.1f}", f"{between['hold']:+.1f}",
                         f"{figures['top_latency'][corner][0]:.1f}"))
        print_rows(rows)
        rows = [("corner", "clock gate", "units", "latency", "delay", "enable setup",
                 "enable hold")]
        for (corner, gate), gate_figures in sorted(figures["gate"].items(),
                                                   key=lambda item: (CORNERS.index(item[0][0]), item[0][1])):
            rows.append((corner, gate, str(gate_figures["units"]),
                         f"{gate_figures['latency']:.1f}", f"{gate_figures['delay']:.1f}",
                         f"{gate_figures['setup']:+.1f}", f"{gate_figures['hold']:+.1f}"))
        print()
        print_rows(rows)
    for fault in faults:
        print(f"block timing: {fault}")
    print(f"{len(instances)} unit instances timed together, "
          f"{'met' if not faults else f'{len(faults)} faults'}")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
