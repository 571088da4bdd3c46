#!/usr/bin/env python3
# =============================================================================
# gen_gain_table.py : writes pcn_gain_table.sv, the gain-step scale table
# =============================================================================
import math
import os
import sys

FRACTION_BITS = 14
STEP_MIN = -32
STEP_MAX = 31
GAIN_BITS = 20


def gain(step_db):
    """G(s) = floor(2^14 x 10^(s / 20) + 0.5)."""
    return math.floor((1 << FRACTION_BITS) * 10.0 ** (step_db / 20.0) + 0.5)


def render():
    rule = "// " + "=" * 77
    lines = [
        rule,
        "// pcn_gain_table.sv : gain-step scale G(s), generated table",
        rule,
        "// Written by scripts/gen_gain_table.py. Do not edit.",
        "",
        "module pcn_gain_table (",
        "    input  logic signed [ 5:0] step_db_i,",
        f"    output logic        [{GAIN_BITS - 1}:0] gain_o",
        ");",
        "",
        "  always_comb begin",
        "    case (step_db_i)",
    ]
    for step in range(STEP_MIN, STEP_MAX + 1):
        value = gain(step)
        assert value < (1 << GAIN_BITS)
        code = step & 0x3F
        lines.append(f"      6'h{code:02X}: gain_o = {GAIN_BITS}'d{value};  // {step:+d} dB")
    lines += [
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    default = os.path.join(here, "..", "rtl", "acq", "pcn_gain_table.sv")
    path = sys.argv[1] if len(sys.argv) > 1 else default
    with open(path, "w") as out:
        out.write(render())


if __name__ == "__main__":
    main()
