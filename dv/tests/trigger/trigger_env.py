import os
from collections import defaultdict
from pathlib import Path

from cocotb.triggers import FallingEdge

from gt_model.frames import unpack_cluster_lane, unpack_output_frame
from gt_model.regs import ACTIVE_OFFSET, REGS
from gt_model.trigger import HALO_PORTS, Stimulus, TriggerModel
from halo_bench import write_script
from top_env import TopEnv

NUM_LINKS = 32
STIM_DIR = "stim"
BURST_WORDS = 8


def bursts(words):
    """Split {cycle: word} into bursts of at most 8 cycles."""
    result = []
    cycles = sorted(words)
    index = 0
    while index < len(cycles):
        start = cycles[index]
        valid = 0
        data = [0] * BURST_WORDS
        count = 0
        while index < len(cycles) and cycles[index] < start + BURST_WORDS:
            offset = cycles[index] - start
            valid |= 1 << offset
            data[offset] = words[cycles[index]]
            count = offset + 1
            index += 1
        result.append((start, count, valid, data))
    return result


def write_stimulus(stimulus, folder=STIM_DIR):
    path = Path(folder)
    path.mkdir(exist_ok=True)
    for link in range(NUM_LINKS):
        lines = []
        for start, count, valid, data in bursts(stimulus.link_words[link]):
            lines.append(f"{start:08x}{count:01x}{valid:02x}" + "".join(f"{w:08x}" for w in data))
        (path / f"tl{link}.hex").write_text("\n".join(lines) + "\n")
    lines = [f"{cycle:08x}{command:01x}" for cycle, command in sorted(stimulus.strobes.items())]
    (path / "timing.hex").write_text("\n".join(lines) + "\n")


class TriggerEnv(TopEnv):
    """Drives reset and the register bus of gt_trigger_tb and reads its logs."""

    def __init__(self, dut):
        super().__init__(dut)
        self.start = None

    def reset_asserted(self, cycle):
        if self.start is None:
            self.start = cycle

    async def read(self, address, check=True):
        record = await self.access(False, address)
        record.check = check
        return record

    async def read_reg(self, name, index=0, check=True):
        return (await self.read(REGS.address(name, index), check)).read_data

    async def load(self, stimulus):
        write_stimulus(stimulus)
        await FallingEdge(self.clk)
        self.dut.stim_load.value = 1
        await FallingEdge(self.clk)
        self.dut.stim_load.value = 0

    async def load_halo(self, script):
        """Answer the tile's out words from the next one on, or send nothing without a script."""
        write_script(STIM_DIR, script)
        await FallingEdge(self.clk)
        self.dut.halo_load.value = 1
        await FallingEdge(self.clk)
        self.dut.halo_load.value = 0

    def stimulus(self, end):
        return Stimulus(self.start, end, resets=self.resets, apb=self.apb_log)

    def lanes(self):
        observed = {}
        for line in Path("tt_lanes.txt").read_text().splitlines():
            cycle, valid, *data = line.split()
            observed[int(cycle)] = (valid, *data)
        return observed

    def halos(self):
        observed = []
        for line in Path("halo_out.txt").read_text().splitlines():
            parts = line.split()
            ports = {}
            for name, text in zip(HALO_PORTS, parts[2:]):
                stamp, edge = text.split(":")
                ports[name] = (int(stamp, 16), int(edge, 16))
            observed.append((int(parts[0]), parts[1], ports))
        return observed

    def events(self):
        return Path("tb_events.txt").read_text().splitlines()


def describe(expected_lanes, observed_lanes):
    want = unpack_output_frame(expected_lanes)
    got = unpack_output_frame(observed_lanes)
    for key, value in unpack_cluster_lane(expected_lanes[2]).items():
        want[f"lane2 {key}"] = value
    for key, value in unpack_cluster_lane(observed_lanes[2]).items():
        got[f"lane2 {key}"] = value
    fields = []
    for key in want:
        if want[key] != got[key]:
            if isinstance(want[key], list):
                diff = [i for i, (a, b) in enumerate(zip(want[key], got[key])) if a != b]
                fields.append(f"{key}[{','.join(map(str, diff[:6]))}] want "
                              f"{[want[key][i] for i in diff[:6]]} got {[got[key][i] for i in diff[:6]]}")
            else:
                fields.append(f"{key} want {want[key]} got {got[key]}")
    return "; ".join(fields)


def score_lanes(model, observed, first, last):
    """Compare every lane word in cycles first to last. Returns (frames checked, failures)."""
    expected = {c: e for c, e in model.expected_words().items() if first <= c <= last}
    failures = []
    frames = {}
    for cycle, entry in expected.items():
        frame = entry[-1]
        got = observed.get(cycle)
        if got is None or got[0] != "11":
            failures.append(f"cycle {cycle}: no output word {cycle - frame.out_cycle} of capture "
                            f"{frame.capture} (crossing {frame.xing}), valid {got[0] if got else '00'}")
            continue
        if "x" in "".join(got[1:]).lower():
            failures.append(f"cycle {cycle}: unknown lane data {' '.join(got[1:])}")
            continue
        frames.setdefault(frame.capture, [frame, {}])[1][cycle - frame.out_cycle] = [int(d, 16) for d in got[1:]]
    for cycle in sorted(observed):
        if first <= cycle <= last and cycle not in expected:
            failures.append(f"cycle {cycle}: unexpected lane valid {observed[cycle][0]}")
    checked = 0
    for frame, words in frames.values():
        if len(words) != 8:
            continue
        checked += 1
        got = [[words[w][lane] for w in range(8)] for lane in range(len(frame.lanes))]
        if got != frame.lanes:
            failures.append(f"capture {frame.capture} crossing {frame.xing} bunch {frame.bunch} "
                            f"(word 0 in cycle {frame.out_cycle}): {describe(frame.lanes, got)}")
    return checked, failures


def score_halos(model, observed, first, last):
    """Halo out words in crossing order, at one fixed offset from the capture."""
    expected = [f for f in model.frames if first <= f.capture <= last]
    words = [w for w in observed if first <= w[0] <= last + 64]
    failures = []
    offsets = set()
    for frame, (cycle, valid, ports) in zip(expected, words):
        offsets.add(cycle - frame.capture)
        if valid != "1" * 8:
            failures.append(f"capture {frame.capture}: halo valid {valid}")
        for name in HALO_PORTS:
            want = (frame.bunch, frame.halo[name])
            if ports[name] != want:
                failures.append(f"capture {frame.capture} crossing {frame.xing}: halo {name} want "
                                f"stamp {want[0]} edge {want[1]:x} got stamp {ports[name][0]} edge {ports[name][1]:x}")
    if len(words) < len(expected):
        failures.append(f"{len(expected) - len(words)} halo words missing")
    if len(offsets) > 1:
        failures.append(f"halo out offset from the capture varies: {sorted(offsets)}")
    return offsets, failures


def report(log, title, failures, limit=12):
    if failures:
        log.error("%s: %d failures", title, len(failures))
        for text in failures[:limit]:
            log.error("  %s", text)
    return failures


def register_name(address):
    entry = REGS.lookup(address & ~ACTIVE_OFFSET)
    name = f"{entry[0].name}[{entry[1]}]" if entry else f"{address:#06x}"
    return name + " active" if address & ACTIVE_OFFSET else name


def read_checks(model, reads):
    """Score the checked reads against the model's values around them.

    Returns the reads scored, those the model has no value for, and the failures. A read that
    completed after the last modelled cycle fails, because the model never reached its value.
    """
    checks = {id(check.access): check for check in model.reads}
    scored = []
    unscored = []
    failures = []
    for access in reads:
        if access.write or not getattr(access, "check", True):
            continue
        check = checks.get(id(access))
        if check is None:
            failures.append(f"read {register_name(access.address)} in cycle {access.cycle}: completed after "
                            f"the last modelled cycle, so it is not scored")
            continue
        values = {v for v in check.values if v is not None}
        if not values:
            unscored.append(access)
            continue
        scored.append(check)
        if access.read_data not in values:
            failures.append(f"read {register_name(access.address)} in cycle {access.cycle}: got "
                            f"{access.read_data:#x}, model {' or '.join(hex(v) for v in sorted(values))}")
    return scored, unscored, failures


def results_folder():
    return Path(os.getcwd())
