#!/usr/bin/env python3
"""Prove the rows of dv/mutants/proven.tsv equivalent with eqy or SymbiYosys, each on a copy of rtl/."""

import argparse
import os
import shutil
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from run import BUILD, HERE, ROOT, Slots, apply_fault, read_tsv, run_logged, unplaced


def outcome(workdir):
    """Result of one eqy run, from the last strategy tried on each partition."""
    targets = workdir / "summary_targets.list"
    if not targets.exists():
        return "error"
    statuses = []
    for line in targets.read_text().split():
        status = workdir / line
        words = status.read_text().split() if status.exists() else []
        statuses.append(words[0] if words else "ERROR")
    if statuses and all(status == "PASS" for status in statuses):
        return "proved"
    if "FAIL" in statuses:
        return "not equivalent"
    if "ERROR" in statuses:
        return "error"
    return "undecided"


def sby_status(workdir):
    words = (workdir / "status").read_text().split() if (workdir / "status").exists() else []
    return words[0] if words else "ERROR"


def prove_sby(proof, folder, timeout):
    """Result of a miter of the product and the mutant. The prove task is the proof, and the
    bmc task, run only when it does not pass, tells a counterexample from an undecided one."""
    start = time.monotonic()
    for task in ("prove", "bmc"):
        left = timeout - (time.monotonic() - start)
        command = ["sby", "-f", "-d", str(folder / task), proof.name, task]
        with open(folder / f"{task}.log", "w") as log:
            if left <= 0 or not run_logged(command, proof.parent, log, left)[0]:
                return "undecided, timed out", time.monotonic() - start
        status = sby_status(folder / task)
        if status == "ERROR":
            return "error", time.monotonic() - start
        if status == "FAIL":
            return "not equivalent", time.monotonic() - start
        if task == "prove" and status == "PASS":
            return "proved", time.monotonic() - start
    return "undecided", time.monotonic() - start


def prove(entry, row, timeout):
    folder = BUILD / "proofs" / entry["id"]
    shutil.rmtree(folder, ignore_errors=True)

    # gold is the product tree, gate a copy of rtl/ that holds the fault
    (folder / "gold").mkdir(parents=True)
    for name in ("rtl", "dv"):
        (folder / "gold" / name).symlink_to(ROOT / name)
    shutil.copytree(ROOT / "rtl", folder / "gate" / "rtl")

    index, lines = apply_fault(folder / "gate" / row["file"], row)
    if index is None:
        return unplaced(lines, row)[0], 0.0

    # a SymbiYosys proof writes its own mutated copy from the table
    if entry["proof"].endswith(".sby"):
        return prove_sby(ROOT / entry["proof"], folder, timeout)

    command = ["eqy", "-f", "-j", "1", "-d", "work", str(ROOT / entry["proof"])]
    start = time.monotonic()
    with open(folder / "eqy.log", "w") as log:
        if not run_logged(command, folder, log, timeout)[0]:
            return "undecided, timed out", time.monotonic() - start
    return outcome(folder / "work"), time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ids", default="", help="row ids, comma separated")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--proven", type=Path, default=HERE / "proven.tsv")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count(),
                        help="proofs at once, or the proofs that share the pool of GT_JOBSERVER")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock seconds per proof")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_tsv(args.table)}
    entries = read_tsv(args.proven)
    ids = set(filter(None, args.ids.split(",")))
    selected = [entry for entry in entries if not ids or entry["id"] in ids]
    if not selected:
        print("prove.py: no row selected")
        return 1

    # each proof holds one job slot, and its time runs from when it has one
    slots = Slots(args.jobs, BUILD / "proofs")

    def attempt(entry):
        row = rows.get(entry["id"])
        if row is None or row.get("status"):
            return "not in the table", 0.0
        with slots.hold():
            try:
                return prove(entry, row, args.timeout)
            except Exception as error:  # a broken proof fails on its own
                return f"error, {error!r}", 0.0

    results = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [(entry, pool.submit(attempt, entry)) for entry in selected]
        for entry, future in futures:
            result, seconds = future.result()
            print(f"{entry['id']:5} {entry['proof']} {result} ({seconds:.0f} s)", flush=True)
            results.append(dict(id=entry["id"], proof=entry["proof"], result=result,
                                seconds=f"{seconds:.0f}"))

    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / "proofs.tsv", "w") as out:
        out.write("id\tproof\tresult\tseconds\n")
        for result in results:
            out.write("\t".join(result.values()) + "\n")

    # a row recorded as anything but proved fails as well
    failing = [result for result, entry in zip(results, selected)
               if result["result"] != "proved" or entry["result"] != "proved"]
    print(f"{len(results)} proofs, {len(results) - len(failing)} proved, {len(failing)} failing")
    print(f"{len(results) - len(failing)} passed, {len(failing)} failed")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
