#!/usr/bin/env python3
"""Merges the simulator's coverage data of the test runs and reports it against the targets."""

import argparse
import collections
import fnmatch
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions.tsv")
COVER_PLAN = os.path.join(ROOT, "dv", "coverage", "cover_plan.tsv")
KNOWN_ISSUES = os.path.join(ROOT, "dv", "known_issues.txt")
TARGET_PERCENT = 90.0

# Decision arms: if, else-if and else arms, case items, implicit else and the two
# sides of a conditional operator. Blocks without a decision count as lines only.
ARM_COMMENTS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}

Point = collections.namedtuple("Point", "file line column kind comment lines bin_name count")


def parse_point(text, count):
    """One coverage point from its key (fields separated by \\x01, name and value by \\x02)."""
    fields = {}
    for item in text.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    lines = set()
    for span in fields.get("S", "").split(","):
        if not span:
            continue
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return Point(fields.get("f", ""), int(fields.get("l", 0)), int(fields.get("n", 0)),
                 fields.get("t", ""), fields.get("o", ""), frozenset(lines),
                 fields.get("h", ""), count)


def read_points(path):
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                raise ValueError(f"{path}:{number}: line not understood")
            points.append(parse_point(match.group(1), int(match.group(2))))
    return points


def read_table(path, columns):
    """Tab-separated rows, '#' comments; every row needs all its columns filled."""
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.rstrip("\n").split("\t")]
            if len(fields) != columns or not all(fields):
                raise ValueError(f"{path}:{number}: expected {columns} filled columns")
            rows.append(fields)
    return rows


def known_issues():
    names = set()
    if os.path.exists(KNOWN_ISSUES):
        with open(KNOWN_ISSUES) as handle:
            names = {line.split()[0] for line in handle if line.strip()}
    return names


class Exclusion:
    """A file pattern, optionally narrowed to source lines matching a pattern."""

    def __init__(self, where, reason, sources):
        self.file, _, self.text = where.partition(":")
        self.text = re.compile(self.text) if self.text else None
        self.reason = reason
        self.sources = sources
        self.used = 0

    def matches(self, point):
        if not fnmatch.fnmatch(point.file, self.file):
            return False
        if self.text is None:
            return True
        line = self.sources(point.file)
        return 0 < point.line <= len(line) and bool(self.text.search(line[point.line - 1]))


def source_reader():
    cache = {}

    def lines(path):
        if path not in cache:
            try:
                with open(os.path.join(ROOT, path)) as handle:
                    cache[path] = handle.read().split("\n")
            except OSError:
                cache[path] = []
        return cache[path]
    return lines


def code_coverage(points, exclusions):
    """Line and arm coverage of rtl/, summed over instances and runs."""
    line_hits = {}
    arm_hits = {}
    for point in points:
        if not point.file.startswith("rtl/") or point.kind not in ("line", "branch"):
            continue
        rule = next((rule for rule in exclusions if rule.matches(point)), None)
        if rule:
            rule.used += 1
            continue
        for line in point.lines or {point.line}:
            key = (point.file, line)
            line_hits[key] = line_hits.get(key, 0) + point.count
        if point.comment in ARM_COMMENTS:
            key = (point.file, point.line, point.column, point.comment)
            arm_hits[key] = arm_hits.get(key, 0) + point.count
    return line_hits, arm_hits


def percent(hits):
    covered = sum(1 for count in hits.values() if count)
    return covered, len(hits), 100.0 * covered / len(hits) if hits else 0.0


def cover_bins(points):
    """Covergroup bins by group.coverpoint.bin, summed over runs."""
    bins = {}
    for point in points:
        if point.kind == "covergroup":
            bins[point.bin_name] = bins.get(point.bin_name, 0) + point.count
    return bins


def write_missed(path, line_hits, arm_hits):
    with open(path, "w") as handle:
        for file, line in sorted(key for key, count in line_hits.items() if not count):
            handle.write(f"line {file}:{line}\n")
        for file, line, column, comment in sorted(key for key, count in arm_hits.items()
                                                  if not count):
            handle.write(f"arm {file}:{line}:{column} {comment}\n")


def per_file(path, line_hits, arm_hits):
    files = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (file, _), count in line_hits.items():
        files[file][0] += bool(count)
        files[file][1] += 1
    for (file, *_), count in arm_hits.items():
        files[file][2] += bool(count)
        files[file][3] += 1
    with open(path, "w") as handle:
        handle.write(f"{'file':44} {'lines':>11} {'arms':>11}\n")
        for file, (lines, line_total, arms, arm_total) in sorted(files.items()):
            handle.write(f"{file:44} {lines:5}/{line_total:<5} {arms:5}/{arm_total:<5}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for the merged data and reports")
    parser.add_argument("data", nargs="+", help="coverage data of every run that must count")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    failed = []

    # A listed case that stops at a fired assertion writes no data. It does not
    # count, and is named, while any other run without data fails the target.
    issues = known_issues()
    missing = [path for path in args.data if not os.path.exists(path)]
    for path in missing:
        case = os.path.basename(os.path.dirname(path))
        listed = os.path.basename(os.path.dirname(os.path.dirname(path))) == "runs" and case in issues
        if listed:
            print(f"coverage: no data from {path}, a listed known issue, so that run does not count")
        else:
            print(f"coverage: no data from {path}, so that run does not count")
            failed.append("data")
    present = [path for path in args.data if os.path.exists(path)]
    if not present:
        print("coverage: no coverage data at all")
        return 1

    merged = os.path.join(args.out, "merged.dat")
    tool = subprocess.run(["verilator_coverage", "--write", merged] + present,
                          capture_output=True, text=True)
    if tool.returncode != 0 or not os.path.exists(merged):
        print(f"coverage: merge failed: {tool.stderr.strip()[-2000:]}")
        return 1
    subprocess.run(["verilator_coverage", "--annotate-min", "1", "--annotate",
                    os.path.join(args.out, "annotated"), merged], capture_output=True)

    try:
        points = read_points(merged)
        sources = source_reader()
        exclusions = [Exclusion(where, reason, sources)
                      for where, reason in read_table(EXCLUSIONS, 2)]
        plan = read_table(COVER_PLAN, 2)
    except (OSError, ValueError) as error:
        print(f"coverage: {error}")
        return 1
    issues = known_issues()

    # Line and branch coverage
    line_hits, arm_hits = code_coverage(points, exclusions)
    write_missed(os.path.join(args.out, "missed.txt"), line_hits, arm_hits)
    per_file(os.path.join(args.out, "files.txt"), line_hits, arm_hits)
    for name, hits in (("lines", line_hits), ("branches", arm_hits)):
        covered, total, value = percent(hits)
        verdict = "met" if total and value >= TARGET_PERCENT else "MISSED"
        if verdict == "MISSED" and f"coverage-{name}" in issues:
            verdict = "missed, known issue"
        elif verdict == "MISSED":
            failed.append(name)
        print(f"coverage: {name} of rtl/ {covered}/{total} = {value:.1f}% "
              f"(target {TARGET_PERCENT:.0f}%): {verdict}")
    for rule in exclusions:
        print(f"coverage: excluded {rule.used} points of {rule.file}"
              f"{':' + rule.text.pattern if rule.text else ''} ({rule.reason})")
        if rule.used == 0:
            print("coverage: the exclusion above matches nothing and should be removed")
            failed.append("exclusions")

    # Cover points of the test plan
    bins = cover_bins(points)
    if not bins:
        print("coverage: no covergroup bins in the data")
        failed.append("cover points")
    hit = 0
    for name, count in sorted(bins.items()):
        tests = [test for pattern, test in plan if fnmatch.fnmatch(name, pattern)]
        if count:
            hit += 1
            print(f"cover {name}: hit {count}")
            continue
        owner = tests[0] if tests else "no test named in the cover plan"
        if f"cover/{name}" in issues:
            print(f"cover {name}: missed, known issue (should be hit by {owner})")
        else:
            print(f"cover {name}: MISSED (should be hit by {owner})")
            failed.append(f"cover/{name}")
    print(f"coverage: {hit} of {len(bins)} cover bins hit")
    print(f"coverage: reports in {args.out} (files.txt, missed.txt, annotated/)")
    if failed:
        print(f"coverage: failed ({', '.join(sorted(set(failed)))})")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
