import os
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from gt_model.config import Segment, TriggerConfig
from gt_model.stimulus import PulseSource
from gt_model.tpg import PrimitiveGenerator

XING = 8
NUM_LINKS = 32
ORBIT = 64


def run_seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def packed(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * index)
    return word


def unpacked(word, width, count):
    return [(word >> (width * index)) & ((1 << width) - 1) for index in range(count)]


def random_config(rng):
    strip_map = list(range(160))
    rng.shuffle(strip_map)
    for slot in rng.sample(range(160), 5):
        strip_map[slot] = rng.randint(160, 255)
    starts = sorted(rng.sample(range(1, 50000), 15))
    return TriggerConfig(
        taps=tuple(rng.randint(-512, 511) if rng.random() < 0.3 else rng.randint(-40, 300) for _ in range(6)),
        five_tap=rng.random() < 0.5,
        shift=rng.randint(0, 8),
        fg_ratio=rng.randint(0, 255),
        fg_min=rng.randint(0, 3000),
        strip_map=tuple(strip_map),
        segments=tuple(Segment(s, rng.randint(0, 255), rng.randint(0, 4095))
                       for s in [rng.randint(0, 200)] + starts),
    )


class TpgModel:
    """Primitive generator with its active copy taken at the BC0-tagged crossing."""

    def __init__(self, config):
        self.generator = PrimitiveGenerator()
        self.in_use = config

    def step(self, crossing, csr_config):
        if crossing["bc0_tag"]:
            self.in_use = csr_config
        result = self.generator.step(crossing["strips"], crossing["flags"], self.in_use)
        return result


class TpgBench:
    def __init__(self, dut):
        self.dut = dut
        self.et = []
        self.prim = []
        self.sent = []
        self.config = TriggerConfig()

    def set_config(self, config):
        dut = self.dut
        dut.cfg_strip_map.value = packed(config.strip_map, 8)
        dut.cfg_taps.value = packed(config.taps, 10)
        dut.cfg_five_tap.value = int(config.five_tap)
        dut.cfg_shift.value = config.shift
        dut.cfg_fg_ratio.value = config.fg_ratio
        dut.cfg_fg_min.value = config.fg_min
        dut.cfg_seg_start.value = packed([s.start for s in config.segments], 16)
        dut.cfg_seg_base.value = packed([s.base for s in config.segments], 8)
        dut.cfg_seg_slope.value = packed([s.slope for s in config.segments], 12)
        self.config = config

    async def reset(self, cycles=4):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await ClockCycles(self.dut.clk, 4)

    def sample(self, cycle):
        dut = self.dut
        if str(dut.et_valid.value) == "1":
            self.et.append(dict(
                cycle=cycle,
                tag=(int(dut.et_bc0_tag.value), int(dut.et_bunch.value), int(dut.et_xing.value)),
                tower_error=unpacked(int(dut.et_tower_error.value), 1, 32),
                et=unpacked(int(dut.et_value.value), 16, 32),
            ))
        if str(dut.prim_valid.value) == "1":
            self.prim.append(dict(
                cycle=cycle,
                tag=(int(dut.prim_bc0_tag.value), int(dut.prim_bunch.value), int(dut.prim_xing.value)),
                tower_error=unpacked(int(dut.prim_tower_error.value), 1, 32),
                fine_grain=unpacked(int(dut.prim_fine_grain.value), 1, 32),
                cet=unpacked(int(dut.prim_cet.value), 8, 32),
            ))

    async def play(self, crossings, spacing=None, actions=None, drain=60):
        """crossings: list of dicts (bunch, xing, bc0_tag, strips, flags). Drives one per 8 cycles."""
        dut = self.dut
        spacing = spacing or (lambda index: XING)
        actions = actions or {}
        for index, crossing in enumerate(crossings):
            for offset in range(spacing(index)):
                await FallingEdge(dut.clk)
                cycle = int(dut.cycle.value)
                self.sample(cycle)
                if (index, offset) in actions:
                    actions[(index, offset)]()
                if offset == 0:
                    dut.in_valid.value = 1
                    dut.in_bc0_tag.value = int(crossing["bc0_tag"])
                    dut.in_bunch.value = crossing["bunch"]
                    dut.in_xing.value = crossing["xing"]
                    dut.in_link_flag.value = packed(crossing["flags"], 1)
                    dut.in_strips.value = packed(crossing["strips"], 14)
                    self.sent.append((cycle, crossing, self.config))
                else:
                    dut.in_valid.value = 0
        for _ in range(drain):
            await FallingEdge(dut.clk)
            self.sample(int(dut.cycle.value))
            dut.in_valid.value = 0

    def score(self, model, log, skip=0):
        failures = []
        expected = []
        for cycle, crossing, config in self.sent:
            expected.append((cycle, crossing, model.step(crossing, config)))
        if len(self.et) != len(expected) or len(self.prim) != len(expected):
            failures.append(f"{len(expected)} crossings in, {len(self.et)} Et and {len(self.prim)} primitives out")
        et_latency, prim_latency = set(), set()
        for index, ((cycle, crossing, result), et, prim) in enumerate(zip(expected, self.et, self.prim)):
            et_latency.add(et["cycle"] - cycle)
            prim_latency.add(prim["cycle"] - cycle)
            if index < skip:
                continue
            tag = (int(crossing["bc0_tag"]), crossing["bunch"], crossing["xing"])
            errors = [int(e) for e in result.tower_error]
            checks = [
                ("et tag", tag, et["tag"]),
                ("et", result.et, et["et"]),
                ("et tower_error", errors, et["tower_error"]),
                ("prim tag", tag, prim["tag"]),
                ("cet", result.cet, prim["cet"]),
                ("fine_grain", [int(f) for f in result.fine_grain], prim["fine_grain"]),
                ("prim tower_error", errors, prim["tower_error"]),
            ]
            for name, want, got in checks:
                if want != got:
                    if isinstance(want, list):
                        diff = [t for t in range(len(want)) if want[t] != got[t]]
                        text = f"towers {diff[:6]} want {[want[t] for t in diff[:6]]} got {[got[t] for t in diff[:6]]}"
                    else:
                        text = f"want {want} got {got}"
                    failures.append(f"crossing {index} (xing {crossing['xing']}): {name} {text}")
        log.info("Et latency %s cycles, primitive latency %s cycles from the aligned valid",
                 sorted(et_latency), sorted(prim_latency))
        if len(et_latency) > 1 or len(prim_latency) > 1:
            failures.append(f"latency varies: Et {sorted(et_latency)}, primitives {sorted(prim_latency)}")
        for text in failures[:12]:
            log.error("%s", text)
        return failures


async def started_bench(dut, config):
    bench = TpgBench(dut)
    bench.set_config(config)
    await bench.reset()
    return bench


def make_crossings(count, source, rng, first_xing=0, first_bunch=0, flag_rate=0.01, orbit=ORBIT):
    crossings = []
    for index in range(count):
        strips = [s for link in range(NUM_LINKS) for s in source.strips(first_xing + index, link)]
        bunch = (first_bunch + index) % orbit
        crossings.append(dict(
            bunch=bunch,
            xing=(first_xing + index) & 0xFFFF,
            bc0_tag=bunch == 0,
            strips=strips,
            flags=[rng.random() < flag_rate for _ in range(NUM_LINKS)],
        ))
    return crossings


@cocotb.test(timeout_time=30, timeout_unit="us")
async def random_crossings(dut):
    rng = random.Random(run_seed() * 31 + 1)
    bench = await started_bench(dut, random_config(rng))
    crossings = make_crossings(4 * ORBIT, PulseSource(run_seed(), occupancy=0.12, amplitude=(20, 16383)), rng)
    await bench.play(crossings)
    failures = bench.score(TpgModel(TriggerConfig()), dut._log)
    assert not failures, failures[0]


@cocotb.test(timeout_time=30, timeout_unit="us")
async def switch_on_tagged_crossing(dut):
    """A new configuration arrives a few crossings ahead of the BC0 tag and is used from the tag on."""
    rng = random.Random(run_seed() * 31 + 2)
    bench = await started_bench(dut, random_config(rng))
    configs = [random_config(rng) for _ in range(3)]
    crossings = make_crossings(4 * ORBIT, PulseSource(run_seed() + 5, occupancy=0.12), rng, first_bunch=ORBIT - 2)
    tags = [i for i, c in enumerate(crossings) if c["bc0_tag"]]
    actions = {
        (tags[1] - 3, 4): lambda: bench.set_config(configs[0]),
        (tags[2] - 1, 6): lambda: bench.set_config(configs[1]),
        (tags[3] - 1, 7): lambda: bench.set_config(configs[2]),
    }
    await bench.play(crossings, actions=actions)
    failures = bench.score(TpgModel(TriggerConfig()), dut._log)
    assert not failures, failures[0]


@cocotb.test(timeout_time=30, timeout_unit="us")
async def limits_and_flags(dut):
    """Saturated and clamped filters, unmapped slots, and the eight-crossing error hold."""
    rng = random.Random(run_seed() * 31 + 3)
    strip_map = list(range(160))
    strip_map[7] = 200
    strip_map[8] = 160
    config = TriggerConfig(taps=(511, 511, -512, 511, 511, 511), shift=0, strip_map=tuple(strip_map),
                           fg_ratio=255, fg_min=0)
    bench = await started_bench(dut, config)
    crossings = make_crossings(3 * ORBIT, PulseSource(run_seed() + 9, occupancy=0.3, amplitude=(8000, 16383)),
                               rng, flag_rate=0.0)
    for index, crossing in enumerate(crossings):
        if index % 9 == 0:
            crossing["strips"] = [16383] * 160
        if index % 23 == 5:
            crossing["flags"][index % 32] = True
    await bench.play(crossings)
    model = TpgModel(TriggerConfig())
    failures = bench.score(model, dut._log)
    assert not failures, failures[0]


@cocotb.test(timeout_time=30, timeout_unit="us")
async def irregular_spacing_and_reset(dut):
    """Crossings further apart than 8 cycles, then a reset that clears the histories."""
    rng = random.Random(run_seed() * 31 + 4)
    config = random_config(rng)
    bench = await started_bench(dut, config)
    crossings = make_crossings(ORBIT, PulseSource(run_seed() + 11, occupancy=0.15), rng)
    await bench.play(crossings, spacing=lambda index: XING + (5 if index % 7 == 3 else 0))
    model = TpgModel(TriggerConfig())
    failures = bench.score(model, dut._log)

    after = await started_bench(dut, config)
    more = make_crossings(ORBIT, PulseSource(run_seed() + 12, occupancy=0.15), rng, first_xing=500)
    await after.play(more)
    failures += after.score(TpgModel(TriggerConfig()), dut._log)
    assert not failures, failures[0]


@cocotb.test(timeout_time=30, timeout_unit="us")
async def boundaries(dut):
    """Fine-grain equality, the fine-grain minimum and compression segment starts, hit exactly."""
    rng = random.Random(run_seed() * 31 + 5)
    starts = [0, 100, 401, 1000, 2047, 2048, 4095, 8000, 12000, 20000, 30000, 40000, 50000, 60000, 65000, 65535]
    config = TriggerConfig(
        fg_ratio=128,
        fg_min=300,
        segments=tuple(Segment(s, rng.randint(0, 200), rng.randint(1, 4095)) for s in starts),
    )
    bench = await started_bench(dut, config)
    patterns = [
        [100, 100, 100, 100, 0],
        [100, 100, 100, 101, 0],
        [100, 0, 100, 0, 100],
        [60, 60, 60, 60, 60],
        [61, 60, 60, 60, 60],
        [0, 0, 0, 0, 0],
    ]
    for start in starts:
        if start <= 5 * 16383:
            part = min(start, 16383)
            rest = start - part
            patterns.append([part] + [min(rest - 16383 * k, 16383) if rest > 16383 * k else 0 for k in range(4)])
    crossings = []
    for index in range(2 * ORBIT):
        strips = [0] * 160
        if index % 2 == 0:
            for tower in range(32):
                strips[5 * tower:5 * tower + 5] = patterns[(index // 2 + tower) % len(patterns)]
        crossings.append(dict(bunch=index % ORBIT, xing=index, bc0_tag=index % ORBIT == 0, strips=strips,
                              flags=[False] * 32))
    await bench.play(crossings)
    failures = bench.score(TpgModel(TriggerConfig()), dut._log)
    model = TpgModel(TriggerConfig())
    seen = {et for crossing in crossings for et in model.step(crossing, config).et}
    assert {400, 401, 300} <= seen and set(s for s in starts if s <= 5 * 16383) <= seen
    assert not failures, failures[0]
