import random

import cocotb
from cocotb.triggers import FallingEdge

from clu_ref import COLS, ET_MAX, TOWERS, candidates
from packing import et_word, pack, tag_word
from unit_reset import start_in_reset

LATENCY = 7
# primitives leave the primitive generator five cycles after the tower energies
PRIM_DELAY = 5
RESET_CFG = dict(seed_thr=256, shift=8, iso_frac=26)


def prim_word(tag, error, fine_grain, rng):
    return pack([(tag_word(tag), 29), (error, 32), (fine_grain, 32), (rng.getrandbits(256), 256)])


def cfg_word(cfg):
    return pack([(cfg["seed_thr"], 16), (cfg["shift"], 4), (cfg["iso_frac"], 8)])


def unpack_candidates(word):
    cand = [(word >> (16 * k)) & 0xFFFF for k in range(8)]
    count = (word >> 128) & 0xF
    return dict(tag=word >> 132, count=count, cand=cand)


def expected(tag, et, error, fine_grain, cfg):
    count, cand = candidates(et, error, fine_grain, cfg)
    return dict(tag=tag_word(tag), count=count, cand=cand)


def shower_et(rng):
    """Noise with a few showers, some flat, equal or saturated."""
    style = rng.random()
    if style < 0.05:
        return [rng.getrandbits(16) for _ in range(TOWERS)]
    if style < 0.1:
        return [rng.choice([0, 7, 7, 300, ET_MAX]) for _ in range(TOWERS)]
    et = [rng.randint(0, 60) for _ in range(TOWERS)]
    for _ in range(rng.randint(0, 6)):
        centre = rng.randrange(TOWERS)
        peak = rng.choice([rng.randint(100, 3000), rng.randint(3000, 70000)])
        row, col = divmod(centre, COLS)
        for r in range(row - 1, row + 2):
            for c in range(col - 1, col + 2):
                if 0 <= r < 4 and 0 <= c < COLS:
                    share = 1.0 if (r, c) == (row, col) else rng.choice([0.0, 0.05, 0.3, 1.0])
                    t = r * COLS + c
                    et[t] = min(ET_MAX, et[t] + int(peak * share))
    return et


def random_cfg(rng):
    return dict(seed_thr=rng.choice([0, 100, 256, 1000, rng.getrandbits(16), ET_MAX]),
                shift=rng.randrange(16), iso_frac=rng.choice([0, 26, 128, 255,
                                                              rng.getrandbits(8)]))


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.pending = {}
        self.prims = {}
        self.results = []

    async def reset(self):
        dut = self.dut
        dut.csr_clu_cfg.value = cfg_word(RESET_CFG)
        await start_in_reset(dut, ("tpg_clu_et_valid", "tpg_clu_prim_valid", "tpg_clu_et", "tpg_clu_prim"),
                             cycles_after=0)
        await FallingEdge(dut.clk)

    async def step(self):
        """One cycle: check the output, then drive the primitives that are due."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        dut = self.dut
        if int(dut.clu_cand_valid.value):
            assert self.cycle in self.pending, f"candidates in cycle {self.cycle} without input"
            got = unpack_candidates(int(dut.clu_cand.value))
            want = self.pending.pop(self.cycle)
            assert got == want, f"cycle {self.cycle}: got {got}, want {want}"
            self.results.append(got)
        assert self.cycle not in self.pending, f"no candidates in cycle {self.cycle}"
        dut.tpg_clu_et_valid.value = 0
        dut.tpg_clu_prim_valid.value = 0
        if self.cycle in self.prims:
            dut.tpg_clu_prim.value = self.prims.pop(self.cycle)
            dut.tpg_clu_prim_valid.value = 1
        elif self.rng.random() < 0.3:
            dut.tpg_clu_prim.value = self.rng.getrandbits(349)
        if self.rng.random() < 0.3:
            dut.tpg_clu_et.value = self.rng.getrandbits(541)

    def crossing(self, tag, et, error, fine_grain, cfg):
        """Drive one crossing's energies in this cycle, primitives later."""
        self.dut.tpg_clu_et.value = et_word(tag, error, et)
        self.dut.tpg_clu_et_valid.value = 1
        self.prims[self.cycle + PRIM_DELAY] = prim_word(tag, error, fine_grain, self.rng)
        self.pending[self.cycle + LATENCY] = expected(tag, et, error, fine_grain, cfg)

    async def drain(self):
        while self.pending or self.prims:
            await self.step()


@cocotb.test(timeout_time=60, timeout_unit="us")
async def random_showers(dut):
    """Showers and noise, the settings changed at BC0-tagged crossings."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench = Bench(dut, rng)
    await bench.reset()
    orbit = 12
    crossings = 600
    csr_cfg = dict(RESET_CFG)
    active_cfg = dict(RESET_CFG)
    bunch = rng.randrange(orbit)
    next_crossing = 1
    last_tagged = -100
    sent = 0
    while sent < crossings:
        await bench.step()
        if bench.cycle >= next_crossing:
            tag = dict(bc0=int(bunch == 0), bunch=bunch, xing=sent & 0xFFFF)
            if tag["bc0"]:
                active_cfg = dict(csr_cfg)
                last_tagged = bench.cycle
            bench.crossing(tag, shower_et(rng), rng.getrandbits(32) if rng.random() < 0.2 else 0,
                           rng.getrandbits(32), active_cfg)
            sent += 1
            bunch = (bunch + 1) % orbit
            # mostly one crossing apart, sometimes longer after a phase shift
            next_crossing = bench.cycle + (8 if rng.random() < 0.9 else rng.randint(9, 13))
        elif bench.cycle == next_crossing - 2 and bench.cycle > last_tagged + 4 \
                and rng.random() < 0.3:
            # the active copy changes at the apply, never while a tagged crossing is in flight
            csr_cfg = random_cfg(rng)
            dut.csr_clu_cfg.value = cfg_word(csr_cfg)
    await bench.drain()
    assert len(bench.results) == crossings
    seeds = sum(r["count"] for r in bench.results)
    isolated = sum((c >> 9) & 1 for r in bench.results for c in r["cand"])
    dut._log.info(f"{crossings} crossings, {seeds} candidates, {isolated} isolated")
    assert seeds > crossings and isolated > 0


def plain(level=10):
    return [level] * TOWERS


def at(et, row, col, value):
    et[row * COLS + col] = value
    return et


def directed_cases():
    """Maps of the directed cases, each with its settings and what it shows."""
    cases = []
    et = at(at(plain(), 1, 2, 1000), 1, 3, 1000)
    cases.append(("equal neighbours, lower index seeds", et, 0, RESET_CFG, [10]))
    et = plain()
    for t in (10, 11, 18, 19):
        et[t] = 500
    cases.append(("flat 2 x 2 plateau", et, 0, RESET_CFG, [10]))
    et = plain(100)
    for row in (0, 2):
        for col in (0, 2, 4, 6):
            at(et, row, col, 1000 + 10 * col)
    cases.append(("eight seeds", et, 0, RESET_CFG, [0, 2, 4, 6, 16, 18, 20, 22]))
    et = at(at(plain(0), 0, 3, 5000), 1, 3, 100)
    cases.append(("edge seed, isolation 0", et, 0, RESET_CFG, [3]))
    et = at(at(plain(0), 3, 7, 5000), 3, 6, 100)
    cases.append(("corner seed, isolation 0", et, 0, RESET_CFG, [31]))
    et = plain(0)
    for (row, col), value in (((1, 2), 4000), ((1, 3), 2500), ((2, 2), 2500), ((2, 3), 1000)):
        at(et, row, col, value)
    cases.append(("corner hit keeps its isolation", et, 0, RESET_CFG, [10]))
    et = at(at(plain(0), 1, 1, 256), 2, 5, 257)
    cases.append(("seed at and just above the threshold", et, 0, RESET_CFG, [21]))
    et = at(at(plain(5), 1, 4, 3000), 2, 5, 300)
    cases.append(("tower in error inside a cluster", et, 1 << 21, RESET_CFG, [12]))
    et = at(at(at(plain(5), 1, 3, ET_MAX), 1, 4, ET_MAX), 1, 5, 60000)
    cases.append(("saturated towers", et, 0, RESET_CFG, [11]))
    return cases


@cocotb.test(timeout_time=30, timeout_unit="us")
async def directed(dut):
    """The directed cases of the feature, checked against the reference and by hand."""
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    bench = Bench(dut, rng)
    await bench.reset()
    cases = directed_cases()
    for index, (name, et, error, cfg, seeds) in enumerate(cases):
        count, cand = candidates(et, error, 0xFFFFFFFF, cfg)
        assert [c >> 11 for c in cand[:count]] == seeds, name
        tag = dict(bc0=0, bunch=index + 1, xing=index)
        bench.crossing(tag, et, error, 0xFFFFFFFF, cfg)
        for _ in range(8):
            await bench.step()
    await bench.drain()
    by_name = {name: result for (name, *_), result in zip(cases, bench.results)}
    assert len(by_name) == len(cases)
    assert (by_name["edge seed, isolation 0"]["cand"][0] >> 9) & 1 == 0
    assert (by_name["corner seed, isolation 0"]["cand"][0] >> 9) & 1 == 0
    assert (by_name["corner hit keeps its isolation"]["cand"][0] >> 9) & 1 == 1
    assert (by_name["tower in error inside a cluster"]["cand"][0] >> 8) & 1 == 1
    assert by_name["saturated towers"]["cand"][0] & 0xFF == 0xFF
    assert by_name["eight seeds"]["count"] == 8


@cocotb.test(timeout_time=30, timeout_unit="us")
async def settings_at_bc0(dut):
    """New settings wait for the BC0-tagged crossing and then hold for every later one."""
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    bench = Bench(dut, rng)
    await bench.reset()
    et = at(at(at(at(plain(0), 1, 3, 300), 1, 4, 200), 2, 3, 150), 0, 2, 100)
    new_cfg = dict(seed_thr=299, shift=2, iso_frac=200)
    dut.csr_clu_cfg.value = cfg_word(new_cfg)
    for crossing in range(6):
        tag = dict(bc0=int(crossing == 3), bunch=(crossing - 3) % 64, xing=crossing)
        bench.crossing(tag, et, 0, 0, RESET_CFG if crossing < 3 else new_cfg)
        for _ in range(8):
            await bench.step()
    await bench.drain()
    assert len(bench.results) == 6
    old = bench.results[0]["cand"][0]
    new = bench.results[3]["cand"][0]
    assert old & 0xFF == 750 >> 8 and new & 0xFF == 750 >> 2
    assert (new >> 9) & 1 == 1 and (old >> 9) & 1 == 0
