#!/usr/bin/env python3
"""Run the mutants of dv/mutants/mutants.tsv, each on its own copy of the tree."""

import argparse
import csv
import fnmatch
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
BUILD = ROOT / "build" / "mutants"
sys.path.insert(0, str(ROOT / "dv"))
from slots import JOBSERVER, Slots, read_times, save_times, wait_measured  # noqa: E402

DEFAULT_SECONDS = 60.0
COPIED = ["rtl", "dv", "sw", "doc", "tools", "Makefile"]
MAX_WAIVERS = 2
RUN_LINE = re.compile(r"^(ok|FAIL)\s+(\S+) seed (\d+) \((.*)")
# cocotb logs this once the simulator has built the design and started the tests
STARTED = "cocotb.regression"


def read_tsv(path):
    lines = [line for line in path.read_text().splitlines(keepends=True) if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(path, rows):
    notes = [line for line in path.read_text().splitlines(keepends=True) if line.startswith("#")]
    columns = list(rows[0])
    with path.open("w", newline="") as out:
        out.writelines(notes)
        writer = csv.DictWriter(out, columns, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def locate(lines, row):
    """Index of the row's line, following it if it moved, or None if it is gone."""
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def unplaced(lines, row):
    """Result and detail of a row that locate cannot place."""
    copies = sum(line.strip() == row["old"] for line in lines)
    if copies:
        return "not placed", f"{row['file']}:{row['line']} has moved and the old text is on {copies} lines"
    return "line gone", f"{row['file']}:{row['line']} no longer holds the old text"


def apply_fault(target, row):
    """Write the row's fault over its line in target. Returns the line index, None where
    locate cannot place it, and the lines of the file as they were."""
    lines = target.read_text().splitlines(keepends=True) if target.exists() else []
    index = locate(lines, row)
    if index is not None:
        line = lines[index]
        indent = line[:len(line) - len(line.lstrip())]
        target.write_text("".join(lines[:index] + [indent + row["new"] + "\n"] + lines[index + 1:]))
    return index, lines


def run_logged(command, cwd, log, timeout, env=None):
    """Run command with its output in the open file log. Returns False if it ran out of time and
    was killed, and its processor seconds and peak memory."""
    process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT, env=env,
                               start_new_session=True)
    code, cpu, memory = wait_measured(process, timeout)
    return code is not None, cpu, memory


def classify(output, tree):
    """Result of one runner output: killed, survived, not built, timed out or not run."""
    passed = built_failures = timeouts = unbuilt = 0
    killer = ""
    for line in output.splitlines():
        match = RUN_LINE.match(line.strip())
        if not match:
            continue
        verdict, name, seed, detail = match.groups()
        if verdict == "ok":
            passed += 1
        elif detail.split(", ")[1:2] == ["timed out"]:
            timeouts += 1
        else:
            log = tree / "build" / "test" / name / f"seed{seed}" / "sim.log"
            if log.exists() and STARTED in log.read_text(errors="replace"):
                built_failures += 1
                killer = killer or f"{name} seed {seed}"
            else:
                unbuilt += 1
    if built_failures:
        return "killed", f"by {killer}"
    if unbuilt:
        return "not built", "the simulator did not start"
    if timeouts:
        return "timed out", "wall clock"
    if passed:
        return "survived", f"{passed} runs passed"
    return "not run", output.strip().splitlines()[-1] if output.strip() else "no output"


def estimate(row, times, test_times):
    """Expected seconds of a row: its own last time, else the sum of its test's timed runs."""
    if (row["id"], "-") in times:
        return times[(row["id"], "-")]
    return sum(seconds for (name, _), seconds in test_times.items()
               if fnmatch.fnmatchcase(name, row["test"])) or DEFAULT_SECONDS


def run_row(row, slots, timeout):
    """Result, detail, line, and the seconds, processor seconds and peak memory of the row's run."""
    folder = BUILD / row["id"]
    tree = folder / "tree"
    shutil.rmtree(folder, ignore_errors=True)
    tree.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, tree / name,
                            ignore=shutil.ignore_patterns("build", "__pycache__"))
        elif source.exists():
            shutil.copy2(source, tree / name)

    index, lines = apply_fault(tree / row["file"], row)
    if index is None:
        return (*unplaced(lines, row), None, 0.0, 0.0, 0.0)

    # the row holds one job slot and runs its seeds one after another in a pool of its own, so
    # that its wall clock starts only once it has a slot
    command = [sys.executable, "dv/run.py", "--only", row["test"], "-j", "1"]
    env = {k: v for k, v in os.environ.items() if k != JOBSERVER}
    with open(folder / "run.log", "w+") as log, slots.hold():
        start = time.monotonic()
        finished, cpu, memory = run_logged(command, tree, log, timeout, env)
        seconds = time.monotonic() - start
        if not finished:
            return "timed out", "wall clock", index + 1, seconds, cpu, memory
        log.seek(0)
        output = log.read()
    return (*classify(output, tree), index + 1, seconds, cpu, memory)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", default="", help="units whose rows run, space or comma separated")
    parser.add_argument("--ids", default="", help="row ids, comma separated")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--waivers", type=Path, default=HERE / "waivers.tsv")
    parser.add_argument("--proven", type=Path, default=HERE / "proven.tsv")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count(),
                        help="rows at once, or the rows that share the pool of GT_JOBSERVER")
    parser.add_argument("--save-times", action="store_true",
                        help="write the measured seconds of the killed rows into dv/times.tsv")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock seconds per row")
    parser.add_argument("--mark", action="store_true",
                        help="mark rows that do not build or whose line is gone in the table")
    args = parser.parse_args()

    if not args.table.exists():
        sys.exit(f"run.py: no table {args.table}")
    rows = read_tsv(args.table)
    waivers = {w["id"]: w["reason"] for w in read_tsv(args.waivers)} if args.waivers.exists() else {}
    if len(waivers) > MAX_WAIVERS or not all(reason.strip() for reason in waivers.values()):
        sys.exit(f"run.py: at most {MAX_WAIVERS} waivers, each with a reason")
    proven = read_tsv(args.proven) if args.proven.exists() else []
    proven = {p["id"] for p in proven if p["result"] == "proved"}

    units = set(args.units.replace(",", " ").split())
    ids = set(filter(None, args.ids.split(",")))
    selected = [row for row in rows
                if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    dropped = [row for row in selected if row.get("status")]
    live = [row for row in selected if not row.get("status")]
    for row in dropped:
        print(f"{row['id']:5} {row['unit']:4} {row['file']}:{row['line']} left the table "
              f"({row['status']})")
    if not live:
        print("run.py: no row selected")
        return 1

    jobs = max(1, args.jobs)
    BUILD.mkdir(parents=True, exist_ok=True)
    slots = Slots(jobs, BUILD)
    times, test_times = read_times("mutants"), read_times("test")
    order = sorted(live, key=lambda row: -estimate(row, times, test_times))
    results = []
    measured = []
    processor = 0.0
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=min(jobs, len(live))) as pool:
        submitted = {row["id"]: pool.submit(run_row, row, slots, args.timeout) for row in order}
        futures = [(row, submitted[row["id"]]) for row in live]
        for row, future in futures:
            seconds = cpu = memory = 0.0
            try:
                result, detail, line, seconds, cpu, memory = future.result()
            except Exception as error:  # a broken row fails on its own
                result, detail, line = "not run", repr(error), None
            processor += cpu
            if result == "killed":
                measured.append((row["id"], "-", seconds, cpu, memory))
            detail += f", {seconds:.0f} s"
            if line and str(line) != row["line"]:
                detail += f", line now {line}"
            proved = result == "survived" and row["id"] in proven
            waived = result == "survived" and not proved and row["id"] in waivers
            shown = result
            if proved:
                shown += ", proved equivalent"
            elif waived:
                shown += ", waived"
            print(f"{row['id']:5} {row['unit']:4} {row['file']}:{row['line']} {shown} ({detail})",
                  flush=True)
            results.append(dict(id=row["id"], unit=row["unit"], file=row["file"],
                                line=row["line"], test=row["test"], result=result,
                                waived="yes" if waived else "", proved="yes" if proved else "",
                                detail=detail))
            if args.mark and result in ("not built", "line gone"):
                row["status"] = result
            elif args.mark and line and str(line) != row["line"]:
                row["line"] = str(line)

    with open(BUILD / "results.tsv", "w", newline="") as out:
        writer = csv.DictWriter(out, list(results[0]), delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(results)
    if args.mark:
        write_table(args.table, rows)
    if args.save_times:
        save_times("mutants", measured)

    counts = {}
    for result in results:
        counts[result["result"]] = counts.get(result["result"], 0) + 1
    failing = [r for r in results if r["result"] != "killed" and not r["waived"] and not r["proved"]]
    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    print(f"{len(results)} mutants: {summary}, {len(failing)} failing, in {time.monotonic() - start:.0f} s, "
          f"{processor:.0f} processor seconds")
    print(f"{len(results) - len(failing)} passed, {len(failing)} failed")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
