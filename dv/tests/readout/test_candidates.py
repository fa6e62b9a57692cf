import cocotb

from gt_model.fragments import (
    CAND_BAD, CAND_SINGLE, CANDIDATE_BLOCK, FLAG_BAD, NORMAL, PRIM_BAD, TYPE_NAMES, VERSION, flag_block, words_of,
)
from gt_model.readout import FLAG_FORCED
from gt_model.regs import REGS
from gt_model.timing import CYCLES_PER_XING, L1A
from harness import Setup
from plan import poisson_crossings, seeded
from scenarios import candidate_events, check_counters, summary, traffic_run

LATENCY = 60
# first L1As read rows not written since reset
STALE = (6, LATENCY - 6)
SPY_INDEX = LATENCY + 40
# the rows that the next candidate write after an injection can hit are read in three passes, one
# L1A every third crossing, so that the slots never fill and the one L1A that reads the hit row
# gives a normal fragment
EARLY, LATE = 12, 8
PASSES = 3
FIRST_WINDOW, SPACING = 200, 80
INJECTIONS = (
    ("candidate single", 5, 5, CAND_SINGLE),
    ("candidate double", 5, 40, CAND_BAD),
)
QUIET = 16
CROSSINGS = FIRST_WINDOW + SPACING * PASSES * len(INJECTIONS) + LATENCY + 60
EVERY_PART = PRIM_BAD | FLAG_BAD | CAND_BAD
# every second tower of rows 0 and 2 above its neighbours gives eight seeds
EIGHT_SEEDS = (0, 2, 4, 6, 16, 18, 20, 22)


def windows(kind):
    """(crossing before which INJECT is written, L1A crossings) of each pass of one injection kind."""
    result = []
    for phase in range(PASSES):
        base = FIRST_WINDOW + SPACING * (PASSES * kind + phase)
        l1as = [base + offset + LATENCY for offset in range(-EARLY, LATE) if (offset - phase) % PASSES == 0]
        result.append((base, l1as))
    return result


def window_l1as(kind=None):
    kinds = range(len(INJECTIONS)) if kind is None else [kind]
    return [index for k in kinds for _, l1as in windows(k) for index in l1as]


def set_record(plan, l1a, towers):
    """The record that an L1A reads holds exactly the given tower Et values."""
    position = plan.record_capture(l1a, LATENCY)
    assert position is not None, f"L1A {l1a.ordinal} reads no captured crossing"
    for tower in range(32):
        plan.trigger.pulses.pop((position - 1, tower), None)
    for tower, et in towers.items():
        plan.trigger.mark(position - 1, tower, et)


def expected_irq(model, read_cycle, cleared):
    """ECC_DOUBLE as the model gives it for a read in read_cycle after a clear in cycle cleared."""
    return int(any(e.double for e in model.events if cleared < e.cycle < read_cycle))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def candidate_parts(dut):
    """Candidate block of every fragment against the model, with stale candidate parts after reset,
    a corrected single error and a double error injected into the candidate part: status bits 10 and
    11, no flag changed, the latency-buffer counters and ECC_DOUBLE, and the spy buffer showing the
    candidate block of a fragment with eight candidates."""
    reads = []
    marks = {}

    def commands(plan, rng):
        for index in poisson_crossings(rng, STALE[0], STALE[1], mean=8):
            plan.add(index, L1A)
        plan.add(SPY_INDEX, L1A)
        busy = set(range(STALE[0], SPY_INDEX + 1))
        for kind in range(len(INJECTIONS)):
            for _, l1as in windows(kind):
                for index in l1as:
                    plan.add(index, L1A)
                busy |= set(range(l1as[0] - QUIET, l1as[-1] + 2 * QUIET + 1))
        for index in poisson_crossings(rng, SPY_INDEX + QUIET, CROSSINGS - 40, mean=20):
            if index not in busy:
                plan.add(index, L1A)

    def records(run):
        plan, rng = run.plan, seeded(run.seed, 42)
        spy = next(l1a for l1a in plan.l1as if l1a.index == SPY_INDEX)
        set_record(plan, spy, {tower: 1500 + 400 * k for k, tower in enumerate(EIGHT_SEEDS)})
        marks["spy"] = spy
        # every record that a window reads holds one to four hits, now and then a saturated one, on
        # even and odd towers by crossing so that no tower peaks in two crossings running
        for l1a in [l for l in plan.l1as if l.index in window_l1as()]:
            choices = range(l1a.index % 2, 32, 2)
            towers = {rng.choice(choices): rng.randint(300, 20000) for _ in range(rng.randint(1, 4))}
            if rng.random() < 0.2:
                towers[rng.choice(choices)] = 70000
            set_record(plan, l1a, towers)

    setup = Setup(orbit_length=128, latency=LATENCY, zs_mode=2, rin_timeout=255)
    run = await traffic_run(dut, setup, salt=41, crossings=CROSSINGS, commands=commands, stall=25,
                            before_start=records)
    env, plan = run.env, run.plan
    spy = marks["spy"]
    await env.write_reg("SPY_CFG", EVENT=spy.number)
    await env.command(SPY_ARM=1)

    async def read_irq(index):
        await env.until(plan.cycle(index))
        access = await env.access(False, REGS.address("IRQ_STATUS"))
        reads.append((access.cycle, REGS["IRQ_STATUS"].decode(access.read_data)["ECC_DOUBLE"]))

    # an injection lands just ahead of the crossing it names
    await read_irq(SPY_INDEX + QUIET)
    for kind, (name, first, second, _) in enumerate(INJECTIONS):
        for base, _ in windows(kind):
            await env.until(plan.cycle(base) - 12)
            await env.write_reg("INJECT", TARGET=5, BIT_A=first, BIT_B=second)
        await read_irq(window_l1as(kind)[-1] + QUIET)
    cleared = (await env.write_reg("IRQ_STATUS", ECC_DOUBLE=1)).cycle
    await read_irq(window_l1as()[-1] + 2 * QUIET)
    await env.until(plan.end)
    target = await env.read_field("INJECT", "TARGET")
    model = await run.finish()

    # the one event of the three passes of each kind that read an injected row
    found = {}
    for kind, (name, _, _, bit) in enumerate(INJECTIONS):
        rows = [e for e in model.events
                if e.observed is not None and plan_index(plan, e) in window_l1as(kind)]
        seen = [e for e in rows if e.observed.status & (CAND_SINGLE | CAND_BAD)]
        dut._log.info("%s: candidate status on L1As %s (%s) of %s", name, [e.ordinal for e in seen],
                      ", ".join(f"{e.observed.kind}:{e.observed.status:#x}" for e in seen),
                      [e.ordinal for e in rows])
        assert len(seen) == 1, f"{name}: {len(seen)} of {len(rows)} events carry candidate status bits"
        status = seen[0].observed.status
        assert status & (CAND_SINGLE | CAND_BAD) == bit, f"{name}: status {status:#x}"
        found[seen[0].ordinal] = bit
    run.status_overrides = found
    model = run.score()
    failures = run.failures + await check_counters(run)
    hits = {name: model.events[ordinal] for (name, _, _, bit) in INJECTIONS
            for ordinal, seen in found.items() if seen == bit}

    # spy buffer: the whole fragment of the armed event, candidate block included
    status = REGS["SPY_STATUS"].decode(await env.read_reg("SPY_STATUS"))
    event = next(e for e in model.events if e.ordinal == spy.ordinal)
    spied = []
    for index in range(status["BEATS"]):
        words = [await env.read_reg("SPY_DATA", 4 * index + k) for k in range(4)]
        spied.append(sum(word << (32 * k) for k, word in enumerate(words)))

    carrying = candidate_events(run)
    dut._log.info("%s; spy %s; ECC_DOUBLE reads %s", summary(run), status, reads)
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert target == 0, "INJECT target is cleared when used"

    # stale candidate parts: every part of an unwritten row is bad and counted
    stale = [e for e in model.events if e.record is not None and e.record.status & PRIM_BAD]
    assert len(stale) >= 3 and all(plan_index(plan, e) < STALE[1] + 1 for e in stale)
    for e in stale:
        assert e.observed.status & EVERY_PART == EVERY_PART, f"{e.name}: status {e.observed.status:#x}"
        if e.observed.kind == NORMAL:
            assert e.observed.beats[CANDIDATE_BLOCK:CANDIDATE_BLOCK + 2] == [0xC0000000, 0]
    assert model.counters.l1b_stale == 3 * len(stale)

    # injected errors: the records held candidates, a single error keeps them, a double error
    # empties the block and changes no flag
    single, double = hits["candidate single"], hits["candidate double"]
    for e in (single, double):
        assert e.stored.count > 0, f"{e.name}: the injected record held no candidate"
        assert not e.observed.status & (PRIM_BAD | FLAG_BAD), f"{e.name}: status {e.observed.status:#x}"
        assert e.record.flags == e.stored.flags and e.record.flags != [FLAG_FORCED] * 32
    assert single.record.count == single.stored.count and single.record.candidates == single.stored.candidates
    assert double.record.count == 0 and double.record.candidates == [0] * 8
    for e in (single, double):
        block = e.observed.beats[CANDIDATE_BLOCK:CANDIDATE_BLOCK + 2]
        assert block == e.record.candidate_block(), f"{e.name}: candidate block"
        assert e.observed.beats[5:7] == flag_block(e.stored, e.decision), f"{e.name}: flag block"
        assert e.observed.kind == NORMAL, f"{e.name}: {e.observed.kind} fragment, the slots were free"
    assert model.counters.l1b_single == 1 and model.counters.l1b_double == 1

    # ECC_DOUBLE: clear through the stale reads and the single error, set by the double error
    for cycle, value in reads:
        assert value == expected_irq(model, cycle, cleared if cycle > cleared else 0), (cycle, value)
        assert not any(0 < cycle - e.cycle < CYCLES_PER_XING * QUIET // 2 for e in model.events), \
            "an L1A too close to a read"
    assert [value for _, value in reads] == [0, 0, 1, 0]

    # spy: the stored beats are the fragment sent and the model's, with eight candidates
    assert event.observed.kind == NORMAL and event.record.count == 8
    assert status == dict(ARMED=0, DONE=1, TRUNCATED=0, BEATS=len(event.beats)), status
    assert spied == event.observed.beats == event.beats
    assert words_of(spied[0])[1] >> 25 & 0xF == VERSION
    assert words_of(spied[CANDIDATE_BLOCK])[0] == 0xC0000008
    assert all(w >> 16 and w & 0xFFFF for w in words_of(spied[CANDIDATE_BLOCK + 1]))
    assert len(carrying) >= 10


def plan_index(plan, event):
    """The planned crossing of an L1A, found by its crossing's start cycle."""
    return next(l1a.index for l1a in plan.l1as if l1a.cycle == event.cycle)


ROWS = 1024
WRAP_CROSSINGS = 1400
# (crossing of the write to latency 0, first and last L1A crossing at latency 0) of each pass
PASSES_AT_ZERO = {"unwritten": (390, 400, 556), "stale stamp": (1090, 1100, 1256)}
RESTORE = 10
# every front end sends 78 words per L1A, so L1As closer than about 10 crossings fill the slots
ZERO_SPACING = 12


def zero_l1as(name):
    _, first, last = PASSES_AT_ZERO[name]
    return list(range(first, last + 1, ZERO_SPACING))


def mark_tag(plan, tag, towers):
    """Tower Et values in the record of the crossing with the given tag."""
    position = next(p for p, capture in enumerate(plan.captures) if capture.xing == tag)
    for tower, et in towers.items():
        plan.trigger.mark(position - 1, tower, et)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def stale_stamp_after_wrap(dut):
    """L1As at latency 0 read the row of their own crossing before its record is written. Before the
    buffer wraps the row was never written, after it the row holds, under another stamp, a record of
    1,024 crossings earlier that had candidates. Both give a bad candidate part among the other bad
    parts, counted as stale, with the output under backpressure."""
    def commands(plan, rng):
        quiet = [(write - 2, last + RESTORE + 4) for write, _, last in PASSES_AT_ZERO.values()]
        for index in poisson_crossings(rng, LATENCY + 16, WRAP_CROSSINGS - 40, mean=16):
            if not any(first <= index <= last for first, last in quiet):
                plan.add(index, L1A)
        for name in PASSES_AT_ZERO:
            for index in zero_l1as(name):
                plan.add(index, L1A)

    def records(run):
        plan, rng = run.plan, seeded(run.seed, 44)
        # rows that the second pass finds under an old stamp hold one to three hits
        for index in zero_l1as("stale stamp"):
            choices = range(index % 2, 32, 2)
            hits = {rng.choice(choices): rng.randint(1000, 20000) for _ in range(rng.randint(1, 3))}
            mark_tag(plan, index - ROWS, hits)

    setup = Setup(orbit_length=128, latency=LATENCY, zs_mode=2, rin_timeout=255)
    run = await traffic_run(dut, setup, salt=43, crossings=WRAP_CROSSINGS, commands=commands, stall=25,
                            before_start=records)
    env, plan = run.env, run.plan
    for name, (write, _, last) in PASSES_AT_ZERO.items():
        await env.until(plan.cycle(write))
        await env.write_reg("L1B_LATENCY", VALUE=0)
        await env.until(plan.cycle(last + RESTORE))
        await env.write_reg("L1B_LATENCY", VALUE=LATENCY)
    model = await run.finish()
    failures = run.failures + await check_counters(run)
    dut._log.info("%s", summary(run))
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"

    frames = run.trigger.frames
    stale = []
    for name in PASSES_AT_ZERO:
        events = [e for e in model.events if plan_index(plan, e) in zero_l1as(name)]
        assert len(events) == len(zero_l1as(name))
        held = []
        for e in events:
            assert e.tag == e.crossing.xing, f"{e.name}: tag {e.tag} read at latency 0"
            written = [f for f in frames if f.xing % ROWS == e.tag % ROWS and f.capture < e.cycle]
            if name == "unwritten":
                assert not written, f"{e.name}: row {e.tag % ROWS} was written"
            else:
                assert written[-1].xing == e.tag - ROWS, f"{e.name}: row holds crossing {written[-1].xing}"
                held.append(written[-1].clusters.count)
            assert e.observed.status & EVERY_PART == EVERY_PART, f"{e.name}: status {e.observed.status:#x}"
            if e.observed.kind == NORMAL:
                assert e.observed.beats[CANDIDATE_BLOCK:CANDIDATE_BLOCK + 2] == [0xC0000000, 0]
        dut._log.info("%s: %d L1As at latency 0, %s; candidates in the rows read: %s", name, len(events),
                      sorted({TYPE_NAMES[e.observed.kind] for e in events}), held)
        assert sum(1 for e in events if e.observed.kind == NORMAL) >= len(events) // 2
        if name == "stale stamp":
            assert sum(1 for count in held if count) >= len(held) // 2, "the old rows held few candidates"
        stale += events
    assert model.counters.l1b_stale == 3 * len(stale)
    ordinals = {e.ordinal for e in stale}
    assert not [e.name for e in model.events if e.ordinal not in ordinals and e.record.status]
    assert len(candidate_events(run)) >= 20
