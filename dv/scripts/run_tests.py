#!/usr/bin/env python3
# ============================================================================
# run_tests.py  Parallel test runner with known-issue handling
# ============================================================================

import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import signal
import subprocess
import sys
import time
import zlib
from pathlib import Path


# Kinds of a list row. A tops row runs on the 2-core harness built with the
# testbench's stuck-fault force points.
KINDS = ("unit", "top", "tops", "top3")

# Harness of each kind of top test
HARNESSES = {"top": "top harness", "tops": "stuck-point harness", "top3": "3-core harness"}


class Test:
    def __init__(self, name, kind, args, origin):
        self.name = name
        self.kind = kind
        self.args = args
        self.origin = origin
        self.status = None
        self.detail = ""
        self.seconds = 0.0
        self.cpu = 0.0


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def read_lists(pattern, duts=None):
    """Tests by name. A row "dut DIR MODULE..." names the modules under test
    of a unit testbench, which start in a random state."""
    tests = {}
    errors = []
    for path in sorted(glob.glob(pattern)):
        for number, line in enumerate(Path(path).read_text().splitlines(), 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            origin = f"{path}:{number}"
            if words[0] == "dut":
                if len(words) < 3:
                    errors.append(f"{origin}: expected dut DIR MODULE...")
                elif duts is not None:
                    duts.setdefault(os.path.normpath(words[1]), []).extend(words[2:])
            elif len(words) < 2 or words[1] not in KINDS:
                errors.append(f"{origin}: expected NAME {'|'.join(KINDS)} ARGS")
            elif words[0] in tests:
                errors.append(f"{origin}: {words[0]} is also at {tests[words[0]].origin}")
            else:
                tests[words[0]] = Test(words[0], words[1], words[2:], origin)
    return tests, errors


def read_known_issues(path):
    """Names in the list-table under the "Failing tests" heading."""
    if not os.path.exists(path):
        return set()
    lines = Path(path).read_text().splitlines()
    underline = re.compile(r"^([=\-~^\"'`#*+])\1{2,}\s*$")
    names = set()
    inside = False
    for index, line in enumerate(lines):
        following = lines[index + 1] if index + 1 < len(lines) else ""
        if line.strip() and underline.match(following) and not underline.match(line):
            inside = "failing tests" in line.lower()
            continue
        if inside:
            match = re.match(r"^\s*\*\s+-\s+``([^`]+)``", line)
            if match:
                names.add(match.group(1))
    return names


def read_times(path):
    """CPU seconds of each test in its last measured run."""
    times = {}
    if not path or not os.path.exists(path):
        return times
    for line in Path(path).read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) == 2:
            try:
                times[words[0]] = float(words[1])
            except ValueError:
                pass
    return times


def write_times(path, times):
    header = ("# " + "=" * 76 + "\n"
              f"# {Path(path).name}  CPU seconds per test, written by run_tests.py\n"
              "# " + "=" * 76 + "\n\n")
    width = max([len(name) for name in times] + [40])
    rows = "".join(f"{name:{width}}  {times[name]:8.1f}\n" for name in sorted(times))
    Path(path).write_text(header + rows)


def longest_first(tests, times):
    """A test with no measured time goes first, as it may be long."""
    return sorted(tests, key=lambda test: -times.get(test.name, float("inf")))


def test_seed(name):
    return zlib.crc32(name.encode()) % 100000 + 1


# ----------------------------------------------------------------------------
# Running
# ----------------------------------------------------------------------------
def run_command(command, log_path, timeout):
    """Returns (exit code or None on timeout, output text, wall seconds,
    CPU seconds of the command and every child it waited for)."""
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            log.write(f"{error}\n")
            return -1, str(error), time.monotonic() - start, 0.0
        code, cpu = wait_with_usage(process, timeout)
    return code, Path(log_path).read_text(errors="replace"), time.monotonic() - start, cpu


def wait_with_usage(process, timeout):
    """Reaps the process with wait4, so that its own CPU time is read even
    while other threads run other tests."""
    deadline = time.monotonic() + timeout
    delay = 0.01
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            pid, status, usage = os.wait4(process.pid, 0)
            process.returncode = -signal.SIGKILL
            return None, usage.ru_utime + usage.ru_stime
        time.sleep(delay)
        delay = min(delay * 2, 0.1)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


def judge(code, output):
    if code is None:
        return "timeout", "wall-clock timeout"
    lines = [line.strip() for line in output.splitlines()]
    if code != 0:
        return "fail", f"exit code {code}"
    if any(line.startswith("FAIL") or line.startswith("%Error") for line in lines):
        return "fail", "FAIL or %Error line"
    if "PASS" not in lines:
        return "fail", "no PASS line"
    return "pass", ""


def unit_sources(test_dir, rtl_lists):
    # A unit's own files.f adds to the design lists, it does not replace them.
    unit = Path(test_dir).name
    sources = []
    for path in rtl_lists:
        sources += ["-f", path]
    own_list = Path(test_dir) / "files.f"
    if own_list.exists():
        sources += ["-f", str(own_list)]
    sources.append(str(Path(test_dir) / f"tb_{unit}.sv"))
    return unit, sources


def source_files(sources):
    """Files named by a source list, -f lists followed."""
    files = []
    words = list(sources)
    while words:
        word = words.pop(0)
        if word == "-f" and words:
            path = words.pop(0)
            if os.path.exists(path):
                for line in Path(path).read_text().splitlines():
                    item = line.split("//", 1)[0].strip()
                    if item:
                        files.append(item)
        elif not word.startswith(("-", "+")):
            files.append(word)
    return files


def declared_modules(sources):
    names = set()
    pattern = re.compile(r"^\s*module\s+(?:automatic\s+|static\s+)?(\w+)", re.M)
    for path in source_files(sources):
        if os.path.exists(path):
            names.update(pattern.findall(Path(path).read_text(errors="replace")))
    return names


def expand(template, **fields):
    words = []
    for word in shlex.split(template):
        if word in ("{args}", "{sources}", "{dut}"):
            words += fields[word[1:-1]]
        else:
            words.append(word.format(**{key: value for key, value in fields.items()
                                        if isinstance(value, str)}))
    return words


def build_units(units, options, out_dir):
    """Checks that each unit testbench compiles, returns {unit: error or None}."""
    results = {}

    def build(unit):
        test_dir, sources = units[unit]
        if options.unit_dut:
            modules = options.duts.get(os.path.normpath(test_dir), [])
            if not modules:
                return f"no dut row names the modules under test of {test_dir}"
            missing = sorted(set(modules) - declared_modules(sources))
            if missing:
                return f"modules under test of {test_dir} not in its sources: {' '.join(missing)}"
        command = expand(options.unit_build, sources=sources, top=f"tb_{unit}", args=[])
        code, _, _, _ = run_command(command, out_dir / f"build.unit.{unit}.log", options.timeout)
        if code == 0:
            return None
        return f"testbench {test_dir} did not build, see {out_dir}/build.unit.{unit}.log"

    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        for unit, error in zip(units, pool.map(build, units)):
            results[unit] = error
    return results


def run_test(test, options, out_dir, unit_errors):
    log_path = out_dir / f"{test.name}.log"
    seed = str(test_seed(test.name))
    if test.kind in HARNESSES:
        binary = getattr(options, f"{test.kind}_bin")
        if not binary or not os.path.exists(binary):
            test.status, test.detail = "norun", f"the {HARNESSES[test.kind]} {binary} was not built"
            return test
        command = expand(getattr(options, f"{test.kind}_run"), args=test.args, seed=seed)
    else:
        if not test.args:
            test.status, test.detail = "norun", "no testbench folder given"
            return test
        unit, sources = unit_sources(test.args[0], options.rtl)
        if unit_errors.get(unit):
            test.status, test.detail = "norun", unit_errors[unit]
            return test
        cache = out_dir / "cache" / unit
        cache.mkdir(parents=True, exist_ok=True)
        dut = []
        for module in options.duts.get(os.path.normpath(test.args[0]), []):
            dut += expand(options.unit_dut, module=module, seed=seed, args=[])
        command = expand(options.unit_run, sources=sources, top=f"tb_{unit}",
                         cache=str(cache), seed=seed, dut=dut, args=test.args[1:])
    code, output, test.seconds, test.cpu = run_command(command, log_path, options.timeout)
    test.status, test.detail = judge(code, output)
    return test


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="tests to run, all when none")
    parser.add_argument("--lists", default="dv/tests/cases/*.list")
    parser.add_argument("--known-issues", default="doc/known_issues.rst")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=float, default=600.0)
    parser.add_argument("--out", default="build/tests")
    parser.add_argument("--top-bin", required=True)
    parser.add_argument("--top-run", required=True)
    parser.add_argument("--tops-bin", default="", help="harness built with the stuck-fault force points")
    parser.add_argument("--tops-run", default="")
    parser.add_argument("--top3-bin", default="", help="harness built with three cores")
    parser.add_argument("--top3-run", default="")
    parser.add_argument("--unit-build", required=True)
    parser.add_argument("--unit-run", required=True)
    parser.add_argument("--unit-dut", default="",
                        help="words added to --unit-run for each module under test, {module} filled in")
    parser.add_argument("--rtl", action="append", default=[])
    parser.add_argument("--results", help="write one line a test: name, status, seconds")
    parser.add_argument("--times", default="dv/tests/cases/times.tsv",
                        help="CPU seconds of each test, longest run first")
    parser.add_argument("--record-times", action="store_true",
                        help="write the CPU seconds of this run back to --times")
    options = parser.parse_args()

    out_dir = Path(options.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    options.duts = {}
    tests, errors = read_lists(options.lists, options.duts)
    for name in options.names:
        if name not in tests:
            errors.append(f"{name} is in no list")
    selected = [tests[name] for name in (options.names or sorted(tests)) if name in tests]
    for error in errors:
        print(f"ERROR  {error}")
    if not selected:
        print(f"ERROR  no tests found in {options.lists}")

    known = read_known_issues(options.known_issues)
    units = {}
    for test in selected:
        if test.kind == "unit" and test.args:
            unit, sources = unit_sources(test.args[0], options.rtl)
            units[unit] = (test.args[0], sources)
    unit_errors = build_units(units, options, out_dir)

    def show(test):
        label = {"pass": "PASS", "fail": "FAIL", "timeout": "FAIL", "norun": "NORUN"}
        note = f"  ({test.detail})" if test.detail else ""
        listed = "  [known issue]" if test.name in known else ""
        print(f"{label[test.status]:6} {test.name:40} {test.seconds:7.1f} s "
              f"{test.cpu:7.1f} s CPU{note}{listed}", flush=True)

    times = read_times(options.times)
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        futures = [pool.submit(run_test, test, options, out_dir, unit_errors)
                   for test in longest_first(selected, times)]
        for future in concurrent.futures.as_completed(futures):
            show(future.result())

    if options.results:
        with open(options.results, "w") as results:
            for test in selected:
                results.write(f"{test.name}\t{test.status}\t{test.seconds:.1f}\t{test.cpu:.1f}\n")

    # Tests that left the lists are dropped from the times.
    if options.record_times:
        for test in selected:
            if test.status in ("pass", "fail", "timeout"):
                times[test.name] = round(test.cpu, 1)
        write_times(options.times, {name: cpu for name, cpu in times.items() if name in tests})

    passed = [test for test in selected if test.status == "pass"]
    known_failed = [test for test in selected
                    if test.status in ("fail", "timeout") and test.name in known]
    failed = [test for test in selected if test.status != "pass" and test not in known_failed]
    for test in passed:
        if test.name in known:
            print(f"NOTE   {test.name} passes but is listed in {options.known_issues}")
    print(f"{sum(test.cpu for test in selected):.0f} CPU seconds of tests")
    print(f"{len(known_failed)} known failures (listed in {options.known_issues})")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed or errors or not selected else 0


if __name__ == "__main__":
    sys.exit(main())
