#!/usr/bin/env python3
# ============================================================================
# probes.py  Netlist register references for the top harness
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

# A register bit is placed as one flip-flop named after the RTL register,
# then "$" and a suffix of the mapping.
INSTANCE = re.compile(r"^\s*([A-Za-z_]\w*)\s+\\(\S+)\s+\(", re.MULTILINE)
PLACEHOLDER = re.compile(r"@([A-Za-z_][\w.\[\]]*?)(?:\[(\d+):(\d+)\])?@")

# The layout flow gives a tie cell that drives a constant register input the
# name of that register and a suffix, so tie cells are no register bits.
TIE_CELL = re.compile(r"^TIE(HI|LO)x\d+_")

# Output pin of each flip-flop kind, and whether it holds the complement
FLOP_PINS = [
    (re.compile(r"^DFF[HL]QNx\d+_"), "QN", True),
    (re.compile(r"^DFF[HL]Qx\d+_"), "Q", False),
]


def registers(netlist):
    found = {}
    for cell, name in INSTANCE.findall(netlist):
        if "$" not in name or TIE_CELL.match(cell):
            continue
        found.setdefault(name.split("$", 1)[0], []).append((cell, name))
    return found


def reference(bit, found, errors):
    places = found.get(bit, [])
    if len(places) != 1:
        errors.append(f"{bit}: {len(places)} flip-flops in the netlist, expected one")
        return "1'bx"
    cell, name = places[0]
    for pattern, pin, inverted in FLOP_PINS:
        if pattern.match(cell):
            return f"{'~' if inverted else ''}u_dut.\\{name} .{pin}"
    errors.append(f"{bit}: cell {cell} is not a known flip-flop")
    return "1'bx"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--template", required=True)
    parser.add_argument("--out", required=True)
    options = parser.parse_args()

    found = registers(Path(options.netlist).read_text())
    template = Path(options.template).read_text()
    errors = []
    count = 0

    def expand(match):
        nonlocal count
        name, high, low = match.group(1), match.group(2), match.group(3)
        if high is None:
            count += 1
            return f"({reference(name, found, errors)})"
        step = -1 if int(high) >= int(low) else 1
        bits = [f"{name}[{index}]" for index in range(int(high), int(low) + step, step)]
        count += len(bits)
        return "{" + ", ".join(f"({reference(bit, found, errors)})" for bit in bits) + "}"

    text = PLACEHOLDER.sub(expand, template)
    if "@" in PLACEHOLDER.sub("", template):
        errors.append("the template holds an @ that is no register reference")
    for error in errors:
        print(f"probes: {error}", file=sys.stderr)
    if errors or count == 0:
        print(f"probes: {len(errors)} errors, {count} register bits", file=sys.stderr)
        return 1
    Path(options.out).write_text(text)
    print(f"probes: {count} register bits found in {options.netlist}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
