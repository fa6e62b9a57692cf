import os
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
GAP = 12
LATEST = 20
FRONT_END = 2
# window index at which the latest link ends its gap, well inside every window below
GAP_END_INDEX = 80
ORBITS = 2
APPLIED = 4
DONE = 2
# polled reads of HIST_STATUS complete at phase 5, clear of the BC0 strobe and of the apply after it
POLL_SETUP_PHASE = 3


class GapSource:
    """Every frame occupied, except a gap of GAP crossings per orbit that ends at source bunch gap_end."""

    def __init__(self, seed, gap_end):
        self.seed = seed
        self.gap_end = gap_end

    def strips(self, crossing, link):
        rng = random.Random((self.seed * 1_000_003 + crossing) * 64 + link)
        strips = [rng.randint(0, 12) for _ in range(5)]
        if (self.gap_end - crossing % ORBIT) % ORBIT in range(1, GAP + 1):
            return strips
        strips[rng.randrange(5)] = rng.randint(40, 3000)
        return strips


def window_start():
    return int(os.environ["HIST_WINDOW_START"])


def status_fields(value):
    return f"BUSY {value & 1} DONE {(value & DONE) >> 1} APPLIED {(value & APPLIED) >> 2}"


@cocotb.test(timeout_time=120, timeout_unit="us")
async def apply_at_next_bc0(dut):
    """Auto-align with the window of HIST_WINDOW_START: HIST_STATUS.APPLIED polled in every crossing
    reads set from the crossing of the model's apply on, and the lanes take the new delays from the
    aligned crossing that the model gives."""
    seed = run_seed()
    start = window_start()
    rng = seeded(seed, 71 + start)
    env = TriggerEnv(dut)
    await env.reset()

    # every link ends its gap 0 to 4 window positions before GAP_END_INDEX
    lags = [LATEST - rng.randrange(5) for _ in range(32)]
    lags[0] = LATEST
    links = [LinkSetup(lag, rng.randint(0, 7)) for lag in lags]
    gap_end = (start + GAP_END_INDEX - LATEST) % ORBIT
    config = TriggerConfig(orbit_len=ORBIT, bx_offset=LATEST + FRONT_END, taps=(0, 1, 1, 0, 0, 0),
                           srp_low=(500,) * 32, srp_high=(5000,) * 32)
    await configure(env, config, DirectConfig())
    traffic = await start_traffic(env, orbit_length=ORBIT, crossings=8 * ORBIT, links=links,
                                  source=GapSource(seed, gap_end), front_end_offset=FRONT_END)
    bc0 = [traffic.first + XING * ORBIT * k for k in range(8)]

    # the run starts at bc0[2], and its last pass ends in the orbit of bc0[3] or of bc0[4]
    await env.until(bc0[1] + XING * 20)
    await env.write_all(direct_writes(DirectConfig(hist_auto_align=True, hist_orbits=ORBITS,
                                                   hist_window_start=start, hist_gap_len=8,
                                                   hist_near_empty=0, hist_occ_level=16)))
    staged_before = [await env.read_reg("LINK_DELAY", i) for i in range(4)]
    await env.write(REGS.address("CMD"), REGS["CMD"].encode(HIST_START=1))
    polls = []
    for crossing in range(2 * ORBIT, 6 * ORBIT + 8):
        record = await env.access(False, REGS.address("HIST_STATUS"),
                                  setup_cycle=traffic.first + XING * crossing + POLL_SETUP_PHASE)
        polls.append((crossing, record))
    active = [(await env.read(ACTIVE_OFFSET | REGS.address("LINK_DELAY", i))).read_data for i in range(4)]
    model = await finish(env, traffic, dut._log)

    # the model's run end and apply, in crossings of the traffic
    hist = model.histogram
    log = {what: cycle for cycle, what, *rest in hist.log}
    failures = []
    assert "applied" in log, "the model applies no delays"
    applied_at = log["applied"]
    expected = next(c for c, r in polls if r.cycle >= applied_at)
    seen = next((c for c, r in polls if r.read_data & APPLIED), None)
    done_crossing = (log["done"] - traffic.first) // XING
    dut._log.info("window start %d: last capture of the run in crossing %d (bunch %d), model applies in "
                  "cycle %d (crossing %d, bunch %d), APPLIED first read in crossing %s", start, done_crossing,
                  done_crossing % ORBIT, applied_at, expected, expected % ORBIT, seen)
    dut._log.info("phases %s, delays %s", sorted(set(hist.phases)), hist.result_delays)

    # a BC0 comes right after the run when its window ends at the last bunch
    last_index_bunch = (start - 1) % ORBIT
    assert done_crossing % ORBIT == last_index_bunch, f"model run ends at bunch {done_crossing % ORBIT}"
    next_bc0 = (done_crossing // ORBIT + 1) * ORBIT
    assert expected == next_bc0, f"model applies in crossing {expected}, the next BC0 is crossing {next_bc0}"
    assert not any(hist.no_gap) and hist.result_delays and len(set(hist.result_delays.values())) > 1

    if seen != expected:
        failures.append(f"HIST_STATUS.APPLIED first read set in crossing {seen}, model crossing {expected} "
                        f"(the BC0 after the run)")
    for crossing, record in polls:
        want = record.cycle >= applied_at
        if bool(record.read_data & APPLIED) != want:
            failures.append(f"crossing {crossing} (bunch {crossing % ORBIT}): HIST_STATUS {status_fields(record.read_data)}"
                            f", model APPLIED {int(want)}")
            break
    staged = [sum(((hist.result_delays[8 * w + j]) & 0xF) << (4 * j) for j in range(8)) for w in range(4)]
    if active != staged:
        failures.append(f"active LINK_DELAY {[hex(v) for v in active]}, model {[hex(v) for v in staged]}")
    if staged == staged_before:
        failures.append("auto-align leaves the delays as they were, so their apply cannot be seen")

    # the first aligned crossing with the new delays, in the model and on the lanes
    switch = next(f for f in model.frames if f.config.delays != config.delays)
    wrong = [int(line.split()[1]) for line in traffic.failures if line.startswith("capture") and "(word 0" in line]
    dut._log.info("model: new delays from the aligned crossing of capture %d (tag %d, aligned bunch %d)",
                  switch.capture, switch.xing, switch.bunch)
    if wrong:
        frames = {f.capture: f for f in model.frames}
        first, last = frames[min(wrong)], frames[max(wrong)]
        failures.append(f"{len(wrong)} lane frames differ, from capture {first.capture} (tag {first.xing}, aligned "
                        f"bunch {first.bunch}) to capture {last.capture} (tag {last.xing}, aligned bunch {last.bunch})")
    failures += traffic.failures
    for text in failures[:12]:
        dut._log.error("  %s", text)
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"
