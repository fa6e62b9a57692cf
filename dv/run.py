#!/usr/bin/env python3
"""Run the cocotb tests of dv/tests.py on the simulator, in parallel."""

import argparse
import fnmatch
import hashlib
import os
import re
import shutil
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from concurrent.futures import Future
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
# GT_BUILD names another build folder, so that several trees of runs can live side by side
BUILD_ROOT = ROOT / os.environ.get("GT_BUILD", "build")
sys.path.insert(0, str(ROOT / "dv"))
from slots import Slots, read_times, save_times, wait_measured  # noqa: E402
from tests import TESTS  # noqa: E402

DEFAULT_TIMEOUT = 600
# estimate of a run or build that dv/times.tsv does not hold yet and that has no sibling there
DEFAULT_SECONDS = 60.0
BUILD_TIMEOUT = 3600
KEYS = {"dir", "name", "toplevel", "filelists", "module", "parameters", "defines", "seeds",
        "two_state", "plusargs", "env", "timeout", "known_issue", "long", "gate_level", "public",
        "verilator_skip"}
ERROR = re.compile(r"\berror\b|\bfailed\b", re.IGNORECASE)

# Verilator builds with line, branch and user coverage and assertions on. Every variable that
# has no initial value is given one at run time, zero or random with two_state.
VERILATOR = os.environ.get("VERILATOR", "verilator")
VERILATOR_FLAGS = [
    "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
]
# the model's C++ is large and run once, so it is compiled for build time rather than speed
VERILATOR_OPT = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
# every build compiles the same Verilator runtime, which ccache then compiles only once
CCACHE = shutil.which("ccache")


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


class Simulator:
    """The simulator of tools/tools.mk, started once per run."""

    folder = "test"
    stage = "test"

    def __init__(self, jobs):
        self.slots = Slots(jobs, BUILD_ROOT / self.folder)
        self.builds = {}
        self.lock = threading.Lock()
        # seconds, processor seconds and peak memory of each build, and what to tell when one ends
        self.measured = []
        self.notify = lambda: None

    def key(self, test):
        """Name of the build that the test's runs share, None where every run builds its own."""
        return None

    def built(self, test):
        """True once the test's build is made or failed, or where it has none."""
        key = self.key(test)
        return key is None or self.builds.get(key, {}).get("done", False)

    def building(self, test):
        key = self.key(test)
        return key is not None and key in self.builds and not self.builds[key]["done"]

    def prepare(self, test):
        return None

    def command(self, test, seed, folder):
        return ["make", "-s", "-f", str(ROOT / "tools" / "tools.mk"), "sim-run"] + make_args(test, seed)

    def environment(self, test, seed, folder):
        return {}


class Verilator(Simulator):
    """Verilator with coverage. Runs that share a top, file lists, parameters and defines share
    one build, made by the first of them to start."""

    folder = "coverage"
    stage = "coverage"

    def __init__(self, jobs):
        super().__init__(jobs)
        self.library = cocotb_config("--lib-dir")
        self.harness = Path(cocotb_config("--share")) / "lib" / "verilator" / "verilator.cpp"

    def key(self, test):
        text = repr((test["toplevel"], test["filelists"], sorted(test.get("parameters", {}).items()),
                     sorted(test.get("defines", {}).items()), test.get("public", [])))
        return f"{test['toplevel']}-{hashlib.sha1(text.encode()).hexdigest()[:10]}"

    def prepare(self, test):
        """Build the test's model once, return None when it is ready or the reason it is not."""
        key = self.key(test)
        with self.lock:
            entry = self.builds.setdefault(key, {"lock": threading.Lock(), "problem": None, "done": False})
        with entry["lock"]:
            if not entry["done"]:
                entry["problem"] = self.build(test, BUILD_ROOT / self.folder / "obj" / key)
                entry["done"] = True
                self.notify()
        return entry["problem"]

    def build(self, test, folder):
        shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True)
        words = lambda d: [f"{k}" if v is None else f"{k}={v}" for k, v in d.items()]
        command = [
            VERILATOR, "-cc", "--exe", "-Mdir", str(folder), "--top-module", test["toplevel"],
            "--vpi", "--prefix", "Vtop", "-o", "Vtop", "--timescale", "1ns/1ps",
            "-LDFLAGS", f"-Wl,-rpath,{self.library} -L{self.library} -lcocotbvpi_verilator",
            *VERILATOR_FLAGS,
            *["-D" + w for w in words(test.get("defines", {}))],
            *["-G" + w for w in words(test.get("parameters", {}))],
        ]
        # a large bench exposes only the modules that its test drives and reads
        if test.get("public"):
            control = folder / "public.vlt"
            control.write_text("`verilator_config\n" + "".join(
                f'public_flat_rw -module "{module}" -var "*"\n' for module in test["public"]))
            command.append(str(control))
        else:
            command.append("--public-flat-rw")
        for filelist in test["filelists"]:
            command += ["-F", str(ROOT / filelist)]
        command.append(str(self.harness))
        return self.compile(folder, command)

    def compile(self, folder, command):
        """Verilate, then compile with a make that holds one job slot while it works and takes
        more from the pool for its own compiles, so that a build left alone takes them all."""
        compile_step = ["make", "-s", "-C", str(folder), "-f", "Vtop.mk", *VERILATOR_OPT]
        env = dict(os.environ)
        env["MAKEFLAGS"] = self.slots.makeflags()
        if CCACHE:
            compile_step.append("OBJCACHE=ccache")
            env.setdefault("CCACHE_DIR", str(BUILD_ROOT / self.folder / "ccache"))
        log_path = folder / "build.log"
        total = [0.0, 0.0, 0.0]
        with open(log_path, "w") as log:
            for step in (command, compile_step):
                log.write(" ".join(step) + "\n")
                log.flush()
                with self.slots.hold():
                    start = time.monotonic()
                    process = subprocess.Popen(step, cwd=folder, env=env, stdout=log,
                                               stderr=subprocess.STDOUT, start_new_session=True)
                    code, cpu, memory = wait_measured(process, BUILD_TIMEOUT)
                    seconds = time.monotonic() - start
                log.write(f"step took {seconds:.0f} s, {cpu:.0f} processor seconds, {memory:.0f} MB\n")
                total = [total[0] + seconds, total[1] + cpu, max(total[2], memory)]
                if code != 0:
                    return f"not built{' in time' if code is None else ''}, log {log_path.relative_to(ROOT)}"
        self.measured.append((f"build {folder.name}", "-", *total))
        return None

    def command(self, test, seed, folder):
        binary = BUILD_ROOT / self.folder / "obj" / self.key(test) / "Vtop"
        command = [str(binary), f"+verilator+seed+{seed}",
                   f"+verilator+coverage+file+{folder / 'coverage.dat'}"]
        if test.get("two_state"):
            command.append("+verilator+rand+reset+2")
        return command + test.get("plusargs", [])

    def environment(self, test, seed, folder):
        return {"COCOTB_TRUST_INERTIAL_WRITES": "1"}


class Estimates:
    """Expected wall seconds of runs and builds, from dv/times.tsv. A run not measured yet takes
    the mean of its other seeds, else the longest measured run of its top, else the default, so
    that a new entry of a large bench still starts early."""

    def __init__(self, simulator):
        self.simulator = simulator
        self.times = read_times(simulator.stage)
        tops = {t["name"]: t["toplevel"] for t in TESTS}
        self.by_name, self.by_top = {}, {}
        for (name, seed), seconds in self.times.items():
            self.by_name.setdefault(name, []).append(seconds)
            if name in tops:
                self.by_top.setdefault(tops[name], []).append(seconds)

    def run(self, test, seed):
        if (test["name"], str(seed)) in self.times:
            return self.times[(test["name"], str(seed))]
        if test["name"] in self.by_name:
            return sum(self.by_name[test["name"]]) / len(self.by_name[test["name"]])
        return max(self.by_top.get(test["toplevel"], [DEFAULT_SECONDS]))

    def build(self, test):
        key = self.simulator.key(test)
        if key is None:
            return 0.0
        if (f"build {key}", "-") in self.times:
            return self.times[(f"build {key}", "-")]
        return max([s for (n, _), s in self.times.items() if n.startswith(f"build {test['toplevel']}-")]
                   or [DEFAULT_SECONDS])


class Queue:
    """Runs in order of expected length, the build first where one is needed. A worker takes the
    longest run whose build is made or not yet started, and waits while only runs whose build is
    under way are left."""

    def __init__(self, simulator, runs, estimates):
        self.simulator = simulator
        self.pending = sorted(runs, reverse=True, key=lambda run: (
            estimates.run(*run) + estimates.build(run[0])))
        self.condition = threading.Condition()
        simulator.notify = self.finished

    def take(self):
        with self.condition:
            while self.pending:
                for index, (test, seed) in enumerate(self.pending):
                    if not self.simulator.building(test):
                        if not self.simulator.built(test):
                            key = self.simulator.key(test)
                            self.simulator.builds.setdefault(
                                key, {"lock": threading.Lock(), "problem": None, "done": False})
                        return self.pending.pop(index)
                self.condition.wait()
            return None

    def finished(self):
        with self.condition:
            self.condition.notify_all()


def run_one(simulator, test, seed, base_env):
    """Label, passes, failures, problem, first error line of the log, and the measured seconds,
    processor seconds and peak memory in MB of the run."""
    label = f"{test['name']} seed {seed}"
    usage = (0.0, 0.0, 0.0)
    try:
        problem = simulator.prepare(test)
        if problem:
            return label, 0, 1, problem, "", usage
        passed, failed, problem, folder, usage = run_sim(simulator, test, seed, base_env)
    except Exception as error:  # a broken entry fails its own run only
        return label, 0, 1, f"runner error: {error!r}", "", usage
    first = ""
    if problem:
        log = folder / "sim.log"
        first = next((line.strip() for line in log.open(errors="replace") if ERROR.search(line)), "")
        problem += f", log {log.relative_to(ROOT)}"
    return label, passed, failed, problem, first, usage


def run_sim(simulator, test, seed, base_env):
    folder = BUILD_ROOT / simulator.folder / test["name"] / f"seed{seed}"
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
    env.update(simulator.environment(test, seed, folder))
    env.update({k: str(v) for k, v in test.get("env", {}).items()})
    command = simulator.command(test, seed, folder)
    with open(folder / "sim.log", "w") as log, simulator.slots.hold():
        start = time.monotonic()
        process = subprocess.Popen(
            command,
            cwd=folder,
            env=env,
            stdout=log,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        code, cpu, memory = wait_measured(process, test.get("timeout", DEFAULT_TIMEOUT))
        usage = (time.monotonic() - start, cpu, memory)
    if code is None:
        return 0, 1, "timed out", folder, usage
    if not results.exists():
        return 0, 1, "no results file", folder, usage
    passed, failed = read_results(results)
    if code != 0:
        return passed, failed + 1, f"simulator exit {code}", folder, usage
    if passed + failed == 0:
        return 0, 1, "no test ran", folder, usage
    return passed, failed, "failed" if failed else "", folder, usage


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", help="test names or patterns, comma separated")
    parser.add_argument("--list", action="store_true", help="list the tests")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count(),
                        help="runs and compiles at once, or the workers that share the pool of GT_JOBSERVER")
    parser.add_argument("--sim", choices=["default", "verilator"], default="default",
                        help="the simulator of tools/tools.mk, or Verilator with coverage")
    parser.add_argument("--save-times", action="store_true",
                        help="write the measured seconds of the passing runs into dv/times.tsv")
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

    simulator = Verilator(args.jobs) if args.sim == "verilator" else Simulator(args.jobs)
    base_env = {
        k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")
    }
    base_env.update(
        TOPLEVEL_LANG="verilog",
        COCOTB_ANSI_OUTPUT="0",
        PYGPI_PYTHON_BIN=sys.executable,
        GPI_USERS=cocotb_config("--libpython") + ";" + cocotb_config("--pygpi-entry-point"),
    )

    # a test that Verilator cannot run is listed with its reason, never dropped in silence
    skipped = []
    if args.sim == "verilator":
        skipped = [t for t in tests if t.get("verilator_skip")]
        tests = [t for t in tests if not t.get("verilator_skip")]
    runs = [(t, s) for t in tests for s in t.get("seeds", [1])]
    queue = Queue(simulator, runs, Estimates(simulator))
    futures = {(t["name"], s): Future() for t, s in runs}

    def worker():
        while (run := queue.take()) is not None:
            test, seed = run
            futures[(test["name"], seed)].set_result(run_one(simulator, test, seed, base_env))
            queue.finished()

    start = time.monotonic()
    workers = [threading.Thread(target=worker, daemon=True) for _ in range(min(max(1, args.jobs), len(runs)))]
    for thread in workers:
        thread.start()

    total_passed = total_failed = 0
    known = []
    outcomes = []
    measured = []
    table = []
    for test, seed in runs:
        label, passed, failed, problem, first, usage = futures[(test["name"], seed)].result()
        seconds, cpu, memory = usage
        table.append((test["name"], seed, *usage, "fail" if problem else "ok"))
        # a failing test listed as a known issue is reported and kept out of the count
        if problem and test.get("known_issue"):
            known.append(f"{label}: {test['known_issue']}")
            print(f"KNOWN {label} ({passed} of {passed + failed} tests passed, {problem}, {seconds:.0f} s)")
            outcomes.append((test["name"], seed, "known"))
            continue
        total_passed += passed
        total_failed += failed
        if problem:
            print(f"FAIL {label} ({passed} of {passed + failed} tests passed, {problem}, {seconds:.0f} s)")
            if first:
                print(f"     {first}")
        else:
            print(f"ok   {label} ({passed} tests, {seconds:.0f} s)", flush=True)
            measured.append((test["name"], seed, seconds, cpu, memory))
        outcomes.append((test["name"], seed, "fail" if problem else "ok"))
    for thread in workers:
        thread.join()
    measured += simulator.measured
    for test in skipped:
        print(f"SKIP {test['name']} (not run under Verilator: {test['verilator_skip']})")
        outcomes += [(test["name"], seed, "skipped") for seed in test.get("seeds", [1])]

    folder = BUILD_ROOT / simulator.folder
    folder.mkdir(parents=True, exist_ok=True)
    if args.sim == "verilator":
        # the coverage report reads the outcome of every run from here
        (folder / "runs.tsv").write_text(
            "".join(f"{name}\t{seed}\t{result}\n" for name, seed, result in outcomes))
    # wall and processor seconds and peak memory of every run and build, the longest first
    table += [(*build, "ok") for build in simulator.measured]
    table.sort(key=lambda row: -row[2])
    (folder / "times.tsv").write_text(
        "name\tseed\tseconds\tcpu\tmemory\tresult\n"
        + "".join(f"{n}\t{s}\t{w:.1f}\t{c:.1f}\t{m:.0f}\t{r}\n" for n, s, w, c, m, r in table))
    if args.save_times:
        save_times(simulator.stage, measured)

    count = len(simulator.measured)
    builds = f" and {count} build{'s' if count != 1 else ''}" if count else ""
    print(f"{len(runs)} runs{builds} in {time.monotonic() - start:.0f} s, "
          f"{sum(row[3] for row in table):.0f} processor seconds, the longest "
          + ", ".join(f"{n} {'' if s == '-' else f'seed {s} '}{w:.0f} s" for n, s, w, *_ in table[:3]))
    if total_passed + total_failed == 0:
        total_failed = 1
    for line in known:
        print(f"known issue, failing: {line}")
    print(f"{total_passed} passed, {total_failed} failed")
    return 1 if total_failed else 0


if __name__ == "__main__":
    sys.exit(main())
