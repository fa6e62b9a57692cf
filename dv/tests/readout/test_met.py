import cocotb

from gt_model.fragments import (
    CAND_BAD, CAND_SINGLE, CANDIDATE_BLOCK, EMPTY, FLAG_BAD, LOST, MET_ENABLED, NORMAL, PRIM_BAD, REJECTED,
    TYPE_NAMES, injected_status, words_of,
)
from gt_model.met import unpack_sum_word
from gt_model.regs import REGS
from gt_model.timing import L1A
from harness import Setup, run_seed
from plan import poisson_crossings, seeded
from readout_env import SINK_HOLD, SINK_RANDOM
from scenarios import (
    WITH_RECORD, check_counters, check_sums, random_met, scatter_deposits, start_sink_schedule, sum_words,
    summary, traffic_run,
)

ORBIT = 128
# long enough that the record read by an L1A is far from the L1A's own crossing
LATENCY = 100
FIRST = LATENCY + 16


def plan_index(plan, event):
    return next(l1a.index for l1a in plan.l1as if l1a.cycle == event.cycle)


def set_record(plan, l1a, towers):
    """The record that an L1A reads holds exactly the given tower Et values."""
    position = plan.record_capture(l1a, LATENCY)
    assert position is not None, f"L1A {l1a.ordinal} reads no captured crossing"
    for tower in range(32):
        plan.trigger.pulses.pop((position - 1, tower), None)
    for tower, et in towers.items():
        plan.trigger.mark(position - 1, tower, et)


def filter_setup(met):
    # showers pass the energy window and most noise-only events are rejected
    return Setup(orbit_length=ORBIT, latency=LATENCY, zs_mode=2, rin_timeout=255, filter_enable=True,
                 filter_min=1500, filter_max=60000, pedestal=90, threshold_loss=3, met=met)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def random_sums(dut):
    """Random coefficients, threshold and shift, deposits in many crossings, 25% backpressure and the
    energy filter on: every fragment against the model, and status bit 13 and the sum words of every
    normal, empty and rejected fragment against the frame of the crossing that its L1A reads."""
    rng = seeded(run_seed(), 71)
    met = random_met(rng)

    def deposits(run):
        scatter_deposits(run.plan, seeded(run.seed, 72))

    run = await traffic_run(dut, filter_setup(met), salt=71, crossings=900, mean=10, stall=25,
                            before_start=deposits)
    model = await run.finish()
    failures = run.failures + await check_counters(run)
    sums, differs = check_sums(run)
    kinds = run.kinds()
    carrying = [e for e in model.events if e.observed is not None and e.observed.kind == NORMAL
                and any(unpack_sum_word(w)["value"] for w in sum_words(e.observed))]
    saturated = [e for e in carrying if any(unpack_sum_word(w)["saturated"] for w in sum_words(e.observed))]
    dut._log.info("%s; MET_MIN %d, MET_SHIFT %d; %d normal fragments with non-zero sums, %d saturated, "
                  "%d L1As whose own crossing has other sums", summary(run), met["met_min"], met["met_shift"],
                  len(carrying), len(saturated), len(differs))
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert not sums, f"{len(sums)} sum mismatches, first: {sums[0]}"
    assert kinds.get(NORMAL, 0) >= 20 and kinds.get(REJECTED, 0) >= 3, kinds
    assert len(carrying) >= 10
    assert len(differs) >= len(model.events) // 4, "the record and the L1A crossing too often agree"
    # the sums are on from the first BC0, so every record read carries the enable bit
    for e in model.events:
        if e.observed.kind in WITH_RECORD:
            assert e.observed.status & MET_ENABLED, f"{e.name}: status {e.observed.status:#06x}"


@cocotb.test(timeout_time=300, timeout_unit="us")
async def enable_mid_run(dut):
    """MET_CFG.ENABLE cleared and set again mid-orbit: status bit 13 and the sum words follow the record
    that each L1A reads, so L1As up to L1B_LATENCY crossings after each apply show the old state."""
    rng = seeded(run_seed(), 73)
    met = random_met(rng)
    crossings = 8 * ORBIT
    writes = {3 * ORBIT - 84: 0, 5 * ORBIT - 70: 1}

    def deposits(run):
        scatter_deposits(run.plan, seeded(run.seed, 74), rate=0.5)

    # high classification thresholds, so the deposits seldom widen the readout and the output keeps up
    setup = Setup(orbit_length=ORBIT, latency=LATENCY, zs_mode=2, rin_timeout=255, srp_low=4000, srp_high=16000,
                  met=met)
    run = await traffic_run(dut, setup, salt=73, crossings=crossings, mean=8, stall=25, tail=400,
                            before_start=deposits)
    env, plan = run.env, run.plan
    for index, enable in writes.items():
        await env.until(plan.cycle(index))
        await env.write_reg("MET_CFG", ENABLE=enable, MIN=met["met_min"], SHIFT=met["met_shift"])
    model = await run.finish()
    failures = run.failures + await check_counters(run)
    sums, _ = check_sums(run)

    # L1As against the applied register: a record of the other state read after each apply
    held_on, held_off, on, off = [], [], [], []
    for e in model.events:
        if e.observed is None or e.observed.kind not in WITH_RECORD:
            continue
        applied = run.registers.field("MET_CFG", "ENABLE", e.cycle, active=True)
        shown = bool(e.observed.status & MET_ENABLED)
        group = {(0, True): held_on, (1, False): held_off, (1, True): on, (0, False): off}[(applied, shown)]
        group.append(plan_index(plan, e))
    dut._log.info("%s; bit 13 set with the enable applied clear on L1As %s, clear with it set on %s; "
                  "%d set and %d clear as applied", summary(run), held_on, held_off, len(on), len(off))
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert not sums, f"{len(sums)} sum mismatches, first: {sums[0]}"
    assert len(held_on) >= 5 and len(held_off) >= 5 and len(on) >= 10 and len(off) >= 5
    for group in (held_on, held_off):
        assert max(group) - min(group) <= LATENCY, group


# the rows that the next candidate write after an injection can hit are read in three passes, one L1A
# every third crossing, so the slots never fill and the one L1A that reads the hit row gives a normal
# fragment
EARLY, LATE = 12, 8
PASSES = 3
FIRST_WINDOW, SPACING = 160, 80
# (name, INJECT.WORD, BIT_A, BIT_B)
INJECTIONS = (
    ("codeword 3", 3, 5, 40),
    ("sums single", 2, 9, 9),
    ("sums double", 2, 5, 40),
)
QUIET = 16
INJECT_CROSSINGS = FIRST_WINDOW + SPACING * PASSES * len(INJECTIONS) + LATENCY + 60


def windows(kind):
    """(crossing before which INJECT is written, L1A crossings) of each pass of one injection."""
    result = []
    for phase in range(PASSES):
        base = FIRST_WINDOW + SPACING * (PASSES * kind + phase)
        l1as = [base + offset + LATENCY for offset in range(-EARLY, LATE) if (offset - phase) % PASSES == 0]
        result.append((base, l1as))
    return result


def window_l1as(kind=None):
    kinds = range(len(INJECTIONS)) if kind is None else [kind]
    return [index for k in kinds for _, l1as in windows(k) for index in l1as]


@cocotb.test(timeout_time=300, timeout_unit="us")
async def injected_sum_errors(dut):
    """INJECT target 5 on codeword 2 of the candidate part, which holds the sums: a single error
    corrected and counted with the sums kept, a double error giving a bad part with zero candidates and
    zero sums, status bit 11 and bit 13 clear, counted, and raising ECC_DOUBLE. WORD 3 flips nothing."""
    rng = seeded(run_seed(), 75)
    met = random_met(rng, min_et=250)
    reads = []

    def commands(plan, rng):
        busy = set()
        for kind in range(len(INJECTIONS)):
            for _, l1as in windows(kind):
                for index in l1as:
                    plan.add(index, L1A)
                busy |= set(range(l1as[0] - QUIET, l1as[-1] + 2 * QUIET + 1))
        for index in poisson_crossings(rng, FIRST, INJECT_CROSSINGS - 40, mean=20):
            if index not in busy:
                plan.add(index, L1A)

    def records(run):
        plan, rng = run.plan, seeded(run.seed, 76)
        # every record that a window reads holds one to four deposits above MET_MIN, on even and odd
        # towers by crossing
        for l1a in [l for l in plan.l1as if l.index in window_l1as()]:
            choices = range(l1a.index % 2, 32, 2)
            towers = {rng.choice(choices): rng.randint(300, 20000) for _ in range(rng.randint(1, 4))}
            set_record(plan, l1a, towers)

    setup = Setup(orbit_length=ORBIT, latency=LATENCY, zs_mode=2, rin_timeout=255, met=met)
    run = await traffic_run(dut, setup, salt=75, crossings=INJECT_CROSSINGS, commands=commands, stall=25,
                            before_start=records)
    env, plan = run.env, run.plan

    async def read_irq(index):
        await env.until(plan.cycle(index))
        access = await env.access(False, REGS.address("IRQ_STATUS"))
        reads.append((access.cycle, REGS["IRQ_STATUS"].decode(access.read_data)["ECC_DOUBLE"]))

    for kind, (name, word, first, second) in enumerate(INJECTIONS):
        for base, _ in windows(kind):
            await env.until(plan.cycle(base) - 12)
            await env.write_reg("INJECT", TARGET=5, WORD=word, BIT_A=first, BIT_B=second)
        await read_irq(window_l1as(kind)[-1] + QUIET)
    await env.until(plan.end)
    target = await env.read_field("INJECT", "TARGET")
    model = await run.finish()

    # the one event of the three passes of each injection that read the hit row
    found, hits = {}, {}
    for kind, (name, word, first, second) in enumerate(INJECTIONS):
        bits = injected_status(5, word, first, second)
        rows = [e for e in model.events if e.observed is not None and plan_index(plan, e) in window_l1as(kind)]
        seen = [e for e in rows if e.observed.status & (CAND_SINGLE | CAND_BAD)]
        dut._log.info("%s: candidate status on L1As %s (%s) of %s", name, [e.ordinal for e in seen],
                      ", ".join(f"{TYPE_NAMES[e.observed.kind]}:{e.observed.status:#x}" for e in seen),
                      [e.ordinal for e in rows])
        assert len(seen) == (1 if bits else 0), f"{name}: {len(seen)} of {len(rows)} events carry candidate status"
        for e in seen:
            assert e.observed.status & (CAND_SINGLE | CAND_BAD) == bits, f"{name}: status {e.observed.status:#x}"
            found[e.ordinal] = bits
            hits[name] = e.ordinal
    run.status_overrides = found
    model = run.score()
    failures = run.failures + await check_counters(run)
    sums, _ = check_sums(run)
    dut._log.info("%s; ECC_DOUBLE reads %s", summary(run), reads)
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert not sums, f"{len(sums)} sum mismatches, first: {sums[0]}"
    assert target == 0, "INJECT target is cleared when used"

    single, double = model.events[hits["sums single"]], model.events[hits["sums double"]]
    for e in (single, double):
        assert e.observed.kind == NORMAL, f"{e.name}: {TYPE_NAMES[e.observed.kind]} fragment, the slots were free"
        assert e.stored.met_x >> 31 and e.stored.met_y >> 31, f"{e.name}: the record read had its sums off"
        assert not e.observed.status & (PRIM_BAD | FLAG_BAD), f"{e.name}: status {e.observed.status:#x}"
    assert sum_words(single.observed) == [single.stored.met_x, single.stored.met_y]
    assert single.observed.status & MET_ENABLED
    assert sum_words(double.observed) == [0, 0] and not double.observed.status & MET_ENABLED
    assert words_of(double.observed.beats[CANDIDATE_BLOCK])[0] == 0xC0000000
    assert model.counters.l1b_single == 1 and model.counters.l1b_double == 1
    assert [value for _, value in reads] == [0, 0, 1]


@cocotb.test(timeout_time=300, timeout_unit="us")
async def empty_under_busy(dut):
    """tready held low with the sums on: the throttle reaches BUSY and the empty fragments of later L1As
    carry status bit 13 from the records they read, as the model gives them."""
    marks = {}
    rng = seeded(run_seed(), 77)

    def commands(plan, rng):
        marks["first"] = FIRST + 4
        for k in range(56):
            plan.add(marks["first"] + 10 * k, L1A)
        marks["last"] = marks["first"] + 10 * 55
        for k in range(8):
            plan.add(marks["last"] + 40 + 24 * k, L1A)

    def deposits(run):
        scatter_deposits(run.plan, seeded(run.seed, 78))

    setup = Setup(orbit_length=ORBIT, latency=LATENCY, zs_mode=2, rin_timeout=255, met=random_met(rng))
    run = await traffic_run(dut, setup, salt=77, crossings=FIRST + 800, commands=commands, stall=25,
                            before_start=deposits)
    plan = run.plan
    hold = plan.cycle(marks["first"] + 8)
    release = plan.cycle(marks["last"] + 20)
    start_sink_schedule(run, [(hold, SINK_HOLD, 0), (release, SINK_RANDOM, 25)])
    model = await run.finish()
    failures = run.failures + await check_counters(run)
    sums, _ = check_sums(run)
    kinds = run.kinds()
    empty = [e for e in model.events if e.observed is not None and e.observed.kind == EMPTY]
    dut._log.info("%s; throttle %d while held", summary(run), run.throttle_max(hold, release))
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert not sums, f"{len(sums)} sum mismatches, first: {sums[0]}"
    assert run.throttle_max(hold, release) >= 2, "the throttle never reached BUSY"
    assert len(empty) >= 4 and kinds.get(LOST, 0) == 0, kinds
    for e in empty:
        assert e.observed.status & MET_ENABLED and e.record.met_status, f"{e.name}: {e.observed.status:#06x}"
        assert len(e.observed.beats) == 2
