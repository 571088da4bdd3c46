# =============================================================================
# netlist_walk.py : cell connections of a flat gate netlist
# =============================================================================
"""Shared reader of the synthesized netlist for the power scripts."""

import re

HEAD = re.compile(r"^\s*(\w+)\s+(\\\S+|[\w$]+)\s+\($")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
OUTPUT_PORT = re.compile(r"^\s*output\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")


def split_nets(text):
    """Nets of one connection from the highest bit down; None for a constant."""
    text = text.strip()
    if text.startswith("{"):
        text = text[1:-1]
    nets = []
    for word in re.findall(r"\\\S+\s|[^,\s]+", text):
        word = word.strip()
        if word:
            nets.append(None if re.match(r"^\d+'[bhd]", word) else word.lstrip("\\"))
    return nets


def connections(path, output_ports=None):
    """Yield (cell, instance, pin, nets) for every pin connection. Output port
    bits outside the cells are added to output_ports when it is given."""
    cell = instance = None
    with open(path) as handle:
        for line in handle:
            if instance is None:
                match = HEAD.match(line)
                if match and match.group(1) != "module":
                    cell, instance = match.group(1), match.group(2).lstrip("\\")
                    continue
                match = OUTPUT_PORT.match(line) if output_ports is not None else None
                if match:
                    if match.group(1) is None:
                        output_ports.add(match.group(3))
                    else:
                        high, low = int(match.group(1)), int(match.group(2))
                        for bit in range(min(high, low), max(high, low) + 1):
                            output_ports.add(f"{match.group(3)}[{bit}]")
                continue
            if line.strip() == ");":
                instance = None
                continue
            match = CONNECTION.match(line)
            if match:
                yield cell, instance, match.group(1), split_nets(match.group(2))
