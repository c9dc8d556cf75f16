#!/usr/bin/env python3
"""Line, branch and cover point report"""

import argparse
import fnmatch
import hashlib
import os
import re
import subprocess
import sys
import textwrap
from collections import defaultdict

TARGET = 90.0


def rows(path):
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("#", 1)[0].strip()
            if text:
                yield number, text


def parse_span(span):
    lines = set()
    for part in span.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def unit_of(path):
    folder = path.split("/")[1]
    return folder if folder in ("common", "include") else "gbf_" + folder


def read_points(path):
    """Yield the fields and count of every point in a coverage file"""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            match = pattern.match(text.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            yield fields, int(match.group(2))


def read_exclusions(path):
    """Each row: file[:first[-last][:kind]] reason"""
    exclusions = []
    for number, text in rows(path):
        parts = text.split(None, 1)
        if len(parts) < 2:
            sys.exit(f"FAIL coverage: line {number} of {path} has no reason")
        where = parts[0].split(":")
        if len(where) > 3 or (len(where) == 3 and where[2] not in ("if", "else", "case", "block")):
            sys.exit(f"FAIL coverage: line {number} of {path} is malformed: {text}")
        first, last = 0, 10**9
        if len(where) > 1:
            span = where[1].split("-")
            if not all(item.isdigit() for item in span):
                sys.exit(f"FAIL coverage: line {number} of {path} is malformed: {text}")
            first, last = int(span[0]), int(span[-1])
        kind = where[2] if len(where) == 3 else None
        exclusions.append({"file": where[0], "first": first, "last": last, "kind": kind,
                           "reason": parts[1], "row": number, "used": False})
    return exclusions


def excluded(exclusions, path, line, kind=None):
    for rule in exclusions:
        if (fnmatch.fnmatch(path, rule["file"]) and rule["first"] <= line <= rule["last"]
                and (rule["kind"] is None or rule["kind"] == kind)):
            rule["used"] = True
            return True
    return False


def fold_points(points, shipped, exclusions):
    """Fold the instances of every point by its place in the source"""
    lines = defaultdict(bool)
    branches = defaultdict(bool)
    users = defaultdict(bool)
    for fields, count in points:
        kind = fields.get("t")
        path = fields.get("f", "")
        if kind == "user":
            users[fields.get("o", "")] |= count > 0
            continue
        if path not in shipped or kind not in ("line", "branch"):
            continue
        start = int(fields["l"])
        arm = fields.get("o", "")
        if excluded(exclusions, path, start, arm):
            continue
        span = parse_span(fields.get("S", ""))
        for line in span:
            if not excluded(exclusions, path, line):
                lines[(path, line)] |= count > 0
        if kind == "branch" or arm == "case":
            branches[(path, start, fields.get("n", ""), arm)] |= count > 0
    return lines, branches, users


def simulation_rows(path):
    """Yield the fields of every sv row of a test list"""
    for _, text in rows(path):
        fields = text.split()
        if len(fields) > 4 and fields[1] == "sv":
            yield fields


def shipped_files(path):
    return [text for _, text in rows(path) if not text.startswith(("+", "-"))]


# Sources that decide what a test hits, each recorded by its own digest
SOURCES = (
    ("rtl", "RTL", ("rtl",)),
    ("cases", "cases", ("dv/tests/cases",)),
    ("testbench", "testbench", ("dv/tb",)),
    ("checkers", "checkers", ("dv/checkers",)),
    ("generator", "case generator", ("dv/model/gbf_model.py", "dv/model/gbf")),
)


def hash_files(paths):
    digest = hashlib.sha256()
    for path in sorted(paths):
        digest.update(path.encode() + b"\0")
        with open(path, "rb") as handle:
            digest.update(handle.read())
    return digest.hexdigest()[:16]


def files_under(places):
    """List the files of some files and folders, without Python caches"""
    paths = set()
    for place in places:
        if os.path.isfile(place):
            paths.add(place)
        for folder, folders, names in os.walk(place):
            folders[:] = [name for name in folders if name != "__pycache__"]
            paths.update(os.path.join(folder, name) for name in names if not name.endswith(".pyc"))
    return paths


def rtl_digest(file_list):
    """Hash the files of the file list and every RTL source and include file"""
    paths = set(shipped_files(file_list))
    paths.update(path for path in files_under(("rtl",)) if path.endswith((".v", ".vh")))
    return hash_files(paths)


def source_digests(file_list):
    """Hash each group of sources that a selection depends on"""
    digests = {}
    for key, _, places in SOURCES:
        if key == "rtl":
            digests[key] = rtl_digest(file_list)
        else:
            paths = files_under(places)
            if not paths:
                sys.exit(f"FAIL coverage: no files in {' '.join(places)}")
            digests[key] = hash_files(paths)
    return digests


def join_names(names):
    return names[0] if len(names) == 1 else ", ".join(names[:-1]) + " and " + names[-1]


def compare_sources(selection, recorded, current):
    """Describe in words which sources changed since the selection was written"""
    label = {key: name for key, name, _ in SOURCES}
    changed = [label[key] for key, _, _ in SOURCES if key in recorded and recorded[key] != current[key]]
    same = [label[key] for key, _, _ in SOURCES if key in recorded and recorded[key] == current[key]]
    missing = [label[key] for key, _, _ in SOURCES if key not in recorded]
    notes = []
    if same:
        notes.append(f"the {join_names(same)} {'is' if len(same) == 1 else 'are'} as when {selection} was written")
    if missing:
        notes.append(f"{selection} records no digest of the {join_names(missing)}, so a change of "
                     f"{'it' if len(missing) == 1 else 'them'} cannot be detected")
    if changed:
        notes.append(f"the {join_names(changed)} changed since {selection} was written")
    return changed, missing, notes


def read_selection(path):
    """Return the checked and unchecked tests of a selection record and its source digests"""
    checked, unchecked, digests = set(), set(), {}
    keys = {key for key, _, _ in SOURCES}
    if not os.path.isfile(path):
        return checked, unchecked, digests
    for number, text in rows(path):
        key, _, value = text.partition(" ")
        if key in keys:
            digests[key] = value.strip()
        elif key == "checked":
            checked.add(value.strip())
        elif key == "unchecked":
            unchecked.add(value.strip())
        else:
            sys.exit(f"FAIL coverage: line {number} of {path} is malformed: {text}")
    return checked, unchecked, digests


def print_names(title, names):
    text = textwrap.fill(" ".join(names), width=100, initial_indent="  ", subsequent_indent="  ")
    print(f"coverage: {title}:\n{text}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", default="build/tests")
    parser.add_argument("--test-list", default="dv/tests.list")
    parser.add_argument("--file-list", default="rtl/gbf.f")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.list")
    parser.add_argument("--cover-points", default="dv/cover_points.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--selection", default="dv/coverage/selection.txt")
    parser.add_argument("--out", default="build/coverage")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    failures = []
    known_missed = []
    known_used = set()

    # Read the lists
    for path in (args.test_list, args.file_list, args.exclusions, args.cover_points):
        if not os.path.isfile(path):
            sys.exit(f"FAIL coverage: {path} not found")
    known = {}
    if os.path.isfile(args.known):
        for _, text in rows(args.known):
            name, _, reason = text.partition(" ")
            known[name] = reason.strip()
    shipped = shipped_files(args.file_list)
    exclusions = read_exclusions(args.exclusions)
    cover_points = [text.split(None, 1)[0] for _, text in rows(args.cover_points)]
    tests = []
    uncovered = []
    for fields in simulation_rows(args.test_list):
        if "nocoverage" in fields[4].split(","):
            uncovered.append(fields[0])
        else:
            tests.append(fields[0])
    results = {}
    results_path = os.path.join(args.tests, "results.tsv")
    if os.path.isfile(results_path):
        with open(results_path) as handle:
            for text in handle:
                fields = text.rstrip("\n").split("\t")
                results[fields[0]] = fields[1]

    # Gather the coverage data of every test
    data = []
    merged_names = []
    for name in tests:
        path = os.path.join(args.tests, name, "coverage.dat")
        if os.path.isfile(path) and os.path.getsize(path) > 0 and name in results:
            data.append(path)
            merged_names.append(name)
        elif name not in results:
            failures.append(f"{name}: not in the last make test run ({results_path})")
        elif results[name] != "PASS" and name in known:
            known_missed.append(f"{name}: no coverage data, the test fails ({known[name]})")
        else:
            failures.append(f"{name}: no coverage data ({results[name]})")
    print(f"coverage: {len(data)} of {len(tests)} simulation tests have coverage data")
    print_names("merged the files of", merged_names)
    if uncovered:
        print(f"coverage: {len(uncovered)} tests are built without coverage (nocoverage in {args.test_list})")
        print_names("built without coverage", uncovered)

    # Check that every test without coverage was shown to add no point
    checked, unchecked, recorded = read_selection(args.selection)
    for name in uncovered:
        if name in unchecked:
            print(f"coverage: {name} was left out when {args.selection} was written, its points are never counted")
        elif name not in checked:
            failures.append(f"{name} is built without coverage, but {args.selection} does not list it as checked")

    # Compare the sources with those the selection was checked on. A change
    # only warns, because a fresh selection needs a full run with coverage.
    warning = None
    if uncovered and os.path.isfile(args.selection):
        changed, missing, notes = compare_sources(args.selection, recorded, source_digests(args.file_list))
        for text in notes:
            print(f"coverage: {text}")
        if changed or missing:
            groups = [f"changed: {join_names(changed) if changed else 'none'}"]
            if missing:
                groups.append(f"not recorded: {join_names(missing)}")
            without = f" --without {','.join(sorted(unchecked))}" if unchecked else ""
            warning = (f"the selection of tests built without coverage was checked on sources that differ from "
                       f"these or were not recorded ({', '.join(groups)}), so those tests may now add points that "
                       f"no test counts. This is a warning and not a failure, because a new selection needs a full "
                       f"make test with coverage. After such a run, check the selection again and record it with "
                       f"python3 dv/coverage/contribution.py --rerun{without} --record")
            print(f"coverage: WARNING {warning}")
    if not data:
        for text in failures[:10]:
            print(f"  FAIL coverage: {text}")
        print("FAIL coverage: no coverage data")
        return 1

    # Merge with verilator_coverage
    merged = os.path.join(args.out, "merged.dat")
    print(f"coverage: merging into {merged}")
    status = subprocess.run(["verilator_coverage", "--write", merged] + data,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if status.returncode != 0 or not os.path.isfile(merged):
        print(status.stdout[-2000:])
        print("FAIL coverage: verilator_coverage could not merge the data")
        return 1

    # Fold the instances of every point
    lines, branches, users = fold_points(read_points(merged), shipped, exclusions)
    if not lines:
        print(f"FAIL coverage: no points of the files in {args.file_list} in the data")
        return 1
    for rule in exclusions:
        if not rule["used"]:
            failures.append(f"exclusion on line {rule['row']} of {args.exclusions} matches no point")

    # Sum by unit
    totals = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), hit in lines.items():
        for unit in (unit_of(path), "total"):
            totals[unit][0] += hit
            totals[unit][1] += 1
    for (path, _, _, _), hit in branches.items():
        for unit in (unit_of(path), "total"):
            totals[unit][2] += hit
            totals[unit][3] += 1
    report = [f"{'unit':<12} {'lines':>18} {'branches':>18}"]
    for unit in sorted(totals, key=lambda name: (name == "total", name)):
        line_hit, line_all, branch_hit, branch_all = totals[unit]
        cells = []
        for kind, hit, every in (("line", line_hit, line_all), ("branch", branch_hit, branch_all)):
            figure = 100.0 * hit / every if every else 100.0
            cells.append(f"{hit:>6}/{every:<6} {figure:5.1f}%")
            if figure < TARGET:
                key = f"coverage:{unit}:{kind}"
                text = f"{unit} {kind} coverage {figure:.1f}% is below {TARGET:.0f}%"
                if key in known:
                    known_used.add(key)
                    known_missed.append(f"{text} ({known[key]})")
                else:
                    failures.append(text)
        report.append(f"{unit:<12} {cells[0]:>18} {cells[1]:>18}")

    # Check the cover points
    for label in cover_points:
        key = f"cover:{label}"
        if label not in users:
            text = f"cover point {label} is not in the coverage data"
        elif not users[label]:
            text = f"cover point {label} was not hit"
        else:
            continue
        if key in known:
            known_used.add(key)
            known_missed.append(f"{text} ({known[key]})")
        else:
            failures.append(text)
    hit_points = sum(1 for label in cover_points if users.get(label))
    report.append(f"cover points: {hit_points} of {len(cover_points)} hit")

    # List the misses for the reader
    with open(os.path.join(args.out, "misses.txt"), "w") as handle:
        for path, line in sorted(key for key, hit in lines.items() if not hit):
            handle.write(f"line    {path}:{line}\n")
        for path, line, column, arm in sorted(key for key, hit in branches.items() if not hit):
            handle.write(f"branch  {path}:{line} column {column} {arm}\n")
        for label in sorted(label for label, hit in users.items() if not hit):
            handle.write(f"cover   {label}\n")
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")

    print("\n".join(report))
    print(f"coverage: misses in {args.out}/misses.txt")
    for key in known:
        if key.startswith(("coverage:", "cover:")) and key not in known_used:
            print(f"listed as a known miss but met (remove from {args.known}): {key}")
    if known_missed:
        print(f"known misses (listed in {args.known}):")
        for text in known_missed:
            print(f"  {text}")
    if warning:
        print(f"coverage: WARNING (repeated) {warning}")
    if failures:
        print("failures:")
        for text in failures:
            print(f"  FAIL coverage: {text}")
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
