#!/usr/bin/env python3
# ============================================================================
# check_layout.py  Pass or fail a layout run from its reports
# ============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CLOCKS = ("core_clk", "core_io", "ref_clk")
CHECKS = ("setup", "hold")
SECTIONS = ("slack", "cross", "tree", "nets", "size")
# Crossings between the core and reference clocks: both directions, then the
# buses that the constraints bound by name
CROSSINGS = ("core_to_ref", "ref_to_core", "gray", "clkmon_cfg", "wdt_cfg", "wdt_kick", "clkmon_count")
TREE_CORNER = "WC"
TREE_CLOCK = "core_clk"
PORT_CLOCK = "core_io"


class Failure(Exception):
    pass


# ----------------------------------------------------------------------------
# Final checks report
# ----------------------------------------------------------------------------
def read_final_checks(path):
    if not path.is_file():
        raise Failure(f"{path}: missing")
    sections = {}
    current = None
    ended = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "section" and len(words) == 2:
            current = words[1]
            sections[current] = {}
        elif words[0] == "end" and len(words) == 1:
            ended = True
        elif current == "slack" and words[0] == "slack" and len(words) == 5:
            sections[current][tuple(words[1:4])] = words[4]
        elif current == "cross" and words[0] == "cross" and len(words) == 6:
            sections[current][tuple(words[1:3])] = tuple(words[3:6])
        elif current == "tree" and words[0] == "tree" and len(words) == 5:
            sections[current][tuple(words[1:3])] = tuple(words[3:5])
        elif current in ("nets", "size") and words[0] == current and len(words) == 3:
            sections[current][words[1]] = words[2]
        else:
            raise Failure(f"{path}:{number}: unparsed line: {line}")
    if not ended:
        raise Failure(f"{path}: cut off before its end line")
    for section in SECTIONS:
        if section not in sections:
            raise Failure(f"{path}: no section {section}")
    return sections


def to_number(text, where):
    try:
        return float(text)
    except ValueError:
        raise Failure(f"{where}: '{text}' is not a number") from None


# ----------------------------------------------------------------------------
# Insertion figure of the constraints
# ----------------------------------------------------------------------------
def read_port_latency(path):
    if not path.is_file():
        raise Failure(f"{path}: missing")
    pattern = re.compile(
        r"^set_clock_latency\s+-source\s+([-0-9.]+)\s+\[get_clocks\s+\{?" + PORT_CLOCK + r"\}?\]\s*$"
    )
    found = [m.group(1) for m in map(pattern.match, path.read_text().splitlines()) if m]
    if len(found) != 1:
        raise Failure(f"{path}: {len(found)} source latencies on {PORT_CLOCK}")
    return to_number(found[0], f"{path}: {PORT_CLOCK} latency")


# ----------------------------------------------------------------------------
# Router metrics
# ----------------------------------------------------------------------------
def read_drc_count(logs, reports):
    metrics_path = logs / "5_2_route.json"
    if not metrics_path.is_file():
        raise Failure(f"{metrics_path}: missing")
    metrics = json.loads(metrics_path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise Failure(f"{metrics_path}: no {key}")
    count = int(metrics[key])

    # The router rewrites its DRC report at the end of the run.
    drc_path = reports / "5_route_drc.rpt"
    if not drc_path.is_file():
        raise Failure(f"{drc_path}: missing")
    listed = len(re.findall(r"^\s*violation type:", drc_path.read_text(), re.MULTILINE))
    return max(count, listed)


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, help="WORK_HOME of the flow")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--design", default="hwd_dcls")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--final-sdc", default="6_final.sdc")
    args = parser.parse_args()

    tail = Path(args.platform) / args.design / args.variant
    work = Path(args.work)
    reports = work / "reports" / tail
    logs = work / "logs" / tail
    results = work / "results" / tail

    failures = []
    rows = []
    try:
        sections = read_final_checks(reports / "6_final_checks.rpt")
        for corner in CORNERS:
            for clock in CLOCKS:
                for check in CHECKS:
                    key = (corner, clock, check)
                    where = f"slack {corner} {clock} {check}"
                    if key not in sections["slack"]:
                        raise Failure(f"{where}: not reported")
                    slack = to_number(sections["slack"][key], where)
                    rows.append((where + " ps", f"{slack:.1f}", slack >= 0))
        for corner in CORNERS:
            for name in CROSSINGS:
                where = f"crossing {corner} {name}"
                if (corner, name) not in sections["cross"]:
                    raise Failure(f"{where}: not reported")
                slack_text, endpoints_text, unconstrained_text = sections["cross"][(corner, name)]
                endpoints = int(to_number(endpoints_text, f"{where} endpoints"))
                unconstrained = int(to_number(unconstrained_text, f"{where} unconstrained"))
                if slack_text == "none":
                    rows.append((where + " ps", f"no constrained path, {endpoints} endpoints", False))
                    continue
                slack = to_number(slack_text, where)
                rows.append((where + " ps", f"{slack:.1f}", slack >= 0))
                rows.append((where + " unconstrained", f"{unconstrained} of {endpoints}", unconstrained == 0))
        key = (TREE_CORNER, TREE_CLOCK)
        if key not in sections["tree"]:
            raise Failure(f"tree {TREE_CORNER} {TREE_CLOCK}: not reported")
        early, late = (to_number(value, f"tree {TREE_CORNER} {TREE_CLOCK}") for value in sections["tree"][key])
        latency = read_port_latency(results / f"{args.final_sdc}")
        rows.append(
            (
                f"{PORT_CLOCK} latency in {TREE_CLOCK} tree",
                f"{latency:.1f} in {early:.1f} to {late:.1f}",
                early <= latency <= late,
            )
        )
        for name in ("routed", "unrouted"):
            if name not in sections["nets"]:
                raise Failure(f"nets {name}: not reported")
        unrouted = int(to_number(sections["nets"]["unrouted"], "nets unrouted"))
        rows.append(("nets routed", sections["nets"]["routed"], True))
        rows.append(("nets unrouted", str(unrouted), unrouted == 0))
        for name in ("cells", "macros"):
            if name not in sections["size"]:
                raise Failure(f"size {name}: not reported")
            rows.append((name, sections["size"][name], True))
        drc = read_drc_count(logs, reports)
        rows.append(("router DRC violations", str(drc), drc == 0))
    except (Failure, OSError, json.JSONDecodeError) as error:
        failures.append(str(error))

    for name, value, good in rows:
        print(f"{'ok  ' if good else 'FAIL'}  {name:<32} {value}")
        if not good:
            failures.append(f"{name} is {value}")
    for failure in failures:
        print(f"check_layout: {failure}")
    print("check_layout: " + ("FAILED" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
