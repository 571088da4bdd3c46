#!/usr/bin/env python3
# =============================================================================
# power_units.py : dynamic power by cell group and by unit
# =============================================================================
"""Usage: power_units.py NETLIST.v LIBERTY_DIR LISTEN_PREFIX RECEIVE_PREFIX

Each prefix P names P.txt, the design figures of report_power, and
P_instances.txt, the power report of every instance. Registers, clock gates and
macros carry the name of their unit. A gate takes the units of the registers,
macros and outputs that it drives, through other gates, and its power is
shared evenly among them. The listen run may only clock and toggle the units
that the specification names for LISTEN; any other unit that draws internal
power is reported and fails the run. The listen case listens on antenna 0,
so lane 0 of the front end is the listen lane. The clock gates of the four
lanes run from the front-end clock and form a unit of their own.
Every line of the figure files must parse."""

import gzip
import math
import re
import sys
from collections import defaultdict
from pathlib import Path

from netlist_walk import connections

# Units clocked in LISTEN (architecture, power section): the listen lane of
# the front end with its gain loop and listen-antenna check, the listen
# detector, the capture writes and sample counter, the sequencer and the
# register file, with the top-level input registers and the clock gates that
# feed them.
LISTEN_UNITS = {
    "u_frontend/listen lane",
    "u_frontend/lane gates",
    "u_frontend/u_agc",
    "u_frontend/u_fault",
    "u_frontend/other",
    "u_listen",
    "u_capture",
    "u_sequencer",
    "u_csr",
    "u_reset_sync",
    "top",
    "u_gate_frontend",
    "u_gate_listen",
}

# A register that holds an unknown value through the whole dump gets one
# transition from the power tool, so a unit counts as active only where its
# own cells draw internal power: a clock edge, a macro access or a gate that
# switches and drives this unit alone. A gate that also drives other units
# (a counter read by several, say) marks none of them, and a clock gate cell
# always draws power from the free clock at its input. Gates at the inputs
# of an idle unit still follow the signals of active units, which costs well
# under a microwatt, so a unit counts from 1 uW of its own internal power.
ACTIVE_FLOOR = 1e-6

GROUPS = ("sequential", "combinational", "clock", "macro")


# -----------------------------------------------------------------------------
# Liberty output pins
# -----------------------------------------------------------------------------
def read_outputs(liberty_dir):
    outputs = defaultdict(set)
    cell = re.compile(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)")
    pin = re.compile(r"^\s*(?:pin|bus)\s*\(\s*\"?(\w+)\"?\s*\)")
    direction = re.compile(r"^\s*direction\s*:\s*output")
    for path in sorted(Path(liberty_dir).iterdir()):
        name = path.name
        if not (("_RVT_SS_" in name and name.startswith("asap7sc7p5t_")) or
                name.startswith("fakeram7_")):
            continue
        if not (name.endswith(".lib") or name.endswith(".lib.gz")):
            continue
        opener = gzip.open if name.endswith(".gz") else open
        current_cell = current_pin = None
        with opener(path, "rt") as handle:
            for line in handle:
                match = cell.match(line)
                if match:
                    current_cell = match.group(1)
                    continue
                match = pin.match(line)
                if match:
                    current_pin = match.group(1)
                    continue
                if current_cell and current_pin and direction.match(line):
                    outputs[current_cell].add(current_pin)
    return outputs


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------
def read_netlist(path, outputs):
    """Return cell kinds, driven nets, readers of each net and output ports."""
    kinds, driven, readers = {}, defaultdict(list), defaultdict(list)
    ports = set()
    for cell, instance, pin, nets in connections(path, ports):
        kinds[instance] = cell
        nets = [net for net in nets if net is not None]
        if pin in outputs[cell]:
            driven[instance].extend(nets)
        else:
            for net in nets:
                readers[net].append(instance)
    return kinds, driven, readers, ports


def named_unit(name):
    """Unit of a named cell; None for a gate without a source name."""
    if re.match(r"^_\d+_$", name):
        return None
    if "/" not in name:
        return "top"
    head, rest = name.split("/", 1)
    head = re.sub(r"^g_\w+\[\d+\]\.", "", head)
    if head == "u_frontend":
        second = rest.split("/", 1)[0]
        if re.match(r"^g_lane\[\d+\]\.u_gate$", second):
            return "u_frontend/lane gates"
        if second.startswith("g_lane[0]."):
            return "u_frontend/listen lane"
        if second.startswith("g_lane["):
            return "u_frontend/other lanes"
        if second in ("u_agc", "u_fault"):
            return f"u_frontend/{second}"
        return "u_frontend/other"
    return head


def assign_units(kinds, driven, readers, ports):
    units = {}
    for name in kinds:
        unit = named_unit(name)
        if unit is not None:
            units[name] = frozenset([unit])

    # Gates take the units of what they drive; walk without recursion
    for start in kinds:
        if start in units:
            continue
        stack = [start]
        visiting = set()
        while stack:
            name = stack[-1]
            if name in units:
                stack.pop()
                continue
            pending = []
            for net in driven.get(name, ()):
                for reader in readers.get(net, ()):
                    if reader not in units and reader not in visiting:
                        pending.append(reader)
            if pending and name not in visiting:
                visiting.add(name)
                stack.extend(pending)
                continue
            found = set()
            for net in driven.get(name, ()):
                if net in ports:
                    found.add("top")
                for reader in readers.get(net, ()):
                    found |= units.get(reader, frozenset())
            units[name] = frozenset(found) if found else frozenset(["unread"])
            visiting.discard(name)
            stack.pop()
    return units


def cell_group(kind):
    if kind.startswith("fakeram7_"):
        return "macro"
    if kind.startswith("ICG"):
        return "clock"
    if kind.startswith(("DFF", "DHL", "DLL", "SDF", "ASYNC")):
        return "sequential"
    return "combinational"


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def read_design(prefix):
    lines = Path(prefix + ".txt").read_text().splitlines()
    figures = {}
    for number, line in enumerate(lines[1:], 2):
        words = line.split()
        try:
            if len(words) != 4:
                raise ValueError
            figures[words[0]] = [float(word) for word in words[1:]]
        except ValueError:
            sys.exit(f"power_units.py: {prefix}.txt line {number} not understood: {line}")
    for group in ("total",) + GROUPS:
        if group not in figures:
            sys.exit(f"power_units.py: no {group} line in {prefix}.txt")
    return figures


def read_instances(prefix, units, kinds):
    """Sum the instance report by unit. Every line must be a heading, the
    rule or one instance of the netlist, each instance exactly once."""
    by_unit = defaultdict(lambda: defaultdict(float))
    internal_by_unit = defaultdict(float)
    total = 0.0
    seen = set()
    headings = (["Internal", "Switching", "Leakage", "Total"],
                ["Power", "Power", "Power", "Power", "(Watts)"])
    with open(prefix + "_instances.txt") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words or words in headings or re.match(r"^-+$", line.strip()):
                continue
            try:
                if len(words) != 5:
                    raise ValueError
                values = [float(word) for word in words[:4]]
                if not all(math.isfinite(value) for value in values):
                    raise ValueError
                internal, switching = values[:2]
            except ValueError:
                sys.exit(f"power_units.py: {prefix}_instances.txt line {number} "
                         f"not understood: {line.strip()}")

            # The power tool escapes the hierarchy divider and brackets of a
            # flat netlist's escaped names
            name = re.sub(r"\\(.)", r"\1", words[4].lstrip("\\"))
            if name not in kinds:
                sys.exit(f"power_units.py: instance {name} is not in the netlist")
            if name in seen:
                sys.exit(f"power_units.py: instance {name} reported twice")
            seen.add(name)

            dynamic = internal + switching
            share = units[name]
            group = cell_group(kinds[name])
            for unit in share:
                by_unit[unit][group] += dynamic / len(share)
            if len(share) == 1:
                internal_by_unit[next(iter(share))] += internal
            total += dynamic
    if len(seen) != len(kinds):
        sys.exit(f"power_units.py: {len(seen)} instances with figures, {len(kinds)} in the netlist")
    return by_unit, internal_by_unit, total


def milliwatts(watts):
    return f"{1e3 * watts:10.3f}"


def main():
    if len(sys.argv) != 5:
        sys.exit(__doc__)
    netlist, liberty_dir, listen, receive = sys.argv[1:]
    outputs = read_outputs(liberty_dir)
    kinds, driven, readers, ports = read_netlist(netlist, outputs)
    missing = sorted({kind for kind in kinds.values() if kind not in outputs})
    missing = [kind for kind in missing if not kind.startswith(("TAPCELL", "FILLER", "DECAP"))]
    if missing:
        sys.exit(f"power_units.py: no output pins known for {' '.join(missing)}")
    units = assign_units(kinds, driven, readers, ports)

    # Groups as the power tool reports them
    print("Dynamic power by group (mW, internal + switching), report_power")
    print(f"{'group':16s}{'listen':>10s}{'receive':>10s}")
    design = {mode: read_design(prefix) for mode, prefix in (("listen", listen),
                                                              ("receive", receive))}
    for group in ("total",) + GROUPS:
        row = [design[mode][group][0] + design[mode][group][1] for mode in design]
        print(f"{group:16s}{milliwatts(row[0])}{milliwatts(row[1])}")

    # Units
    figures = {}
    internal = {}
    totals = {}
    for mode, prefix in (("listen", listen), ("receive", receive)):
        figures[mode], internal[mode], totals[mode] = read_instances(prefix, units, kinds)
    for mode in figures:
        reported = design[mode]["total"][0] + design[mode]["total"][1]
        if abs(totals[mode] - reported) > 1e-3 * reported:
            sys.exit(f"power_units.py: {mode} instances sum to {totals[mode]:.4e} W, "
                     f"the design to {reported:.4e} W")

    print()
    print("Dynamic power by unit (mW); gates shared evenly among the units they drive")
    header = f"{'unit':26s}{'listen':>10s}"
    header += "".join(f"{group[:5]:>8s}" for group in GROUPS)
    header += f"{'receive':>10s}"
    print(header)
    names = sorted(set(figures["listen"]) | set(figures["receive"]),
                   key=lambda unit: -sum(figures["receive"][unit].values()))
    for unit in names:
        listen_groups = figures["listen"][unit]
        row = f"{unit:26s}{milliwatts(sum(listen_groups.values()))}"
        row += "".join(f"{1e3 * listen_groups[group]:8.3f}" for group in GROUPS)
        row += milliwatts(sum(figures["receive"][unit].values()))
        print(row)

    # Listen activity outside the named units
    active = [unit for unit in names
              if internal["listen"][unit] > ACTIVE_FLOOR and not unit.startswith("u_gate_")]
    outside = [unit for unit in active if unit not in LISTEN_UNITS]
    print()
    print("Units active in LISTEN: " + " ".join(active))
    if outside:
        print("Units active in LISTEN beyond the listen set: " + " ".join(outside))
        print("listen activity: FAIL")
        return 1
    print("listen activity: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
