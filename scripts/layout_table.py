#!/usr/bin/env python3
# =============================================================================
# layout_table.py : synthesis and layout figures of the units in one table
# =============================================================================
"""Usage: layout_table.py BUILD UNIT [UNIT ...]

Reads each unit's synthesis report, the summary that the layout writes at its
finish and the flow's own timing, metric and router reports, prints one
table, and exits 1 if a report is missing, a section or line cannot be
parsed, a figure is absent, the reports disagree, an asynchronous clear or
set driven by the reset has no recovery or removal check, or a unit misses
a layout target.
"""

import json
import os
import re
import sys

SYNTH_FIELDS = {"cells": int, "registers": int, "area": float, "wns": float, "tns": float}
NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?(?:[eE][-+]?[0-9]+)?)"
LAYOUT_LINES = [
    ("unit", re.compile(r"^unit (\S+)$")),
    ("corner", re.compile(rf"^corner (\S+) setup_slack {NUMBER} hold_slack {NUMBER}$")),
    ("reset", re.compile(rf"^reset (\S+) recovery_slack ({NUMBER}|none) recovery_checked ([0-9]+) "
                         rf"removal_slack ({NUMBER}|none) removal_checked ([0-9]+) released ([0-9]+)$")),
    ("count", re.compile(r"^(nets|unrouted_nets|route_violations|ports|"
                         r"ports_without_min_max) ([0-9]+)$")),
    ("core_area", re.compile(rf"^core_area {NUMBER}$")),
    ("instances", re.compile(r"^(std_cells|macros) ([0-9]+)$")),
]
CORNERS = ("WC", "BC")

# Sections of the flow's final report and the one line each must hold
FINISH_SECTIONS = {
    "report_worst_slack": ("setup_ws", re.compile(rf"^worst slack max {NUMBER}$")),
    "setup_violation_count": ("setup_count", re.compile(r"^setup violation count ([0-9]+)$")),
    "hold_violation_count": ("hold_count", re.compile(r"^hold violation count ([0-9]+)$")),
}
METRICS = {
    "6_report.json": {"finish__timing__setup__ws": "setup_ws_metric",
                      "finish__timing__hold__ws": "hold_ws_metric"},
    "5_2_route.json": {"detailedroute__route__drc_errors": "drc_metric"},
}
VIOLATION = re.compile(r"^\s*violation type:")
# The summary rounds slack to 0.1 ps and the final report to 0.01 ps
SLACK_TOLERANCE = 0.06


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
    figures = {"corners": {}, "resets": {}}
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
            elif kind == "reset":
                figures["resets"][found[1]] = {
                    "recovery": None if found[2] == "none" else float(found[2]),
                    "recovery_checked": int(found[4]),
                    "removal": None if found[5] == "none" else float(found[5]),
                    "removal_checked": int(found[7]),
                    "released": int(found[8])}
            elif kind == "core_area":
                figures["core_area"] = float(found[1])
            else:
                figures[found[1]] = int(found[2])
    needed = ["unit", "nets", "unrouted_nets",
              "route_violations", "ports", "ports_without_min_max", "core_area",
              "std_cells", "macros"]
    missing = [name for name in needed if name not in figures]
    missing += [f"corner {c}" for c in CORNERS if c not in figures["corners"]]
    missing += [f"reset {c}" for c in CORNERS if c not in figures["resets"]]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


def read_finish(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing final report {path}")
    with open(path, encoding="utf-8") as handle:
        lines = [line.rstrip("\n") for line in handle]

    # A section is a rule of '=', its title, a rule of '-' and its lines
    sections = {}
    body = None
    number = 0
    while number < len(lines):
        if re.match(r"^=+$", lines[number]) and number + 2 < len(lines) and \
                re.match(r"^-+$", lines[number + 2]):
            body = sections.setdefault(lines[number + 1], [])
            number += 3
            continue
        if body is not None and lines[number].strip():
            body.append((number + 1, lines[number]))
        number += 1

    figures = {}
    for title, (name, pattern) in FINISH_SECTIONS.items():
        if f"finish {title}" not in sections:
            raise ReportError(f"{path}: no section 'finish {title}'")
        body = sections[f"finish {title}"]
        if len(body) != 1:
            raise ReportError(f"{path}: section 'finish {title}' holds {len(body)} lines, not one")
        number, line = body[0]
        found = pattern.match(line)
        if not found:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        figures[name] = float(found[1]) if name.endswith("_ws") else int(found[1])
    return figures


def read_route_drc(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing router DRC report {path}")
    violations = 0
    written = 0
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            written += bool(line.strip())
            violations += bool(VIOLATION.match(line))
    # Text without a violation in the known form is not taken as clean
    if written and not violations:
        raise ReportError(f"{path}: no violation in a known form among {written} lines")
    return violations


def read_metrics(logs):
    figures = {}
    for name, keys in METRICS.items():
        path = os.path.join(logs, name)
        if not os.path.isfile(path):
            raise ReportError(f"missing metrics {path}")
        try:
            with open(path, encoding="utf-8") as handle:
                metrics = json.load(handle)
        except ValueError as error:
            raise ReportError(f"{path}: cannot parse ({error})") from error
        for key, field in keys.items():
            value = metrics.get(key)
            if isinstance(value, bool) or not isinstance(value, (int, float)):
                raise ReportError(f"{path}: no number for {key}")
            figures[field] = value
    return figures


def read_flow(build, unit):
    base = os.path.join(build, "pnr", unit, "{}", "asap7", unit, "base")
    reports = base.format("reports")
    flow = read_finish(os.path.join(reports, "6_finish.rpt"))
    flow["route_drc"] = read_route_drc(os.path.join(reports, "5_route_drc.rpt"))
    flow.update(read_metrics(base.format("logs")))
    return flow


def disagreements(layout, flow):
    corners = layout["corners"]
    setup = min(corners[corner][0] for corner in CORNERS)
    hold = min(corners[corner][1] for corner in CORNERS)
    pairs = [("setup slack", setup, flow["setup_ws"]),
             ("setup slack", setup, flow["setup_ws_metric"]),
             ("hold slack", hold, flow["hold_ws_metric"])]
    return [f"{name} {mine:+.1f} ps against {theirs:+.2f} ps in the flow's report"
            for name, mine, theirs in pairs if abs(mine - theirs) > SLACK_TOLERANCE]


def faults_of(layout, flow):
    faults = []
    for corner in CORNERS:
        setup, hold = layout["corners"][corner]
        if setup < 0:
            faults.append(f"{corner} setup {setup:+.1f} ps")
        if hold < 0:
            faults.append(f"{corner} hold {hold:+.1f} ps")
    for corner in CORNERS:
        reset = layout["resets"][corner]
        if reset["released"] == 0:
            faults.append(f"{corner} no asynchronous clear or set driven by the reset")
        for check in ("recovery", "removal"):
            if reset[f"{check}_checked"] != reset["released"]:
                faults.append(f"{corner} {check} checked at {reset[f'{check}_checked']} of "
                              f"{reset['released']} asynchronous pins")
            if reset[check] is not None and reset[check] < 0:
                faults.append(f"{corner} {check} {reset[check]:+.1f} ps")
    for name in ("unrouted_nets", "route_violations", "ports_without_min_max"):
        if layout[name]:
            faults.append(f"{name} {layout[name]}")
    if layout["ports"] == 0 or layout["nets"] == 0:
        faults.append("no ports or nets")
    for name in ("setup_ws", "setup_ws_metric", "hold_ws_metric"):
        if flow[name] < 0:
            faults.append(f"flow {name} {flow[name]:+.1f} ps")
    for name in ("setup_count", "hold_count", "route_drc", "drc_metric"):
        if flow[name]:
            faults.append(f"flow {name} {flow[name]}")
    faults += disagreements(layout, flow)
    return faults


def slack_text(slack):
    return "none" if slack is None else f"{slack:+.0f}"


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    build, units = sys.argv[1], sys.argv[2:]
    header = ("unit", "cells", "flops", "area um2", "core um2", "WC setup", "WC hold",
              "WC recov", "WC remov", "BC setup", "BC hold", "BC recov", "BC remov",
              "unrouted", "DRC", "result")
    rows = [header]
    failed = 0
    for unit in units:
        try:
            synth = read_synth(os.path.join(build, "synth_unit", unit, "synth_report.txt"))
            layout = read_layout(os.path.join(build, "pnr", unit, "reports", "asap7", unit,
                                              "base", "6_finish_summary.rpt"), unit)
            flow = read_flow(build, unit)
        except ReportError as error:
            print(f"{unit}: {error}")
            rows.append((unit,) + ("-",) * (len(header) - 2) + ("no report",))
            failed += 1
            continue
        faults = faults_of(layout, flow)
        failed += bool(faults)
        corners = layout["corners"]
        resets = layout["resets"]
        rows.append((unit, f"{synth['cells']:,}", f"{synth['registers']:,}",
                     f"{synth['area']:,.0f}", f"{layout['core_area']:,.0f}",
                     f"{corners['WC'][0]:+.0f}", f"{corners['WC'][1]:+.0f}",
                     slack_text(resets["WC"]["recovery"]), slack_text(resets["WC"]["removal"]),
                     f"{corners['BC'][0]:+.0f}", f"{corners['BC'][1]:+.0f}",
                     slack_text(resets["BC"]["recovery"]), slack_text(resets["BC"]["removal"]),
                     str(layout["unrouted_nets"]),
                     str(max(layout["route_violations"], flow["route_drc"])),
                     "met" if not faults else "; ".join(faults)))
    widths = [max(len(row[i]) for row in rows) for i in range(len(header))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(f"{len(units) - failed} of {len(units)} units met")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
