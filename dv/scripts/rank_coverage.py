#!/usr/bin/env python3
# ============================================================================
# rank_coverage.py  Fewest tests that hit what the full coverage run hits
# ============================================================================

import argparse
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import coverage  # noqa: E402
import run_tests  # noqa: E402


def test_items(paths, shipped, exclusions, prefixes):
    """Points of one test's databases that the figures count: every line,
    branch and cover point present, and those of them that were hit."""
    points = []
    for path in paths:
        points += coverage.read_database(path)
    _, lines, branches = coverage.figures(points, shipped, exclusions)
    present, hit = set(), set()
    for kind, table in (("line", lines), ("branch", branches)):
        for path, counts in table.items():
            for key, count in counts.items():
                present.add((kind, path, key))
                if count:
                    hit.add((kind, path, key))
    for name, count in coverage.cover_points(points, prefixes).items():
        present.add(("cover", name))
        if count:
            hit.add(("cover", name))
    return {("present",) + item for item in present} | {("hit",) + item for item in hit}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lists", default="dv/tests/cases/*.list")
    parser.add_argument("--data", default="build/coverage/data")
    parser.add_argument("--times", default="build/coverage/times.tsv",
                        help="CPU seconds of each test in the full run")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--shipped", action="append", default=[])
    parser.add_argument("--cover-prefix", action="append", default=[])
    parser.add_argument("--out", default="dv/coverage/selection.txt")
    options = parser.parse_args()

    tests, errors = run_tests.read_lists(options.lists)
    if errors:
        print("\n".join(errors))
        return 1
    # Tests of the skip file did not run, so they stay unlisted
    times = run_tests.read_times(options.times)
    tests = {name: test for name, test in tests.items() if name in times}
    if not tests:
        print(f"rank: no test time in {options.times}, the ranking needs make coverage COV_ALL=1")
        return 1
    exclusions, errors = coverage.read_exclusions(options.exclusions)
    if errors:
        print("\n".join(errors))
        return 1
    shipped = set(coverage.read_file_list(options.shipped))
    prefixes = options.cover_prefix or ["u_cover"]

    # Items of each test
    data = Path(options.data)
    items = {}
    for name, test in sorted(tests.items()):
        if test.kind == "unit":
            paths = [data / f"{name}.dat"] if (data / f"{name}.dat").exists() else []
        else:
            paths = sorted((data / name).glob("*.dat"))
        items[name] = test_items(paths, shipped, exclusions, prefixes) if paths else set()
    wanted = set().union(*items.values())

    # Greedy cover, most new items first and the cheaper test on a tie
    chosen, left = [], set(wanted)
    while left:
        name = max(items, key=lambda test: (len(items[test] & left), -times[test]))
        chosen.append(name)
        left -= items[name]

    # A chosen test whose items the others also give is dropped, the
    # longest first
    for name in sorted(chosen, key=lambda test: -times[test]):
        others = [test for test in chosen if test != name]
        if wanted <= set().union(*(items[test] for test in others)):
            chosen = others

    commit = subprocess.run(["git", "rev-parse", "--short", "HEAD"], capture_output=True,
                            text=True).stdout.strip() or "unknown"
    kept = set(chosen)
    seconds = sum(times[name] for name in kept)
    total = sum(times[name] for name in tests)
    rule = "# " + "=" * 76 + "\n"
    header = (rule + f"# {Path(options.out).name}  Tests of the coverage run\n" + rule + "\n"
              f"# Written by dv/scripts/rank_coverage.py from the full run of commit {commit}\n"
              "# (make coverage COV_ALL=1). Edits are lost at the next ranking.\n"
              f"# {len(kept)} of {len(tests)} tests hit every line, branch and cover point\n"
              f"# that the full run hit, in {seconds:.0f} s of its {total:.0f} s of test CPU time.\n"
              "# A test that is not listed runs until the next ranking.\n\n")
    rows = "".join(f"{'run' if name in kept else 'skip':5} {name}\n" for name in sorted(tests))
    Path(options.out).write_text(header + rows)
    print(f"rank: {len(kept)} of {len(tests)} tests, {seconds:.0f} s of {total:.0f} s CPU, "
          f"{len(wanted)} items, written to {options.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
