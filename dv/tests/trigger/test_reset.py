import cocotb

from gt_model.config import DirectConfig
from gt_model.regs import REGS
from gt_model.stimulus import PulseSource, blank, random_links
from scenarios import run_seed, random_config, seeded
from traffic import configure, finish, start_traffic
from trigger_env import TriggerEnv

ORBIT = 128
XING = 8
RESET_CYCLES = 5


def reset_rows(env, first, last):
    """Port values that the monitor logged around reset, by cycle."""
    rows = {}
    for line in env.events():
        parts = line.split()
        if len(parts) > 2 and parts[1] == "reset" and first <= int(parts[0]) <= last:
            rows[int(parts[0])] = dict(zip(parts[2::2], parts[3::2]))
    return rows


def active_in(rows, cycles):
    return [c for c in cycles if c in rows and (rows[c]["tt_valid"] != "00" or rows[c]["pready"] != "0"
                                                  or rows[c]["tvalid"] != "0")]


@cocotb.test(timeout_time=40, timeout_unit="us")
async def reset_in_traffic(dut):
    """Reset in mid-orbit under traffic, a register access in the first cycle after it, then resume."""
    seed = run_seed()
    rng = seeded(seed, 41)
    env = TriggerEnv(dut)
    await env.reset()
    identity = await env.read_reg("ID")
    links = random_links(rng)
    config = random_config(rng, ORBIT, links)
    direct = DirectConfig(unlock_count=rng.randint(1, 15))
    await configure(env, config, direct)

    crossings = 3 * ORBIT
    reset_crossing = ORBIT + 20 + rng.randrange(20)
    plan = {}

    def resets(first):
        # release four cycles after a strobe, so the next strobe comes four cycles later
        release = first + XING * reset_crossing + 4
        plan.update(assert_cycle=release - RESET_CYCLES, release=release)
        return [(release - RESET_CYCLES, release)]

    traffic = await start_traffic(env, orbit_length=ORBIT, crossings=crossings, links=links,
                                  source=PulseSource(seed + 7), resets=resets, machine_bunch=True,
                                  adjust=lambda stimulus: blank(stimulus, plan["release"] - 1, plan["release"] + 3))
    release = plan["release"]

    await env.reset(length=RESET_CYCLES, assert_cycle=plan["assert_cycle"])
    first_access = await env.access(True, REGS.address("SCRATCH"), 0x5A5A0000 | seed, immediate=True)
    await configure(env, config, direct)
    scratch = await env.read_reg("SCRATCH")
    identity_after = await env.read_reg("ID")
    await env.until(traffic.end - 200)
    locked = await env.read_reg("LRX_LOCKED")
    model = await finish(env, traffic, dut._log, halos=False)

    rows = reset_rows(env, plan["assert_cycle"], release + 3)
    # the logic leaves reset at the edge that starts cycle release + 2, which accepts nothing
    busy = active_in(rows, range(plan["assert_cycle"] + 1, release + 3))
    dut._log.info("reset cycles %d to %d, first access set up in cycle %d, completed in cycle %d after "
                  "%d wait states", plan["assert_cycle"], release, first_access.setup, first_access.cycle,
                  first_access.waits)
    assert identity == identity_after == REGS["ID"].reset_value()
    assert not busy, f"ports active in reset or in the release cycle: {busy}"
    assert first_access.setup == release
    assert first_access.cycle >= release + 3, "access accepted before the logic left reset"
    assert scratch == 0x5A5A0000 | seed, f"SCRATCH {scratch:#x}"
    assert locked == 0xFFFFFFFF
    assert any(f.capture > release for f in model.frames)
    assert not traffic.failures, traffic.failures[0]


@cocotb.test(timeout_time=40, timeout_unit="us")
async def access_after_reset(dut):
    """An access set up in the release cycle and one in the first cycle out of reset."""
    env = TriggerEnv(dut)
    await env.reset()
    await env.write(REGS.address("SCRATCH"), 0x12345678)
    results = []
    for delay in (0, 2):
        _, release = await env.reset(length=3)
        if delay:
            write = await env.access(True, REGS.address("TPG_TAP", 1), 0x155 + delay, setup_cycle=release + delay)
        else:
            write = await env.access(True, REGS.address("TPG_TAP", 1), 0x155, immediate=True)
        read = await env.access(False, REGS.address("TPG_TAP", 1))
        scratch = await env.read_reg("SCRATCH")
        results.append((release, write, read, scratch))
    await env.flush()
    for release, write, read, scratch in results:
        rows = reset_rows(env, release - 3, release + 1)
        dut._log.info("release %d: write set up in cycle %d, done in cycle %d, read back %#x", release,
                      write.setup, write.cycle, read.read_data)
        assert write.setup in (release, release + 2)
        assert not active_in(rows, range(release - 2, release + 3))
        assert write.cycle >= release + 3 and not write.error
        assert read.read_data == write.data, f"TPG_TAP[1] {read.read_data:#x}"
        assert scratch == REGS["SCRATCH"].reset_value(), "reset returns registers to reset values"
