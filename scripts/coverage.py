#!/usr/bin/env python3
"""Merge the coverage data of the tests and report lines, branches and cover points"""

import argparse
import collections
import math
import os
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


def log(text):
    print(text, flush=True)


def read_points(path):
    """Parse a Verilator coverage file into (fields, count) pairs."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path) as data:
        for number, line in enumerate(data, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = pattern.match(line.rstrip("\n"))
            if not match:
                raise SystemExit(f"FAIL coverage: line {number} of {path} does not parse")
            fields = {}
            for item in match.group(1).split("\001")[1:]:
                key, _, value = item.partition("\002")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def source_lines(fields):
    """Source lines of a line point, from its S ranges."""
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    """Exclusions: file | text of the source line | reason."""
    rules = []
    with open(path) as listing:
        for number, line in enumerate(listing, 1):
            if not line.strip() or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split("|")]
            if len(parts) != 3 or not all(parts):
                raise SystemExit(f"FAIL coverage: line {number} of {path} needs file | text | reason")
            rules.append({"file": parts[0], "text": parts[1], "reason": parts[2], "used": 0})
    return rules


def read_known_misses(path):
    """Cover points that no test hits yet: name, then the reason."""
    known = {}
    with open(path) as listing:
        for number, line in enumerate(listing, 1):
            if not line.strip() or line.startswith("#"):
                continue
            name, _, reason = line.strip().partition(" ")
            if not reason.strip():
                raise SystemExit(f"FAIL coverage: line {number} of {path} needs a point name and a reason")
            known[name] = reason.strip()
    return known


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def shown(hit, total):
    """Percentage rounded down, so that a figure short of all reads below 100."""
    return f"{math.floor(10 * percent(hit, total)) / 10:.1f} %"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", action="append", required=True)
    parser.add_argument("--known-misses", required=True)
    parser.add_argument("tests", nargs="+")
    arguments = parser.parse_args()
    failed = []

    # Gather one data file per test
    files = []
    for test in arguments.tests:
        path = os.path.join(arguments.build, "tests", test, "coverage.dat")
        if not os.path.isfile(path) or os.path.getsize(path) == 0:
            failed.append(f"{test} wrote no coverage data")
        else:
            files.append(path)
    log(f"coverage: merging the data of {len(files)} of {len(arguments.tests)} tests")

    # Merge with verilator_coverage, and write an lcov file for other viewers
    os.makedirs(arguments.out, exist_ok=True)
    merged = os.path.join(arguments.out, "merged.dat")
    if not files:
        raise SystemExit("FAIL coverage: no coverage data")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True)
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(arguments.out, "merged.info"), merged],
                   check=True)

    # Join the instances of every point
    counts = collections.defaultdict(int)
    kinds = {}
    for fields, count in read_points(merged):
        key = (fields.get("f", ""), fields["l"], fields.get("n", ""), fields["t"], fields.get("o", ""))
        counts[key] += count
        kinds[key] = fields

    # Apply the exclusions by the text of the source line
    rules = read_exclusions(arguments.exclusions)
    sources = {}

    def excluded(path, line):
        if path not in sources:
            with open(path) as source:
                sources[path] = source.read().split("\n")
        text = sources[path][line - 1] if line <= len(sources[path]) else ""
        for rule in rules:
            if rule["file"] == path and rule["text"] in text:
                rule["used"] += 1
                return True
        return False

    # Count lines and branches of rtl/ per file
    line_hits = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    covers = collections.defaultdict(int)
    for key, count in counts.items():
        path, line, _, kind, what = key
        if kind == "user":
            if path.startswith("rtl/") or path in arguments.cover_points:
                covers[(path, what)] += count
            continue
        if not path.startswith("rtl/") or excluded(path, int(line)):
            continue
        if kind == "line":
            for number in source_lines(kinds[key]):
                line_hits[path][number] = line_hits[path].get(number, False) or count > 0
        if kind == "branch" or (kind == "line" and what == "case"):
            branches[path][0] += count > 0
            branches[path][1] += 1

    for rule in rules:
        if rule["used"] == 0:
            failed.append(f"exclusion '{rule['text']}' in {rule['file']} matches no point")

    # Report per file and per rtl/ folder
    def row(name, lines_hit, lines_total, branch_hit, branch_total):
        return (f"  {name:<44} {lines_hit:>5}/{lines_total:<5} {shown(lines_hit, lines_total):>8}"
                f"   {branch_hit:>5}/{branch_total:<5} {shown(branch_hit, branch_total):>8}")

    folders = collections.defaultdict(lambda: [0, 0, 0, 0])
    report = [f"  {'Unit':<44} {'Lines':<11} {'':>8}   {'Branches':<11}"]
    for path in sorted(set(line_hits) | set(branches)):
        hits = line_hits[path]
        figures = [sum(hits.values()), len(hits), branches[path][0], branches[path][1]]
        folder = os.path.dirname(path)
        folders[folder] = [a + b for a, b in zip(folders[folder], figures)]
        report.append(row(path, *figures))
    total = [sum(values) for values in zip(*folders.values())]
    log("Coverage per module")
    log("\n".join(report))
    log("Coverage per folder")
    for folder in sorted(folders):
        log(row(folder + "/", *folders[folder]))
    log(row("whole design", *total))

    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    if line_figure < LINE_TARGET:
        failed.append(f"line coverage {shown(total[0], total[1])} is below {LINE_TARGET:.0f} %")
    if branch_figure < BRANCH_TARGET:
        failed.append(f"branch coverage {shown(total[2], total[3])} is below {BRANCH_TARGET:.0f} %")

    # Every cover point of the plan and of the RTL must be hit, and every
    # file of bound cover points must be compiled into some counted test
    plan_points = sum(1 for path, _ in covers if path in arguments.cover_points)
    if plan_points == 0:
        failed.append("no cover point of the test plan in the data")
    for path in arguments.cover_points:
        with open(path) as source:
            declares = "`KRK_COVER(" in source.read()
        if declares and not any(point_path == path for point_path, _ in covers):
            failed.append(f"the cover points of {path} are in no counted test")
    missed = sorted((path, name) for (path, name), count in covers.items() if count == 0)
    log(f"Cover points: {len(covers) - len(missed)} of {len(covers)} hit")

    # A listed miss is reported and does not fail; a listed point that is hit
    # or gone fails, so that the list stays true
    known = read_known_misses(arguments.known_misses)
    names = {name for _, name in covers}
    for path, name in missed:
        if name in known:
            log(f"KNOWN coverage: cover point {name} ({path}) not hit: {known[name]}")
        else:
            failed.append(f"cover point {name} ({path}) not hit")
    missed_names = {name for _, name in missed}
    for name in sorted(known):
        if name not in names:
            failed.append(f"known miss {name} names no cover point")
        elif name not in missed_names:
            failed.append(f"known miss {name} is hit now, take it off the list")

    for line in failed:
        log(f"FAIL coverage: {line}")
    if failed:
        return 1
    log("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
