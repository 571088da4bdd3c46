#!/usr/bin/env python3
# =============================================================================
# eq_unit.py : prove one unit's netlist equal to its RTL
# =============================================================================
"""Write the RTL reference of a unit with gatesyn ref, then prove a netlist
against it with eqcheck, from two cycles of reset. The SRAM macros are black
boxes, compared at their pins. The inner stages of the unit's synthesis
guide the search. Only an equivalent verdict (exit 0) passes; a difference,
no answer within the budget or a refused input fails, and the verdict is
written to OUTDIR/result.txt.

With --synthesized the proof is split in two jobs: the reference against the
synthesized netlist, with the stages, then the synthesized netlist against
the routed one, register by register from any state.
"""

import argparse
import glob
import os
import shutil
import subprocess
import sys
import time

CELL_GROUPS = ("AO", "INVBUF", "OA", "SEQ", "SIMPLE")
VERDICTS = {0: "equivalent", 1: "not equivalent", 2: "no answer", 3: "netlist refused",
            4: "job or reference refused", 5: "checker could not run"}


def libraries_of(macros):
    libdir = os.path.join(os.environ["FLOW_HOME"], "platforms", "asap7", "lib", "NLDM")
    libraries = []
    for group in CELL_GROUPS:
        found = sorted(glob.glob(os.path.join(libdir, f"asap7sc7p5t_{group}_RVT_SS_nldm_*.lib*")))
        if not found:
            sys.exit(f"no {group} library in {libdir}")
        libraries += found
    for macro in macros:
        path = os.path.join(libdir, f"{macro}.lib")
        if not os.path.isfile(path):
            sys.exit(f"no library of {macro} in {libdir}")
        libraries.append(path)
    return libraries


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def unknowns_of(findings):
    """Findings after which gatesyn ref asks for x as don't care"""
    kinds = ("x", "undriven", "full_case", "parallel_case")
    if not os.path.isfile(findings):
        sys.exit(f"no findings of the reference in {findings}")
    with open(findings, encoding="utf-8") as handle:
        return [line.strip() for line in handle if line.split(" ", 1)[0] in kinds]


def run_job(out, name, lines):
    """Run one job in OUT/NAME, inputs below it in OUT/NAME/in; exit status and seconds"""
    folder = os.path.join(out, name)
    with open(os.path.join(folder, "job.yaml"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    start = time.monotonic()
    with open(os.path.join(folder, "run.log"), "w", encoding="utf-8") as log:
        status = subprocess.call(["eqcheck", "--config", "job.yaml"], cwd=folder,
                                 stdout=log, stderr=subprocess.STDOUT)
    return status, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True, help="top of the netlist")
    parser.add_argument("--module", help="RTL module of the top, if it has a name of its own")
    parser.add_argument("--parameter", action="append", default=[],
                        help="parameter of the RTL module as name=value")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--synthesized", help="netlist that entered the layout, for a split proof")
    parser.add_argument("--stages", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--macro", action="append", default=[], help="macro model file")
    parser.add_argument("--golden-x", choices=("free", "dont_care", "findings"), default="free",
                        help="findings: don't care only where the reference findings ask for it")
    parser.add_argument("--out", required=True)
    parser.add_argument("--budget", type=int, default=1800, help="wall-clock seconds per job")
    parser.add_argument("--threads", type=int, default=4)
    args = parser.parse_args()

    for path in (args.netlist, args.file_list, *args.macro, *filter(None, [args.synthesized])):
        if not os.path.isfile(path):
            sys.exit(f"missing input {path}")
    if not os.path.isfile(os.path.join(args.stages, "hints.lec")):
        sys.exit(f"no synthesis stages in {args.stages}")

    # The checker refuses inputs in its own folder and paths through links
    out = os.path.realpath(args.out)
    first = "rtl" if args.synthesized else "."
    inputs = os.path.join(out, first, "in")
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(inputs)
    # Reference from the RTL, macros as black boxes. The checker then takes
    # the macros from their libraries, which have no function, so they are
    # compared at their pins and the synthesis stages can be read as hints.
    boxes = [os.path.splitext(os.path.basename(path))[0] for path in args.macro]
    libraries = libraries_of(boxes)
    findings = os.path.join(out, "findings.txt")
    module = args.module or args.top
    command = ["gatesyn", "ref", "--top", module, "-D", "PCN_ASAP7_CELLS",
               "-o", os.path.join(inputs, "ref.v"), "--findings", findings]
    for parameter in args.parameter:
        command += ["-G", parameter]
    for library in libraries[:-len(boxes) or None]:
        command += ["--lib", library]
    for box in boxes:
        command += ["--blackbox", box]
    command += ["-f", args.file_list, *args.macro]
    with open(os.path.join(out, "ref.log"), "w", encoding="utf-8") as log:
        if subprocess.call(command, stdout=log, stderr=subprocess.STDOUT) != 0:
            print(f"{args.top}: reference refused, see {out}/ref.log")
            return 1

    golden_x = args.golden_x
    notes = []
    if golden_x == "findings":
        unknowns = unknowns_of(findings)
        golden_x = "dont_care" if unknowns else "free"
        for line in unknowns:
            print(f"{args.top}: reference finding '{line}', x taken as don't care")
        if unknowns:
            notes.append(f"x of the RTL as don't care ({', '.join(unknowns)})")

    shutil.copyfile(args.synthesized or args.netlist, os.path.join(inputs, "net.v"))
    shutil.copytree(args.stages, os.path.join(inputs, "stages"))

    jobs = [(first, [
        "input_paths:",
        "  - ['in/ref.v']",
        "  - ['in/net.v']",
        f"verilog_design1_top: '{module}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(libraries)}",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        "clock: ['clk_i']",
        "reset: {rst_ni: 0}",
        "reset_cycles: 2",
        "hints: ['in/stages']",
        f"budget_wall_s: {args.budget}",
        f"threads: {args.threads}",
        "report_json: report.json",
        "log_file: eqcheck.log",
    ])]

    # Layout keeps every register and its name, so the routed netlist is
    # held to the synthesized one register by register, from any state.
    if args.synthesized:
        os.makedirs(os.path.join(out, "layout", "in"))
        shutil.copyfile(args.synthesized, os.path.join(out, "layout", "in", "syn.v"))
        shutil.copyfile(args.netlist, os.path.join(out, "layout", "in", "net.v"))
        jobs.append(("layout", [
            "input_paths:",
            "  - ['in/syn.v']",
            "  - ['in/net.v']",
            f"verilog_design1_top: '{args.top}'",
            f"verilog_design2_top: '{args.top}'",
            f"liberty_files: {quoted(libraries)}",
            "registers: paired",
            "mode: strict",
            "clock: ['clk_i']",
            f"budget_wall_s: {args.budget}",
            f"threads: {args.threads}",
            "report_json: report.json",
            "log_file: eqcheck.log",
        ]))

    verdicts = []
    status = 0
    for name, lines in jobs:
        status, seconds = run_job(out, name, lines)
        verdict = VERDICTS.get(status, f"exit {status}")
        step = {"rtl": "RTL to synthesis", "layout": "synthesis to layout"}.get(name, "RTL to layout")
        verdicts.append(f"{step} {verdict} in {seconds:.0f} s")
        print(f"{args.top}: {step}: {verdict} (exit {status}, {seconds:.0f} s)")
        if status != 0:
            break

    summary = "; ".join(verdicts + (notes if status == 0 else []))
    with open(os.path.join(out, "result.txt"), "w", encoding="utf-8") as handle:
        handle.write(f"{args.top} {'pass' if status == 0 else 'fail'} {summary}\n")
    return 0 if status == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
