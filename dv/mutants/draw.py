#!/usr/bin/env python3
# ============================================================================
# draw.py  Draw one-line RTL mutants into the mutant table
# ============================================================================

import argparse
import hashlib
import random
import re
import subprocess
import sys
from pathlib import Path

HEADER = """\
# Deliberate test bugs. Each row plants one fault in a copy of the RTL to show
# that the named test catches it. None of them is a fault of the design.
# A row leaves the table only if it does not build or its line is gone, and
# later draws only add rows. A survivor may be waived with a reason.
id\tfile\tline\told\tnew\ttest\tunit\tkind\twaiver
"""

CONTROL_WORDS = re.compile(r"==|!=|&&|\|\||[<>]|\?")
CONTROL_NAMES = re.compile(
    r"state|valid|ready|req|ack|grant|full|empty|stall|busy|done|start|hold|"
    r"flush|fence|alarm|fault|fail|lock|enable|_en\b|_sel\b|mode|error")
SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|\.|(module|endmodule|import|input|output|inout|logic|wire|reg|"
    r"bit|int|integer|localparam|parameter|typedef|function|endfunction|generate|"
    r"endgenerate|genvar|for|foreach|assert|assume|cover)\b)")


# ----------------------------------------------------------------------------
# Fault operators, in a fixed order
# ----------------------------------------------------------------------------
def spans(text):
    """Parts of a statement whose operators may change: condition and right side."""
    found = []
    rest = 0
    condition = re.search(r"\b(if|while)\s*\(", text)
    if condition:
        depth = 0
        for index in range(condition.end() - 1, len(text)):
            depth += {"(": 1, ")": -1}.get(text[index], 0)
            if depth == 0:
                found.append((condition.end(), index))
                rest = index + 1
                break
    assignment = re.compile(r"(?<![<>=!])(<=|=)(?!=)").search(text, rest)
    if assignment:
        found.append((assignment.end(), len(text)))
    return found


def in_spans(pattern, replacement):
    def operator(text):
        for start, end in spans(text):
            part = text[start:end]
            changed = re.sub(pattern, replacement, part, count=1)
            if changed != part:
                return text[:start] + changed + text[end:]
        return None
    return operator


def invert_condition(text):
    found = spans(text)
    if not re.search(r"\bif\s*\(", text) or not found:
        return None
    start, end = found[0]
    return text[:start] + "!(" + text[start:end] + ")" + text[end:]


def swap_less(text):
    swapped = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return in_spans(r"(?<![<>=-])(<=|<|>=|>)(?![<>=])",
                    lambda match: swapped[match.group(1)])(text)


# XNOR is taken whole, so that dropping its term leaves no stray ~
drop_term = in_spans(r"\s*(&&|\|\||~\^|\^~|&|\||\^)\s*!?~?[\w.\[\]:']+(?=\s*[);]|$)", "")


OPERATORS = [
    ("invert condition", invert_condition),
    ("== to !=", in_spans(r"==", "!=")),
    ("!= to ==", in_spans(r"!=", "==")),
    ("&& to ||", in_spans(r"&&", "||")),
    ("|| to &&", in_spans(r"\|\|", "&&")),
    ("& to |", in_spans(r"(?<![&|])&(?![&|])", "|")),
    ("| to &", in_spans(r"(?<![&|])\|(?![&|=])", "&")),
    ("+ 1 to - 1", in_spans(r"\+\s*(1'b1|1'd1|1)\b", r"- \1")),
    ("- 1 to + 1", in_spans(r"-\s*(1'b1|1'd1|1)\b", r"+ \1")),
    ("swap < and <=", swap_less),
    ("1'b0 to 1'b1", in_spans(r"1'b0", "1'b1")),
    ("1'b1 to 1'b0", in_spans(r"1'b1", "1'b0")),
    ("drop a term", drop_term),
]


# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------
def read_file_list(path):
    """Files of the list, each with the line ranges that follow its name on
    the same line, or None for the whole file."""
    files = []
    for line in Path(path).read_text().splitlines():
        words = line.split("//", 1)[0].split("#", 1)[0].split()
        if not words or words[0].startswith(("+", "-")):
            continue
        ranges = None
        if len(words) > 1:
            ranges = []
            for word in words[1:]:
                match = re.fullmatch(r"(\d+)(?:-(\d+))?", word)
                if not match:
                    sys.exit(f"draw.py: {path}: '{word}' is not a line range")
                ranges.append((int(match.group(1)), int(match.group(2) or match.group(1))))
        files.append((words[0], ranges))
    return files


def candidates(path):
    skipping = False
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if re.search(r"`ifndef\s+SYNTHESIS|translate_off", line):
            skipping = True
        if skipping:
            if re.search(r"`endif|translate_on", line):
                skipping = False
            continue
        code = line.split("//", 1)[0].rstrip()
        if not code.strip() or "\t" in code or SKIP_LINE.match(code):
            continue
        faults = [(name, operator(code.strip())) for name, operator in OPERATORS]
        faults = [(name, new) for name, new in faults if new]
        if faults:
            text = code.strip()
            kind = "data"
            if re.match(r"(if|else|case|unique|priority)\b", text) or any(
                    CONTROL_WORDS.search(text[start:end]) for start, end in spans(text)):
                kind = "control"
            elif CONTROL_NAMES.search(text.split("=", 1)[0]):
                kind = "control"
            yield number, code.strip(), kind, faults


def shuffled(keys, random_source):
    result = subprocess.run(["shuf", f"--random-source={random_source}"],
                            input="\n".join(keys) + "\n", capture_output=True,
                            text=True, check=True)
    return result.stdout.split()


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--seed-file", default="dv/mutants/seed")
    parser.add_argument("--file-list", default="rtl/hwd_dcls.f")
    parser.add_argument("--out", default="build/mutants")
    options = parser.parse_args()

    # The seed file is stretched into the byte stream that shuf reads.
    seed = Path(options.seed_file).read_bytes()
    random_source = Path(options.out) / "random_source.bin"
    random_source.parent.mkdir(parents=True, exist_ok=True)
    random_source.write_bytes(b"".join(hashlib.sha256(seed + block.to_bytes(4, "big")).digest()
                                       for block in range(32768)))

    table = Path(options.table)
    rows = []
    if table.exists():
        rows = [line.split("\t") for line in table.read_text().splitlines()
                if line and not line.startswith(("#", "id\t"))]
    taken = {(row[1], row[2]) for row in rows}

    pools = {"control": {}, "data": {}}
    for path, ranges in read_file_list(options.file_list):
        if path.endswith("_pkg.sv"):
            continue
        for number, old, kind, faults in candidates(path):
            if ranges and not any(first <= number <= last for first, last in ranges):
                continue
            if (path, str(number)) not in taken:
                pools[kind][f"{path}:{number}"] = (old, faults)

    half = options.count // 2
    order = {kind: shuffled(sorted(pool), random_source) for kind, pool in pools.items()}
    chosen = order["control"][:half]
    chosen += order["data"][:options.count - len(chosen)]
    chosen += order["control"][half:half + options.count - len(chosen)]
    if len(chosen) < options.count:
        print(f"draw.py: only {len(chosen)} candidate lines", file=sys.stderr)

    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1
    write_header = not table.exists() or table.stat().st_size == 0
    with open(table, "a") as output:
        if write_header:
            output.write(HEADER)
        for key in chosen:
            path, number = key.rsplit(":", 1)
            kind = "control" if key in pools["control"] else "data"
            old, faults = pools[kind][key]
            name, new = random.Random(seed + key.encode()).choice(faults)
            unit = Path(path).stem.removeprefix("hwd_")
            output.write(f"M{next_id:02d}\t{path}\t{number}\t{old}\t{new}\t-\t{unit}\t{kind}\t-\n")
            print(f"M{next_id:02d} {kind:7} {name:16} {key}")
            next_id += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
