import cocotb

from gt_model.config import DirectConfig
from gt_model.regs import REGS
from gt_model.stimulus import PulseSource, random_links
from gt_model.timing import BC0, RESYNC, Timing
from scenarios import run_seed, random_config, seeded
from traffic import configure, finish, start_traffic
from trigger_env import TriggerEnv

ORBIT = 64
XING = 8
OUT_OF_SYNC = 4


def regular(first, crossings, bc0_at):
    return {first + XING * k: (BC0 if k in bc0_at else 0) for k in range(crossings)}


def throttle_changes(env, first, last):
    changes = []
    for line in env.events():
        parts = line.split()
        if len(parts) == 3 and parts[1] == "throttle" and first <= int(parts[0]) <= last:
            changes.append((int(parts[0]), int(parts[2])))
    return changes


async def setup(dut, salt):
    rng = seeded(run_seed(), salt)
    env = TriggerEnv(dut)
    await env.reset()
    links = random_links(rng)
    await configure(env, random_config(rng, ORBIT, links), DirectConfig())
    return rng, env, links


async def read_status(env):
    return {name: await env.read_reg(name) for name in ("STATUS", "OOS_CAUSE", "IRQ_STATUS")}


@cocotb.test(timeout_time=30, timeout_unit="us")
async def bc0_at_wrong_bunch(dut):
    rng, env, links = await setup(dut, 31)
    crossings = 4 * ORBIT
    early = 2 * ORBIT - 5
    bc0_at = {0, ORBIT} | set(range(early, crossings, ORBIT))
    traffic = await start_traffic(env, orbit_length=ORBIT, crossings=crossings, links=links,
                                  source=PulseSource(31), strobes=lambda first: regular(first, crossings, bc0_at),
                                  machine_bunch=True)
    await env.write(REGS.address("IRQ_MASK"), REGS["IRQ_MASK"].encode(ENABLE=1))
    await env.until(traffic.first + XING * (early - 4))
    quiet = await read_status(env)
    irq = [str(dut.irq.value)]
    await env.until(traffic.first + XING * (early + 8))
    raised = await read_status(env)
    irq.append(str(dut.irq.value))
    await env.write(REGS.address("OOS_CAUSE"), 0xF)
    cleared = await read_status(env)
    await env.write(REGS.address("IRQ_STATUS"), 0x1)
    await env.now()
    irq.append(str(dut.irq.value))
    model = await finish(env, traffic, dut._log)
    changes = throttle_changes(env, traffic.first, traffic.end)
    dut._log.info("status before %s, after %s, after clearing %s, throttle %s, irq_o %s", quiet, raised,
                  cleared, changes, irq)
    assert quiet["STATUS"] & 7 == 0 and quiet["OOS_CAUSE"] == 0
    assert raised["STATUS"] & 7 == OUT_OF_SYNC and raised["OOS_CAUSE"] == 1
    assert raised["IRQ_STATUS"] & 1
    assert cleared["OOS_CAUSE"] == 0 and cleared["STATUS"] & 7 == OUT_OF_SYNC, "held until resync"
    assert irq == ["0", "1", "0"], f"irq_o {irq} with only OUT_OF_SYNC enabled"
    assert [c for _, c in changes] == [OUT_OF_SYNC], changes
    assert [cause for _, cause in model.timing.oos_log] == ["BC0_EARLY"]
    assert not traffic.failures, traffic.failures[0]


@cocotb.test(timeout_time=30, timeout_unit="us")
async def bc0_missing(dut):
    rng, env, links = await setup(dut, 32)
    crossings = 4 * ORBIT
    bc0_at = {0, ORBIT, 3 * ORBIT}
    traffic = await start_traffic(env, orbit_length=ORBIT, crossings=crossings, links=links,
                                  source=PulseSource(32), strobes=lambda first: regular(first, crossings, bc0_at))
    await env.until(traffic.first + XING * (2 * ORBIT - 4))
    quiet = await read_status(env)
    await env.until(traffic.first + XING * (2 * ORBIT + 8))
    raised = await read_status(env)
    model = await finish(env, traffic, dut._log)
    changes = throttle_changes(env, traffic.first, traffic.end)
    dut._log.info("status before %s, after %s, throttle %s", quiet, raised, changes)
    assert quiet["STATUS"] & 7 == 0 and quiet["OOS_CAUSE"] == 0
    assert raised["STATUS"] & 7 == OUT_OF_SYNC and raised["OOS_CAUSE"] == 2
    assert [c for _, c in changes] == [OUT_OF_SYNC], changes
    assert [cause for _, cause in model.timing.oos_log] == ["BC0_MISSING"]
    assert not traffic.failures, traffic.failures[0]


def shifted_plan(first, regular_crossings, shift, misplaced, orbit_length):
    """Regular strobes, then strobes moved by shift cycles, then a resync at the new phase."""
    strobes = regular(first, regular_crossings, {0, orbit_length})
    moved = first + XING * regular_crossings + shift
    for k in range(misplaced):
        strobes[moved + XING * k] = 0
    resync = moved + XING * misplaced
    strobes[resync] = RESYNC

    # bunch count of the resync crossing, to keep sending BC0 where the counter wraps
    timing = Timing()
    for cycle in range(first, resync + 1):
        crossing = timing.step(cycle, cycle in strobes, strobes.get(cycle, 0), orbit_length)
    bunch = crossing.bunch
    return strobes, resync, bunch


@cocotb.test(timeout_time=30, timeout_unit="us")
async def resync_at_shifted_phase(dut):
    rng, env, links = await setup(dut, 33)
    shift = rng.choice([3, 5, 6])
    misplaced = 4
    regular_crossings = ORBIT + 40
    after = 2 * ORBIT
    plan = {}

    def strobes(first):
        table, resync, bunch = shifted_plan(first, regular_crossings, shift, misplaced, ORBIT)
        for k in range(1, after):
            table[resync + XING * k] = BC0 if (bunch + k) % ORBIT == 0 else 0
        plan.update(resync=resync, last=resync + XING * (after - 1))
        return table

    crossings = regular_crossings + misplaced + after + 1
    traffic = await start_traffic(env, orbit_length=ORBIT, crossings=crossings, links=links,
                                  source=PulseSource(33), strobes=strobes)
    resync = plan["resync"]
    await env.until(resync - 4)
    before = await read_status(env)
    await env.until(resync + XING * 4)
    after_resync = await read_status(env)
    await env.write(REGS.address("OOS_CAUSE"), 0xF)
    await env.write(REGS.address("IRQ_STATUS"), 0x1)
    await env.until(resync + XING * (ORBIT + 20))
    later = await read_status(env)
    model = await finish(env, traffic, dut._log)

    changes = throttle_changes(env, traffic.first, plan["last"] + XING - 1)
    causes = sorted({cause for _, cause in model.timing.oos_log})
    captures = [f.capture for f in model.frames]
    gaps = sorted({b - a for a, b in zip(captures, captures[1:])})
    dut._log.info("shift %d: before resync %s, after %s, an orbit later %s, throttle %s, capture gaps %s",
                  shift, before, after_resync, later, changes, gaps)
    assert before["STATUS"] & 7 == OUT_OF_SYNC and before["OOS_CAUSE"] == 0xC
    assert after_resync["STATUS"] & 7 == 0, "resync leaves OUT_OF_SYNC"
    assert later["STATUS"] & 7 == 0 and later["OOS_CAUSE"] == 0 and later["IRQ_STATUS"] & 1 == 0
    assert [c for _, c in changes] == [OUT_OF_SYNC, 0], changes
    assert causes == ["STROBE_MISSING", "STROBE_PHASE"]
    assert all(cycle < resync or cycle > plan["last"] for cycle, _ in model.timing.oos_log)
    assert gaps[0] >= XING and len(gaps) == 2
    assert not traffic.failures, traffic.failures[0]
