import random

import cocotb

from gt_model.config import DirectConfig, TriggerConfig, direct_writes
from gt_model.regs import ACTIVE_OFFSET, REGS
from gt_model.stimulus import LinkSetup
from scenarios import run_seed, seeded
from traffic import configure, finish, start_traffic
from trigger_env import TriggerEnv

ORBIT = 128
XING = 8
WINDOW_START = 64
GAP = 12
LATEST = 20
FRONT_END = 2
GAP_FROM = 2 * ORBIT + 100


class GapSource:
    """Every frame occupied, except a gap of GAP crossings per orbit from source crossing GAP_FROM on."""

    def __init__(self, seed, gap_end, no_gap_links):
        self.seed = seed
        self.gap_end = gap_end
        self.no_gap_links = no_gap_links

    def strips(self, crossing, link):
        rng = random.Random((self.seed * 1_000_003 + crossing) * 64 + link)
        bunch = crossing % ORBIT
        in_gap = (self.gap_end - bunch) % ORBIT in range(1, GAP + 1)
        if crossing >= GAP_FROM and in_gap and link not in self.no_gap_links:
            return [rng.randint(0, 12) for _ in range(5)]
        strips = [rng.randint(0, 12) for _ in range(5)]
        strips[rng.randrange(5)] = rng.randint(40, 3000)
        return strips


def hist_writes(orbits, auto_align):
    return direct_writes(DirectConfig(hist_auto_align=auto_align, hist_orbits=orbits,
                                      hist_window_start=WINDOW_START, hist_gap_len=8,
                                      hist_near_empty=0, hist_occ_level=16))


async def read_results(env):
    results = {name: await env.read_reg(name) for name in ("HIST_STATUS", "HIST_NO_GAP", "HIST_OUT_OF_RANGE")}
    results["phase"] = [await env.read_reg("HIST_PHASE", i, check=False) for i in range(8)]
    results["delay"] = [await env.read_reg("LINK_DELAY", i) for i in range(4)]
    results["irq"] = await env.read_reg("IRQ_STATUS")
    return results


@cocotb.test(timeout_time=90, timeout_unit="us")
async def gap_around_bc0(dut):
    """Histogram alignment with gap ends just before, at and just after BC0, after a run with no gap."""
    seed = run_seed()
    rng = seeded(seed, 51)
    env = TriggerEnv(dut)
    await env.reset()

    # normal links end their gap at bunches 126, 127, 0, 1, 2
    lags = [LATEST - rng.randrange(5) for _ in range(32)]
    lags[0] = LATEST
    early, silent = rng.sample(range(1, 32), 2)
    lags[early] = 0
    links = [LinkSetup(lag, rng.randint(0, 7)) for lag in lags]
    gap_end = (ORBIT - 2 - (LATEST - 4)) % ORBIT
    config = TriggerConfig(orbit_len=ORBIT, bx_offset=LATEST + FRONT_END, taps=(0, 1, 1, 0, 0, 0),
                           srp_low=(500,) * 32, srp_high=(5000,) * 32)
    await configure(env, config, DirectConfig())
    traffic = await start_traffic(env, orbit_length=ORBIT, crossings=8 * ORBIT, links=links,
                                  source=GapSource(seed, gap_end, {silent}), front_end_offset=FRONT_END)
    bc0 = [traffic.first + XING * ORBIT * k for k in range(8)]

    # a run over data without a gap leaves the RAM full of counts
    await env.until(bc0[0] + XING * 20)
    await env.write_all(hist_writes(orbits=1, auto_align=False))
    await env.write(REGS.address("CMD"), REGS["CMD"].encode(HIST_START=1))
    busy = await env.read_reg("HIST_STATUS")
    await env.until(bc0[2] + XING * 100)
    first_run = await read_results(env)

    # the measuring run, whose first orbit must not read those counts
    await env.write_all(hist_writes(orbits=2, auto_align=True))
    await env.write(REGS.address("CMD"), REGS["CMD"].encode(HIST_START=1))
    await env.until(bc0[5] + XING * 100)
    second_run = await read_results(env)
    await env.until(bc0[6] + XING * 20)
    applied = await env.read_reg("HIST_STATUS")
    active = [(await env.read(ACTIVE_OFFSET + REGS.address("LINK_DELAY", i))).read_data for i in range(4)]
    model = await finish(env, traffic, dut._log)

    hist = model.histogram
    phases = [b for word in second_run["phase"] for b in word.to_bytes(4, "little")]
    wrong = [link for link in range(32) if not hist.no_gap[link] and phases[link] != hist.phases[link]]
    bunches = sorted({(hist.phases[link] + WINDOW_START) % ORBIT for link in range(32) if not hist.no_gap[link]})
    dut._log.info("gap ends at bunches %s, phases %s, delays %s", bunches, sorted(set(hist.phases)),
                  hist.result_delays)
    dut._log.info("first run %s, second run %s, applied %#x", first_run, second_run, applied)
    assert busy & 1, "HIST_STATUS.BUSY after the start command"
    assert first_run["HIST_NO_GAP"] == 0xFFFFFFFF and first_run["HIST_STATUS"] & 2
    assert {126, 127, 0, 1, 2} <= set(bunches)
    assert not wrong, f"HIST_PHASE differs on links {wrong}: got {[phases[l] for l in wrong]}, " \
                      f"model {[hist.phases[l] for l in wrong]}"
    assert second_run["HIST_NO_GAP"] == 1 << silent and second_run["HIST_OUT_OF_RANGE"] == 1 << early
    assert second_run["irq"] & (1 << 5), "IRQ_STATUS.HIST_DONE"
    assert applied & 4, "HIST_STATUS.APPLIED"
    assert active == second_run["delay"], "staged delays applied at BC0"
    # the new delays take over at the BC0-tagged aligned crossing, BX_OFFSET crossings after the BC0
    late = [f for f in model.frames if f.capture > bc0[6] + XING * (LATEST + FRONT_END + 1)]
    flagged = {link for f in late for link in range(32) if f.aligned.links[link].flag}
    assert flagged == {early, silent}, f"links still misaligned: {sorted(flagged)}"
    assert not traffic.failures, traffic.failures[0]
