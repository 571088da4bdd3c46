#!/usr/bin/env python3
# =============================================================================
# gate_tb.py : top-level testbench for the synthesized netlist
# =============================================================================
"""Usage: gate_tb.py TB_TOP.sv TB.f OUT_DIR

Writes OUT_DIR/tb_top.sv, the testbench top without the instances that probe
inside the block, and OUT_DIR/tb_files.f, the testbench files that the
netlist run reads after the cell models, the netlist and the SRAM models.
An instance probes inside the block when its connections name u_dut
internals, or when its module reaches them by a path of its own."""

import re
import sys
from pathlib import Path

INSTANCE = re.compile(r"^\s*(\w+)\s+(u_\w+)\s*\(\s*$")


# -----------------------------------------------------------------------------
# Instances that reach inside the block
# -----------------------------------------------------------------------------
def strip_probes(text, probing):
    """Return the text without instances connected to u_dut internals or of
    a module in probing, and the names of their modules."""
    lines = text.splitlines(keepends=True)
    kept, dropped = [], []
    index = 0
    while index < len(lines):
        match = INSTANCE.match(lines[index])
        if not match:
            kept.append(lines[index])
            index += 1
            continue
        end = index
        while not lines[end].strip().endswith(");"):
            end += 1
        block = lines[index:end + 1]
        if match.group(1) in probing or any("u_dut." in line for line in block):
            dropped.append(match.group(1))
        else:
            kept.extend(block)
        index = end + 1
    return "".join(kept), dropped


def read_list(path):
    files = []
    for line in Path(path).read_text().splitlines():
        line = re.sub(r"//.*$", "", line).strip()
        if line and not line.startswith("-"):
            files.append(line)
    return files


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__)
    top, file_list, out_dir = sys.argv[1:]
    out = Path(out_dir)
    out.mkdir(parents=True, exist_ok=True)

    probing = {Path(f).stem for f in read_list(file_list)
               if Path(f).name != Path(top).name and "u_dut." in Path(f).read_text()}
    text, dropped = strip_probes(Path(top).read_text(), probing)
    if "u_dut." in text:
        sys.exit("gate_tb.py: a reference inside the block is left outside any instance")
    if "pcn_rx_top u_dut" not in text:
        sys.exit("gate_tb.py: no block instance u_dut in " + top)
    (out / "tb_top.sv").write_text(text)

    # Package first, the monitors that were dropped not at all
    files = [f for f in read_list(file_list) if Path(f).name != Path(top).name]
    files = [f for f in files if Path(f).stem not in dropped]
    files.append(str(out / "tb_top.sv"))
    (out / "tb_files.f").write_text("\n".join(files) + "\n")
    print(f"monitors left out: {' '.join(dropped)}")


if __name__ == "__main__":
    main()
