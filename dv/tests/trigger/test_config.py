import cocotb

from gt_model.config import DirectConfig, trigger_writes
from gt_model.regs import ACTIVE_OFFSET, REGS
from gt_model.stimulus import PulseSource, random_links
from gt_model.trigger import TriggerModel
from scenarios import run_seed, random_config, random_map, random_segments, random_taps, random_thresholds, seeded
from traffic import configure, finish, start_traffic
from trigger_env import TriggerEnv

ORBIT = 128
XING = 8
APB_WAITS = 1  # wait states of a register write


def differing(model, other, first, last):
    frames = {f.index: f.lanes for f in other.frames}
    return [f.index for f in model.frames if first <= f.index <= last and frames.get(f.index) != f.lanes]


@cocotb.test(timeout_time=50, timeout_unit="us")
async def mid_orbit_write_lands_at_bc0(dut):
    """Taps, map, compression, delays, thresholds and cluster settings written mid-orbit land at BC0."""
    seed = run_seed()
    rng = seeded(seed, 21)
    env = TriggerEnv(dut)
    await env.reset()
    links = random_links(rng)
    before = random_config(rng, ORBIT, links)
    low, high = random_thresholds(rng)
    moved = rng.sample(range(1, 32), 2)
    delays = list(before.delays)
    for link in moved:
        delays[link] = (delays[link] + 1) % 16
    after = before.with_changes(
        taps=random_taps(rng),
        five_tap=not before.five_tap,
        strip_map=random_map(rng),
        segments=random_segments(rng),
        tet_offset=rng.randint(-60000, 60000),
        tet_min=rng.randint(0, 150000),
        tet_max=rng.randint(150000, 300000),
        srp_low=low,
        srp_high=high,
        delays=tuple(delays),
        clu_seed=rng.randint(0, 3000),
        clu_shift=rng.randint(0, 15),
        clu_iso_frac=rng.randint(0, 255),
    )
    await configure(env, before, DirectConfig())
    source = PulseSource(seed + 100, occupancy=0.1, amplitude=(30, 6000))
    traffic = await start_traffic(env, orbit_length=ORBIT, crossings=4 * ORBIT, links=links, source=source)
    bc0 = [traffic.first + XING * ORBIT * k for k in range(4)]

    # mid-orbit burst of writes, applied at the BC0 of orbit 2
    await env.until(bc0[1] + XING * 20)
    writes = trigger_writes(after, before)
    await env.write_all(writes)
    dut._log.info("%d writes done in cycle %d, next BC0 in cycle %d", len(writes), await env.now(), bc0[2])
    assert await env.now() < bc0[2] - 16, "writes ran into the BC0"
    await env.read(ACTIVE_OFFSET + REGS.address("TPG_TAP", 2))
    await env.read(REGS.address("TPG_TAP", 2))

    # one write completing in the cycle after the BC0 strobe waits for the next BC0, one completing
    # in the strobe cycle does not
    late = await env.access(True, REGS.address("TPG_FG_MIN"), 1234, setup_cycle=bc0[2] - APB_WAITS)
    await env.until(bc0[2] + XING * 4)
    await env.read(ACTIVE_OFFSET + REGS.address("TPG_TAP", 2))
    await env.read(ACTIVE_OFFSET + REGS.address("TPG_FG_MIN"))
    await env.read(ACTIVE_OFFSET + REGS.address("LINK_DELAY", moved[0] // 8))
    on_time = await env.access(True, REGS.address("TET_MIN"), 4321, setup_cycle=bc0[3] - 1 - APB_WAITS)
    await env.until(bc0[3] + XING * 4)
    await env.read(ACTIVE_OFFSET + REGS.address("TPG_FG_MIN"))
    await env.read(ACTIVE_OFFSET + REGS.address("TET_MIN"))
    dut._log.info("boundary writes completed in cycles %d (BC0 %d + 1) and %d (BC0 %d)",
                  late.cycle, bc0[2], on_time.cycle, bc0[3])
    model = await finish(env, traffic, dut._log)

    tagged = [f.index for f in model.frames if f.bc0_tag]
    dut._log.info("BC0-tagged aligned crossings %s", tagged)
    for shift in (-1, 1):
        other = TriggerModel(switch_offset=shift).run(traffic.stimulus)
        window = differing(model, other, tagged[2] - 3, tagged[2] + 3)
        dut._log.info("switching %+d crossing changes frames %s", shift, window)
        assert window, "the test cannot tell a switch one crossing off"
    assert late.cycle == bc0[2] + 1 and on_time.cycle == bc0[3], "boundary writes missed their cycles"
    assert not traffic.failures, traffic.failures[0]
