import cocotb

from gt_model.fragments import LOST, NORMAL
from gt_model.ldq import EVERY_KIND
from gt_model.regs import REGS
from gt_model.timing import L1A
from harness import Setup
from readout_env import SINK_HOLD, SINK_RANDOM
from scenarios import check_counters, report, start_sink_schedule, summary, traffic_run

ORBIT = 128
BUSY = 2
SPY_CAPTURES = 3
SPY_POLLS = 100
# idle cycles on the register bus before a read of the spy window
IDLE_CHOICES = (0, 0, 1, 2, 5, 17, 40)


async def read_beat(env, beat):
    words = [await env.read_reg("SPY_DATA", 4 * beat + k) for k in range(4)]
    return sum(word << (32 * k) for k, word in enumerate(words))


async def spy_capture(run, rng, after):
    """Arm the spy for the first L1A at least 30 crossings after cycle `after`, wait for it to be done, and
    read the stored beats back with idle cycles before the reads, each beat once and a few of them again
    at the end. Returns (ordinal, status, beats, reread beats)."""
    env, plan = run.env, run.plan
    target = next(l1a for l1a in plan.l1as if l1a.cycle > after + 30 * 8)
    await env.write_reg("SPY_CFG", EVENT=target.number)
    await env.command(SPY_ARM=1)
    for _ in range(SPY_POLLS):
        await env.until(await env.now() + 64)
        status = REGS["SPY_STATUS"].decode(await env.read_reg("SPY_STATUS"))
        if status["DONE"]:
            break
    assert status["DONE"], f"spy armed for event {target.number} never done: {status}"
    await env.until(await env.now() + rng.randint(50, 300))
    beats = []
    for index in range(status["BEATS"]):
        await env.until(await env.now() + rng.choice(IDLE_CHOICES))
        beats.append(await read_beat(env, index))
    await env.until(await env.now() + rng.randint(100, 400))
    again = {}
    for index in sorted(rng.sample(range(len(beats)), min(4, len(beats)))):
        again[index] = await read_beat(env, index)
    return target.ordinal, status, beats, again


@cocotb.test(timeout_time=600, timeout_unit="us")
async def spy_during_traffic(dut):
    """The spy buffer armed three times under Poisson traffic with 25% backpressure on both ports, each
    capture read back over the register bus while fragments keep flowing, after idle cycles and with idle
    cycles between reads, and some beats read again later: every beat equals the model's fragment."""
    crossings = 1500
    cfg = Setup(orbit_length=ORBIT, latency=60, zs_mode=2, rin_timeout=255, ldq=dict(EVERY_KIND),
                ldq_sink=(SINK_RANDOM, 25))
    run = await traffic_run(dut, cfg, salt=521, crossings=crossings, mean=10, stall=25)
    captures = []
    for _ in range(SPY_CAPTURES):
        captures.append(await spy_capture(run, run.rng, await run.env.now()))
    left = run.plan.end - await run.env.now()
    model = await run.finish()
    failures = run.failures + await check_counters(run)

    events = {e.ordinal: e for e in model.events}
    for ordinal, status, beats, again in captures:
        event = events[ordinal]
        expected = event.observed.beats if event.observed is not None else None
        if expected != event.beats:
            failures.append(f"{event.name}: the fragment sent differs from the model's")
        if status != dict(ARMED=0, DONE=1, TRUNCATED=0, BEATS=len(event.beats)):
            failures.append(f"{event.name}: SPY_STATUS {status}, {len(event.beats)} beats expected")
        for index, beat in enumerate(beats):
            if index >= len(event.beats) or beat != event.beats[index]:
                failures.append(f"{event.name}: spy beat {index} reads {beat:#034x}")
                break
        for index, beat in again.items():
            if beat != event.beats[index]:
                failures.append(f"{event.name}: spy beat {index} read again gives {beat:#034x}")
    run.log.info("%s; spy captures of %s beats, %d cycles of the plan left after the reads", summary(run),
                 [len(c[2]) for c in captures], left)
    report(run, failures)
    assert left > 0, "the spy reads outlasted the traffic"
    assert sum(len(c[2]) for c in captures) >= 40


@cocotb.test(timeout_time=800, timeout_unit="us")
async def derandomizer_held(dut):
    """Suppression off, so every normal fragment is about 620 beats: eight L1As behind a main port held
    for 80 crossings, three more while it drains at 25% backpressure, and a second hold of 40 crossings
    in the drain. The block FIFOs fill and the builders stop reading the derandomizers while packets keep
    arriving; every fragment matches the model and none is lost."""
    crossings = 1500
    burst = [80 + 8 * k for k in range(8)]
    later = [400, 520, 640]
    holds = [(76, 156), (560, 600)]

    def commands(plan, rng):
        for index in burst + later:
            plan.add(index, L1A)

    cfg = Setup(orbit_length=ORBIT, latency=60, zs_mode=0, rin_timeout=255, ldq=dict(EVERY_KIND),
                ldq_sink=(SINK_RANDOM, 25))
    run = await traffic_run(dut, cfg, salt=522, crossings=crossings, commands=commands, stall=25, marks=False)
    plan = run.plan
    steps = []
    for first, last in holds:
        steps += [(plan.cycle(first), SINK_HOLD, 0), (plan.cycle(last), SINK_RANDOM, 25)]
    start_sink_schedule(run, steps)
    model = await run.finish()
    failures = run.failures + await check_counters(run)

    kinds = run.kinds()
    busy = [run.throttle_max(plan.cycle(first), plan.cycle(last)) for first, last in holds]
    run.log.info("%s; throttle during each hold %s", summary(run), busy)
    report(run, failures)
    assert kinds.get(LOST, 0) == 0 and kinds.get(NORMAL, 0) >= 6, kinds
    assert max(busy) >= BUSY, f"throttle during the holds {busy}"
