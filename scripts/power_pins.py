#!/usr/bin/env python3
# =============================================================================
# power_pins.py : netlist VCD with every cell pin named
# =============================================================================
"""Usage: power_pins.py NETLIST.v IN.vcd SCOPE OUT.vcd

The power tool annotates pins, not nets, so each net of the dump of SCOPE is
written once for every cell pin on it, under the same VCD code. Port buses are
split into bits, so that the pins on a port bit get the bit's value."""

import re
import sys
from collections import defaultdict

from netlist_walk import connections

CHUNK = 1 << 24


# -----------------------------------------------------------------------------
# Pins of each net
# -----------------------------------------------------------------------------
def read_pins(path):
    """Return the pins on each net, as instance/pin or instance/bus[bit]."""
    pins = defaultdict(list)
    for _, instance, pin, nets in connections(path):
        if len(nets) == 1:
            if nets[0] is not None:
                pins[nets[0]].append(f"{instance}/{pin}")
            continue
        # A concatenation lists the bus from its highest bit down
        for position, net in enumerate(nets):
            if net is not None:
                pins[net].append(f"{instance}/{pin}[{len(nets) - 1 - position}]")
    return pins


# -----------------------------------------------------------------------------
# Header
# -----------------------------------------------------------------------------
def identifier(number):
    chars = []
    number += 1
    while number:
        number, digit = divmod(number - 1, 94)
        chars.append(chr(33 + digit))
    return "~" + "".join(chars)


def rewrite_header(source, dump, scope, pins):
    """Copy the header with pin aliases; return the bus codes to split, each
    as a list of the new codes from the highest bit down."""
    path = []
    prefix = scope.split(".")
    buses = {}
    counts = {"nets": 0, "pins": 0, "unmatched": 0}
    serial = 0
    for line in source:
        words = line.split()
        if not words:
            continue
        if words[0] == "$scope":
            path.append(words[2])
        elif words[0] == "$upscope":
            path.pop()
        elif words[0] == "$var" and path == prefix:
            width, code, name = int(words[2]), words[3], words[4]
            if width == 1:
                counts["nets"] += 1
                dump.write(line)
                aliases = pins.get(name, [])
                if not aliases:
                    counts["unmatched"] += 1
                for pin in aliases:
                    dump.write(f"$var wire 1 {code} {pin} $end\n")
                counts["pins"] += len(aliases)
                continue
            msb, _, lsb = words[5].strip("[]").partition(":")
            msb, lsb = int(msb), int(lsb)
            step = -1 if msb >= lsb else 1
            codes = []
            for bit in range(msb, lsb + step, step):
                new = identifier(serial)
                serial += 1
                codes.append(new)
                bit_name = f"{name}[{bit}]"
                dump.write(f"$var wire 1 {new} {bit_name} $end\n")
                for pin in pins.get(bit_name, []):
                    dump.write(f"$var wire 1 {new} {pin} $end\n")
                counts["pins"] += len(pins.get(bit_name, []))
            buses[code] = codes
            continue
        elif words[0] == "$var":
            continue
        dump.write(line)
        if words[0] == "$enddefinitions":
            return buses, counts
    sys.exit("power_pins.py: no end of definitions")


# -----------------------------------------------------------------------------
# Value changes
# -----------------------------------------------------------------------------
def split_changes(text, buses):
    def expand(match):
        value, code = match.group(1), match.group(2)
        codes = buses.get(code)
        if codes is None:
            return match.group(0)
        value = value.lower().rjust(len(codes), value[0] if value[0] in "xz" else "0")
        return "\n".join(f"{bit}{new}" for bit, new in zip(value, codes))

    return re.sub(r"^[bB]([01xXzZ]+) (\S+)$", expand, text, flags=re.MULTILINE)


def main():
    if len(sys.argv) != 5:
        sys.exit(__doc__)
    netlist, source_path, scope, out = sys.argv[1:]
    pins = read_pins(netlist)
    with open(source_path) as source, open(out, "w") as dump:
        buses, counts = rewrite_header(source, dump, scope, pins)
        rest = ""
        while True:
            chunk = source.read(CHUNK)
            if not chunk:
                break
            chunk = rest + chunk
            cut = chunk.rfind("\n") + 1
            rest = chunk[cut:]
            dump.write(split_changes(chunk[:cut], buses))
        dump.write(split_changes(rest, buses))
    print(f"nets {counts['nets']}, pins named {counts['pins']}, "
          f"nets without a pin {counts['unmatched']}, buses split {len(buses)}")


if __name__ == "__main__":
    main()
