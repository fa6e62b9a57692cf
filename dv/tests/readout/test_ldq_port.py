import cocotb

from gt_model.fragments import CALIBRATION, EMPTY, FLUSHED, LOST, NORMAL, REJECTED, TYPE_NAMES
from gt_model.ldq import CALIBRATION_KIND, EVERY_KIND, reservation
from gt_model.regs import REGS
from gt_model.timing import L1A, RESYNC
from harness import Setup, run_seed
from plan import poisson_crossings
from readout_env import SINK_HOLD, SINK_RANDOM, SINK_READY
from scenarios import check_counters, start_sink_schedule, summary, traffic_run

ORBIT = 128
XING = 8
WORDS_PER_BEAT = 4
LARGEST = 630
CALIBRATION_UNSUPPRESSED = 622
NO_SELECTION = dict(ENABLE=0)


def setup(**changes):
    values = dict(orbit_length=ORBIT, latency=60, zs_mode=2, rin_timeout=255)
    values.update(changes)
    return Setup(**values)


def filter_setup(**changes):
    # noise alone keeps almost nothing at the normal threshold, so only showers pass the window
    values = dict(filter_enable=True, filter_min=1500, filter_max=60000, pedestal=90, threshold_loss=3,
                  force_mask={4: 0x3, 20: 0x1000000})
    values.update(changes)
    return setup(**values)


def local_schedule(run, steps):
    """steps: (cycle, mode) of the local sink in cycle order; returns the cycles each took effect. The
    run's timing checks of the local port start at the last change to ready."""
    applied = []

    async def play():
        for cycle, mode in steps:
            await run.env.until(cycle)
            applied.append(await run.env.ldq_sink(mode, 0, cycle))
            run.ldq_ready_from = applied[-1] if mode == SINK_READY else None

    cocotb.start_soon(play())
    return applied


def kind_name(frag):
    return "calibration " + TYPE_NAMES[frag.type] if frag.kind == CALIBRATION_KIND else TYPE_NAMES[frag.type]


def local_summary(run):
    segment = run.local.final
    arrived = set(segment.arrived)
    kinds = {}
    for choice in segment.choices:
        name = kind_name(choice.fragment)
        seen = kinds.setdefault(name, [0, 0, 0])
        seen[0] += 1
        seen[1] += choice.selected
        seen[2] += choice.index in arrived
    return "; ".join(f"{name} {total} sent, {chosen} selected, {copied} copied"
                     for name, (total, chosen, copied) in sorted(kinds.items()))


def report(run, failures):
    run.log.info("%s; local-DAQ port: %s; %s", summary(run), run.local.summary(), local_summary(run))
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"


def copied_kinds(run):
    segment = run.local.final
    return {kind_name(c.fragment) for c in segment.choices if c.index in set(segment.arrived)}


def main_trace(run):
    """Main beats and throttle changes relative to the start of the plan."""
    first = run.plan.first
    beats = [(c - first, d, last) for segment in run.env.beats() for c, d, last, _ in segment if c > run.since]
    throttle = [(c - first, s) for c, s in run.env.throttle() if c > run.since]
    return beats, throttle


class LengthSource:
    """Front-end samples that give every normal fragment a chosen length under global suppression: the
    kept channels peak at 1,000 counts and every other sample sits at the pedestal."""

    FIXED_BEATS = 10
    BLOCK_MIN = 3
    BLOCK_MAX = 153
    HOT = (100, 400, 1000, 700, 400, 200)
    QUIET = (100,) * 6

    def __init__(self, lengths, default=22):
        self.lengths = lengths
        self.default = default

    def shower(self, ordinal):
        return None

    @classmethod
    def kept_per_link(cls, length):
        extra = length - cls.FIXED_BEATS - 4 * cls.BLOCK_MIN
        assert 0 <= extra <= 4 * (cls.BLOCK_MAX - cls.BLOCK_MIN), length
        kept = []
        for _ in range(4):
            beats = cls.BLOCK_MIN + min(extra, cls.BLOCK_MAX - cls.BLOCK_MIN)
            extra -= beats - cls.BLOCK_MIN
            # the fewest channels whose block of one header, eight tower words and three words per
            # channel fills `beats` beats
            channels = max(0, -(-(4 * beats - 12) // 3))
            kept += [min(25, max(0, channels - 25 * j)) for j in range(8)]
        return kept

    def samples(self, ordinal, link):
        kept = self.kept_per_link(self.lengths.get(ordinal, self.default))[link]
        return [list(self.HOT if channel < kept else self.QUIET) for channel in range(25)]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def disabled_at_reset(dut):
    """LDQ_CFG left at its reset value under Poisson traffic and 25% backpressure on both ports: the main
    stream and throttle against the model, and ldq_axis_tvalid never high."""
    run = await traffic_run(dut, setup(ldq={}, ldq_sink=(SINK_RANDOM, 25)), salt=401, crossings=5 * ORBIT,
                            mean=16, stall=25)
    valid_before = run.env.ldq_valid_cycles()
    await run.finish()
    failures = run.failures + await check_counters(run)
    config = await run.env.read_reg("LDQ_CFG")
    valid = run.env.ldq_valid_cycles() - valid_before
    if config != REGS["LDQ_CFG"].reset_value():
        failures.append(f"LDQ_CFG reads {config:#010x}, reset value {REGS['LDQ_CFG'].reset_value():#010x}")
    if valid:
        failures.append(f"ldq_axis_tvalid high in {valid} cycles with the port disabled")
    if run.local.registers != dict(copied=0, dropped=0, irq=0, fill=0, high_water=0):
        failures.append(f"local-DAQ registers {run.local.registers} with the port disabled")
    report(run, failures)
    assert run.model.checked == len(run.model.events) >= 20


@cocotb.test(timeout_time=300, timeout_unit="us")
async def every_kind_no_backpressure(dut):
    """Every kind selected, prescale 1, tready high on both ports, filter rejects among the events: the
    local stream is the main one, word for word, one word a cycle whenever a pair is waiting."""
    run = await traffic_run(dut, filter_setup(ldq=EVERY_KIND, ldq_sink=(SINK_READY, 0)), salt=402,
                            crossings=12 * ORBIT, mean=40, stall=0)
    valid_before = run.env.ldq_valid_cycles()
    await run.finish()
    failures = run.failures + await check_counters(run)
    segment = run.local.final
    # the count that the disabled case expects to stay at zero follows the port
    if run.env.ldq_valid_cycles() - valid_before < len(segment.words):
        failures.append(f"{run.env.ldq_valid_cycles() - valid_before} valid cycles counted for "
                        f"{len(segment.words)} words")
    if segment.arrived != [c.index for c in segment.choices]:
        failures.append(f"{len(segment.arrived)} of {len(segment.choices)} main fragments on the local port")
    local_words = [w[1] for w in segment.words]
    main_words = [w for c in segment.choices for w in c.fragment.words]
    if local_words != main_words:
        failures.append("the local word stream differs from the main one")
    kinds = copied_kinds(run)
    report(run, failures)
    assert {"normal", "rejected"} <= kinds, kinds
    assert len(segment.choices) >= 20


@cocotb.test(timeout_time=400, timeout_unit="us")
async def prescale_mixed_kinds(dut):
    """Prescale 3 with every kind selected: calibration events (normal and empty under the busy level),
    filter rejects, empty and lost fragments of a held output that fills the L1A FIFO, and flushed ones
    of a resync with events pending; LDQ_CFG written again mid-run to restart the count."""
    from bench import Case, CalSetup, Step, arm, calibration_run

    # the burst is spaced so that the front ends keep up with its packets, and the held output is
    # released without backpressure so that it drains before the resync
    crossings = 1750
    burst = list(range(440, 1100, 10))
    held = [1482, 1490, 1498]
    resync = 1510
    cal = CalSetup([Step(0x300, 2, 0x0000_0300), Step(0x280, 1, 0x0040_0000)], loop=True, period=2,
                   fire_bunch=56, delay=22, zs_mode=1)
    case = Case(cal, physics_mean=16, quiet=((430, 1110), (1470, 1516)))

    def commands(plan, rng):
        calibration = {p.calibration for p in case.pulses}
        for index in burst + held:
            if all(abs(index - c) >= 3 for c in calibration):
                plan.add(index, L1A)
        plan.add(resync, RESYNC | L1A)

    case.extra = commands
    cfg = filter_setup(orbit_length=64, latency=20, zs_mode=1, rin_timeout=255,
                       ldq=dict(EVERY_KIND, PRESCALE=3), ldq_sink=(SINK_READY, 0))
    run = await calibration_run(dut, cfg, case, salt=403, crossings=crossings, stall=25, tail=160)
    await arm(run)
    plan = run.plan
    start_sink_schedule(run, [(plan.cycle(burst[0] - 2), SINK_HOLD, 0), (plan.cycle(1100), SINK_READY, 0),
                              (plan.cycle(1400), SINK_RANDOM, 25), (plan.cycle(held[0] - 2), SINK_HOLD, 0),
                              (plan.cycle(resync), SINK_RANDOM, 25)])
    await run.env.until(plan.cycle(300))
    rewrite = await run.env.write_reg("LDQ_CFG", **dict(EVERY_KIND, PRESCALE=3))
    await run.finish()
    failures = run.failures + await check_counters(run)
    segment = run.local.final
    normals = [c for c in segment.choices if c.fragment.kind == NORMAL]
    restarted = [c for c in normals if c.fragment.header_cycle >= rewrite.cycle]
    cal_empty = [c for c in segment.choices if c.index in set(segment.arrived)
                 and c.fragment.kind == CALIBRATION_KIND and c.fragment.type == EMPTY]
    report(run, failures)
    run.log.info("LDQ_CFG written again in cycle %d; physics normal n after it %s", rewrite.cycle,
                 [c.count for c in restarted[:8]])
    kinds = copied_kinds(run)
    assert {"normal", "calibration normal", "empty", "rejected", "lost", "flushed"} <= kinds, kinds
    assert cal_empty, "no empty calibration fragment copied"
    assert any(not c.selected for c in normals) and restarted and restarted[0].count == 0


@cocotb.test(timeout_time=300, timeout_unit="us")
async def calibration_bit_alone(dut):
    """SEL_CAL alone: an empty calibration fragment of the busy level is copied by its status bit, while
    physics fragments, empty ones among them, are not."""
    from bench import Case, CalSetup, Step, arm, calibration_run

    cal = CalSetup([Step(0x300, 2, 0x0000_0003)], fire_bunch=56, delay=22)
    case = Case(cal, physics_mean=0)

    def commands(plan, rng):
        first = case.pulses[0].calibration
        for offset in (-4, 3, 6):
            plan.add(first + offset, L1A)

    case.extra = commands
    cfg = setup(orbit_length=64, latency=20, zs_mode=1, rin_timeout=64,
                busy=dict(SLOTS=1, L1A_FIFO=48, BLOCK_BEATS=768), hyst=dict(SLOTS=0, L1A_FIFO=4, BLOCK_BEATS=32),
                ldq=dict(ENABLE=1, SEL_CAL=1), ldq_sink=(SINK_READY, 0))
    run = await calibration_run(dut, cfg, case, salt=404, crossings=420)
    await arm(run)
    await run.finish()
    failures = run.failures + await check_counters(run)
    segment = run.local.final
    calibration = [c.index for c in segment.choices if c.fragment.status & CALIBRATION]
    if segment.arrived != calibration:
        failures.append(f"copied {segment.arrived}, the calibration fragments are {calibration}")
    types = [segment.choices[i].fragment.type for i in segment.arrived]
    plain_empty = [c for c in segment.choices if c.fragment.kind == EMPTY]
    report(run, failures)
    run.log.info("copied types %s, %d empty fragments without the calibration bit", types, len(plain_empty))
    assert types == [EMPTY, NORMAL], types
    assert plain_empty, "no empty physics fragment to leave out"


async def held_port_run(dut, selection, local_steps, hold_at_start):
    """Poisson traffic, a heavy first part and a light second one, 25% main backpressure."""
    def commands(plan, rng):
        for index in poisson_crossings(rng, 76, 400, mean=10):
            plan.add(index, L1A)
        for index in poisson_crossings(rng, 410, 860, mean=48):
            plan.add(index, L1A)

    cfg = setup(ldq=selection, ldq_sink=(SINK_HOLD if hold_at_start else SINK_READY, 0))
    run = await traffic_run(dut, cfg, salt=405, crossings=900, commands=commands, stall=25)
    applied = local_schedule(run, [(run.plan.cycle(index), mode) for index, mode in local_steps])
    await run.finish()
    return run, applied


@cocotb.test(timeout_time=600, timeout_unit="us")
async def stopped_until_full(dut):
    """Every kind selected and ldq_axis_tready low until the buffer has filled, then high: drops, no
    partial fragment, and the main stream and throttle cycle for cycle as with the port disabled."""
    base, _ = await held_port_run(dut, dict(EVERY_KIND, ENABLE=0), [], hold_at_start=False)
    base_failures = base.failures + await check_counters(base)
    reference = main_trace(base)
    run, _ = await held_port_run(dut, EVERY_KIND, [(460, SINK_READY)], hold_at_start=True)
    failures = run.failures + await check_counters(run)
    beats, throttle = main_trace(run)
    if beats != reference[0]:
        first = next((k for k, (a, b) in enumerate(zip(beats, reference[0])) if a != b), min(len(beats),
                                                                                           len(reference[0])))
        failures.append(f"main stream differs from the run with the port disabled at beat {first} of "
                        f"{len(beats)} ({len(reference[0])} then)")
    if throttle != reference[1]:
        failures.append(f"throttle changes {throttle[:6]} differ from {reference[1][:6]} with the port disabled")
    segment = run.local.final
    admission = segment.admission
    report(run, base_failures + failures)
    assert admission.dropped and segment.arrived, "drops and copies both expected"
    assert admission.high_water[0] > 1024 - max(c.size for c in admission.dropped)


@cocotb.test(timeout_time=800, timeout_unit="us")
async def exact_room(dut):
    """With the port stopped: at fill 1,000 a 25-beat fragment (S 26) is dropped and a 24-beat one is
    admitted to 1,024; after a drain, at fill 1,000 a 23-beat one (S 24) is admitted; every fragment
    that finds the buffer full is dropped. Drop counter and interrupt checked."""
    lengths = [600, 400, 25, 24, 22, 622, 378, 23, 22, 30]
    crossings = [80, 160, 240, 320, 400, 1060, 1140, 1220, 1300, 1400]
    expected = [True, True, False, True, False, True, True, True, False, True]
    assert [reservation(n) for n in lengths[:4]] == [600, 400, 26, 24]

    def commands(plan, rng):
        for index in crossings:
            plan.add(index, L1A)

    cfg = setup(zs_mode=1, ldq=EVERY_KIND, ldq_sink=(SINK_HOLD, 0))
    source = LengthSource(dict(enumerate(lengths)))
    run = await traffic_run(dut, cfg, salt=406, crossings=2000, commands=commands, stall=0, source=source,
                            marks=False)
    local_schedule(run, [(run.plan.cycle(480), SINK_READY), (run.plan.cycle(1040), SINK_HOLD),
                         (run.plan.cycle(1380), SINK_READY)])
    await run.finish()
    failures = run.failures + await check_counters(run)
    segment = run.local.final
    sent = [len(c.fragment.beats) for c in segment.choices]
    copied = [c.index in set(segment.arrived) for c in segment.choices]
    if sent != lengths:
        failures.append(f"main fragment lengths {sent}, planned {lengths}")
    if copied != expected:
        failures.append(f"copied {copied}, expected {expected}")
    registers = run.local.registers
    if (registers["copied"], registers["dropped"], registers["irq"]) != (7, 3, 1):
        failures.append(f"LDQ_COPIED {registers['copied']}, LDQ_DROPPED {registers['dropped']}, "
                        f"IRQ_STATUS.LDQ_DROP {registers['irq']}, expected 7, 3 and 1")
    if registers["high_water"] != 1024:
        failures.append(f"LDQ_STATUS.HIGH_WATER {registers['high_water']}, expected 1,024")
    report(run, failures)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def largest_fragment(dut):
    """Suppression off with channel timing in flag mode: 630-beat fragments, each copied whole."""
    def commands(plan, rng):
        for index in (200, 560, 920):
            plan.add(index, L1A)

    cfg = setup(zs_mode=0, ldq=EVERY_KIND, ldq_sink=(SINK_READY, 0))
    run = await traffic_run(dut, cfg, salt=407, crossings=1300, commands=commands, stall=0)
    # applied at the BC0 of crossing 128, before the first L1A
    await run.env.write_reg("TIME_CFG", MODE=1, TLO=64, THI=112)
    await run.finish()
    failures = run.failures + await check_counters(run)
    segment = run.local.final
    sizes = [len(entries) for entries in segment.local]
    if sizes != [WORDS_PER_BEAT * LARGEST] * 3:
        failures.append(f"local fragments of {sizes} words, expected three of {WORDS_PER_BEAT * LARGEST}")
    if [len(c.fragment.beats) for c in segment.choices] != [LARGEST] * 3:
        failures.append(f"main fragments of {[len(c.fragment.beats) for c in segment.choices]} beats")
    report(run, failures)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def calibration_unsuppressed(dut):
    """Calibration events without suppression (622 beats) among physics ones, SEL_CAL alone: each
    calibration fragment copied whole."""
    from bench import Case, CalSetup, Step, arm, calibration_run

    cal = CalSetup([Step(0x300, 3, 0x0000_0101)], period=6, fire_bunch=56, delay=22, zs_mode=0)
    case = Case(cal, physics_mean=24)
    cfg = setup(orbit_length=64, latency=20, zs_mode=2, rin_timeout=64, ldq=dict(ENABLE=1, SEL_CAL=1),
                ldq_sink=(SINK_READY, 0))
    run = await calibration_run(dut, cfg, case, salt=408, crossings=1000, tail=400)
    await arm(run)
    await run.finish()
    failures = run.failures + await check_counters(run)
    segment = run.local.final
    calibration = [c for c in segment.choices if c.fragment.status & CALIBRATION]
    sizes = [len(c.fragment.beats) for c in calibration]
    if sizes != [CALIBRATION_UNSUPPRESSED] * 3:
        failures.append(f"calibration fragments of {sizes} beats, expected three of {CALIBRATION_UNSUPPRESSED}")
    if segment.arrived != [c.index for c in calibration]:
        failures.append(f"copied {segment.arrived}, calibration fragments {[c.index for c in calibration]}")
    report(run, failures)


async def local_backpressure(dut, stall, salt, mean=48, crossings=1500, quiet=160):
    """Throughput traffic with 25% main backpressure and `stall` percent on the local port, which is
    made ready after the last L1A so that it drains before the run ends."""
    cfg = Setup(orbit_length=256, latency=100, zs_mode=2, zs_normal=140, zs_minimal=110, rin_timeout=255,
                ldq=EVERY_KIND, ldq_sink=(SINK_RANDOM, stall))
    run = await traffic_run(dut, cfg, salt=salt, crossings=crossings, mean=mean, stall=25, medium=0.0, tail=260,
                            quiet=quiet)
    local_schedule(run, [(run.plan.cycle(crossings - quiet // 2), SINK_READY)])
    await run.finish()
    failures = run.failures + await check_counters(run)
    report(run, failures)
    segment = run.local.final
    assert segment.arrived, "nothing copied"
    assert not run.local.draining, "the local port was still sending at the end"
    return run


@cocotb.test(timeout_time=400, timeout_unit="us")
async def local_backpressure_25(dut):
    """25% random backpressure on the local port, every kind selected."""
    await local_backpressure(dut, 25, 409)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def local_backpressure_75(dut):
    """75% random backpressure on the local port, every kind selected, at twice the L1A rate: the port
    carries a quarter of a word a cycle against about one offered, so the buffer fills and drops."""
    run = await local_backpressure(dut, 75, 410, mean=24)
    assert run.local.final.admission.dropped, "the buffer never overflowed"


@cocotb.test(timeout_time=300, timeout_unit="us")
async def one_word_per_cycle(dut):
    """The local port held while eight fragments are buffered, then tready high: their words leave in
    consecutive cycles, across fragment boundaries, until the buffer is empty."""
    release = 200

    def commands(plan, rng):
        for index in range(80, 160, 10):
            plan.add(index, L1A)
        for index in range(260, 420, 40):
            plan.add(index, L1A)

    cfg = setup(ldq=EVERY_KIND, ldq_sink=(SINK_HOLD, 0))
    run = await traffic_run(dut, cfg, salt=411, crossings=500, commands=commands, stall=0)
    applied = local_schedule(run, [(run.plan.cycle(release), SINK_READY)])
    await run.finish()
    failures = run.failures + await check_counters(run)
    segment = run.local.final
    start = applied[0]
    buffered = [c for c in segment.choices if c.fragment.trailer_cycle + 8 <= start]
    count = sum(WORDS_PER_BEAT * len(c.fragment.beats) for c in buffered)
    taken = [w[0] for w in segment.words[:count]]
    if len(buffered) != 8 or taken != list(range(start, start + count)):
        gap = next((k for k, c in enumerate(taken) if c != start + k), None)
        failures.append(f"{len(buffered)} fragments buffered ({count} words); word {gap} taken in cycle "
                        f"{taken[gap] if gap is not None else None}, released in cycle {start}")
    report(run, failures)
    assert not segment.admission.dropped
