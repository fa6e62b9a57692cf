#!/usr/bin/env python3
"""Run the cocotb tests of dv/tests.py on the simulator, in parallel."""

import argparse
import fnmatch
import os
import re
import shutil
import signal
import subprocess
import sys
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from tests import TESTS  # noqa: E402

DEFAULT_TIMEOUT = 600
KEYS = {"dir", "name", "toplevel", "filelists", "module", "parameters", "defines", "seeds",
        "two_state", "plusargs", "env", "timeout", "known_issue", "long", "gate_level"}
ERROR = re.compile(r"\berror\b|\bfailed\b", re.IGNORECASE)


def cocotb_config(*args):
    return subprocess.run(
        [sys.executable, "-m", "cocotb_tools.config", *args],
        check=True,
        capture_output=True,
        text=True,
    ).stdout.strip()


def select(names):
    # long runs are left out of the default set and run only by name
    if not names:
        return [t for t in TESTS if not t.get("long")]
    chosen = []
    for pattern in names.split(","):
        hits = [t for t in TESTS if fnmatch.fnmatchcase(t["name"], pattern)]
        if not hits:
            sys.exit(f"run.py: no test matches {pattern}")
        chosen += [t for t in hits if t not in chosen]
    return chosen


def make_args(test, seed):
    words = lambda d: " ".join(k if v is None else f"{k}={v}" for k, v in d.items())
    return [
        "SIM_FILELISTS=" + " ".join(str(ROOT / f) for f in test["filelists"]),
        "SIM_TOP=" + test["toplevel"],
        "SIM_DEFINES=" + words(test.get("defines", {})),
        "SIM_PARAMS=" + words(test.get("parameters", {})),
        f"SIM_SEED={seed}",
        "SIM_TWO_STATE=" + test.get("two_state", ""),
        "SIM_PLUSARGS=" + " ".join(test.get("plusargs", [])),
        "SIM_GATE_LEVEL=" + ("1" if test.get("gate_level") else ""),
    ]


def read_results(path):
    passed = failed = 0
    for case in ET.parse(path).getroot().iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
        elif case.find("skipped") is None:
            passed += 1
    return passed, failed


def run_one(test, seed, base_env):
    try:
        label, passed, failed, problem, folder = run_sim(test, seed, base_env)
    except Exception as error:  # a broken entry fails its own run only
        return f"{test['name']} seed {seed}", 0, 1, f"runner error: {error!r}"
    if problem:
        log = folder / "sim.log"
        first = next((line.strip() for line in log.open(errors="replace") if ERROR.search(line)), "")
        problem += f", log {log.relative_to(ROOT)}" + (f"\n     {first}" if first else "")
    return label, passed, failed, problem


def run_sim(test, seed, base_env):
    folder = ROOT / "build" / "test" / test["name"] / f"seed{seed}"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    results = folder / "results.xml"
    env = dict(base_env)
    env.update(
        COCOTB_TEST_MODULES=test["module"],
        COCOTB_TOPLEVEL=test["toplevel"],
        COCOTB_RESULTS_FILE=str(results),
        COCOTB_RANDOM_SEED=str(seed),
        PYTHONPATH=os.pathsep.join([str(test["dir"]), str(ROOT / "dv")]),
    )
    env.update({k: str(v) for k, v in test.get("env", {}).items()})
    command = ["make", "-s", "-f", str(ROOT / "tools" / "tools.mk"), "sim-run"]
    command += make_args(test, seed)
    label = f"{test['name']} seed {seed}"
    with open(folder / "sim.log", "w") as log:
        process = subprocess.Popen(
            command,
            cwd=folder,
            env=env,
            stdout=log,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            code = process.wait(timeout=test.get("timeout", DEFAULT_TIMEOUT))
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return label, 0, 1, "timed out", folder
    if not results.exists():
        return label, 0, 1, "no results file", folder
    passed, failed = read_results(results)
    if code != 0:
        return label, passed, failed + 1, f"simulator exit {code}", folder
    if passed + failed == 0:
        return label, 0, 1, "no test ran", folder
    return label, passed, failed, "failed" if failed else "", folder


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", help="test names or patterns, comma separated")
    parser.add_argument("--list", action="store_true", help="list the tests")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()

    for test in TESTS:
        unknown = set(test) - KEYS
        if unknown:
            sys.exit(f"run.py: {test.get('name')}: unknown keys {sorted(unknown)}")
    names = [t["name"] for t in TESTS]
    duplicates = {n for n in names if names.count(n) > 1}
    if duplicates:
        sys.exit(f"run.py: duplicate test names {sorted(duplicates)}")
    tests = select(args.only)
    if args.list:
        for test in tests:
            print(test["name"], test["toplevel"], test["module"])
        return 0

    base_env = {
        k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")
    }
    base_env.update(
        TOPLEVEL_LANG="verilog",
        COCOTB_ANSI_OUTPUT="0",
        PYGPI_PYTHON_BIN=sys.executable,
        GPI_USERS=cocotb_config("--libpython") + ";" + cocotb_config("--pygpi-entry-point"),
    )
    runs = [(t, s) for t in tests for s in t.get("seeds", [1])]
    total_passed = total_failed = 0
    known = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [(t, pool.submit(run_one, t, s, base_env)) for t, s in runs]
        for test, future in futures:
            label, passed, failed, problem = future.result()
            # a failing test listed as a known issue is reported and kept out of the count
            if problem and test.get("known_issue"):
                known.append(f"{label}: {test['known_issue']}")
                print(f"KNOWN {label} ({passed} of {passed + failed} tests passed, {problem})")
                continue
            total_passed += passed
            total_failed += failed
            if problem:
                print(f"FAIL {label} ({passed} of {passed + failed} tests passed, {problem})")
            else:
                print(f"ok   {label} ({passed} tests)", flush=True)
    if total_passed + total_failed == 0:
        total_failed = 1
    for line in known:
        print(f"known issue, failing: {line}")
    print(f"{total_passed} passed, {total_failed} failed")
    return 1 if total_failed else 0


if __name__ == "__main__":
    sys.exit(main())
