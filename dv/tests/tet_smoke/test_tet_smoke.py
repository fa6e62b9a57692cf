import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from packing import et_word, pack, tag_word
from unit_reset import start_in_reset

TOWERS = 32
LATENCY = 5
TOTAL_MAX = (1 << 21) - 1
RESET_CFG = dict(offset=0, window_min=0, window_max=TOTAL_MAX)


def cfg_word(cfg):
    return pack([(cfg["offset"], 22), (cfg["window_min"], 21), (cfg["window_max"], 21)])


def unpack_sums(word):
    fields = {}
    for name, width in reversed([("tag", 29), ("q3", 19), ("q2", 19), ("q1", 19), ("q0", 19),
                                 ("total", 21), ("above_min", 1), ("above_max", 1),
                                 ("in_window", 1)]):
        fields[name] = word & ((1 << width) - 1)
        word >>= width
    return fields


def expected_sums(tag, et, cfg):
    quadrant = [0] * 4
    for tower in range(TOWERS):
        row, col = divmod(tower, 8)
        quadrant[2 * (row // 2) + col // 4] += et[tower]
    offset = cfg["offset"] - (1 << 22) if cfg["offset"] >> 21 else cfg["offset"]
    total = min(max(sum(quadrant) - offset, 0), TOTAL_MAX)
    above_min = int(total > cfg["window_min"])
    above_max = int(total > cfg["window_max"])
    return dict(tag=tag_word(tag), q0=quadrant[0], q1=quadrant[1], q2=quadrant[2], q3=quadrant[3],
                total=total, above_min=above_min, above_max=above_max,
                in_window=int(above_min and not above_max))


def random_et(rng):
    style = rng.random()
    if style < 0.1:
        return [0xFFFF] * TOWERS
    if style < 0.2:
        return [0] * TOWERS
    if style < 0.6:
        return [rng.getrandbits(16) for _ in range(TOWERS)]
    return [rng.getrandbits(rng.randint(0, 12)) for _ in range(TOWERS)]


def random_cfg(rng):
    offset = rng.choice([0, rng.getrandbits(22), (1 << 21) - 1, 1 << 21,
                         (1 << 22) - rng.getrandbits(16), rng.getrandbits(18)])
    low, high = sorted(rng.getrandbits(21) for _ in range(2))
    if rng.random() < 0.5:
        low, high = rng.getrandbits(20), rng.getrandbits(20)
    return dict(offset=offset, window_min=low, window_max=high)


async def reset(dut):
    dut.csr_tet_cfg.value = cfg_word(RESET_CFG)
    await start_in_reset(dut, ("tpg_tet_valid", "tpg_tet_et"), cycles_after=0)
    await FallingEdge(dut.clk)


@cocotb.test(timeout_time=30, timeout_unit="us")
async def sums_and_window(dut):
    """Random crossings with the settings swapped at every BC0-tagged crossing."""
    rng = random.Random(cocotb.RANDOM_SEED)
    await reset(dut)

    orbit = 16
    crossings = 400
    csr_cfg = dict(RESET_CFG)
    active_cfg = dict(RESET_CFG)
    pending = {}
    results = 0
    cycle = 0
    next_crossing = 0
    crossing = 0
    bunch = rng.randrange(orbit)
    last_tagged = -100
    while crossing < crossings or pending:
        await FallingEdge(dut.clk)
        cycle += 1

        # outputs of this cycle
        if int(dut.tet_sums_valid.value):
            assert cycle in pending, f"sums in cycle {cycle} without input {LATENCY} cycles before"
            got = unpack_sums(int(dut.tet_sums.value))
            want = pending.pop(cycle)
            assert got == want, f"cycle {cycle}: got {got}, want {want}"
            results += 1
        assert cycle not in pending, f"no sums in cycle {cycle}"

        # inputs of this cycle
        dut.tpg_tet_valid.value = 0
        if crossing < crossings and cycle >= next_crossing:
            tag = dict(bc0=int(bunch == 0), bunch=bunch, xing=crossing & 0xFFFF)
            if tag["bc0"]:
                active_cfg = dict(csr_cfg)
                last_tagged = cycle
            et = random_et(rng)
            dut.tpg_tet_et.value = et_word(tag, rng.getrandbits(32), et)
            dut.tpg_tet_valid.value = 1
            pending[cycle + LATENCY] = expected_sums(tag, et, active_cfg)
            crossing += 1
            bunch = (bunch + 1) % orbit
            # mostly one crossing apart, sometimes longer after a phase shift
            next_crossing = cycle + (8 if rng.random() < 0.9 else rng.randint(9, 13))
        elif cycle == next_crossing - 2 and cycle > last_tagged + LATENCY and rng.random() < 0.3:
            # the applied copy changes at BC0, never while a tagged crossing is in flight
            csr_cfg = random_cfg(rng)
            dut.csr_tet_cfg.value = cfg_word(csr_cfg)
        elif rng.random() < 0.2:
            # garbage while valid is low must not matter
            dut.tpg_tet_et.value = rng.getrandbits(573)

    assert results == crossings
    dut._log.info(f"{results} crossings checked, sums valid {LATENCY} cycles after the energies")


@cocotb.test(timeout_time=30, timeout_unit="us")
async def settings_wait_for_bc0(dut):
    """A new offset and window are ignored until the BC0-tagged crossing."""
    await reset(dut)
    et = [1000] * TOWERS
    new_cfg = dict(offset=5000, window_min=20000, window_max=30000)
    dut.csr_tet_cfg.value = cfg_word(new_cfg)
    seen = []
    for crossing in range(6):
        tag = dict(bc0=int(crossing == 3), bunch=(crossing - 3) % 64, xing=crossing)
        dut.tpg_tet_et.value = et_word(tag, 0, et)
        dut.tpg_tet_valid.value = 1
        await FallingEdge(dut.clk)
        dut.tpg_tet_valid.value = 0
        for _ in range(7):
            await FallingEdge(dut.clk)
            if int(dut.tet_sums_valid.value):
                seen.append(unpack_sums(int(dut.tet_sums.value)))
    await ClockCycles(dut.clk, 8)
    assert len(seen) == 6
    for crossing, sums in enumerate(seen):
        if crossing < 3:
            assert sums["total"] == 32000 and sums["above_min"] and not sums["above_max"]
        else:
            assert sums["total"] == 27000, sums
            assert sums["in_window"] and sums["above_min"] and not sums["above_max"]
