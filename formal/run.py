#!/usr/bin/env python3
"""Run the SymbiYosys proofs of formal/proofs.py in parallel."""

import argparse
import fnmatch
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent
BUILD = ROOT / "build" / "formal"
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(ROOT / "dv"))
from proofs import PROOFS  # noqa: E402
from slots import Slots, read_times, save_times, wait_measured  # noqa: E402

DEFAULT_TIMEOUT = 600
# expected seconds of a proof that dv/times.tsv does not hold yet
DEFAULT_SECONDS = 60.0
KEYS = {"name", "sby", "task", "known_issue"}


def sby_options(path, task):
    """Mode, depth and engine of one task of a .sby file, read from its own sections."""
    options, engine, section = {}, "", None
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line.startswith("[") and line.endswith("]"):
            section = line[1:-1]
            continue
        # lines of another task are skipped
        head, colon, rest = line.partition(":")
        if colon and " " not in head:
            if head.strip() not in task.split():
                continue
            line = rest.strip()
        if line and section == "options":
            key, _, value = line.partition(" ")
            options[key] = value.strip()
        elif line and section == "engines" and not engine:
            engine = line
    return options, engine


def scope(path, task=""):
    options, engine = sby_options(path, task)
    mode = options.get("mode", "")
    depth = options.get("depth", "20")
    if mode == "prove":
        if engine.startswith("abc pdr"):
            return "unbounded, pdr"
        return f"unbounded, k-induction depth {depth}"
    if mode == "bmc":
        return f"bounded, depth {depth}"
    if mode == "cover":
        return f"cover, depth {depth}"
    return f"{mode}, {engine}"


def proof_scope(proof):
    return scope(HERE / proof["sby"], proof.get("task", ""))


def run_one(proof, timeout, slots):
    """Result, wall and processor seconds, peak memory and detail of one proof, timed from when
    it has a slot."""
    sby = HERE / proof["sby"]
    workdir = BUILD / proof["name"]
    command = ["sby", "-f", "-d", str(workdir), sby.name] + (
        [proof["task"]] if proof.get("task") else [])
    workdir.parent.mkdir(parents=True, exist_ok=True)
    log_path = BUILD / f"{proof['name']}.log"
    with open(log_path, "w") as log, slots.hold():
        start = time.monotonic()
        process = subprocess.Popen(command, cwd=sby.parent, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        code, cpu, memory = wait_measured(process, timeout)
        seconds = time.monotonic() - start
    if code is None:
        return "undecided, timed out", seconds, cpu, memory, ""
    status_file = workdir / "status"
    words = status_file.read_text().split() if status_file.exists() else []
    status = words[0] if words else "ERROR"
    detail = ""
    for line in log_path.read_text().splitlines():
        if "failed assertion" in line or "unreached cover" in line:
            detail = line.split("summary:", 1)[-1].strip()
            break
        if "ERROR" in line and not detail:
            detail = line.split("]", 1)[-1].strip()
    if sby_options(sby, proof.get("task", ""))[0].get("mode") == "cover":
        result = {"PASS": "reached", "FAIL": "not reached"}.get(status, "error")
    else:
        result = {"PASS": "proved", "FAIL": "counterexample", "UNKNOWN": "undecided"}.get(
            status, "error")
    return result, seconds, cpu, memory, detail


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", default="", help="proof names or patterns, comma separated")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count(),
                        help="proofs at once, or the proofs that share the pool of GT_JOBSERVER")
    parser.add_argument("--save-times", action="store_true",
                        help="write the measured seconds of the passing proofs into dv/times.tsv")
    parser.add_argument("--timeout", type=int, default=DEFAULT_TIMEOUT,
                        help="wall-clock seconds per proof")
    parser.add_argument("--list", action="store_true", help="print the proofs and exit")
    args = parser.parse_args()

    for proof in PROOFS:
        unknown = set(proof) - KEYS
        if unknown:
            sys.exit(f"run.py: {proof.get('name')}: unknown keys {sorted(unknown)}")
    selected = [p for p in PROOFS if not args.only or any(
        fnmatch.fnmatch(p["name"], pattern) for pattern in args.only.split(","))]
    if args.list:
        for proof in selected:
            print(f"{proof['name']:20} {proof['sby']:30} {proof_scope(proof)}")
        return 0

    # the longest proofs start first, by their last measured times
    times = read_times("formal")
    order = sorted(selected, key=lambda p: -times.get((p["name"], "-"), DEFAULT_SECONDS))
    slots = Slots(args.jobs, BUILD)
    passed = failed = 0
    known = []
    measured = []
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        submitted = {p["name"]: pool.submit(run_one, p, args.timeout, slots) for p in order}
        futures = [(p, submitted[p["name"]]) for p in selected]
        for proof, future in futures:
            result, seconds, cpu, memory, detail = future.result()
            if result in ("proved", "reached"):
                measured.append((proof["name"], "-", seconds, cpu, memory))
            label = f"{proof['name']:20} {proof_scope(proof):34} {seconds:6.1f} s"
            # only a counterexample counts as the known issue, an error or undecided run fails
            if result == "counterexample" and proof.get("known_issue"):
                known.append(f"{proof['name']}: {proof['known_issue']}")
                print(f"KNOWN {label} {result}", flush=True)
                continue
            if result in ("proved", "reached"):
                passed += 1
                note = " (listed as a known issue)" if proof.get("known_issue") else ""
                print(f"ok    {label} {result}{note}", flush=True)
            else:
                failed += 1
                print(f"FAIL  {label} {result} {detail}".rstrip(), flush=True)
    if args.save_times:
        save_times("formal", measured)
    print(f"{len(selected)} proofs in {time.monotonic() - start:.0f} s, "
          f"{sum(m[3] for m in measured):.0f} processor seconds in the passing ones")
    if passed + failed == 0:
        failed = 1
    for line in known:
        print(f"known issue, counterexample: {line}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
