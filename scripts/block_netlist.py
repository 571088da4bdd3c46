#!/usr/bin/env python3
# =============================================================================
# block_netlist.py : top-level netlist that instantiates the routed units
# =============================================================================
"""Usage: block_netlist.py TOP_NETLIST OUT_NETLIST OUT_UNITS UNIT=MODULE:NETLIST:SPEF ...

Reads the synthesized top level, whose units are kept modules, drops the
modules of the units and has each instance name the routed unit that has
the module's ports. Writes the netlist and one line per instance: the
instance, its unit, the unit's routed netlist and its parasitics. Exits 1
if a kept module fits no unit or more than one, a unit's files are
missing, or a module other than the reset synchronizer is left.
"""

import os
import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", re.M)
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\]\s*)?"
                  r"([^;]+);", re.M)
INSTANCE = r"^(\s*){}(\s+)(\\\S+\s|[A-Za-z_][\w$\[\]\.]*)(\s*\()"
TOP_MODULES = ("pcn_rx_top", "pcn_reset_sync")


class NetlistError(Exception):
    pass


def modules_of(text):
    """Module name to (start, end, body) of each module in a netlist"""
    modules = {}
    for found in MODULE.finditer(text):
        end = text.find("endmodule", found.end())
        if end < 0:
            raise NetlistError(f"module {found[1]} has no end")
        end += len("endmodule")
        modules[found[1]] = (found.start(), end, text[found.start():end])
    return modules


def ports_of(body):
    """Set of (direction, name, width) of a module's port declarations"""
    ports = set()
    for found in PORT.finditer(body):
        width = abs(int(found[3]) - int(found[4])) + 1 if found[2] else 1
        for name in found[5].split(","):
            ports.add((found[1], name.strip(), width))
    return ports


def read(path):
    if not os.path.isfile(path):
        raise NetlistError(f"missing {path}")
    with open(path, encoding="utf-8") as handle:
        return handle.read()


def base_name(module):
    """RTL module of a kept module, written as m, m__hash, m$v1 or m$1"""
    return re.split(r"__|\$", module.lstrip("\\"), maxsplit=1)[0]


def main():
    if len(sys.argv) < 5:
        sys.exit(__doc__)
    top_path, out_netlist, out_units = sys.argv[1:4]
    units = []
    for word in sys.argv[4:]:
        try:
            unit, rest = word.split("=", 1)
            module, netlist, spef = rest.split(":")
        except ValueError:
            sys.exit(f"cannot read unit '{word}'")
        units.append((unit, module, netlist, spef))

    try:
        text = read(top_path)
        modules = modules_of(text)
        if "pcn_rx_top" not in modules:
            raise NetlistError(f"no module pcn_rx_top in {top_path}")

        routed = {}
        for unit, module, netlist, spef in units:
            read(spef)
            unit_modules = modules_of(read(netlist))
            if unit not in unit_modules:
                raise NetlistError(f"no module {unit} in {netlist}")
            routed[unit] = (module, netlist, spef, ports_of(unit_modules[unit][2]))

        # Each kept module of a unit takes the routed unit with its ports
        mapping = {}
        for name, (_, _, body) in modules.items():
            candidates = [unit for unit, (module, _, _, _) in routed.items()
                          if module == base_name(name)]
            if not candidates:
                continue
            ports = ports_of(body)
            fits = [unit for unit in candidates if routed[unit][3] == ports]
            if len(fits) != 1:
                raise NetlistError(f"kept module {name} fits {len(fits)} of the units "
                                   f"{', '.join(candidates)}")
            mapping[name] = fits[0]

        # Only the reset synchronizer stays from the top level's synthesis
        left = [name for name in modules if name not in mapping and name not in TOP_MODULES]
        if left:
            raise NetlistError(f"no routed unit for {', '.join(left)}")

        top = modules["pcn_rx_top"][2]
        kept = [body for name, (_, _, body) in modules.items()
                if name != "pcn_rx_top" and name not in mapping]
        lines = []
        for name, unit in mapping.items():
            pattern = re.compile(INSTANCE.format(re.escape(name)), re.M)
            instances = [found[3].strip() for found in pattern.finditer(top)]
            if not instances:
                raise NetlistError(f"kept module {name} has no instance in pcn_rx_top")
            top = pattern.sub(lambda found, unit=unit: f"{found[1]}{unit}{found[2]}{found[3]}{found[4]}",
                              top)
            _, netlist, spef, _ = routed[unit]
            lines += [f"{instance} {unit} {netlist} {spef}" for instance in instances]
        for unit in routed:
            if unit not in mapping.values():
                print(f"note: unit {unit} has no instance at the top level")
    except NetlistError as error:
        print(f"block netlist: {error}")
        return 1

    with open(out_netlist, "w", encoding="utf-8") as handle:
        handle.write("\n\n".join(kept + [top]) + "\n")
    with open(out_units, "w", encoding="utf-8") as handle:
        handle.write("\n".join(sorted(lines)) + "\n")
    print(f"{len(lines)} unit instances in {out_netlist}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
