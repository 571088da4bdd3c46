#!/usr/bin/env python3
# =============================================================================
# vcd_activity.py : RTL VCD renamed to netlist pins
# =============================================================================
"""Usage: vcd_activity.py RTL.vcd SCOPE NETLIST.v REGISTERS.txt OUT.vcd"""

import re
import sys

GATE_CELL = "ICGx1_ASAP7_75t_R"
MACRO_PREFIX = "fakeram7_"
GATE_PINS = {"clk_o": "GCLK", "enable_i": "ENA"}
MACRO_PINS = ("clk", "ce_in", "we_in", "addr_in", "wd_in", "rd_out")


def normal(name):
    return name.replace("/", ".")


# -----------------------------------------------------------------------------
# Netlist cells of interest
# -----------------------------------------------------------------------------
def read_cells(netlist):
    gates, macros, ports = {}, {}, set()
    pattern = re.compile(r"^\s*(\S+)\s+\\(\S+)\s+\(")
    port = re.compile(r"^\s*(?:input|output|inout)\s+(?:\[\d+:\d+\]\s+)?(\w+)\s*;")
    with open(netlist) as handle:
        for line in handle:
            match = pattern.match(line)
            if not match:
                match = port.match(line)
                if match:
                    ports.add(match.group(1))
                continue
            cell, instance = match.groups()
            if cell == GATE_CELL and instance.endswith("/u_icg"):
                gates[normal(instance[: -len("/u_icg")])] = instance
            elif cell.startswith(MACRO_PREFIX):
                macros[normal(instance)] = instance
    return gates, macros, ports


# -----------------------------------------------------------------------------
# Register record
# -----------------------------------------------------------------------------
def read_record(path):
    kept = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) < 5 or fields[1] != "kept":
                continue
            source, _, instance, pin, polarity = fields[:5]
            kept.append((normal(source), instance + "/" + pin, polarity == "inverted"))
    return kept


def split_inner(name):
    """Return (name without its last index, last index) for an unpacked row."""
    match = re.match(r"^(.*\[\d+\])\[(\d+)\]$", name)
    if not match:
        return None, None
    return match.group(1), int(match.group(2))


# -----------------------------------------------------------------------------
# VCD header
# -----------------------------------------------------------------------------
def read_header(handle, scope):
    """Map each bit of the block to (id, position); return the header's end."""
    bits = {}
    widths = {}
    path = []
    prefix = scope.split(".")
    timescale = None
    for line in handle:
        words = line.split()
        if not words:
            continue
        if words[0] == "$timescale":
            timescale = " ".join(w for w in words[1:] if w != "$end")
        elif words[0] == "$scope":
            path.append(words[2])
        elif words[0] == "$upscope":
            path.pop()
        elif words[0] == "$var":
            if path[: len(prefix)] != prefix or words[1] in ("parameter", "real"):
                continue
            width, code, name = int(words[2]), words[3], words[4]
            local = ".".join(path[len(prefix):] + [name])
            widths[code] = width
            if len(words) > 5 and words[5].startswith("["):
                msb, _, lsb = words[5].strip("[]").partition(":")
                msb = int(msb)
                lsb = int(lsb) if lsb else msb
                step = -1 if msb >= lsb else 1
                indexes = list(range(msb, lsb + step, step))
                for position, index in enumerate(indexes):
                    bits[f"{local}[{index}]"] = (code, position)
                if width == 1:
                    bits.setdefault(local, (code, 0))

                # Synthesis counts the inner unpacked index of a memory into
                # the bit, as in m[1][8] for m[1][2][2] in words of 3 bits.
                outer, inner = split_inner(local)
                if outer is not None:
                    for position, index in enumerate(indexes):
                        bits.setdefault(f"{outer}[{inner * width + index}]", (code, position))
            else:
                bits[local] = (code, 0)
                if width == 1:
                    bits[f"{local}[0]"] = (code, 0)
        elif words[0] == "$enddefinitions":
            break
    return bits, widths, timescale


# -----------------------------------------------------------------------------
# Renaming
# -----------------------------------------------------------------------------
def build_map(bits, widths, kept, gates, macros, scope_ports):
    """Return (pin, id, position, inverted) for each signal, and the count of
    register bits found."""
    targets = []
    found = 0
    for source, pin, inverted in kept:
        entry = bits.get(source)
        if entry:
            targets.append((pin, entry[0], entry[1], inverted))
            found += 1
    for local, instance in gates.items():
        for port, pin in GATE_PINS.items():
            entry = bits.get(f"{local}.{port}")
            if entry:
                targets.append((f"{instance}/{pin}", entry[0], entry[1], False))
    for local, instance in macros.items():
        for name, entry in bits.items():
            if not name.startswith(local + "."):
                continue
            rest = name[len(local) + 1:]
            single = widths[entry[0]] == 1 and rest.endswith("[0]")
            if rest.split("[")[0] in MACRO_PINS and not single:
                targets.append((f"{instance}/{rest}", entry[0], entry[1], False))
    for name in scope_ports:
        targets.append((name, bits[name][0], bits[name][1], False))
    return targets, found


def identifier(number):
    chars = []
    number += 1
    while number:
        number, digit = divmod(number - 1, 94)
        chars.append(chr(33 + digit))
    return "".join(chars)


def rename(source, out, scope, netlist, record):
    gates, macros, port_names = read_cells(netlist)
    kept = read_record(record)
    with open(source) as handle:
        bits, widths, timescale = read_header(handle, scope)
        ports = sorted(name for name in bits if name.split("[")[0] in port_names and
                       not (widths[bits[name][0]] == 1 and name.endswith("[0]")))
        targets, found = build_map(bits, widths, kept, gates, macros, ports)

        by_code = {}
        for number, (name, code, position, inverted) in enumerate(targets):
            by_code.setdefault(code, []).append((position, identifier(number), inverted))

        with open(out, "w") as dump:
            dump.write(f"$timescale {timescale} $end\n")
            dump.write("$scope module tb $end\n$scope module dut $end\n")
            for number, (name, code, position, inverted) in enumerate(targets):
                dump.write(f"$var wire 1 {identifier(number)} {name} $end\n")
            dump.write("$upscope $end\n$upscope $end\n$enddefinitions $end\n")

            last = {}
            for line in handle:
                if not line or line[0] in "$\n":
                    continue
                head = line[0]
                if head == "#":
                    dump.write(line)
                    continue
                if head in "bB":
                    value, code = line[1:].split()
                elif head in "01xXzZ":
                    value, code = head, line[1:].strip()
                else:
                    continue
                users = by_code.get(code)
                if not users:
                    continue
                # Unknown bits count as 0, as synthesis takes them
                width = widths[code]
                value = value.lower().replace("x", "0").replace("z", "0")
                value = value.rjust(width, "0")
                for position, ident, inverted in users:
                    bit = value[position]
                    if inverted:
                        bit = "1" if bit == "0" else "0"
                    if last.get(ident) != bit:
                        last[ident] = bit
                        dump.write(f"{bit}{ident}\n")
    return found, len(kept), len(targets)


def main():
    if len(sys.argv) != 6:
        sys.exit(__doc__)
    source, scope, netlist, record, out = sys.argv[1:]
    found, total, targets = rename(source, out, scope, netlist, record)
    share = 100.0 * found / total if total else 0.0
    print(f"register bits with activity: {found} of {total} ({share:.1f} %)")
    print(f"signals written: {targets}")


if __name__ == "__main__":
    main()
