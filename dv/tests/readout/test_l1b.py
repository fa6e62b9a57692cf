import cocotb

from gt_model.fragments import (
    CAND_BAD, CLOSE_OK, FIRST_BLOCK, FLAG_BAD, FLAG_SINGLE, NORMAL, PRIM_BAD, PRIM_SINGLE, describe, words_of,
)
from gt_model.readout import FLAG_FORCED
from gt_model.regs import REGS
from gt_model.timing import L1A
from harness import Setup, run_seed
from plan import poisson_crossings
from scenarios import check_counters, summary, traffic_run

XING = 8


@cocotb.test(timeout_time=200, timeout_unit="us")
async def stale_rows_after_reset(dut):
    """L1As soon after reset with the longest latency read unwritten rows: forced flags, no candidates,
    marked events."""
    latency = 960

    def commands(plan, rng):
        for index in poisson_crossings(rng, 4, latency - 8, mean=60):
            plan.add(index, L1A)
        for index in poisson_crossings(rng, latency + 20, latency + 200, mean=30):
            plan.add(index, L1A)

    setup = Setup(orbit_length=256, latency=latency, zs_mode=2, rin_timeout=255)
    run = await traffic_run(dut, setup, salt=31, crossings=latency + 260, commands=commands, stall=25)
    model = await run.finish()
    failures = run.failures + await check_counters(run)
    stale = [e for e in model.events if e.record.status & PRIM_BAD]
    fresh = [e for e in model.events if not e.record.status]
    dut._log.info("%s; %d stale, %d with a written record", summary(run), len(stale), len(fresh))
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert len(stale) >= 8 and len(fresh) >= 3
    every_part = PRIM_BAD | FLAG_BAD | CAND_BAD
    for event in stale:
        status = event.observed.status
        assert status & every_part == every_part, f"{event.name}: status {status:#x}"
        assert event.record.flags == [FLAG_FORCED] * 32 and event.record.count == 0
    assert any(e.record.count for e in fresh), "no written record held a candidate"
    assert await run.env.read_field("L1B_STALE", "COUNT") == 3 * len(stale)


def inject(target, first, second, link=0):
    return REGS["INJECT"].encode(TARGET=target, LINK=link, BIT_A=first, BIT_B=second)


WINDOW = 4
# a flag part is written about seven crossings after its capture, at the halo deadline
EARLY = 12
INJECTIONS = (
    ("primitive single", 1, 5, 5, PRIM_SINGLE),
    ("flag single", 2, 9, 9, FLAG_SINGLE),
    ("primitive double", 1, 5, 9, PRIM_BAD),
    ("flag double", 2, 3, 40, FLAG_BAD),
)
DERAND = (("derandomizer single", 7, 5, 5), ("derandomizer double", 12, 5, 9))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def injected_ecc_errors(dut):
    """INJECT into latency-buffer parts and derandomizer entries: singles corrected, doubles marked."""
    latency = 60
    spacing = 300
    marks = {}

    def commands(plan, rng):
        # consecutive L1As read every row that the next write after an injection can hit
        base = latency + 40
        marks["lb"] = []
        for k, _ in enumerate(INJECTIONS):
            written = base + spacing * k
            marks["lb"].append(written)
            for offset in range(-EARLY, 2 * WINDOW):
                plan.add(written + offset + latency, L1A)
        marks["derand"] = []
        for k, _ in enumerate(DERAND):
            index = base + spacing * (len(INJECTIONS) + k)
            marks["derand"].append(index)
            plan.add(index + 2, L1A)
            plan.add(index + 30, L1A)

    force = {7: 1, 12: 1}
    setup = Setup(orbit_length=128, latency=latency, zs_mode=1, rin_timeout=255, force_mask=force)
    crossings = latency + 40 + spacing * (len(INJECTIONS) + len(DERAND)) + 60
    run = await traffic_run(dut, setup, salt=32, crossings=crossings, commands=commands, stall=25)
    env, plan = run.env, run.plan

    # an injection lands just ahead of the crossing it names
    for (name, target, first, second, _), index in zip(INJECTIONS, marks["lb"]):
        await env.until(plan.cycle(index) - 12)
        await env.write_reg("INJECT", TARGET=target, BIT_A=first, BIT_B=second)
    derand_writes = []
    for (name, link, first, second), index in zip(DERAND, marks["derand"]):
        await env.until(plan.cycle(index) - 4)
        derand_writes.append((await env.write_reg("INJECT", TARGET=3, LINK=link, BIT_A=first, BIT_B=second)).cycle)
    await env.until(plan.end)
    cleared = await env.read_field("INJECT", "TARGET")
    model = await run.finish()

    # find the one event of each window that read the injected row
    found = {}
    for (name, target, first, second, bit), index in zip(INJECTIONS, marks["lb"]):
        window = [e for e in model.events if -EARLY <= e.crossing.xing - latency - index < 2 * WINDOW
                  and e.observed is not None]
        hits = [e for e in window if e.observed.status & bit]
        dut._log.info("%s: status bit %#x seen on %s", name, bit, [e.ordinal for e in hits])
        assert len(hits) == 1, f"{name}: {len(hits)} of {len(window)} events carry status bit {bit:#x}"
        found[hits[0].ordinal] = found.get(hits[0].ordinal, 0) | bit
    run.status_overrides = found

    # derandomizer: the first kept channel written on the link after the injection
    entries = []
    for (name, link, first, second), written in zip(DERAND, derand_writes):
        event = next(e for e in model.events if e.kind == NORMAL and e.slot.result[link][1] > written)
        entries.append((name, event, link, first != second))
        if first != second:
            run.ded.add((event.ordinal, link))
    model = run.score()

    failures = [f for f in run.failures]
    for name, first_pass, link, double in entries:
        if not double:
            continue
        event = model.events[first_pass.ordinal]
        failures = [f for f in failures if not f.startswith(event.name + ":")]
        problem = entry_differences(event, link)
        if problem:
            failures.append(f"{name}: {problem}")
    counters = await check_counters(run, skip=("DERAND_SINGLE", "DERAND_DOUBLE"))
    single = await env.read_reg("RL_COUNT_D", 7)
    double = await env.read_reg("RL_COUNT_D", 12)
    irq = await env.read_field("IRQ_STATUS", "ECC_DOUBLE")
    dut._log.info("%s; derandomizer counts link 7 %#x, link 12 %#x", summary(run), single, double)
    assert not failures + counters, f"{len(failures + counters)} mismatches, first: {(failures + counters)[0]}"
    assert cleared == 0, "INJECT target is cleared when used"
    assert model.counters.l1b_single == 2 and model.counters.l1b_double == 2
    assert REGS["RL_COUNT_D"].decode(single) == dict(DERAND_DOUBLE=0, DERAND_SINGLE=1)
    assert REGS["RL_COUNT_D"].decode(double) == dict(DERAND_DOUBLE=1, DERAND_SINGLE=0)
    assert irq == 1


def entry_differences(event, link):
    """A double error in a derandomizer entry may change at most two bits of its three channel words."""
    frag = event.observed
    expected, seen = event.beats, frag.beats
    if len(expected) != len(seen):
        return f"{event.name}: {len(seen)} beats, expected {len(expected)}"
    builder, column = divmod(link, 8)
    position = FIRST_BLOCK
    for b in range(builder):
        position += (words_of(expected[position])[0] >> 16) & 0xFF
    words_expected = [w for beat in expected[position:] for w in words_of(beat)]
    words_seen = [w for beat in seen[position:] for w in words_of(beat)]
    earlier = sum(len(r[0].kept) for j, r in enumerate(event.slot.result[8 * builder + k] for k in range(column))
                  if r[0].status == CLOSE_OK)
    allowed = set(range(9 + 3 * earlier, 9 + 3 * earlier + 3))
    flips = 0
    for index, (a, b) in enumerate(zip(words_expected, words_seen)):
        if a != b:
            beat = position + index // 4
            if beat == len(expected) - 1:
                continue
            if index not in allowed:
                return f"{event.name}: word {index} of block {builder} differs: " + describe(expected, seen)
            flips += bin(a ^ b).count("1")
    if flips > 2:
        return f"{event.name}: {flips} bits of the entry differ"
    return None


@cocotb.test(timeout_time=200, timeout_unit="us")
async def deadline_lowered_under_traffic(dut):
    """HALO_DEADLINE lowered under traffic: crossings whose lookup has passed get no flag part, and the
    L1As that read them find a stale flag part and force every flag."""
    latency, old, new = 60, 6, 2
    change = latency + 120

    def commands(plan, rng):
        for tag in range(change - 10, change + 3):
            plan.add(tag + latency, L1A)
        for index in poisson_crossings(rng, change + latency + 30, change + latency + 200, mean=30):
            plan.add(index, L1A)

    setup = Setup(orbit_length=128, latency=latency, zs_mode=2, rin_timeout=255)
    run = await traffic_run(dut, setup, salt=33, crossings=change + latency + 260, commands=commands, stall=25)
    env, plan = run.env, run.plan
    await env.write_reg("SRP_CFG", HALO_DEADLINE=old)
    await env.until(plan.cycle(change) + 3)
    await env.write_reg("SRP_CFG", HALO_DEADLINE=new)
    model = await run.finish()
    hits = [e for e in model.events if e.observed is not None and e.observed.status & FLAG_BAD]
    tags = [e.tag for e in hits]
    dut._log.info("flag part stale for tags %s, deadline lowered in crossing %d", tags, change)
    assert len(hits) == old - new, f"{len(hits)} events with a stale flag part, expected {old - new}"
    assert tags == list(range(tags[0], tags[0] + len(tags))), "stale flag parts are not consecutive"
    assert all(not e.observed.status & (PRIM_BAD | CAND_BAD) for e in hits)
    run.stale_overrides = {e.ordinal: FLAG_BAD for e in hits}
    run.score()
    failures = run.failures + await check_counters(run)
    dut._log.info("%s", summary(run))
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert all(e.record.flags == [FLAG_FORCED] * 32 for e in run.model.events if e.ordinal in run.stale_overrides)
