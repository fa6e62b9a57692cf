import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from packing import array_pack, et_word, pack, tag_word
from unit_reset import start_in_reset

TOWERS = 32
ET_MAX = 0xFFFF
SUM_MIN, SUM_MAX = -(1 << 23), (1 << 23) - 1
# Tower Et is valid at C + 16 and the lane snapshot takes the sums that were valid by
# C + 25, so the sums may come at most nine cycles after the energies.
MAX_LATENCY = 9
RESET_CFG = dict(enable=0, min_et=0, shift=10, cx=[0] * TOWERS, cy=[0] * TOWERS)


def signed12(value):
    assert -2048 <= value <= 2047, value
    return value & 0xFFF


def cfg_word(cfg):
    return pack([(cfg["enable"], 1), (cfg["min_et"], 16), (cfg["shift"], 4),
                 (array_pack([signed12(c) for c in cfg["cx"]], 12), 384),
                 (array_pack([signed12(c) for c in cfg["cy"]], 12), 384)])


def component(et, coef, min_et, shift):
    """Rounded, shifted and clamped sum of one component, and its saturation bit."""
    total = sum(c * e for c, e in zip(coef, et) if e > min_et)
    if shift > 0:
        total += 1 << (shift - 1)
    shifted = total >> shift
    value = min(SUM_MAX, max(SUM_MIN, shifted))
    saturated = value != shifted or any(e > min_et and e == ET_MAX and c != 0
                                        for c, e in zip(coef, et))
    return value, int(saturated)


def met_sums(et, error, cfg):
    """The sums of one crossing as a dict of the output fields."""
    if not cfg["enable"]:
        return dict(enable=0, error=0, saturated_x=0, saturated_y=0, ex=0, ey=0)
    ex, saturated_x = component(et, cfg["cx"], cfg["min_et"], cfg["shift"])
    ey, saturated_y = component(et, cfg["cy"], cfg["min_et"], cfg["shift"])
    in_error = any((error >> t) & 1 and (cfg["cx"][t] or cfg["cy"][t]) for t in range(TOWERS))
    return dict(enable=1, error=int(in_error), saturated_x=saturated_x,
                saturated_y=saturated_y, ex=ex, ey=ey)


def unpack_sums(word):
    def signed24(value):
        return value - (1 << 24) if value >> 23 else value
    return dict(tag=word >> 52, enable=(word >> 51) & 1, error=(word >> 50) & 1,
                saturated_x=(word >> 49) & 1, saturated_y=(word >> 48) & 1,
                ex=signed24((word >> 24) & 0xFFFFFF), ey=signed24(word & 0xFFFFFF))


def random_coef(rng):
    return rng.choice([0, 0, 1024, -1024, -2048, 2047, 1, -1, rng.randint(-2048, 2047),
                       rng.randint(-2048, 2047), rng.randint(-2048, 2047)])


def random_cfg(rng):
    geometry = rng.random()
    if geometry < 0.2:
        cx = [rng.choice([2047, -2048]) for _ in range(TOWERS)]
        cy = [rng.choice([2047, -2048]) for _ in range(TOWERS)]
    else:
        cx = [random_coef(rng) for _ in range(TOWERS)]
        cy = [random_coef(rng) for _ in range(TOWERS)]
    return dict(enable=int(rng.random() < 0.85),
                min_et=rng.choice([0, 0, 3, 100, 1000, rng.getrandbits(16), ET_MAX - 1, ET_MAX]),
                shift=rng.randrange(16), cx=cx, cy=cy)


def random_et(rng, cfg):
    style = rng.random()
    if style < 0.1:
        return [ET_MAX] * TOWERS
    if style < 0.2:
        return [rng.getrandbits(16) for _ in range(TOWERS)]
    if style < 0.3:
        edge = cfg["min_et"]
        return [rng.choice([edge, min(ET_MAX, edge + 1), max(0, edge - 1), 0, ET_MAX])
                for _ in range(TOWERS)]
    et = [rng.randint(0, 40) for _ in range(TOWERS)]
    for _ in range(rng.randint(0, 5)):
        tower = rng.randrange(TOWERS)
        et[tower] = min(ET_MAX, et[tower] + rng.choice([rng.randint(50, 5000),
                                                        rng.randint(5000, 70000)]))
    return et


def random_error(rng):
    style = rng.random()
    if style < 0.7:
        return 0
    if style < 0.9:
        return 1 << rng.randrange(TOWERS)
    return rng.getrandbits(32)


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.pending = []
        self.results = []
        self.latencies = set()

    async def reset(self, cfg=RESET_CFG):
        self.dut.csr_met_cfg.value = cfg_word(cfg)
        await start_in_reset(self.dut, ("tpg_met_et_valid", "tpg_met_et"), cycles_after=0)
        await FallingEdge(self.dut.clk)

    async def step(self):
        """One cycle: check the output, then drive random energies without valid."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        dut = self.dut
        if int(dut.met_sums_valid.value):
            assert self.pending, f"sums in cycle {self.cycle} without energies"
            sent, want = self.pending.pop(0)
            got = unpack_sums(int(dut.met_sums.value))
            assert got == want, f"cycle {self.cycle}: got {got}, want {want}"
            self.latencies.add(self.cycle - sent)
            self.results.append(got)
        assert not self.pending or self.cycle - self.pending[0][0] < MAX_LATENCY, \
            f"no sums {MAX_LATENCY} cycles after the energies of cycle {self.pending[0][0]}"
        dut.tpg_met_et_valid.value = 0
        if self.rng.random() < 0.3:
            dut.tpg_met_et.value = self.rng.getrandbits(541)

    def crossing(self, tag, et, error, cfg):
        self.dut.tpg_met_et.value = et_word(tag, error, et)
        self.dut.tpg_met_et_valid.value = 1
        want = met_sums(et, error, cfg)
        want["tag"] = tag_word(tag)
        self.pending.append((self.cycle, want))

    async def drain(self):
        while self.pending:
            await self.step()
        assert len(self.latencies) == 1, f"latencies {sorted(self.latencies)}"


def check_reference():
    """Hand-worked values of the reference itself."""
    et = [0] * TOWERS
    et[5] = 4000
    cfg = dict(enable=1, min_et=0, shift=10, cx=[0] * TOWERS, cy=[0] * TOWERS)
    cfg["cx"][5], cfg["cy"][5] = 1024, -1024
    assert component(et, cfg["cx"], 0, 10) == (4000, 0)
    assert component(et, cfg["cy"], 0, 10) == (-4000, 0)
    # 3 x 100 = 300 and 3 x -100 = -300 at shift 10: 0.29 rounds to 0 and -0.29 to 0
    et[5] = 3
    assert component(et, [100 if t == 5 else 0 for t in range(TOWERS)], 0, 10)[0] == 0
    assert component(et, [-100 if t == 5 else 0 for t in range(TOWERS)], 0, 10)[0] == 0
    # 512 x 1 is exactly a half at shift 10 and rounds up, -512 rounds up to 0
    et[5] = 1
    assert component(et, [512 if t == 5 else 0 for t in range(TOWERS)], 0, 10)[0] == 1
    assert component(et, [-512 if t == 5 else 0 for t in range(TOWERS)], 0, 10)[0] == 0
    assert component(et, [-1536 if t == 5 else 0 for t in range(TOWERS)], 0, 10)[0] == -1
    full = [ET_MAX] * TOWERS
    assert component(full, [2047] * TOWERS, 0, 0) == (SUM_MAX, 1)
    assert component(full, [-2048] * TOWERS, 0, 0) == (SUM_MIN, 1)
    assert component(full, [2047] * TOWERS, 0, 10) == (4192192, 1)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def random_crossings(dut):
    """Random energies, error bits and settings, changed at BC0-tagged crossings."""
    check_reference()
    rng = random.Random(cocotb.RANDOM_SEED)
    bench = Bench(dut, rng)
    await bench.reset()
    orbit = 6
    crossings = 1500
    csr_cfg = random_cfg(rng)
    dut.csr_met_cfg.value = cfg_word(csr_cfg)
    active_cfg = dict(RESET_CFG)
    bunch = rng.randrange(orbit)
    next_crossing = 1
    sent = 0
    while sent < crossings:
        await bench.step()
        if bench.cycle >= next_crossing:
            tag = dict(bc0=int(bunch == 0), bunch=bunch, xing=sent & 0xFFFF)
            if tag["bc0"]:
                active_cfg = csr_cfg
            bench.crossing(tag, random_et(rng, active_cfg), random_error(rng), active_cfg)
            sent += 1
            bunch = (bunch + 1) % orbit
            # mostly one crossing apart, sometimes longer after a phase shift
            next_crossing = bench.cycle + (8 if rng.random() < 0.9 else rng.randint(9, 13))
        elif bench.cycle == next_crossing - 2 and rng.random() < 0.3:
            # The active copy changes at the apply, crossings before the tagged one, so it
            # never changes while a tagged crossing is still loading its copies.
            csr_cfg = random_cfg(rng)
            dut.csr_met_cfg.value = cfg_word(csr_cfg)
    await bench.drain()
    assert len(bench.results) == crossings
    enabled = [r for r in bench.results if r["enable"]]
    dut._log.info(
        f"{crossings} crossings at latency {bench.latencies}, {len(enabled)} enabled, "
        f"{sum(r['saturated_x'] | r['saturated_y'] for r in enabled)} saturated, "
        f"{sum(r['error'] for r in enabled)} in error")
    assert len(enabled) > crossings // 2
    assert any(r["saturated_x"] for r in enabled) and any(not r["saturated_x"] for r in enabled)
    assert any(r["error"] for r in enabled) and any(r["ex"] < 0 for r in enabled)


def single(tower, value, cx=0, cy=0, min_et=0, shift=10, error=0):
    et = [0] * TOWERS
    et[tower] = value
    cfg = dict(enable=1, min_et=min_et, shift=shift, cx=[0] * TOWERS, cy=[0] * TOWERS)
    cfg["cx"][tower], cfg["cy"][tower] = cx, cy
    return et, error, cfg


def directed_cases():
    """Name, energies, error bits, settings and the fields that the case must show."""
    cases = []
    for coef in (1024, -1024, -2048, 2047):
        et, error, cfg = single(9, 4000, cx=coef, cy=-1 - coef)
        cases.append((f"one tower, coefficient {coef}", et, error, cfg,
                      dict(ex=(coef * 4000 + 512) >> 10, ey=((-1 - coef) * 4000 + 512) >> 10)))
    # 3 x 512 = 1,536 is 1.5 steps at shift 10, -1,536 is -1.5 steps
    et, error, cfg = single(3, 3, cx=512, cy=-512)
    cases.append(("half steps", et, error, cfg, dict(ex=2, ey=-1, saturated_x=0)))
    et, error, cfg = single(3, 1, cx=1, cy=-1, shift=1)
    cases.append(("half steps at shift 1", et, error, cfg, dict(ex=1, ey=0)))
    full = [ET_MAX] * TOWERS
    cfg = dict(enable=1, min_et=0, shift=0, cx=[2047] * TOWERS, cy=[-2048] * TOWERS)
    cases.append(("every tower full, shift 0", full, 0, cfg,
                  dict(ex=SUM_MAX, ey=SUM_MIN, saturated_x=1, saturated_y=1)))
    cfg = dict(cfg, shift=10)
    cases.append(("every tower full, shift 10", full, 0, cfg,
                  dict(ex=4192192, ey=-4194240, saturated_x=1, saturated_y=1)))
    et, error, cfg = single(20, 700, cx=1024, cy=1024, min_et=700)
    cases.append(("Et at the threshold", et, error, cfg, dict(ex=0, ey=0)))
    et, error, cfg = single(20, 701, cx=1024, cy=1024, min_et=700)
    cases.append(("Et one above the threshold", et, error, cfg, dict(ex=701, ey=701)))
    et, error, cfg = single(31, 5000, error=1 << 31)
    cases.append(("tower in error, coefficients zero", et, error, cfg, dict(error=0)))
    et, error, cfg = single(31, 0, cy=-1, error=1 << 31)
    cases.append(("tower in error at Et 0", et, error, cfg, dict(error=1, ey=0)))
    et, error, cfg = single(0, ET_MAX, cx=0, cy=1, shift=0)
    cases.append(("full tower with one coefficient", et, error, cfg,
                  dict(ex=0, ey=ET_MAX, saturated_x=0, saturated_y=1)))
    et, error, cfg = single(0, ET_MAX, cx=1024, cy=1024, min_et=ET_MAX)
    cases.append(("full tower below a full threshold", et, error, cfg,
                  dict(ex=0, ey=0, saturated_x=0, saturated_y=0)))
    return cases


@cocotb.test(timeout_time=30, timeout_unit="us")
async def directed(dut):
    """The directed cases, each a BC0-tagged crossing with its own settings."""
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    bench = Bench(dut, rng)
    await bench.reset()
    cases = directed_cases()
    for index, (name, et, error, cfg, fields) in enumerate(cases):
        want = met_sums(et, error, cfg)
        assert all(want[key] == value for key, value in fields.items()), (name, want)
        dut.csr_met_cfg.value = cfg_word(cfg)
        await bench.step()
        bench.crossing(dict(bc0=1, bunch=0, xing=index), et, error, cfg)
        for _ in range(8):
            await bench.step()
    await bench.drain()
    assert len(bench.results) == len(cases)


@cocotb.test(timeout_time=30, timeout_unit="us")
async def settings_at_bc0(dut):
    """New settings wait for the BC0-tagged crossing, and enable clear gives zeros."""
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    bench = Bench(dut, rng)
    await bench.reset()
    et, error, cfg = single(7, 2000, cx=-1024, cy=2047, shift=3, error=1 << 7)
    dut.csr_met_cfg.value = cfg_word(cfg)
    off = dict(cfg, enable=0)
    schedule = [(0, RESET_CFG), (0, RESET_CFG), (1, cfg), (0, cfg), (1, off), (0, off),
                (1, cfg), (0, cfg)]
    for index, (bc0, active) in enumerate(schedule):
        if index == 4:
            dut.csr_met_cfg.value = cfg_word(off)
        if index == 6:
            dut.csr_met_cfg.value = cfg_word(cfg)
        bench.crossing(dict(bc0=bc0, bunch=(index * 5) % 64, xing=index), et, error, active)
        for _ in range(8):
            await bench.step()
    await bench.drain()
    words = [(r["enable"], r["error"], r["ex"], r["ey"]) for r in bench.results]
    assert words[0] == words[1] == words[4] == words[5] == (0, 0, 0, 0)
    assert words[2] == words[3] == words[6] == words[7] == (1, 1, -256000, 511750)


@cocotb.test(timeout_time=30, timeout_unit="us")
async def reset_mid_traffic(dut):
    """A reset with crossings in flight drops them and brings back the reset settings."""
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    bench = Bench(dut, rng)
    await bench.reset()
    cfg = random_cfg(rng)
    cfg["enable"] = 1
    dut.csr_met_cfg.value = cfg_word(cfg)
    for index in range(4):
        bench.crossing(dict(bc0=int(index == 0), bunch=index, xing=index),
                       random_et(rng, cfg), random_error(rng), cfg)
        for _ in range(8):
            await bench.step()
    bench.crossing(dict(bc0=0, bunch=4, xing=4), random_et(rng, cfg), 0, cfg)
    for _ in range(3):
        await bench.step()
    dut.rst_n.value = 0
    bench.pending.clear()
    for _ in range(3):
        await RisingEdge(dut.clk)
        assert int(dut.met_sums_valid.value) == 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    # untagged crossings after the reset use the reset settings, so the sums are zero
    for index in range(3):
        bench.crossing(dict(bc0=0, bunch=5 + index, xing=5 + index), random_et(rng, cfg),
                       rng.getrandbits(32), RESET_CFG)
        for _ in range(8):
            await bench.step()
    await bench.drain()
    assert len(bench.results) == 7
    assert all(r["enable"] == 0 and r["ex"] == 0 for r in bench.results[4:])
