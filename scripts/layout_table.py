#!/usr/bin/env python3
# =============================================================================
# layout_table.py : synthesis and layout figures of the units in one table
# =============================================================================
"""Usage: layout_table.py BUILD UNIT [UNIT ...]

Reads each unit's synthesis report and the summary that the layout writes at
its finish, prints one table, and exits 1 if a report is missing, a line
cannot be parsed, a figure is absent or a unit misses a layout target.
"""

import os
import re
import sys

SYNTH_FIELDS = {"cells": int, "registers": int, "area": float, "wns": float, "tns": float}
NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?(?:[eE][-+]?[0-9]+)?)"
LAYOUT_LINES = [
    ("unit", re.compile(r"^unit (\S+)$")),
    ("corner", re.compile(rf"^corner (\S+) setup_slack {NUMBER} hold_slack {NUMBER}$")),
    ("count", re.compile(r"^(nets|unrouted_nets|route_violations|ports|"
                         r"ports_without_min_max) ([0-9]+)$")),
    ("core_area", re.compile(rf"^core_area {NUMBER}$")),
    ("instances", re.compile(r"^(std_cells|macros) ([0-9]+)$")),
]
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_synth(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing synthesis report {path}")
    figures = {}
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            fields = raw.split()
            if len(fields) != 2 or fields[0] not in SYNTH_FIELDS:
                raise ReportError(f"{path}:{number}: cannot parse '{raw.rstrip()}'")
            figures[fields[0]] = SYNTH_FIELDS[fields[0]](fields[1])
    missing = set(SYNTH_FIELDS) - set(figures)
    if missing:
        raise ReportError(f"{path}: no {', '.join(sorted(missing))}")
    return figures


def read_layout(path, unit):
    if not os.path.isfile(path):
        raise ReportError(f"missing layout summary {path}")
    figures = {"corners": {}}
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            for kind, pattern in LAYOUT_LINES:
                found = pattern.match(line)
                if found:
                    break
            else:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
            if kind == "unit":
                if found[1] != unit:
                    raise ReportError(f"{path}: summary of {found[1]}, not {unit}")
                figures["unit"] = found[1]
            elif kind == "corner":
                figures["corners"][found[1]] = (float(found[2]), float(found[3]))
            elif kind == "core_area":
                figures["core_area"] = float(found[1])
            else:
                figures[found[1]] = int(found[2])
    needed = ["unit", "nets", "unrouted_nets",
              "route_violations", "ports", "ports_without_min_max", "core_area",
              "std_cells", "macros"]
    missing = [name for name in needed if name not in figures]
    missing += [f"corner {c}" for c in CORNERS if c not in figures["corners"]]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


def faults_of(layout):
    faults = []
    for corner in CORNERS:
        setup, hold = layout["corners"][corner]
        if setup < 0:
            faults.append(f"{corner} setup {setup:+.1f} ps")
        if hold < 0:
            faults.append(f"{corner} hold {hold:+.1f} ps")
    for name in ("unrouted_nets", "route_violations", "ports_without_min_max"):
        if layout[name]:
            faults.append(f"{name} {layout[name]}")
    if layout["ports"] == 0 or layout["nets"] == 0:
        faults.append("no ports or nets")
    return faults


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    build, units = sys.argv[1], sys.argv[2:]
    header = ("unit", "cells", "flops", "area um2", "core um2", "WC setup", "WC hold",
              "BC setup", "BC hold", "unrouted", "DRC", "result")
    rows = [header]
    failed = 0
    for unit in units:
        try:
            synth = read_synth(os.path.join(build, "synth_unit", unit, "synth_report.txt"))
            layout = read_layout(os.path.join(build, "pnr", unit, "reports", "asap7", unit,
                                              "base", "6_finish_summary.rpt"), unit)
        except ReportError as error:
            print(f"{unit}: {error}")
            rows.append((unit,) + ("-",) * (len(header) - 2) + ("no report",))
            failed += 1
            continue
        faults = faults_of(layout)
        failed += bool(faults)
        corners = layout["corners"]
        rows.append((unit, f"{synth['cells']:,}", f"{synth['registers']:,}",
                     f"{synth['area']:,.0f}", f"{layout['core_area']:,.0f}",
                     f"{corners['WC'][0]:+.0f}", f"{corners['WC'][1]:+.0f}",
                     f"{corners['BC'][0]:+.0f}", f"{corners['BC'][1]:+.0f}",
                     str(layout["unrouted_nets"]), str(layout["route_violations"]),
                     "met" if not faults else "; ".join(faults)))
    widths = [max(len(row[i]) for row in rows) for i in range(len(header))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(f"{len(units) - failed} of {len(units)} units met")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
