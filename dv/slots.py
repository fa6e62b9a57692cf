"""Job slots shared by the runners, and the measured run times that order their work."""

import contextlib
import csv
import os
import signal
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
# names the pipe of job slots that every runner started below shares, as .ci/run sets it
JOBSERVER = "GT_JOBSERVER"
TIMES = ROOT / "dv" / "times.tsv"
TIME_COLUMNS = ["stage", "name", "seed", "seconds", "cpu", "memory"]


class Slots:
    """One token of a named pipe for every job that may run at once, read and written back as
    GNU make's jobserver does it, so that the compiles of a make started with makeflags() take
    their share of the same pool. The pipe named by GT_JOBSERVER is used where it is set, and a
    new one of `jobs` tokens in `folder` otherwise."""

    def __init__(self, jobs, folder):
        shared = os.environ.get(JOBSERVER)
        if shared:
            self.path = Path(shared)
        else:
            self.path = Path(folder) / "jobserver"
            self.path.parent.mkdir(parents=True, exist_ok=True)
            self.path.unlink(missing_ok=True)
            os.mkfifo(self.path)
        self.jobs = max(1, jobs)
        self.fd = os.open(self.path, os.O_RDWR)
        if not shared:
            os.write(self.fd, b"+" * self.jobs)

    @contextlib.contextmanager
    def hold(self):
        token = os.read(self.fd, 1)
        try:
            yield
        finally:
            os.write(self.fd, token)

    def makeflags(self):
        return f"-j{self.jobs} --jobserver-auth=fifo:{self.path}"


def wait_measured(process, timeout):
    """Wait for a process started in its own session, killing the session after timeout seconds.
    Returns its exit code (None if it ran out of time), and the processor seconds and peak memory
    in MB of it and the children it waited for."""
    deadline = time.monotonic() + timeout
    expired = False
    while True:
        pid, status, usage = os.wait4(process.pid, 0 if expired else os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            cpu = usage.ru_utime + usage.ru_stime
            return (None if expired else process.returncode), cpu, usage.ru_maxrss / 1024
        if time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            expired = True
            continue
        time.sleep(0.2)


def read_times(stage, path=TIMES):
    """Measured wall seconds of one stage's entries, {(name, seed): seconds}."""
    if not path.exists():
        return {}
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    return {(row["name"], row["seed"]): float(row["seconds"])
            for row in csv.DictReader(lines, delimiter="\t") if row["stage"] == stage}


def save_times(stage, measured, path=TIMES):
    """Put rows of (name, seed, seconds, cpu, memory) of one stage into the table, replacing
    those of the same entries and keeping all others."""
    notes, rows = [], []
    if path.exists():
        text = path.read_text().splitlines()
        notes = [line + "\n" for line in text if line.startswith("#")]
        rows = list(csv.DictReader([line for line in text if line and not line.startswith("#")],
                                   delimiter="\t"))
    fresh = {(str(name), str(seed)): dict(stage=stage, name=str(name), seed=str(seed),
                                          seconds=f"{seconds:.0f}", cpu=f"{cpu:.0f}",
                                          memory=f"{memory:.0f}")
             for name, seed, seconds, cpu, memory in measured}
    rows = [row for row in rows if row["stage"] != stage or (row["name"], row["seed"]) not in fresh]
    rows += fresh.values()
    rows.sort(key=lambda row: (row["stage"], row["name"], row["seed"]))
    with path.open("w", newline="") as out:
        out.writelines(notes)
        writer = csv.DictWriter(out, TIME_COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
