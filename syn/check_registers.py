#!/usr/bin/env python3
# ============================================================================
# check_registers.py  Every RTL register bit present in the netlist
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

# Reference: word-level flip-flop cells with their Q connection
REF_CELL = re.compile(r"\\\$(\w*dff\w*)\s+#\((.*?)\)\s+(\S+)\s+\((.*?)\);", re.S)
REF_WIDTH = re.compile(r"\.WIDTH\((?:32'd)?(\d+)\)")
REF_Q = re.compile(r"\.Q\(\s*(.*?)\s*\)\s*$", re.S)
SLICE = re.compile(r"^(.*?)\s*\[(\d+)(?::(\d+))?\]$")

# Netlist: library flip-flops named after the register bit they hold
NET_CELL = re.compile(r"^\s*(DFF\w+|SDF\w+)\s+\\?(\S+)\s*\(", re.M)
NET_SUFFIX = re.compile(r"\$_[A-Z0-9_]+_$")

# The same cells, split for renaming
REF_NAME = re.compile(r"(\\\$\w*dff\w*\s+#\(.*?\)\s+)(\S+)(\s+\()", re.S)
NET_NAME = re.compile(r"^([ \t]*(?:DFF\w+|SDF\w+)\s+)\\?(\S+)\s*\(", re.M)


class Failure(Exception):
    pass


def reference_bits(path):
    """Map every register bit of the reference to its cell and bit index."""
    bits = {}
    for match in REF_CELL.finditer(path.read_text()):
        params, pins = match.group(2), match.group(4)
        width = REF_WIDTH.search(params)
        q = REF_Q.search(pins.strip())
        if not width or not q:
            raise Failure(f"{path}: flip-flop {match.group(3)} not read")
        width = int(width.group(1))
        target = q.group(1).strip()
        if target.startswith("{"):
            raise Failure(f"{path}: flip-flop {match.group(3)} drives a concatenation")
        escaped_name = target.startswith("\\")
        target = target.lstrip("\\").strip()

        # A part-select names the bits of a wider wire. It follows an escaped
        # name after a blank, and a plain name directly.
        low = 0
        part = SLICE.match(target)
        whole = not (part and (" " in target or not escaped_name))
        if not whole:
            target = part.group(1).strip()
            low = int(part.group(3) if part.group(3) is not None else part.group(2))
        cell = match.group(3)
        if width == 1 and whole:
            bits[target] = (cell, 0, target, whole)
        else:
            for bit in range(width):
                bits[f"{target}[{low + bit}]"] = (cell, bit, target, whole)
    if not bits:
        raise Failure(f"{path}: no flip-flop found")
    return bits


def netlist_bits(path):
    bits = {}
    for match in NET_CELL.finditer(path.read_text()):
        bit = NET_SUFFIX.sub("", match.group(2))
        if bit in bits:
            raise Failure(f"{path}: register bit {bit} is held by two flip-flops")
        bits[bit] = match.group(2)
    if not bits:
        raise Failure(f"{path}: no flip-flop found")
    return bits


def escaped(name):
    return "\\" + name.lstrip("\\") + " "


# ----------------------------------------------------------------------------
# Paired names
# ----------------------------------------------------------------------------
# The checker names bit k of a reference flip-flop cell as cell[k], and a
# netlist flip-flop by its instance. A reference cell whose Q is a whole wire
# takes the name of that wire, and every netlist flip-flop takes the name of
# the reference bit it holds, so that registers pair one to one by name.
def write_paired(reference_path, netlist_path, reference, netlist, reference_out, netlist_out):
    renamed_cells = {}
    for cell, _, target, whole in reference.values():
        if whole:
            renamed_cells[cell] = target
    taken = set()
    for name in renamed_cells.values():
        if name in taken:
            raise Failure(f"{reference_path}: two flip-flop cells drive {name}")
        taken.add(name)

    def rename_cell(match):
        cell = match.group(2)
        if cell not in renamed_cells:
            return match.group(0)
        return match.group(1) + escaped(renamed_cells[cell]) + match.group(3)

    reference_out.write_text(REF_NAME.sub(rename_cell, reference_path.read_text()))

    instance_names = {}
    for bit, instance in netlist.items():
        if bit not in reference:
            raise Failure(f"{netlist_path}: flip-flop {instance} holds no register bit of the RTL")
        cell, index, _, _ = reference[bit]
        instance_names[instance] = f"{renamed_cells.get(cell, cell)}[{index}]"

    def rename_instance(match):
        return match.group(1) + escaped(instance_names[match.group(2)]) + "("

    netlist_out.write_text(NET_NAME.sub(rename_instance, netlist_path.read_text()))


def read_allowed(path):
    allowed = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            allowed.append(re.compile(line))
    return allowed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reference", required=True, type=Path)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--unread", required=True, type=Path, action="append",
                        help="patterns of register bits that nothing reads, one file each time")
    parser.add_argument("--paired", nargs=2, type=Path, metavar=("REFERENCE", "NETLIST"),
                        help="write copies whose flip-flops are named alike")
    args = parser.parse_args()

    try:
        reference = reference_bits(args.reference)
        netlist = netlist_bits(args.netlist)
        allowed = [pattern for path in args.unread for pattern in read_allowed(path)]
    except (Failure, OSError) as error:
        print(f"check_registers: {error}")
        print("check_registers: FAILED")
        return 1

    missing = sorted(bit for bit in reference if bit not in netlist)
    excused = [bit for bit in missing if any(pattern.fullmatch(bit) for pattern in allowed)]
    unexcused = [bit for bit in missing if bit not in excused]

    print(f"check_registers: {len(reference)} register bits in the RTL, "
          f"{len(netlist)} in the netlist, {len(excused)} unread ones absent")
    for bit in unexcused[:40]:
        print(f"check_registers: missing {bit}")
    if unexcused:
        print(f"check_registers: FAILED, {len(unexcused)} register bits missing")
        return 1
    if args.paired:
        try:
            write_paired(args.reference, args.netlist, reference, netlist, *args.paired)
        except (Failure, OSError) as error:
            print(f"check_registers: {error}")
            print("check_registers: FAILED")
            return 1
        print(f"check_registers: paired copies written to {args.paired[0]} and {args.paired[1]}")
    print("check_registers: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
