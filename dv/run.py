#!/usr/bin/env python3
"""Run the cocotb tests of dv/tests.py on the simulator, in parallel."""

import argparse
import contextlib
import fnmatch
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
# GT_BUILD names another build folder, so that several trees of runs can live side by side
BUILD_ROOT = ROOT / os.environ.get("GT_BUILD", "build")
sys.path.insert(0, str(ROOT / "dv"))
from tests import TESTS  # noqa: E402

DEFAULT_TIMEOUT = 600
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

    def __init__(self, jobs):
        self.jobs = jobs

    def order(self, runs):
        return runs

    def job(self):
        return contextlib.nullcontext()

    def prepare(self, test):
        return None

    def command(self, test, seed, folder):
        return ["make", "-s", "-f", str(ROOT / "tools" / "tools.mk"), "sim-run"] + make_args(test, seed)

    def environment(self, test, seed, folder):
        return {}


class Verilator(Simulator):
    """Verilator with coverage. Runs that share a top, file lists, parameters and defines share
    one build, made before the first of them starts."""

    folder = "coverage"

    def __init__(self, jobs):
        super().__init__(jobs)
        self.builds = {}
        self.lock = threading.Lock()
        self.jobserver_path = BUILD_ROOT / self.folder / "jobserver"
        self.jobserver_path.parent.mkdir(parents=True, exist_ok=True)
        self.jobserver_path.unlink(missing_ok=True)
        os.mkfifo(self.jobserver_path)
        self.jobserver = os.open(self.jobserver_path, os.O_RDWR)
        os.write(self.jobserver, b"+" * max(1, jobs))
        self.library = cocotb_config("--lib-dir")
        self.harness = Path(cocotb_config("--share")) / "lib" / "verilator" / "verilator.cpp"

    def key(self, test):
        text = repr((test["toplevel"], test["filelists"], sorted(test.get("parameters", {}).items()),
                     sorted(test.get("defines", {}).items()), test.get("public", [])))
        return f"{test['toplevel']}-{hashlib.sha1(text.encode()).hexdigest()[:10]}"

    def order(self, runs):
        """Start the first run of every build before any second one, the builds of most runs first,
        so that the large benches build side by side and early."""
        groups = {}
        for run in runs:
            groups.setdefault(self.key(run[0]), []).append(run)
        rank = sorted(groups.values(), key=len, reverse=True)
        return [group[k] for k in range(len(rank[0])) for group in rank if k < len(group)] if rank else []

    def prepare(self, test):
        """Build the test's model once, return None when it is ready or the reason it is not."""
        key = self.key(test)
        with self.lock:
            entry = self.builds.setdefault(key, {"lock": threading.Lock(), "problem": None, "done": False})
        with entry["lock"]:
            if not entry["done"]:
                entry["problem"] = self.build(test, BUILD_ROOT / self.folder / "obj" / key)
                entry["done"] = True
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

    @contextlib.contextmanager
    def job(self):
        """Hold one job of the jobserver. Every run and every build's make holds one while it works,
        and a make takes more for its own compiles, so no more than the given jobs run at once and a
        build left alone takes them all."""
        os.read(self.jobserver, 1)
        try:
            yield
        finally:
            os.write(self.jobserver, b"+")

    def job_slots(self):
        return f"-j{self.jobs} --jobserver-auth=fifo:{self.jobserver_path}"

    def compile(self, folder, command):
        compile_step = ["make", "-s", "-C", str(folder), "-f", "Vtop.mk", *VERILATOR_OPT]
        env = dict(os.environ)
        env["MAKEFLAGS"] = self.job_slots()
        if CCACHE:
            compile_step.append("OBJCACHE=ccache")
            env.setdefault("CCACHE_DIR", str(BUILD_ROOT / self.folder / "ccache"))
        log_path = folder / "build.log"
        with open(log_path, "w") as log:
            for step in (command, compile_step):
                log.write(" ".join(step) + "\n")
                log.flush()
                start = time.monotonic()
                with self.job():
                    code = subprocess.run(step, cwd=folder, env=env, stdout=log,
                                          stderr=subprocess.STDOUT).returncode
                log.write(f"step took {time.monotonic() - start:.0f} s\n")
                if code != 0:
                    return f"not built, log {log_path.relative_to(ROOT)}"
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


def run_one(simulator, test, seed, base_env):
    label = f"{test['name']} seed {seed}"
    try:
        problem = simulator.prepare(test)
        if problem:
            return label, 0, 1, problem
        label, passed, failed, problem, folder = run_sim(simulator, test, seed, base_env)
    except Exception as error:  # a broken entry fails its own run only
        return label, 0, 1, f"runner error: {error!r}"
    if problem:
        log = folder / "sim.log"
        first = next((line.strip() for line in log.open(errors="replace") if ERROR.search(line)), "")
        problem += f", log {log.relative_to(ROOT)}" + (f"\n     {first}" if first else "")
    return label, passed, failed, problem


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
    label = f"{test['name']} seed {seed}"
    with open(folder / "sim.log", "w") as log, simulator.job():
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
    parser.add_argument("--sim", choices=["default", "verilator"], default="default",
                        help="the simulator of tools/tools.mk, or Verilator with coverage")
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
    total_passed = total_failed = 0
    known = []
    outcomes = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        submitted = {}
        for test, seed in simulator.order(runs):
            submitted[(test["name"], seed)] = pool.submit(run_one, simulator, test, seed, base_env)
        futures = [(t, s, submitted[(t["name"], s)]) for t, s in runs]
        for test, seed, future in futures:
            label, passed, failed, problem = future.result()
            # a failing test listed as a known issue is reported and kept out of the count
            if problem and test.get("known_issue"):
                known.append(f"{label}: {test['known_issue']}")
                print(f"KNOWN {label} ({passed} of {passed + failed} tests passed, {problem})")
                outcomes.append((test["name"], seed, "known"))
                continue
            total_passed += passed
            total_failed += failed
            if problem:
                print(f"FAIL {label} ({passed} of {passed + failed} tests passed, {problem})")
            else:
                print(f"ok   {label} ({passed} tests)", flush=True)
            outcomes.append((test["name"], seed, "fail" if problem else "ok"))
    for test in skipped:
        print(f"SKIP {test['name']} (not run under Verilator: {test['verilator_skip']})")
        outcomes += [(test["name"], seed, "skipped") for seed in test.get("seeds", [1])]
    if args.sim == "verilator":
        # the coverage report reads the outcome of every run from here
        table = BUILD_ROOT / simulator.folder / "runs.tsv"
        table.write_text("".join(f"{name}\t{seed}\t{result}\n" for name, seed, result in outcomes))
    if total_passed + total_failed == 0:
        total_failed = 1
    for line in known:
        print(f"known issue, failing: {line}")
    print(f"{total_passed} passed, {total_failed} failed")
    return 1 if total_failed else 0


if __name__ == "__main__":
    sys.exit(main())
