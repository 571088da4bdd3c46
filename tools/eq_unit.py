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
"""

import argparse
import glob
import os
import shutil
import subprocess
import sys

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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--stages", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--macro", action="append", default=[], help="macro model file")
    parser.add_argument("--out", required=True)
    parser.add_argument("--budget", type=int, default=1800, help="wall-clock seconds")
    parser.add_argument("--threads", type=int, default=4)
    args = parser.parse_args()

    for path in (args.netlist, args.file_list, *args.macro):
        if not os.path.isfile(path):
            sys.exit(f"missing input {path}")
    if not os.path.isfile(os.path.join(args.stages, "hints.lec")):
        sys.exit(f"no synthesis stages in {args.stages}")

    # The checker refuses inputs in its own folder and paths through links
    out = os.path.realpath(args.out)
    inputs = os.path.join(out, "in")
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(inputs)
    # Reference from the RTL, macros as black boxes. The checker then takes
    # the macros from their libraries, which have no function, so they are
    # compared at their pins and the synthesis stages can be read as hints.
    boxes = [os.path.splitext(os.path.basename(path))[0] for path in args.macro]
    libraries = libraries_of(boxes)
    command = ["gatesyn", "ref", "--top", args.top, "-D", "PCN_ASAP7_CELLS",
               "-o", os.path.join(inputs, "ref.v"),
               "--findings", os.path.join(out, "findings.txt")]
    for library in libraries[:-len(boxes) or None]:
        command += ["--lib", library]
    for box in boxes:
        command += ["--blackbox", box]
    command += ["-f", args.file_list, *args.macro]
    with open(os.path.join(out, "ref.log"), "w", encoding="utf-8") as log:
        if subprocess.call(command, stdout=log, stderr=subprocess.STDOUT) != 0:
            print(f"{args.top}: reference refused, see {out}/ref.log")
            return 1

    shutil.copyfile(args.netlist, os.path.join(inputs, "net.v"))
    shutil.copytree(args.stages, os.path.join(inputs, "stages"))

    job = [
        "input_paths:",
        "  - ['in/ref.v']",
        "  - ['in/net.v']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(libraries)}",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        "clock: ['clk_i']",
        "reset: {rst_ni: 0}",
        "reset_cycles: 2",
        "hints: ['in/stages']",
        f"budget_wall_s: {args.budget}",
        f"threads: {args.threads}",
        "report_json: report.json",
        "log_file: eqcheck.log",
    ]
    with open(os.path.join(out, "job.yaml"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(job) + "\n")

    with open(os.path.join(out, "run.log"), "w", encoding="utf-8") as log:
        status = subprocess.call(["eqcheck", "--config", "job.yaml"], cwd=out,
                                 stdout=log, stderr=subprocess.STDOUT)
    verdict = VERDICTS.get(status, f"exit {status}")
    with open(os.path.join(out, "result.txt"), "w", encoding="utf-8") as handle:
        handle.write(f"{args.top} {'pass' if status == 0 else 'fail'} {verdict}\n")
    print(f"{args.top}: {verdict} (exit {status})")
    return 0 if status == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
