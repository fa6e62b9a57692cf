import os
import random
from dataclasses import dataclass

import cocotb

from gt_model.events import ReadoutModel
from gt_model.fragments import CLOSE_OK, EMPTY, LOST, NORMAL, VERSION, VERSION_TIMING, Fragment
from gt_model.readout import CHANNELS, NUM_LINKS, SAMPLE_MAX
from gt_model.settings import RegisterTimeline
from gt_model.showers import ShowerSource
from gt_model.timing import BC0, CYCLES_PER_XING, L1A
from harness import COUNTER_MAX, Setup, run_seed
from plan import poisson_crossings
from scenarios import check_counters, summary, traffic_run

ORBIT = 128
PILEUP = 0.05
WARNING, BUSY = 1, 2
OCCUPANCY_TARGET = 512
CROSSINGS = int(os.environ.get("READOUT_THROUGHPUT_CROSSINGS", "3000"))
# the throughput condition of the specification
TARGET_TIMING = dict(mode=2, low=64, high=112, pedestal=100, amplitude=60)


@dataclass
class Phase:
    zs_mode: int
    mode: int
    low: int = 64
    high: int = 104
    pedestal: int = 100
    amplitude: int = 60
    orbits: int = 2
    mean: int = 16

    @property
    def name(self):
        zs = ("off", "global", "selective", "selective")[self.zs_mode]
        timing = ("off", "flag", "suppress", "suppress")[self.mode]
        return f"suppression {zs}, timing {timing}"


PHASES = [
    Phase(2, 0),
    Phase(3, 1),
    Phase(2, 2, low=48, high=80),
    Phase(1, 3, pedestal=98, amplitude=40),
    Phase(1, 1, low=40, high=96),
    Phase(1, 0),
    Phase(0, 0, orbits=3, mean=100),
    Phase(0, 2, orbits=3, mean=100),
    Phase(2, 3, low=90, high=60, amplitude=200),
]


async def write_timing(env, mode, low, high, pedestal, amplitude):
    await env.write_reg("TIME_CFG", MODE=mode, TLO=low, THI=high)
    await env.write_reg("TIME_PED", PEDESTAL=pedestal)
    await env.write_reg("TIME_AMP", MIN=amplitude)


def two_samples(mean, total, pedestal):
    """Six samples whose pedestal-free part puts the weighted mean exactly at mean / 32."""
    first = min(mean // 32, 4)
    later = (mean - 32 * first) * total // 32
    above = [0] * 6
    above[first] = total - later
    above[first + 1] = later
    return [pedestal + a for a in above]


def crafted_channels(phase):
    """Channels at the edges of the phase's timing rule, each with its case name."""
    pedestal, amplitude = phase.pedestal, phase.amplitude
    cases = []
    for name, bound, step in (("TLO", phase.low, 0), ("THI", phase.high, 5)):
        # one count on sample 0 lowers the mean below any TLO above 0, one on sample 5 raises it past
        # any THI under 5 samples
        if 0 < bound < 160:
            samples = two_samples(bound, 256, pedestal)
            cases.append((f"at {name}", samples))
            outside = list(samples)
            outside[step] += 1
            cases.append((f"one past {name}", outside))
    cases.append(("S at A", [pedestal + amplitude] + [pedestal] * 5))
    cases.append(("S one above A", [pedestal + amplitude + 1] + [pedestal] * 5))
    cases.append(("saturated", [SAMPLE_MAX] * 6))
    # clamped, the mean is 2.0 samples; without the clamp it would be about 0.5
    cases.append(("below the pedestal",
                  [0, pedestal, pedestal + 300, pedestal, pedestal, max(pedestal - 100, 0)]))
    return cases


class CraftedSource:
    """The shower source with pile-up, and in some links one channel at an edge of the timing rule."""

    def __init__(self, seed, phases, pileup=PILEUP, rate=0.06):
        self.base = ShowerSource(seed, pileup=pileup)
        self.seed = seed
        self.phases = phases
        self.rate = rate
        self.plan = None
        self.placed = []

    def shower(self, ordinal):
        return self.base.shower(ordinal)

    def samples(self, ordinal, link):
        result = self.base.samples(ordinal, link)
        rng = random.Random((self.seed * 1_000_039 + ordinal) * 64 + link)
        if self.plan is None or rng.random() >= self.rate:
            return result
        phase = phase_at(self.phases, self.plan.l1as[ordinal].index + 1)
        name, samples = rng.choice(crafted_channels(phase))
        channel = rng.randrange(CHANNELS)
        result[channel] = samples
        self.placed.append((ordinal, link, channel, name))
        return result


def boundaries(phases):
    starts, index = [], 0
    for phase in phases:
        starts.append(index)
        index += phase.orbits * ORBIT
    return starts, index


def phase_at(phases, index):
    starts, _ = boundaries(phases)
    return phases[max(k for k, start in enumerate(starts) if start <= index)]


async def change_phases(run, phases):
    """Stage each phase's settings in the middle of the orbit before its BC0."""
    env, plan = run.env, run.plan
    starts, _ = boundaries(phases)
    for start, phase in list(zip(starts, phases))[1:]:
        await env.until(plan.cycle(start - ORBIT // 2))
        await env.write_reg("ZS_CFG", MODE=phase.zs_mode)
        await write_timing(env, phase.mode, phase.low, phase.high, phase.pedestal, phase.amplitude)


async def check_listed(run):
    """RL_COUNT_E of every link against the model's listed channels."""
    failures = []
    for link in range(NUM_LINKS):
        counters = run.model.links[link].counters
        seen = await run.env.read_field("RL_COUNT_E", "LISTED", link)
        low, high = min(counters.listed - counters.listed_slack, COUNTER_MAX), min(counters.listed, COUNTER_MAX)
        if not low <= seen <= high:
            failures.append(f"link {link} LISTED {seen}, model {counters.listed}")
    for text in failures[:10]:
        run.log.error("  counter %s", text)
    return failures


def timing_summary(events):
    """Normal events, their version 2 fragments, and the listed and dropped channels of the model."""
    normal = [e for e in events if e.expected_kind == NORMAL and e.slot is not None]
    listed = dropped = 0
    for event in normal:
        for result, *_ in event.slot.result.values():
            if result.status == CLOSE_OK:
                listed += len(result.late)
                dropped += len(set(result.late) - set(result.kept))
    version2 = sum(1 for e in normal if e.beats is not None and Fragment(e.beats).version == VERSION_TIMING)
    return dict(normal=len(normal), version2=version2, listed=listed, dropped=dropped)


async def phased_run(dut, phases, salt, edges):
    """Traffic through the phases, with extra L1As at the given offsets from each change of settings."""
    seed = run_seed()
    setup = Setup(orbit_length=ORBIT, latency=60 + 10 * (seed % 4), zs_mode=phases[0].zs_mode, zs_normal=140,
                  zs_minimal=110, force_mask={3: 0x1000001, 17: 0x0000F00, 30: 0x1FFFFFF}, pedestal=100,
                  threshold_loss=20, rin_timeout=100)
    starts, total = boundaries(phases)
    source = CraftedSource(seed * 31 + salt, phases)

    def commands(plan, rng):
        source.plan = plan
        first = setup.latency + 16
        for number, (start, phase) in enumerate(zip(starts, phases)):
            end = start + phase.orbits * ORBIT
            quiet = 110 if phase.zs_mode == 0 else 4
            for index in poisson_crossings(rng, max(start, first) - 3, end - quiet, mean=phase.mean):
                plan.add(index, L1A)
            # L1As around the change, away from unsuppressed phases
            if number and start >= first and phases[number - 1].zs_mode and phase.zs_mode:
                for offset in edges:
                    plan.add(start + offset, L1A)

    run = await traffic_run(dut, setup, salt=salt, crossings=total, commands=commands, source=source,
                            stall=25, holes=0.02, quiet=0, tail=400)
    run.source = source
    first = phases[0]
    await write_timing(run.env, first.mode, first.low, first.high, first.pedestal, first.amplitude)
    assert await run.env.now() < run.plan.first, "first settings staged after the first BC0"
    changes = cocotb.start_soon(change_phases(run, phases))
    await run.finish()
    await changes
    return run


def opening_index(run, event):
    """The crossing in which the event's slot opens, whose settings after a BC0 apply are in force."""
    return (event.cycle - run.plan.first) // CYCLES_PER_XING + 1


@cocotb.test(timeout_time=400, timeout_unit="us")
async def timing_modes(dut):
    """Selective, global and no suppression with timing off, flag and suppress, settings changed at BC0
    between phases, pile-up and channels at the edges of the rule, every fragment against the model."""
    run = await phased_run(dut, PHASES, 71, edges=(-2, -1, 0, 1))
    model = run.model
    source = run.source
    starts, _ = boundaries(PHASES)
    failures = run.failures + await check_counters(run) + await check_listed(run)

    for start, phase in zip(starts, PHASES):
        events = [e for e in model.events if start <= opening_index(run, e) < start + phase.orbits * ORBIT]
        counts = timing_summary(events)
        in_force = {(e.slot.settings.mode, e.slot.settings.time_mode) for e in events if e.slot is not None}
        dut._log.info("%s: %d L1As, %s, settings in force %s", phase.name, len(events), counts, sorted(in_force))
        assert in_force == {(phase.zs_mode, phase.mode)}, f"{phase.name}: settings in force {in_force}"
        assert counts["normal"] >= 3, f"{phase.name}: {counts}"
        assert counts["version2"] == (counts["normal"] if phase.mode else 0), f"{phase.name}: {counts}"
        if phase.mode and phase.zs_mode:
            assert counts["listed"] > 0, f"{phase.name}: no channel listed"
        if phase.mode >= 2 and phase.zs_mode:
            assert counts["dropped"] > 0, f"{phase.name}: no channel dropped"
        if phase.mode == 1 or not phase.zs_mode:
            assert counts["dropped"] == 0, f"{phase.name}: {counts}"
    cases = sorted({name for *_, name in source.placed})
    dut._log.info("%s; crafted channels %d (%s); %s", summary(run), len(source.placed), ", ".join(cases),
                  run.invariant.summary())
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert model.checked == len(model.events)
    assert run.invariant.late_kept > 0, "no late channel of a protected tower reached the invariant check"
    assert run.invariant.towers > 0


class EarlyTimeline(RegisterTimeline):
    """Suppression and timing settings read two cycles before phase 3, before the apply of a BC0 lands."""

    def suppression(self, cycle):
        return super().suppression(cycle - 2)


BOUNDARY_PHASES = [
    Phase(2, 0, orbits=1, mean=24),
    Phase(1, 2, orbits=1, mean=24),
    Phase(2, 1, orbits=1, mean=24),
    Phase(1, 0, orbits=1, mean=24),
    Phase(2, 2, orbits=1, mean=24, low=48, high=80),
    Phase(1, 1, orbits=1, mean=24),
]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def settings_at_bc0(dut):
    """An L1A in the crossing before a BC0 that changes the zero-suppression and timing settings takes the
    values applied at that BC0, and an L1A in the BC0 crossing too."""
    run = await phased_run(dut, BOUNDARY_PHASES, 73, edges=(-1, 0))
    starts, _ = boundaries(BOUNDARY_PHASES)
    writes = [a for a in run.accesses() if a.write and not a.error]
    bc0 = [c.start for c in run.trigger.crossings if c.commands & BC0]
    early = ReadoutModel(
        crossings=run.trigger.crossings, frames=run.trigger.frames,
        registers=EarlyTimeline(writes, bc0, run.resets()), link_words=run.plan.link_words(),
        resets=run.resets(), observed=run.fragments, throttle=run.throttle_log, end=run.plan.end + run.drain,
    ).run()
    edge = [(e, x) for e, x in zip(run.model.events, early.events) if opening_index(run, e) in starts[1:]]
    applied = sum(1 for e, _ in edge if e.observed is not None and e.observed.beats == e.beats)
    old = sum(1 for _, x in edge if x.observed is not None and x.observed.beats == x.beats)
    dut._log.info("%d L1As in the crossing before a change: %d fragments with the values applied at the BC0, "
                  "%d with the values before it", len(edge), applied, old)
    failures = run.failures + await check_counters(run) + await check_listed(run)
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    normal = [(e, x) for e, x in edge if e.expected_kind == NORMAL]
    assert len(normal) >= 4 and applied == len(edge)
    assert all(e.beats != x.beats for e, x in normal), "the settings before the BC0 would give the same fragment"
    assert model_settings_follow(run, BOUNDARY_PHASES)


def model_settings_follow(run, phases):
    """Every slot has the settings of the phase of the crossing in which it opens."""
    starts, _ = boundaries(phases)
    for event in run.model.events:
        phase = phase_at(phases, opening_index(run, event))
        if event.slot is not None and (event.slot.settings.mode, event.slot.settings.time_mode) != (
                phase.zs_mode, phase.mode):
            return False
    return True


async def throughput(dut, name, *, mode, minimal, salt, tail=260):
    """The throughput traffic of the specification with pile-up and the target's timing settings."""
    setup = Setup(orbit_length=256, latency=100, zs_mode=mode, zs_normal=140, zs_minimal=minimal,
                  rin_timeout=255)
    seed = run_seed()
    run = await traffic_run(dut, setup, salt=salt, crossings=CROSSINGS, mean=48, stall=25,
                            source=ShowerSource(seed * 31 + salt, pileup=PILEUP), medium=0.0, tail=tail,
                            quiet=160)
    await write_timing(run.env, **TARGET_TIMING)
    assert await run.env.now() < run.plan.first, "timing settings staged after the first BC0"
    first = run.plan.l1as[0].cycle
    last = run.plan.l1as[-1].cycle
    model = await run.finish()
    failures = run.failures + await check_counters(run) + await check_listed(run)
    occupancy = await run.env.read_reg("OCCUPANCY")
    high_water = (occupancy >> 16) & 0x7FF
    throttle = run.throttle_max(first, last)
    sent = list(run.fragments)
    beats = sum(len(f.beats) for f in sent)
    normal = [len(f.beats) for f in sent if f.kind == NORMAL]
    cycles = sent[-1].last_taken - first if sent else 1
    counts = timing_summary(model.events)
    line = (f"{name}, timing suppression and pile-up: {len(model.events)} L1As over {(last - first) // 8} "
            f"crossings, throttle max {throttle}, occupancy high-water {high_water} beats, mean normal fragment "
            f"{sum(normal) / max(len(normal), 1):.1f} beats with timing words, output load {beats / cycles:.3f} "
            f"beats per cycle, {run.kinds().get(EMPTY, 0)} empty, {run.kinds().get(LOST, 0)} lost, "
            f"{counts['listed']} channels listed, {counts['dropped']} dropped")
    dut._log.info("%s; %s", line, summary(run))
    with open("throughput.txt", "a") as handle:
        handle.write(line + "\n")
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert model.checked == len(model.events), "every L1A gives a fragment"
    assert all(e.slot.settings.time_mode == TARGET_TIMING["mode"] for e in model.events if e.slot is not None)
    assert all(f.version == VERSION_TIMING for f in sent if f.kind == NORMAL)
    assert all(f.version == VERSION for f in sent if f.kind != NORMAL)
    return throttle, high_water, run


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def target(dut):
    """1 MHz Poisson L1As, 25% backpressure, showers with pile-up, selective and timing suppression."""
    throttle, high_water, run = await throughput(dut, "selective, minimal 110", mode=2, minimal=110, salt=81)
    assert throttle <= WARNING, f"throttle reached {throttle}"
    assert high_water < OCCUPANCY_TARGET, f"occupancy high-water {high_water} beats"
    assert timing_summary(run.model.events)["dropped"] > 0


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def stress_minimal_zero(dut):
    """The same traffic with the minimal threshold at 0, reported beside the target."""
    await throughput(dut, "selective, minimal 0", mode=2, minimal=0, salt=82)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def suppression_off(dut):
    """The same traffic unsuppressed with timing on: version 2 fragments, BUSY, no L1A lost."""
    throttle, _, run = await throughput(dut, "suppression off", mode=0, minimal=110, salt=83, tail=1100)
    assert throttle >= BUSY, f"throttle only reached {throttle}"
    assert run.kinds().get(LOST, 0) == 0
    assert timing_summary(run.model.events)["listed"] == 0, "nothing is judged with suppression off"
