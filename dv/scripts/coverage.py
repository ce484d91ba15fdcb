#!/usr/bin/env python3
# ============================================================================
# coverage.py  Line, branch and cover point figures over the test lists
# ============================================================================

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

SECTIONS = ("Builds", "Tests", "Exclusions", "Line and branch coverage per file", "Total",
            "Cover points")


class Point:
    def __init__(self, fields, count):
        self.file = fields.get("f", "")
        self.line = int(fields.get("l", "0"))
        self.column = fields.get("n", "")
        self.kind = fields.get("t", "")
        self.comment = fields.get("o", "")
        self.hier = fields.get("h", "")
        self.lines = expand_lines(fields.get("S", ""), self.line)
        self.count = count


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def expand_lines(text, default):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {default}


def read_database(path):
    """Points of a verilator_coverage database; any line not understood is an error."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, text in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if number == 1 and text.startswith("# SystemC::Coverage"):
            continue
        match = pattern.match(text)
        if not match:
            raise ValueError(f"{path}:{number}: line not understood")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append(Point(fields, int(match.group(2))))
    return points


def read_selection(path):
    """Test name to run or skip, as rank_coverage.py writes them."""
    ranked = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) != 2 or words[0] not in ("run", "skip"):
            raise ValueError(f"{path}:{number}: expected run or skip and a test name")
        ranked[words[1]] = words[0]
    return ranked


def read_file_list(paths):
    files = []
    for path in paths:
        for line in Path(path).read_text().splitlines():
            word = line.split("//", 1)[0].strip()
            if word and not word.startswith(("+", "-")):
                files.append(os.path.normpath(word))
    return files


class Exclusion:
    def __init__(self, kind, file_pattern, text, reason, origin):
        self.kind = kind
        self.file_pattern = file_pattern
        self.text = text
        self.reason = reason
        self.origin = origin
        self.matched = 0

    def covers_file(self, path):
        return fnmatch.fnmatch(path, self.file_pattern)


def read_exclusions(path):
    """KIND FILE ["TEXT"] REASON, where KIND is file, line, branch, all or function."""
    exclusions, errors = [], []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip() if not raw.lstrip().startswith("#") else ""
        if not line:
            continue
        origin = f"{path}:{number}"
        try:
            words = shlex.split(line)
        except ValueError as error:
            errors.append(f"{origin}: {error}")
            continue
        if len(words) < 3 or words[0] not in ("file", "line", "branch", "all", "function"):
            errors.append(f"{origin}: expected KIND FILE [\"TEXT\"] REASON")
            continue
        kind, file_pattern = words[0], words[1]
        if kind == "file":
            text, reason = None, " ".join(words[2:])
        else:
            if len(words) < 4:
                errors.append(f"{origin}: a {kind} exclusion needs the text of its line and a reason")
                continue
            text, reason = words[2], " ".join(words[3:])
        exclusions.append(Exclusion(kind, file_pattern, text, reason, origin))
    return exclusions, errors


# ----------------------------------------------------------------------------
# Builds and runs
# ----------------------------------------------------------------------------
def build_key(test):
    """Testbench folder and the -G overrides of a unit test. Each distinct
    set of overrides is its own build, because parameters are fixed when
    the model is built."""
    overrides = tuple(word for word in test.args[1:] if word.startswith("-G"))
    return Path(test.args[0]).name, overrides


def build_name(key):
    unit, overrides = key
    if not overrides:
        return unit
    return unit + "_" + "_".join(word[2:].replace("=", "") for word in overrides)


def run_arguments(test):
    return [word for word in test.args[1:] if not word.startswith("-G")]


def build_unit(key, units, options, out_dir):
    """Returns (binary or None, note)."""
    test_dir, sources = units[key]
    name = build_name(key)
    work = out_dir / "unit" / name
    work.mkdir(parents=True, exist_ok=True)
    binary = work / f"Vtb_{key[0]}"
    if binary.exists():
        binary.unlink()
    command = run_tests.expand(options.unit_build, sources=sources + list(key[1]), top=f"tb_{key[0]}",
                               mdir=str(work), binary=binary.name, args=[])
    code, _, seconds, cpu = run_tests.run_command(command, out_dir / f"build.unit.{name}.log",
                                                  options.build_timeout)
    if code == 0 and binary.exists():
        return binary, f"built in {seconds:.0f} s ({cpu:.0f} s CPU)"
    reason = "timeout" if code is None else f"exit code {code}"
    return None, f"did not build ({reason}), see {out_dir}/build.unit.{name}.log"


def build_top(binary, build, name, out_dir, timeout):
    """Returns a note on the build of one harness."""
    binary = Path(binary)
    if binary.exists():
        binary.unlink()
    if not build:
        return "not built here"
    binary.parent.mkdir(parents=True, exist_ok=True)
    code, _, seconds, cpu = run_tests.run_command(shlex.split(build), out_dir / f"build.{name}.log", timeout)
    if code == 0 and binary.exists():
        return f"built in {seconds:.0f} s ({cpu:.0f} s CPU)"
    reason = "timeout" if code is None else f"exit code {code}"
    return f"did not build ({reason}), see {out_dir}/build.{name}.log"


HARNESSES = {"top": "top harness", "top3": "3-core harness"}

# Build of each kind of top test. The coverage build of the top harness
# keeps the stuck-fault force points, so the tests of kind tops run on it.
BUILD_OF = {"top": "top", "tops": "top", "top3": "top3"}


def run_one(test, options, data_dir, log_dir, unit_binaries):
    seed = str(run_tests.test_seed(test.name))
    if test.kind in BUILD_OF:
        folder = data_dir / test.name
        folder.mkdir(parents=True, exist_ok=True)
        for old in folder.glob("*.dat"):
            old.unlink()
        run = options.top_run if BUILD_OF[test.kind] == "top" else options.top3_run
        command = ["env", f"HWD_COVERAGE_DIR={folder}"] + \
            run_tests.expand(run, args=test.args, seed=seed)
    elif not test.args:
        test.status, test.detail = "norun", "no testbench folder given"
        return test
    else:
        binary, note = unit_binaries.get(build_key(test), (None, "no testbench folder"))
        if binary is None:
            test.status, test.detail = "norun", note
            return test
        database = data_dir / f"{test.name}.dat"
        if database.exists():
            database.unlink()
        command = run_tests.expand(options.unit_run, binary=str(binary), seed=seed,
                                   database=str(database), args=run_arguments(test))
    log_path = log_dir / f"{test.name}.log"
    code, output, test.seconds, test.cpu = run_tests.run_command(command, log_path, options.timeout)
    test.status, test.detail = run_tests.judge(code, output)
    return test


def written(test, data_dir):
    if test.kind in BUILD_OF:
        return any((data_dir / test.name).glob("*.dat"))
    return (data_dir / f"{test.name}.dat").exists()


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
def excluded(point, kind, exclusions, sources):
    for exclusion in exclusions:
        if not exclusion.covers_file(point.file):
            continue
        if exclusion.kind == "file":
            exclusion.matched += 1
            return exclusion
        if exclusion.kind == "function":
            if any(point.line in span for span in function_spans(sources.get(point.file, {}), exclusion.text)):
                exclusion.matched += 1
                return exclusion
            continue
        if exclusion.kind not in (kind, "all"):
            continue
        text = sources.get(point.file, {}).get(point.line, "")
        if exclusion.text in text:
            exclusion.matched += 1
            return exclusion
    return None


def function_spans(lines, text):
    """Line ranges from each line holding TEXT to the next endfunction."""
    spans = []
    start = None
    for number in sorted(lines):
        if start is None and text in lines[number]:
            start = number
        if start is not None and "endfunction" in lines[number]:
            spans.append(range(start, number + 1))
            start = None
    return spans


def source_lines(path):
    try:
        return dict(enumerate(Path(path).read_text(errors="replace").splitlines(), 1))
    except OSError:
        return {}


def figures(points, shipped, exclusions):
    """Per file: hit and total lines, hit and total branches."""
    sources = {path: source_lines(path) for path in shipped}
    lines, branches = {}, {}
    for point in points:
        path = os.path.normpath(point.file)
        point.file = path
        if path not in shipped:
            continue
        if point.kind == "line":
            if excluded(point, "line", exclusions, sources):
                continue
            table = lines.setdefault(path, {})
            for line in point.lines:
                table[line] = table.get(line, 0) + point.count
        elif point.kind == "branch":
            if excluded(point, "branch", exclusions, sources):
                continue
            key = (point.line, point.column, point.comment)
            table = branches.setdefault(path, {})
            table[key] = table.get(key, 0) + point.count
    result = {}
    for path in shipped:
        line_table = lines.get(path, {})
        branch_table = branches.get(path, {})
        result[path] = (sum(1 for count in line_table.values() if count), len(line_table),
                        sum(1 for count in branch_table.values() if count), len(branch_table))
    return result, lines, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cover_points(points, prefixes):
    """User points under the cover instances, summed over models and runs."""
    table = {}
    for point in points:
        if point.kind not in ("user", "cover") and not point.comment.startswith("c_"):
            continue
        for prefix in prefixes:
            index = point.hier.find(prefix)
            if index >= 0:
                name = point.hier[index:]
                for old, new in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
                    name = name.replace(old, new)
                if not name.endswith(point.comment):
                    name += "." + point.comment
                table[name] = table.get(name, 0) + point.count
                break
    return table


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="tests to run, all when none")
    parser.add_argument("--lists", default="dv/tests/cases/*.list")
    parser.add_argument("--known-issues", default="doc/known_issues.rst")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--skip", default="", help="file of top test names left out of the run")
    parser.add_argument("--selection", default="", help="ranking of rank_coverage.py, every test when empty")
    parser.add_argument("--times", default="dv/tests/cases/times.tsv",
                        help="CPU seconds of each test, longest run first")
    parser.add_argument("--build-times", default="dv/coverage/build_times.tsv",
                        help="CPU seconds of each coverage build, longest built first")
    parser.add_argument("--rtl", action="append", default=[])
    parser.add_argument("--shipped", action="append", default=[], help="file lists of the figures")
    parser.add_argument("--top-bin", required=True)
    parser.add_argument("--top-build", default="", help="command that builds --top-bin")
    parser.add_argument("--top-run", required=True)
    parser.add_argument("--top3-bin", required=True, help="harness built with three cores")
    parser.add_argument("--top3-build", default="", help="command that builds --top3-bin")
    parser.add_argument("--top3-run", required=True)
    parser.add_argument("--unit-build", required=True)
    parser.add_argument("--unit-run", required=True)
    parser.add_argument("--cover-prefix", action="append", default=[])
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=float, default=600.0)
    parser.add_argument("--build-timeout", type=float, default=3600.0)
    parser.add_argument("--out", default="build/coverage")
    options = parser.parse_args()

    out_dir = Path(options.out)
    data_dir, log_dir = out_dir / "data", out_dir / "logs"
    # Databases of an earlier run must not add to this one
    shutil.rmtree(data_dir, ignore_errors=True)
    for folder in (data_dir, log_dir):
        folder.mkdir(parents=True, exist_ok=True)
    problems = []
    report = []

    def section(title):
        report.append("")
        report.append(title)
        report.append("-" * len(title))

    # Tests
    tests, errors = run_tests.read_lists(options.lists)
    problems += errors
    skipped = set()
    if options.skip:
        for line in Path(options.skip).read_text().splitlines():
            word = line.split("#", 1)[0].strip()
            if word:
                if word not in tests:
                    problems.append(f"{options.skip}: {word} is in no list")
                skipped.add(word)
    names = options.names or sorted(tests)
    selected = [tests[name] for name in names if name in tests and name not in skipped]
    ranked = read_selection(options.selection) if options.selection and not options.names else {}
    selected = [test for test in selected if ranked.get(test.name) != "skip"]
    problems += [f"{name} is in no list" for name in names if name not in tests]
    known = run_tests.read_known_issues(options.known_issues)

    # Builds and runs
    section("Builds")
    units = {}
    for test in selected:
        if test.kind == "unit" and test.args:
            _, sources = run_tests.unit_sources(test.args[0], options.rtl)
            units[build_key(test)] = (test.args[0], sources)
    unit_binaries = {}

    def show(test):
        print(f"{test.status.upper():6} {test.name:40} {test.seconds:7.1f} s"
              f"{'  (' + test.detail + ')' if test.detail else ''}", flush=True)

    harness = {"top": (options.top_bin, options.top_build), "top3": (options.top3_bin, options.top3_build)}
    top_tests = [test for test in selected if test.kind in BUILD_OF]
    times = run_tests.read_times(options.times)
    top_notes = {}

    # The harnesses build one after the other, so that the second finds the
    # testbench objects of the first in the compiler cache. Unit builds start
    # longest first beside them, and the tests of every build are queued as
    # soon as it is done, so that no core waits for the last build.
    build_times = run_tests.read_times(options.build_times)
    unit_order = sorted(units, key=lambda key: -build_times.get("unit/" + build_name(key), float("inf")))
    with concurrent.futures.ThreadPoolExecutor(1) as top_pool, \
            concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        pending = {}
        for kind in HARNESSES:
            if not any(BUILD_OF[test.kind] == kind for test in top_tests):
                top_notes[kind] = "not needed, no test selected"
            else:
                binary, build = harness[kind]
                pending[top_pool.submit(build_top, binary, build, kind, out_dir,
                                        options.build_timeout)] = ("top", kind)
        for key in unit_order:
            pending[pool.submit(build_unit, key, units, options, out_dir)] = ("unit", key)
        futures = []
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, name = pending.pop(future)
                if kind == "unit":
                    unit_binaries[name] = future.result()
                    print(f"unit {build_name(name):11} {unit_binaries[name][1]}", flush=True)
                    ready = [test for test in selected if test.kind == "unit" and test.args
                             and build_key(test) == name]
                else:
                    top_notes[name] = future.result()
                    print(f"{HARNESSES[name]:16} {top_notes[name]}", flush=True)
                    ready = [test for test in top_tests if BUILD_OF[test.kind] == name]
                    for test in ready:
                        if not os.path.exists(harness[name][0]):
                            test.status, test.detail = "norun", f"no coverage build of the {HARNESSES[name]}"
                futures += [pool.submit(run_one, test, options, data_dir, log_dir, unit_binaries)
                            for test in run_tests.longest_first(ready, times) if test.status is None]
        futures += [pool.submit(run_one, test, options, data_dir, log_dir, unit_binaries)
                    for test in selected if test.kind == "unit" and not test.args]
        for future in concurrent.futures.as_completed(futures):
            show(future.result())

    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout.strip()
    report.append(f"tool             {version or 'verilator --version gave nothing'}")
    if not version:
        problems.append("verilator --version gave nothing")
    for kind in HARNESSES:
        report.append(f"{HARNESSES[kind]:16} {top_notes[kind]}")
        if any(BUILD_OF[test.kind] == kind for test in top_tests) and not os.path.exists(harness[kind][0]):
            problems.append(f"the coverage build of the {HARNESSES[kind]} {top_notes[kind]}")
    for key in sorted(unit_binaries):
        binary, note = unit_binaries[key]
        report.append(f"unit {build_name(key):11} {note}")
        if binary is None:
            problems.append(f"unit testbench {build_name(key)} {note}")

    section("Tests")
    # A top test may build no model of the design (the model self-test), so
    # it is only listed, while a unit run always writes one.
    for test in selected:
        if test.status == "pass" and not written(test, data_dir):
            if test.kind in BUILD_OF:
                report.append(f"NOTE   {test.name} passed and wrote no database, it built no model")
            else:
                test.status, test.detail = "fail", "passed but wrote no coverage database"
    failed = [test for test in selected if test.status != "pass"]
    for test in sorted(failed, key=lambda item: item.name):
        listed = " [known issue]" if test.name in known else ""
        report.append(f"{test.status.upper():6} {test.name} ({test.detail}){listed}")
        if test.name not in known:
            problems.append(f"test {test.name} did not pass in the coverage build")
    seconds = sum(test.seconds for test in selected)
    cpu = sum(test.cpu for test in selected)
    report.append(f"{len(selected) - len(failed)} of {len(selected)} tests passed, "
                  f"{seconds:.0f} s of test time, {cpu:.0f} s CPU")
    if ranked:
        unseen = sum(1 for test in selected if test.name not in ranked)
        report.append(f"selection {options.selection}: {len(selected)} of {len(tests)} tests run, "
                      f"{unseen} of them not yet ranked, so every figure below is of the selection")
    if skipped:
        report.append("left out: " + " ".join(sorted(skipped)))

    # Times of a full run, for the next ranking
    if not ranked and not options.names:
        (out_dir / "times.tsv").write_text("".join(f"{test.name} {test.cpu:.1f}\n" for test in selected))

    # Merge
    databases = sorted(str(path) for path in data_dir.rglob("*.dat"))
    merged = out_dir / "merged.dat"
    if merged.exists():
        merged.unlink()
    points = []
    if not databases:
        problems.append("no coverage database was written")
    else:
        listing = out_dir / "databases.txt"
        listing.write_text("\n".join(databases) + "\n")
        command = ["verilator_coverage", "--write", str(merged), "--write-info",
                   str(out_dir / "coverage.info")] + databases
        code, _, _, _ = run_tests.run_command(command, out_dir / "merge.log", options.timeout)
        if code != 0 or not merged.exists():
            problems.append(f"verilator_coverage could not merge, see {out_dir}/merge.log")
        else:
            try:
                points = read_database(merged)
            except ValueError as error:
                problems.append(str(error))
    if databases and not points:
        problems.append("the merged coverage database is empty")

    # Exclusions
    section("Exclusions")
    exclusions, errors = read_exclusions(options.exclusions)
    problems += errors
    shipped = read_file_list(options.shipped)
    if not shipped:
        problems.append("no shipped RTL file list")
    result, _, _ = figures(points, set(shipped), exclusions)
    for exclusion in exclusions:
        what = exclusion.file_pattern if exclusion.text is None else \
            f"{exclusion.file_pattern} \"{exclusion.text}\""
        report.append(f"{exclusion.kind:6} {what}: {exclusion.matched} points, {exclusion.reason}")

    # Per-file figures
    section("Line and branch coverage per file")
    report.append(f"{'File':32} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}")
    totals = [0, 0, 0, 0]
    for path in sorted(result):
        line_hit, line_total, branch_hit, branch_total = result[path]
        whole_file = any(exclusion.kind == "file" and exclusion.covers_file(path)
                         for exclusion in exclusions)
        if whole_file:
            continue
        if line_total == 0 and branch_total == 0:
            report.append(f"{path:32} no points (declarations only)")
            continue
        totals = [a + b for a, b in zip(totals, result[path])]
        line_pct, branch_pct = percent(line_hit, line_total), percent(branch_hit, branch_total)
        low = "  LOW" if line_pct < options.minimum or branch_pct < options.minimum else ""
        report.append(f"{path:32} {line_hit:6}/{line_total:<6} {line_pct:6.1f} "
                      f"{branch_hit:6}/{branch_total:<6} {branch_pct:6.1f}{low}")

    section("Total")
    line_pct, branch_pct = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    report.append(f"lines     {totals[0]}/{totals[1]}  {line_pct:.1f}% (minimum {options.minimum:.0f}%)")
    report.append(f"branches  {totals[2]}/{totals[3]}  {branch_pct:.1f}% (minimum {options.minimum:.0f}%)")
    if totals[1] == 0 or totals[3] == 0:
        problems.append("no line or branch point of the shipped RTL was counted")
    if line_pct < options.minimum:
        problems.append(f"line coverage {line_pct:.1f}% is under {options.minimum:.0f}%")
    if branch_pct < options.minimum:
        problems.append(f"branch coverage {branch_pct:.1f}% is under {options.minimum:.0f}%")
    for path in sorted(result):
        line_hit, line_total, branch_hit, branch_total = result[path]
        if any(exclusion.kind == "file" and exclusion.covers_file(path) for exclusion in exclusions):
            continue
        for name, hit, total in (("line", line_hit, line_total), ("branch", branch_hit, branch_total)):
            if percent(hit, total) < options.minimum:
                problems.append(f"{path}: {name} coverage {percent(hit, total):.1f}% is under "
                                f"{options.minimum:.0f}%")

    # Cover points
    section("Cover points")
    covers = cover_points(points, options.cover_prefix or ["u_cover"])
    if not covers:
        problems.append("no cover point was found in the database")
    for name in sorted(covers):
        state = "hit" if covers[name] else "UNHIT"
        report.append(f"{state:6} {covers[name]:9} {name}")
        if not covers[name]:
            problems.append(f"cover point {name} was never hit")
    hit = sum(1 for count in covers.values() if count)
    report.append(f"{hit} of {len(covers)} cover points hit")

    text = "\n".join(report) + "\n"
    missing = [title for title in SECTIONS if f"\n{title}\n" not in "\n" + text]
    problems += [f"report section {title} is missing" for title in missing]
    (out_dir / "report.txt").write_text(text)
    print(text)
    for problem in problems:
        print(f"ERROR  {problem}")
    print(f"coverage: {'FAILED' if problems else 'passed'}, report in {out_dir}/report.txt")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
