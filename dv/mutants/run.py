#!/usr/bin/env python3
# ============================================================================
# run.py  Apply each mutant to an RTL copy and run its test
# ============================================================================

import argparse
import concurrent.futures
import glob
import os
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

COLUMNS = ["id", "file", "line", "old", "new", "test", "unit", "kind", "waiver"]

# Runner status of the named test, as a mutant result. A timeout or a build
# error does not show that the test catches the fault, so neither is a kill.
RESULTS = {"fail": "killed", "pass": "survived", "timeout": "timeout", "norun": "build-error"}

# Harness build of each kind of top test, as a TB_CORES value of make tb
HARNESS_CORES = {"top": "2", "tops": "2s", "top3": "3"}


def read_table(path):
    rows = []
    for line in Path(path).read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        fields += ["-"] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_words(path):
    words = []
    for line in Path(path).read_text().splitlines():
        words += line.split("#", 1)[0].split()
    return words


def test_kind(name):
    for path in sorted(glob.glob("dv/tests/cases/*.list")):
        for line in Path(path).read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if len(words) >= 2 and words[0] == name:
                return words[1]
    return None


# ----------------------------------------------------------------------------
# One mutant
# ----------------------------------------------------------------------------
def prepare(row, work, apply=True):
    """A copy of the tree with the mutant applied; other folders are linked."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for entry in Path(".").iterdir():
        if entry.name in ("rtl", "build", ".git"):
            continue
        (work / entry.name).symlink_to(entry.resolve())
    shutil.copytree("rtl", work / "rtl")
    if not apply:
        return None

    target = work / row["file"]
    if not target.exists():
        return f"{row['file']} is gone"
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return f"line {row['line']} of {row['file']} no longer reads as in the table"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return None


def copy_make(work, options, jobs):
    return ["make", "-C", str(work), "--no-print-directory", "BUILD=build",
            f"JOBS={jobs}", f"TEST_TIMEOUT={options.timeout}"]


def copy_environment(options):
    # The copy is built as a project of its own, not as part of this make.
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    # Every copy compiles the same harness sources, so the compiler cache
    # serves all but the first. Paths are taken relative to the repository,
    # which makes the objects of copies at the same depth match.
    if options.compiler_cache:
        environment.update(OBJCACHE=options.compiler_cache,
                           CCACHE_DIR=str(Path(options.out).resolve() / "ccache"),
                           CCACHE_BASEDIR=str(Path(".").resolve()), CCACHE_NOHASHDIR="1")
    return environment


def run_mutant(row, options, lead=None, built=None):
    """Runs one row. The lead row builds its harness first and alone, so that
    the other rows of top tests find its objects in the compiler cache."""
    work = Path(options.out).resolve() / row["id"]
    problem = prepare(row, work)
    if problem:
        return row, "stale", problem
    kind = test_kind(row["test"])
    if kind is None:
        return row, "no-test", f"test {row['test']} is in no list"

    environment = copy_environment(options)
    log = open(work / "mutant.log", "w")
    if kind in HARNESS_CORES:
        # Only the harness that runs the test is built
        cores = HARNESS_CORES[kind]
        if row["id"] == lead:
            make = copy_make(work, options, options.jobs)
            try:
                subprocess.run(make + ["tb", f"TB_CORES={cores}"], stdout=log,
                               stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, env=environment)
            finally:
                built.set()
        else:
            if built is not None:
                built.wait()
            make = copy_make(work, options, options.build_jobs)
            subprocess.run(make + ["tb", f"TB_CORES={cores}"], stdout=log, stderr=subprocess.STDOUT,
                           stdin=subprocess.DEVNULL, env=environment)
    make = copy_make(work, options, options.build_jobs)
    results = work / "results.tsv"
    subprocess.run(make + ["run-tests", f"TESTS={row['test']}",
                           f"RUNNER_ARGS=--results {results}"],
                   stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                   env=environment)
    log.close()
    if not results.exists():
        return row, "build-error", f"no result, see {work}/mutant.log"
    fields = results.read_text().split("\t")
    if len(fields) < 2 or fields[1] not in RESULTS:
        return row, "error", f"unreadable result {results}, see {work}/mutant.log"
    return row, RESULTS[fields[1]], f"see {work}/mutant.log"


def run_row(row, options, lead, built):
    # A lead row that stops before its build must not hold the others back.
    # An error of the script itself is reported as the row's result, which
    # fails the run, instead of ending it before the other rows are printed.
    try:
        return run_mutant(row, options, lead, built)
    except Exception as error:
        return row, "error", f"{type(error).__name__}: {error}"
    finally:
        if row["id"] == lead:
            built.set()
        # Only the log is kept, because every copy holds a harness build
        shutil.rmtree(Path(options.out).resolve() / row["id"] / "build", ignore_errors=True)


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutants to run, the enabled ones when none")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--enabled", default="dv/mutants/enabled_units.txt")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--compiler-cache", default=shutil.which("ccache") or "",
                        help="compiler cache for the harness builds, none when empty")
    options = parser.parse_args()

    enabled = set(read_words(options.enabled))
    if not enabled and not options.ids:
        print(f"No units are enabled in {options.enabled}, so no mutants run.")
        return 0
    if not Path(options.table).exists():
        print(f"ERROR  {options.table} does not exist")
        return 1

    rows = read_table(options.table)
    if options.ids:
        chosen = [row for row in rows if row["id"] in options.ids]
    else:
        chosen = [row for row in rows if row["unit"] in enabled]
    print(f"{len(chosen)} mutants of units {' '.join(sorted(enabled)) or '-'}")
    if not chosen:
        print("ERROR  no mutant in the table belongs to an enabled unit")
        return 1

    workers = max(1, min(options.jobs, len(chosen)))
    options.build_jobs = max(1, options.jobs // workers)
    out = Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    outcomes = []
    start = time.monotonic()
    usage = os.times()
    # The first mutant of a top test builds its harness with every job while
    # the mutants of unit tests run beside it. The harnesses compile the same
    # testbench sources, so the other mutants of top tests wait for that build
    # and then find its objects in the compiler cache.
    top_rows = [row for row in chosen if test_kind(row["test"]) in HARNESS_CORES]
    units = [row for row in chosen if row not in top_rows]
    lead = top_rows[0]["id"] if top_rows and options.compiler_cache else None
    built = threading.Event()
    if lead is None:
        built.set()
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        futures = {row["id"]: pool.submit(run_row, row, options, lead, built)
                   for row in top_rows[:1] + units + top_rows[1:]}
        for row in chosen:
            row, result, detail = futures[row["id"]].result()
            waived = row["waiver"] not in ("", "-")
            print(f"{row['id']:5} {result:12} {row['unit']:16} {row['test']:36} "
                  f"{'waived: ' + row['waiver'] if waived else detail}", flush=True)
            outcomes.append((row, result, waived))
    finished = os.times()
    print(f"{time.monotonic() - start:.0f} s, "
          f"{finished.children_user + finished.children_system - usage.children_user - usage.children_system:.0f} s CPU")

    with open(out / "results.tsv", "w") as table:
        table.write("id\tunit\tkind\ttest\tresult\twaiver\n")
        for row, result, waived in outcomes:
            table.write(f"{row['id']}\t{row['unit']}\t{row['kind']}\t{row['test']}\t"
                        f"{result}\t{row['waiver']}\n")

    counts = {}
    for _, result, _ in outcomes:
        counts[result] = counts.get(result, 0) + 1
    bad = [row for row, result, waived in outcomes
           if result != "killed" and not (result == "survived" and waived)]
    print(", ".join(f"{count} {result}" for result, count in sorted(counts.items())))
    print(f"mutants: {len(bad)} not killed and not waived (table in {out / 'results.tsv'})")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
