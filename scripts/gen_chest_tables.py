#!/usr/bin/env python3
# =============================================================================
# gen_chest_tables.py : constant tables of the channel estimator
# =============================================================================
import sys

import numpy as np

FFT_SIZE = 1024
TRAIN_HALF = 369
NUM_PILOTS = 55
SINE_STEPS = 256
SINE_SCALE = 32767
COEF_FRAC = 14

# Inner-region interpolator
ANCHORS = [-96, -80, 81, 97]
PILOTS = [-64, -48, -32, -16, 1, 17, 33, 49, 65]
POINTS = sorted(ANCHORS + PILOTS)
TAPS = 4
CENTRE = 8
BAND = 12
RIDGE = 0.001


def pn_bits(count):
    state = 0x1FF
    bits = []
    for _ in range(count):
        out = (state >> 8) & 1
        feedback = ((state >> 8) ^ (state >> 4)) & 1
        state = ((state << 1) | feedback) & 0x1FF
        bits.append(out)
    return bits


def inner_targets():
    return [f for f in range(-71, 72) if f != 0]


def interpolator(target):
    """Least-squares taps for delays CENTRE +- BAND after backoff removal."""
    left = [p for p in POINTS if p <= target][-TAPS // 2:]
    right = [p for p in POINTS if p > target][:TAPS // 2]
    chosen = np.array(left + right, dtype=float)
    delays = np.linspace(-BAND, BAND, 401)
    basis = np.exp(-2j * np.pi * np.outer(delays, chosen) / FFT_SIZE)
    wanted = np.exp(-2j * np.pi * delays * target / FFT_SIZE)
    gram = (basis.conj().T @ basis).real / len(delays) + RIDGE * np.eye(TAPS)
    cross = (basis.conj().T @ wanted).real / len(delays)
    coef = np.linalg.solve(gram, cross)
    base = POINTS.index(left[0])
    return base, [int(round(c * (1 << COEF_FRAC))) for c in coef]


def hex_bits(bits):
    value = 0
    for index, bit in enumerate(bits):
        value |= bit << index
    return f"{len(bits)}'h{value:x}"


def main():
    out_path = sys.argv[1] if len(sys.argv) > 1 else "rtl/backend/pcn_chest_tables.sv"
    bits = pn_bits(TRAIN_HALF + NUM_PILOTS)
    lines = []
    emit = lines.append
    emit("// " + "=" * 77)
    emit("// pcn_chest_tables.sv : estimator constants, made by scripts/gen_chest_tables.py")
    emit("// " + "=" * 77)
    emit("")
    emit("package pcn_chest_tables;")
    emit("")
    emit("  // " + "-" * 75)
    emit("  // Sequences")
    emit("  // " + "-" * 75)
    emit("  // Bit i is the PN bit of training bin 72 + i (1 means c = -1)")
    emit(f"  localparam logic [{TRAIN_HALF - 1}:0] TrainBits = {hex_bits(bits[:TRAIN_HALF])};")
    emit("")
    emit("  // Bit j is set when pilot j carries -1")
    emit(f"  localparam logic [{NUM_PILOTS - 1}:0] PilotBits = {hex_bits(bits[TRAIN_HALF:])};")
    emit("")
    emit("  // " + "-" * 75)
    emit("  // Quarter sine, 1.15")
    emit("  // " + "-" * 75)
    emit("  function automatic logic [15:0] quarter_sine(logic [8:0] step);")
    emit("    unique case (step)")
    for step in range(SINE_STEPS + 1):
        value = int(round(SINE_SCALE * np.sin(np.pi / 2 * step / SINE_STEPS)))
        emit(f"      9'd{step}: return 16'd{value};")
    emit("      default: return 16'd0;")
    emit("    endcase")
    emit("  endfunction")
    emit("")
    emit("  // " + "-" * 75)
    emit("  // Inner-region interpolator")
    emit("  // " + "-" * 75)
    emit(f"  localparam int InnerPoints = {len(POINTS)};")
    emit(f"  localparam int InnerTaps = {TAPS};")
    emit(f"  localparam int InnerCentre = {CENTRE};")
    emit(f"  localparam int CoefFrac = {COEF_FRAC};")
    emit("")
    emit("  // Point frequencies, anchors from the training estimate and pilots")
    emit("  localparam int InnerFreq[InnerPoints] = '{")
    for index, freq in enumerate(POINTS):
        emit(f"      {freq}" + ("," if index < len(POINTS) - 1 else ""))
    emit("  };")
    emit("")
    emit("  typedef struct packed {")
    emit("    logic [3:0]              base;")
    emit(f"    logic signed [{TAPS - 1}:0][15:0] coef;")
    emit("  } inner_taps_t;")
    emit("")
    emit("  // Target t is f = t - 71 for t < 71 and f = t - 70 above")
    emit("  function automatic inner_taps_t inner_taps(logic [7:0] target);")
    emit("    unique case (target)")
    for index, freq in enumerate(inner_targets()):
        base, coef = interpolator(freq)
        fields = ", ".join(f"16'sd{c}" if c >= 0 else f"-16'sd{-c}" for c in reversed(coef))
        emit(f"      8'd{index}: return '{{4'd{base}, {{{fields}}}}};  // f = {freq}")
    emit("      default: return '0;")
    emit("    endcase")
    emit("  endfunction")
    emit("")
    emit("endpackage")
    with open(out_path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
