#!/usr/bin/env python3
"""Merge the Verilator coverage of the runs in build/coverage/runs.tsv and check it against the
targets: lines and branches per RTL unit and overall, and every cover point of the test plan."""

import argparse
import csv
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.tsv"
TEST_PLAN = ROOT / "doc" / "test_plan.rst"
TARGET = 90.0
# RTL outside the units' own code: behavioural models of the SRAM macros
NOT_RTL = ("rtl/macros/",)
# if and case arms that Verilator counts as line points
ARMS = {"if", "elsif", "else", "case"}
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
PLAN_POINT = re.compile(r"``(gt_\w+_cov\.\w+)``")


class Failures(list):
    def add(self, text):
        self.append(text)
        print(f"FAIL {text}")


def read_runs(failures):
    table = BUILD / "runs.tsv"
    if not table.exists():
        failures.add(f"no run table {table.relative_to(ROOT)}: run the tests under Verilator first")
        return []
    runs = []
    for number, line in enumerate(table.read_text().splitlines(), 1):
        fields = line.split("\t")
        if len(fields) != 3:
            failures.add(f"unparsed line {number} of {table.relative_to(ROOT)}: {line!r}")
            continue
        runs.append(fields)
    return runs


def merge(runs, failures):
    """Merge the coverage files of the runs, return the merged file or None."""
    files = []
    for name, seed, result in runs:
        data = BUILD / name / f"seed{seed}" / "coverage.dat"
        if result == "fail":
            failures.add(f"test {name} seed {seed} failed")
        elif result == "known":
            print(f"known issue: test {name} seed {seed} failed, its coverage is used if written")
        elif result == "skipped":
            print(f"not run under Verilator: {name} seed {seed}")
            continue
        if data.exists():
            files.append(str(data))
        elif result == "ok":
            failures.add(f"test {name} seed {seed} wrote no coverage file")
    if not files:
        failures.add("no coverage file to merge")
        return None
    merged = BUILD / "merged.dat"
    command = ["verilator_coverage", "--write", str(merged), "--write-info", str(BUILD / "merged.info")]
    result = subprocess.run(command + files, capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        failures.add(f"verilator_coverage could not merge: {result.stderr.strip()[:400]}")
        return None
    subprocess.run(["verilator_coverage", "--annotate", str(BUILD / "annotated"), str(merged)],
                   capture_output=True, text=True, cwd=ROOT)
    return merged


def parse_points(path, failures):
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = POINT_LINE.match(line)
        if not match:
            failures.add(f"unparsed line {number} of {path.name}: {line[:120]!r}")
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def source_path(text):
    """Repository-relative path of a recorded source file, or None outside the repository."""
    path = Path(os.path.normpath(text if os.path.isabs(text) else ROOT / text))
    try:
        return path.relative_to(ROOT).as_posix()
    except ValueError:
        return None


def line_numbers(text, default):
    numbers = []
    for part in (text or default).split(","):
        if "-" in part:
            low, high = part.split("-")
            numbers += range(int(low), int(high) + 1)
        elif part:
            numbers.append(int(part))
    return numbers


class Exclusions:
    """Rows of file pattern, line range, source pattern and reason."""

    def __init__(self, failures):
        self.rows = []
        self.sources = {}
        if not EXCLUSIONS.exists():
            return
        lines = [l for l in EXCLUSIONS.read_text().splitlines() if l and not l.startswith("#")]
        for row in csv.DictReader(lines, delimiter="\t"):
            if not (row.get("reason") or "").strip():
                failures.add(f"exclusion {row.get('file')} {row.get('lines')} has no reason")
                continue
            low, _, high = (row.get("lines") or "*").partition("-")
            span = (0, 10**9) if low in ("", "*") else (int(low), int(high or low))
            pattern = re.compile(row["pattern"]) if row.get("pattern") else None
            self.rows.append(dict(row, span=span, regex=pattern, used=0))

    def text(self, file, line):
        if file not in self.sources:
            self.sources[file] = (ROOT / file).read_text(errors="replace").splitlines()
        lines = self.sources[file]
        return lines[line - 1] if 0 < line <= len(lines) else ""

    def excluded(self, file, line):
        for row in self.rows:
            if not fnmatch.fnmatchcase(file, row["file"]):
                continue
            if not row["span"][0] <= line <= row["span"][1]:
                continue
            if row["regex"] and not row["regex"].search(self.text(file, line)):
                continue
            row["used"] += 1
            return True
        return False


def unit_of(file):
    return file.split("/")[1]


def measure(points, exclusions):
    """Lines and branches per unit: {unit: {"lines": {key: hit}, "branches": {key: hit}}}."""
    units = defaultdict(lambda: {"lines": {}, "branches": {}})
    for point in points:
        if point.get("t") not in ("line", "branch"):
            continue
        file = source_path(point.get("f", ""))
        if not file or not file.startswith("rtl/") or file.startswith(NOT_RTL):
            continue
        line = int(point.get("l", 0))
        hit = point["count"] > 0
        unit = units[unit_of(file)]
        for number in line_numbers(point.get("S"), point.get("l", "0")):
            if not exclusions.excluded(file, number):
                key = (file, number)
                unit["lines"][key] = unit["lines"].get(key, False) or hit
        if point["t"] == "branch" or point.get("o") in ARMS:
            if not exclusions.excluded(file, line):
                key = (file, line, point.get("n"), point.get("o"))
                unit["branches"][key] = unit["branches"].get(key, False) or hit
    return units


def cover_points(points):
    """Hit counts of cover properties and covergroup bins under dv/, by name."""
    counts = defaultdict(int)
    for point in points:
        file = source_path(point.get("f", ""))
        if not file or not file.startswith("dv/"):
            continue
        if point.get("t") == "user":
            # a parameterized module carries the simulator's suffix of its parameter values
            module = point.get("page", "").split("/", 1)[-1].split("__", 1)[0]
            label = point.get("o", "")
            name = f"{module}.{label}" if label != "cover" else f"{module}.cover_line{point.get('l')}"
        elif point.get("t") == "covergroup":
            name = point.get("h", "")
        else:
            continue
        counts[name] += point["count"]
    return counts


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()
    failures = Failures()
    exclusions = Exclusions(failures)
    runs = read_runs(failures)
    merged = merge(runs, failures) if runs else None
    points = parse_points(merged, failures) if merged else []
    units = measure(points, exclusions)
    counts = cover_points(points)
    report = []

    report.append(f"{'unit':<8} {'lines':>15} {'%':>6}  {'branches':>15} {'%':>6}  result")
    totals = [0, 0, 0, 0]
    for name in sorted(units):
        lines, branches = units[name]["lines"], units[name]["branches"]
        figures = [sum(lines.values()), len(lines), sum(branches.values()), len(branches)]
        totals = [a + b for a, b in zip(totals, figures)]
        report.append(summary(name, figures, failures))
    if units:
        report.append(summary("all", totals, failures))
    else:
        failures.add("no RTL coverage point recorded")

    for row in exclusions.rows:
        if not row["used"]:
            failures.add(f"exclusion {row['file']} {row['lines']} {row['pattern']} matches no point")

    plan = set(PLAN_POINT.findall(TEST_PLAN.read_text())) if TEST_PLAN.exists() else set()
    if not TEST_PLAN.exists():
        failures.add(f"no test plan {TEST_PLAN.relative_to(ROOT)}")
    report.append("")
    report.append(f"{'cover point':<60} {'hits':>8}")
    for name in sorted(set(counts) | plan):
        hits = counts.get(name)
        report.append(f"{name:<60} {'absent' if hits is None else hits:>8}")
        if hits is None:
            failures.add(f"cover point {name} of the test plan is not in the coverage data")
        elif hits == 0:
            failures.add(f"cover point {name} never hit")
    for name in sorted(set(counts) - plan):
        if name.split(".")[0].endswith("_cov"):
            failures.add(f"cover point {name} is not listed in the test plan")

    text = "\n".join(report) + "\n"
    print(text, end="")
    BUILD.mkdir(parents=True, exist_ok=True)
    (BUILD / "report.txt").write_text(text + "".join(f"FAIL {f}\n" for f in failures))
    print(f"coverage: {len(failures)} failures" if failures else "coverage: every target met")
    return 1 if failures else 0


def summary(name, figures, failures):
    line_hit, line_total, branch_hit, branch_total = figures
    lines, branches = percent(line_hit, line_total), percent(branch_hit, branch_total)
    missed = [what for what, value in (("lines", lines), ("branches", branches)) if value < TARGET]
    for what in missed:
        failures.add(f"{name}: {what} below {TARGET:.0f}%")
    return (f"{name:<8} {line_hit:>7}/{line_total:<7} {lines:6.1f}  {branch_hit:>7}/{branch_total:<7}"
            f" {branches:6.1f}  {'miss ' + ' and '.join(missed) if missed else 'met'}")


if __name__ == "__main__":
    sys.exit(main())
