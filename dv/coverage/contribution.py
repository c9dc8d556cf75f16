#!/usr/bin/env python3
"""Coverage contribution of each test"""

import argparse
import itertools
import os
import subprocess
import sys

import report


def test_points(path, shipped, exclusions):
    """Return the points of one coverage file and the ones it hit"""
    lines, branches, users = report.fold_points(report.read_points(path), shipped, exclusions)
    known = set()
    hit = set()
    for kind, table in (("line", lines), ("branch", branches), ("cover", users)):
        for key, was_hit in table.items():
            point = (kind,) + (key if isinstance(key, tuple) else (key,))
            known.add(point)
            if was_hit:
                hit.add(point)
    return known, hit


def describe(point):
    kind = point[0]
    if kind == "line":
        return f"line    {point[1]}:{point[2]}"
    if kind == "branch":
        return f"branch  {point[1]}:{point[2]} column {point[3]} {point[4]}"
    return f"cover   {point[1]}"


def build_group(fields):
    """Name the build of a row as the runner keys it, without nocoverage"""
    arguments = [item for item in fields[4].split(",") if item != "nocoverage"]
    return "|".join((fields[2], fields[3], ",".join(arguments) or "-"))


def read_times(paths):
    """Return the CPU seconds of every run and build of some times.tsv files, the last one winning"""
    runs, builds, keys = {}, {}, {}
    for path in paths:
        if not os.path.isfile(path):
            sys.exit(f"FAIL contribution: the times table {path} is not found")
        with open(path) as handle:
            for text in handle:
                fields = text.rstrip("\n").split("\t")
                if fields[0] == "run":
                    runs[fields[1]] = int(fields[2])
                    keys[fields[1]] = fields[4]
                elif fields[0] == "build":
                    builds[fields[1]] = int(fields[2])
    return runs, builds, keys


def load(args):
    """Read the test list and the coverage file of every test"""
    for path in (args.test_list, args.file_list, args.exclusions):
        if not os.path.isfile(path):
            sys.exit(f"FAIL contribution: {path} not found")
    shipped = report.shipped_files(args.file_list)
    exclusions = report.read_exclusions(args.exclusions)
    tests = {}
    for fields in report.simulation_rows(args.test_list):
        tests[fields[0]] = fields
    for name in args.without:
        if name not in tests:
            sys.exit(f"FAIL contribution: {name} is not a simulation test of {args.test_list}")

    # Take a test's file only from a folder whose last run holds the test
    listed = {}
    for folder in args.data:
        listed[folder] = set()
        path = os.path.join(folder, "results.tsv")
        if os.path.isfile(path):
            with open(path) as handle:
                listed[folder] = {text.split("\t", 1)[0] for text in handle}

    # Read every test's own file
    known = {}
    hit = {}
    missing = []
    print(f"contribution: reading the coverage files of {len(tests) - len(args.without)} tests from "
          f"{', '.join(args.data)}")
    for name in tests:
        if name in args.without:
            continue
        paths = [os.path.join(folder, name, "coverage.dat") for folder in args.data if name in listed[folder]]
        paths = [path for path in paths if os.path.isfile(path) and os.path.getsize(path) > 0]
        if not paths:
            missing.append(name)
            continue
        known[name], hit[name] = test_points(paths[-1], shipped, exclusions)
    if missing:
        for name in missing:
            print(f"  FAIL contribution: {name} has no coverage file from the last run into {', '.join(args.data)}")
        sys.exit(f"FAIL contribution: {len(missing)} tests have no coverage data, so the check cannot run "
                 "(name a test with --without to leave it out of the check)")
    for name in args.without:
        print(f"contribution: {name} left out of the check, its points are not counted")
    return tests, known, hit


def check(known, hit, keep):
    """Return the points that the tests of keep would lose against every test"""
    every_hit = set().union(*hit.values())
    every_known = set().union(*known.values())
    kept_hit = set().union(*(hit[name] for name in keep))
    kept_known = set().union(*(known[name] for name in keep))
    lost = every_hit - kept_hit
    unseen = every_known - kept_known
    counts = {kind: sum(1 for point in every_hit if point[0] == kind) for kind in ("line", "branch", "cover")}
    print(f"contribution: {len(hit)} tests hit {counts['line']} lines, {counts['branch']} branches and "
          f"{counts['cover']} cover points")
    print(f"contribution: {len(keep)} tests with coverage, {len(hit) - len(keep)} without")
    for point in sorted(lost):
        owners = sorted(name for name in hit if point in hit[name])
        print(f"  lost    {describe(point)}  (hit by {' '.join(owners)})")
    for point in sorted(unseen - lost):
        owners = sorted(name for name in known if point in known[name])
        print(f"  unseen  {describe(point)}  (only in {' '.join(owners)})")
    return lost, unseen


def cover(hit, base, candidates, cost):
    """Pick candidates by new points per second until they hit what base misses"""
    needed = set().union(*hit.values()) - set().union(*(hit[name] for name in base))
    needed &= set().union(*(hit[name] for name in candidates)) if candidates else set()
    chosen = []
    left = set(needed)
    while left:
        name = max((name for name in candidates if name not in chosen),
                   key=lambda name: (len(hit[name] & left) / cost[name], name))
        if not hit[name] & left:
            break
        chosen.append(name)
        left -= hit[name]

    # Drop a pick that the others make redundant, costliest first
    for name in sorted(chosen, key=lambda name: -cost[name]):
        others = set().union(*(hit[other] for other in chosen if other != name))
        if needed <= others:
            chosen.remove(name)
    return chosen, needed


def plan(args, tests, known, hit):
    """Split every top-level build into tests with and without coverage"""
    if not args.times or not args.fast_times:
        sys.exit("FAIL contribution: --plan needs --times and --fast-times")
    slow_runs, slow_builds, slow_keys = read_times(args.times)
    fast_runs, fast_builds, fast_keys = read_times(args.fast_times)
    top = [name for name in hit if tests[name][3] == args.top]
    base = [name for name in hit if tests[name][3] != args.top and "nocoverage" not in tests[name][4].split(",")]
    groups = {}
    for name in top:
        groups.setdefault(build_group(tests[name]), []).append(name)

    # Price every run and build of the top-level groups
    saving = {}
    build_cost = {}
    for group, names in groups.items():
        for name in names:
            if name not in slow_runs or name not in fast_runs:
                sys.exit(f"FAIL contribution: {name} has no run time in both tables")
            saving[name] = max(slow_runs[name] - fast_runs[name], 1)

        # Average the builds of a group, which has two once it is split
        slow = [slow_builds[key] for key in {slow_keys[name] for name in names} if key in slow_builds]
        fast = [fast_builds[key] for key in {fast_keys[name] for name in names} if key in fast_builds]
        if not slow or not fast:
            sys.exit(f"FAIL contribution: no build time for {group}")
        build_cost[group] = (round(sum(slow) / len(slow)), round(sum(fast) / len(fast)))

    # Try every choice of groups that run without coverage altogether
    every_hit = set().union(*hit.values())
    best = None
    for count in range(len(groups) + 1):
        for dropped in itertools.combinations(sorted(groups), count):
            candidates = [name for group in groups if group not in dropped for name in groups[group]]
            chosen, _ = cover(hit, base, candidates, saving)
            if every_hit - set().union(*(hit[name] for name in base + chosen)):
                continue
            keep = set(chosen)
            total = 0
            rows = []
            for group in sorted(groups):
                names = groups[group]
                slow, fast = build_cost[group]
                off = [name for name in names if name not in keep]
                if len(off) == len(names):
                    figure = slow - fast + sum(saving[name] for name in names)
                    choice = "none with coverage"
                else:
                    figure = sum(saving[name] for name in off) - fast
                    choice = "split"

                # Keep a group whole when a second build costs more than its runs save
                if figure <= 0:
                    figure = 0
                    choice = "all with coverage"
                    keep.update(names)
                total += figure
                rows.append((group, choice, figure))
            if best is None or total > best[0]:
                best = (total, keep, rows)
    if best is None:
        sys.exit("FAIL contribution: no choice of tests hits every point")
    total, keep, rows = best

    # Print the plan and its arithmetic
    print(f"contribution: base of {len(base)} tests that keep coverage, {len(top)} {args.top} tests to choose from")
    for group, choice, figure in rows:
        names = groups[group]
        slow, fast = build_cost[group]
        kept = [name for name in names if name in keep]
        off = [name for name in names if name not in keep]
        print(f"group {group}")
        print(f"  {len(names)} tests, build {slow} s with coverage, {fast} s without")
        print(f"  with coverage: {' '.join(kept) or '-'}")
        print(f"  run saving of the others: {sum(saving[name] for name in off)} s")
        print(f"  choice: {choice}, saving {figure} s")
    print(f"contribution: expected CPU saving {total} s")
    for name in sorted(name for name in top if name not in keep):
        print(f"nocoverage {name}")
    return keep | set(base)


def rerun(args, tests):
    """Run the tests built without coverage once more with coverage"""
    names = [name for name, fields in tests.items()
             if "nocoverage" in fields[4].split(",") and name not in args.without]
    if not names:
        print("contribution: no test is built without coverage")
        return 0
    os.makedirs(args.work, exist_ok=True)
    derived = os.path.join(args.work, "tests.list")
    with open(args.test_list) as source, open(derived, "w") as target:
        for text in source:
            fields = text.split()
            if fields and fields[0] in names:
                arguments = [item for item in fields[4].split(",") if item != "nocoverage"]
                fields[4] = ",".join(arguments) or "-"
                text = "  ".join(fields) + "\n"
            target.write(text)
    print(f"contribution: running {len(names)} tests with coverage into {args.rerun_out}: {' '.join(names)}")
    environment = dict(os.environ, TEST_LIST=derived, TESTS=",".join(names), OUT=args.rerun_out, COVERAGE="1",
                       FIGURES=os.path.join(args.work, "figures.txt"))
    status = subprocess.run(["bash", "dv/run_tests.sh"], env=environment).returncode
    if status != 0:
        print(f"FAIL contribution: the run into {args.rerun_out} failed, so the check cannot run")
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", action="append",
                        help="folder of per-test coverage files, the last one holding a test's file wins")
    parser.add_argument("--test-list", default="dv/tests.list")
    parser.add_argument("--file-list", default="rtl/gbf.f")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.list")
    parser.add_argument("--keep", help="tests with coverage, separated by commas (the list's own choice if unset)")
    parser.add_argument("--without", default="", help="tests left out of the check, separated by commas")
    parser.add_argument("--rerun", action="store_true", help="first run the tests without coverage with coverage")
    parser.add_argument("--rerun-out", default="build/tests_uncovered")
    parser.add_argument("--work", default="build/coverage/contribution")
    parser.add_argument("--record", action="store_true",
                        help="write a passing check of the list with the digests of this RTL, cases, testbench, "
                        "checkers and case generator, which the data must be of")
    parser.add_argument("--selection", default="dv/coverage/selection.txt", help="where --record writes")
    parser.add_argument("--plan", action="store_true", help="choose the top-level tests that keep coverage")
    parser.add_argument("--top", default="tb_top")
    parser.add_argument("--times", action="append", help="times.tsv of runs with coverage, the last one winning")
    parser.add_argument("--fast-times", action="append", help="times.tsv of a run with COVERAGE=0")
    args = parser.parse_args()
    args.without = [name for name in args.without.split(",") if name]
    if args.record and (args.plan or args.keep):
        sys.exit("FAIL contribution: --record writes the check of the test list, so it takes no --plan or --keep")
    if args.data is None:
        args.data = ["build/tests"] + ([args.rerun_out] if args.rerun else [])

    # Read everything
    tests = {fields[0]: fields for fields in report.simulation_rows(args.test_list)}
    if args.rerun and rerun(args, tests) != 0:
        return 1
    tests, known, hit = load(args)

    # Choose, or check a choice
    if args.plan:
        keep = plan(args, tests, known, hit)
    elif args.keep:
        keep = set(args.keep.split(","))
        unknown = keep - set(hit)
        if unknown:
            sys.exit(f"FAIL contribution: no coverage data for {' '.join(sorted(unknown))}")
    else:
        keep = {name for name in hit if "nocoverage" not in tests[name][4].split(",")}
    lost, unseen = check(known, hit, keep)
    if lost or unseen:
        print(f"FAIL contribution: the tests with coverage lose {len(lost)} hit points and {len(unseen)} other points")
        return 1
    print("contribution: the tests with coverage hit every point that all tests hit")
    if args.record:
        off = sorted(name for name in hit if name not in keep)
        with open(args.selection, "w") as handle:
            handle.write("# Written by dv/coverage/contribution.py --record, do not edit\n")
            for key, digest in report.source_digests(args.file_list).items():
                handle.write(f"{key} {digest}\n")
            for name in off:
                handle.write(f"checked {name}\n")
            for name in args.without:
                handle.write(f"unchecked {name}\n")
        print(f"contribution: result written to {args.selection}")
    print("PASS contribution")
    return 0


if __name__ == "__main__":
    sys.exit(main())
