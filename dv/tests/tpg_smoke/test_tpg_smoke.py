import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge
from scipy.signal import lfilter

from tpg_smoke_model import (
    NUM_LINKS,
    NUM_SEGMENTS,
    NUM_STRIPS,
    STRIPS_PER_LINK,
    Config,
    Crossing,
    TpgModel,
    unpack_et,
    unpack_prim,
)

# The output frame of a capture takes the primitives and sums that are valid
# 26 cycles after the capture, and the aligned crossing arrives 2 cycles after
# it (trigger path timing in the microarchitecture). The sums follow the
# energies by 5 cycles. Within these limits the latency may be any value, but
# it must be the same on every crossing.
PRIM_LATENCY_MAX = 24
ET_LATENCY_MAX = 19
PULSE = [0.3, 1.0, 0.7, 0.4, 0.2]


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = TpgModel()
        self.csr = Config()
        self.cycle = 0
        self.expected = {}
        self.et_pending = []
        self.et_latency = None
        self.prim_latency = None
        self.checked_et = 0
        self.checked_prim = 0
        self.nonzero_cet = 0
        self.fine_grain = 0
        self.tower_errors = 0
        self.xing = 0
        self.bunch = 0
        self.pulses = [[[] for _ in range(STRIPS_PER_LINK)] for _ in range(NUM_LINKS)]

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.bxa_tpg_valid.value = 0
        dut.bxa_tpg_aligned.value = 0
        dut.csr_tpg_cfg.value = self.csr.packed()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await self.idle(2)

    def set_csr(self, cfg):
        self.csr = cfg
        self.dut.csr_tpg_cfg.value = cfg.packed()

    async def tick(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.sample()

    def latency(self, name, known, source, limit):
        value = self.cycle - source
        assert value <= limit, f"{name} latency {value} cycles, the frame needs at most {limit}"
        assert known is None or value == known, f"{name} latency {value} cycles, before {known}"
        return value

    def flush(self):
        self.expected.clear()
        self.et_pending.clear()

    def sample(self):
        dut = self.dut
        if int(dut.tpg_et_valid.value):
            assert self.et_pending, f"cycle {self.cycle}: tpg_et_valid without a crossing"
            source = self.et_pending.pop(0)
            self.et_latency = self.latency("Et", self.et_latency, source, ET_LATENCY_MAX)
            tag, et, error, _, _ = self.expected[source]
            got_tag, got_error, got_et = unpack_et(int(dut.tpg_et.value))
            assert got_tag == tag, f"et tag {got_tag} != {tag}"
            assert got_et == et, f"crossing {tag}: et {diff(got_et, et)}"
            assert got_error == error, f"crossing {tag}: tower error {diff(got_error, error)}"
            self.checked_et += 1
        if int(dut.tpg_prim_valid.value):
            assert self.expected, f"cycle {self.cycle}: tpg_prim_valid without a crossing"
            source = next(iter(self.expected))
            assert source not in self.et_pending, f"cycle {self.cycle}: primitives before the energies"
            self.prim_latency = self.latency("primitive", self.prim_latency, source, PRIM_LATENCY_MAX)
            tag, _, error, fine_grain, cet = self.expected.pop(source)
            got_tag, got_error, got_fine_grain, got_cet = unpack_prim(int(dut.tpg_prim.value))
            assert got_tag == tag, f"prim tag {got_tag} != {tag}"
            assert got_cet == cet, f"crossing {tag}: cet {diff(got_cet, cet)}"
            assert got_fine_grain == fine_grain, f"crossing {tag}: fine grain {diff(got_fine_grain, fine_grain)}"
            assert got_error == error, f"crossing {tag}: prim tower error"
            self.checked_prim += 1
            self.nonzero_cet += sum(1 for value in cet if value)
            self.fine_grain += sum(fine_grain)
            self.tower_errors += sum(error)
        stale = [c for c in self.expected if c < self.cycle - PRIM_LATENCY_MAX]
        assert not stale, f"no output for crossings sent in cycles {stale}"

    async def idle(self, cycles):
        for _ in range(cycles):
            self.dut.bxa_tpg_valid.value = 0
            await self.tick()

    def make_crossing(self, bc0_tag, amplitude, flag_rate):
        strips = []
        for link in range(NUM_LINKS):
            row = []
            for k in range(STRIPS_PER_LINK):
                active = self.pulses[link][k]
                if self.rng.random() < 0.15:
                    active.append([self.rng.randint(0, amplitude), 0])
                value = self.rng.randint(0, 20)
                for pulse in active:
                    value += int(pulse[0] * PULSE[pulse[1]])
                    pulse[1] += 1
                self.pulses[link][k] = [p for p in active if p[1] < len(PULSE)]
                row.append(min(value, (1 << 14) - 1))
            strips.append(row)
        flags = [self.rng.random() < flag_rate for _ in range(NUM_LINKS)]
        crossing = Crossing(strips, flags, bc0_tag, self.bunch, self.xing)
        self.xing = (self.xing + 1) & 0xFFFF
        self.bunch = 0 if bc0_tag else (self.bunch + 1) & 0xFFF
        return crossing

    async def send(self, crossing, gap=8):
        dut = self.dut
        dut.bxa_tpg_aligned.value = crossing.packed()
        dut.bxa_tpg_valid.value = 1
        et, error, fine_grain, cet = self.model.step(crossing, self.csr)
        await FallingEdge(dut.clk)
        self.expected[self.cycle] = (crossing.tag(), et, error, fine_grain, cet)
        self.et_pending.append(self.cycle)
        self.cycle += 1
        self.sample()
        await self.idle(gap - 1)

    async def drain(self):
        await self.idle(PRIM_LATENCY_MAX + 2)
        assert not self.expected, "outputs missing at the end"
        self.dut._log.info("Et latency %s cycles, primitive latency %s cycles", self.et_latency, self.prim_latency)


def diff(got, want):
    wrong = [(i, g, w) for i, (g, w) in enumerate(zip(got, want)) if g != w]
    return f"{len(wrong)} differ, first (index, got, expected) {wrong[:4]}"


def random_config(rng, gain="mixed"):
    cfg = Config()
    cfg.strip_map = rng.sample(range(NUM_STRIPS), NUM_STRIPS)
    for s in rng.sample(range(NUM_STRIPS), 12):
        cfg.strip_map[s] = rng.randint(NUM_STRIPS, 255)
    if gain == "high":
        cfg.taps = [rng.randint(200, 511)] + [rng.randint(-512, 511) for _ in range(5)]
        cfg.shift = rng.randint(0, 3)
    else:
        cfg.taps = [rng.randint(-40, 40), rng.randint(20, 200), rng.randint(60, 255),
                    rng.randint(20, 200), rng.randint(-80, 20), rng.randint(-512, 511)]
        cfg.shift = rng.randint(0, 8)
    cfg.five_tap = rng.random() < 0.5
    cfg.fg_ratio = rng.randint(100, 255)
    cfg.fg_min_et = rng.choice([0, rng.randint(0, 3000)])
    starts = sorted(rng.sample(range(1, 65536), NUM_SEGMENTS - 1))
    cfg.start = [0] + starts if rng.random() < 0.5 else rng.sample(range(65536), NUM_SEGMENTS)
    cfg.base = [rng.randint(0, 255) for _ in range(NUM_SEGMENTS)]
    cfg.slope = [rng.randint(0, 4095) for _ in range(NUM_SEGMENTS)]
    return cfg


@cocotb.test(timeout_time=20, timeout_unit="us")
async def reset_settings(dut):
    """Reset map, taps and table: Et from the raw peaks and cet = Et >> 8."""
    bench = Bench(dut, 1)
    await bench.start()
    for n in range(60):
        await bench.send(bench.make_crossing(n % 20 == 0, 16383, 0.0))
    await bench.drain()
    assert bench.checked_prim == 60
    assert bench.nonzero_cet > 100 and bench.fine_grain > 10


@cocotb.test(timeout_time=20, timeout_unit="us")
async def filter_against_lfilter(dut):
    """Programmed taps, shift and map from the first crossing, compared with scipy."""
    bench = Bench(dut, 2)
    await bench.start()
    cfg = random_config(bench.rng)
    cfg.five_tap = False
    bench.set_csr(cfg)
    await bench.idle(5)
    for n in range(80):
        await bench.send(bench.make_crossing(n == 0, 4000, 0.02), gap=bench.rng.choice([8, 8, 9, 12]))
    await bench.drain()
    assert bench.checked_et == 80 and bench.checked_prim == 80

    # the model's filter against scipy, slot by slot
    taps = np.array(cfg.taps, dtype=float)
    nonzero = 0
    for s in range(NUM_STRIPS):
        x = np.array(bench.model.input_log[s], dtype=float)
        y = lfilter(taps, [1.0], x)
        expected = [min(max(int(v) >> cfg.shift, 0), 65535) for v in y]
        assert expected == bench.model.filtered_log[s], f"slot {s}"
        nonzero += sum(1 for v in expected if v)
    assert nonzero > 1000, "filter outputs mostly zero, stimulus too weak"


@cocotb.test(timeout_time=20, timeout_unit="us")
async def swaps_at_bc0(dut):
    """Settings change mid-orbit and take effect exactly at the tagged crossing."""
    bench = Bench(dut, 3)
    await bench.start()
    orbit = 10
    changed = 0
    change_at = None
    for n in range(120):
        bunch_in_orbit = n % orbit
        tagged = bunch_in_orbit == 0
        if tagged:
            change_at = orbit - bench.rng.randint(1, 4)
        # a new applied copy some crossings before the tag, as after a BC0 with a bunch offset
        if bunch_in_orbit == change_at:
            bench.set_csr(random_config(bench.rng, gain=bench.rng.choice(["mixed", "high"])))
            changed += 1
        await bench.send(bench.make_crossing(tagged, 16383, 0.03), gap=bench.rng.choice([8, 8, 10]))
    await bench.drain()
    assert changed >= 10 and bench.checked_prim == 120
    assert bench.nonzero_cet > 500 and bench.fine_grain > 20 and bench.tower_errors > 50


@cocotb.test(timeout_time=20, timeout_unit="us")
async def tower_error_hold(dut):
    """A single link flag marks the towers of its mapped slots for 8 crossings."""
    bench = Bench(dut, 4)
    await bench.start()
    for n in range(40):
        crossing = bench.make_crossing(False, 2000, 0.0)
        crossing.link_flag[7] = n in (5, 20, 22)
        await bench.send(crossing)
    await bench.drain()
    assert bench.checked_et == 40
    # towers of link 7 under the identity map, 8 + 10 crossings
    assert bench.tower_errors == 18


@cocotb.test(timeout_time=20, timeout_unit="us")
async def reset_in_traffic(dut):
    """Reset during traffic drops the crossings in flight and clears every history."""
    bench = Bench(dut, 5)
    await bench.start()
    bench.set_csr(random_config(bench.rng))
    for n in range(30):
        await bench.send(bench.make_crossing(n == 0, 8000, 0.05))
    for cut in (3, 11):
        await bench.send(bench.make_crossing(False, 8000, 0.05))
        await bench.idle(cut)
        dut.rst_n.value = 0
        bench.flush()
        bench.model.reset()
        bench.set_csr(Config())
        await bench.idle(3)
        dut.rst_n.value = 1
        await bench.idle(1)
        for n in range(25):
            await bench.send(bench.make_crossing(False, 8000, 0.05))
    await bench.drain()


def tower_strips(crossing, tower, peaks):
    for k, value in enumerate(peaks):
        crossing.strips[tower][k] = value


def boundary_peaks(rng, cfg, case):
    """Five strip values whose tower sits on one boundary of the primitive arithmetic."""
    if case == "ratio":
        # 256 * best equal to ratio * Et, or one count either side
        unit = rng.randint(1, 20)
        best = cfg.fg_ratio * unit
        et = 256 * unit + rng.choice([-1, 0, 1])
        rest = et - best
        return [best // 2, best - best // 2, 0, rest // 2, rest - rest // 2]
    if case == "minimum":
        et = cfg.fg_min_et + rng.choice([0, 1])
        return [et // 4, 0, et // 4, 0, et - 2 * (et // 4)]
    if case == "start":
        j = rng.randrange(1, NUM_SEGMENTS)
        et = cfg.start[j] + rng.choice([-1, 0, 1])
        return [et // 5] * 4 + [et - 4 * (et // 5)]
    # the saturation limit of the tower sum
    et = 65535 + rng.choice([-1, 0, 1])
    return [et // 5] * 4 + [et - 4 * (et // 5)]


@cocotb.test(timeout_time=20, timeout_unit="us")
async def arithmetic_boundaries(dut):
    """Exact ties of the fine-grain ratio, the minimum, segment starts and Et saturation."""
    bench = Bench(dut, 6)
    await bench.start()
    cfg = Config()
    cfg.fg_ratio = bench.rng.randint(128, 255)
    cfg.fg_min_et = 1000
    cfg.start = sorted(bench.rng.sample(range(1, 65000), NUM_SEGMENTS))
    cfg.base = [bench.rng.randint(0, 255) for _ in range(NUM_SEGMENTS)]
    cfg.slope = [bench.rng.randint(0, 4095) for _ in range(NUM_SEGMENTS)]
    bench.set_csr(cfg)
    await bench.idle(3)
    cases = ["ratio", "minimum", "start", "saturation"]
    for n in range(60):
        crossing = bench.make_crossing(n == 0, 0, 0.0)
        for tower in range(NUM_LINKS):
            # identity taps: a value followed by a zero crossing is reported as the peak
            peaks = boundary_peaks(bench.rng, cfg, cases[(tower + n) % 4]) if n % 2 == 0 else [0] * 5
            tower_strips(crossing, tower, [min(v, (1 << 14) - 1) for v in peaks])
        await bench.send(crossing)
    await bench.drain()
    assert bench.fine_grain > 20


@cocotb.test(timeout_time=20, timeout_unit="us")
async def peak_ties(dut):
    """Equal filtered values on either side of a candidate peak."""
    bench = Bench(dut, 7)
    await bench.start()
    for n in range(50):
        crossing = bench.make_crossing(False, 0, 0.0)
        for link in range(NUM_LINKS):
            crossing.strips[link] = [bench.rng.choice([0, 300, 600]) for _ in range(STRIPS_PER_LINK)]
        await bench.send(crossing)
    await bench.drain()
    assert bench.nonzero_cet > 100
