import os

import cocotb

from gt_model.fragments import NORMAL
from gt_model.halo import PORTS
from gt_model.readout import FLAG_FORCED, FLAG_HIGH_NB
from gt_model.showers import PEDESTAL, SHAPE, ShowerSource
from gt_model.timing import CYCLES_PER_XING, L1A
from halo_bench import HaloScript, compare_halo_registers, read_halo_registers
from harness import Setup, run_seed
from invariant import FIRST_BLOCK, packets_of, peaks_of
from plan import poisson_crossings, seeded
from scenarios import check_counters, summary, traffic_run

DEADLINE = 15
LATENCY = 40
MINIMAL, NORMAL_THRESHOLD = 110, 140
BX_OFFSET = 2
EDGE_TOWERS = sorted({t for t in range(32) if t < 8 or t >= 24 or t % 8 in (0, 7)})


class GapSource(ShowerSource):
    """The shower and noise model, with a few channels of every tower peaking between the minimal and
    the normal threshold, so that every flag shows in the kept channels."""

    def __init__(self, seed, count=4):
        super().__init__(seed)
        self.count = count

    def samples(self, ordinal, link):
        result = super().samples(ordinal, link)
        rng = seeded(self.seed, 1000 * ordinal + link)
        for channel in rng.sample(range(25), self.count):
            peak = rng.randint(MINIMAL + 3, NORMAL_THRESHOLD - 3)
            result[channel] = [PEDESTAL + round((peak - PEDESTAL) * weight) for weight in SHAPE]
        return result


def position(orbit_length, orbit, bunch):
    """Capture (and crossing) index whose aligned crossing has this bunch in this orbit."""
    return orbit * orbit_length + bunch + BX_OFFSET


class Scenario:
    """Where the neighbours misbehave, as (capture index, port, what)."""

    def __init__(self, orbit_length):
        n = orbit_length
        self.late_corner = position(n, 2, 30)
        self.late_corner_after = position(n, 2, 34)
        self.last_on_time = position(n, 2, 38)
        self.dropped = position(n, 2, 42)
        self.wrong_stamp = position(n, 2, 46)
        self.stopped = position(n, 3, 50)
        # records at the orbit wrap, where ring entries are shared when the orbit is not a multiple of 16
        self.wrap = [position(n, k, b) for k in (1, 2) for b in (n - 3, n - 1, 1, 2)]

    def records(self):
        return [self.late_corner, self.late_corner_after, self.last_on_time, self.dropped, self.wrong_stamp,
                self.stopped + 3, self.stopped + 20] + self.wrap


def spread(script, fixed, last):
    """Move on-time words off the cycles of the special ones, one word per port and cycle."""
    for port in PORTS:
        taken = {}
        for entry, line in enumerate(script.lines):
            action = line[PORTS.index(port)]
            if action.send and (entry, port) in fixed:
                taken[CYCLES_PER_XING * entry + action.lateness] = entry
        for entry, line in enumerate(script.lines):
            action = line[PORTS.index(port)]
            if not action.send or (entry, port) in fixed:
                continue
            for lateness in [action.lateness] + list(range(1, last)):
                if CYCLES_PER_XING * entry + lateness not in taken:
                    script.set(entry, port, lateness=lateness)
                    taken[CYCLES_PER_XING * entry + lateness] = entry
                    break


def halo_plan(run, scenario, rng):
    plan = run.plan
    count = len(plan.strobes())
    script = HaloScript(count, rng)
    last = CYCLES_PER_XING * DEADLINE
    fixed = set()

    def special(entry, port, note, **changes):
        script.set(entry, port, note, **changes)
        fixed.add((entry, port))

    special(scenario.late_corner, "ne", "late corner, at the lookup cycle", lateness=last, edge=1)
    special(scenario.late_corner_after, "sw", "late corner, after the lookup", lateness=last + 5, edge=1)
    special(scenario.last_on_time, "e", "on time, the cycle before the lookup", lateness=last - 1, edge=0b1010)
    script.drop(scenario.dropped, "s")
    special(scenario.wrong_stamp, "w", "stamped 16 bunches ahead", stamp_offset=16, edge=0b0101)
    script.stop("n", scenario.stopped)
    # the first orbit answers anywhere before the deadline, so many words are in flight at once
    for entry in range(min(run.setup.orbit_length, count)):
        for port in PORTS:
            if (entry, port) not in fixed:
                script.set(entry, port, lateness=rng.randint(1, last - 1))
    spread(script, fixed, last)
    run.halo = script

    # high edge towers in random crossings, so the out words carry bits
    for index in range(1, count):
        if rng.random() < 0.25:
            plan.trigger.mark(index - 1, rng.choice(EDGE_TOWERS), run.setup.srp_high + 100)


def event_reading(run, capture_index):
    """The event whose L1A read the record of a capture."""
    capture = run.plan.captures[capture_index]
    return next((e for e in run.model.events if getattr(e, "tag", None) == capture.xing and e.observed), None)


def kept_gap_channels(run, event, tower):
    """Channels of a tower kept in an event's fragment whose peak lies between the two thresholds."""
    words = [(b >> (32 * k)) & 0xFFFFFFFF for b in event.observed.beats for k in range(4)]
    position_ = 4 * FIRST_BLOCK[event.observed.version]
    for _ in range(tower // 8):
        position_ += 4 * ((words[position_] >> 16) & 0xFF)
    mask = words[position_ + 1 + tower % 8] & 0x1FFFFFF
    packet = next(p for p in packets_of(run.plan.link_words()[tower])
                  if p[0] > event.cycle and p[1] == event.number and p[2] == event.crossing.bunch)
    peaks = peaks_of(packet[3])
    gap = [c for c, peak in enumerate(peaks) if MINIMAL < peak <= NORMAL_THRESHOLD]
    return gap, [c for c in gap if (mask >> c) & 1]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def halo_fail_safe(dut):
    """Neighbour tiles on every port with on-time words, a late corner halo, a dropped word, a wrong
    stamp and a port that stops, at the longest halo deadline; fragments, out words, counters and the
    readout invariant scored."""
    orbit_length = int(os.environ.get("HALO_ORBIT", "100"))
    seed = run_seed()
    rng = seeded(seed, 61)
    scenario = Scenario(orbit_length)
    crossings = 5 * orbit_length
    setup = Setup(orbit_length=orbit_length, latency=LATENCY, zs_mode=2, zs_normal=NORMAL_THRESHOLD,
                  zs_minimal=MINIMAL, rin_timeout=100, halo_deadline=DEADLINE, halo_enable=0xFF)

    def commands(plan, l1a_rng):
        for index in poisson_crossings(l1a_rng, LATENCY + 16, crossings - 48, mean=30):
            plan.add(index, L1A)
        for record in scenario.records():
            plan.add(record + LATENCY, L1A)

    run = await traffic_run(dut, setup, salt=61, crossings=crossings, commands=commands, stall=25,
                            source=GapSource(seed * 31 + 61), before_start=lambda r: halo_plan(r, scenario, rng))
    # the halo registers are read while the models still cover their cycles
    drain = CYCLES_PER_XING * run.plan.tail - 64
    await run.env.until(run.plan.end + drain - 40 * CYCLES_PER_XING)
    reads = await read_halo_registers(run.env)
    model = await run.finish(drain)
    failures = list(run.failures)
    failures += await check_counters(run)
    halo = run.halo_inputs
    if halo is not None:
        failures += compare_halo_registers(halo, reads)
        counts = [halo.count(port, reads[port][2].cycle) for port in range(len(PORTS))]
        dut._log.info("missing halos by port (model, at the reads): %s", dict(zip(PORTS, counts)))
    dut._log.info("orbit %d, deadline %d: %s", orbit_length, DEADLINE, summary(run))
    dut._log.info("readout invariant: %s", run.invariant.summary())
    for text in failures[:30]:
        dut._log.error("  %s", text)
    assert halo is not None, "no halo lookups: the out words could not be placed"

    # the lookups that the scenario was built for
    lookups = {result.capture: result for result in halo.lookups}
    captures = run.plan.captures
    expect = [
        (scenario.late_corner, "ne", "missing"),
        (scenario.late_corner_after, "sw", "missing"),
        (scenario.last_on_time, "e", "on time"),
        (scenario.dropped, "s", "missing"),
        (scenario.wrong_stamp, "w", "missing"),
        (scenario.stopped + 20, "n", "missing"),
    ]
    for index, port, state in expect:
        result = lookups[captures[index].cycle]
        seen = "missing" if port in result.missing_ports else "on time" if port in result.on_time else "none"
        assert seen == state, f"capture {index} port {port}: the halo model finds it {seen}, planned {state}"
    wrap_missing = [r for r in halo.lookups if r.missing and r.capture < captures[scenario.stopped].cycle
                    and r.capture not in {captures[i].cycle for i, _, _ in expect}]
    assert not wrap_missing, f"unplanned missing halos in the model: {wrap_missing[:3]}"

    # the late corner forces its corner tower, read at the minimal threshold
    event = event_reading(run, scenario.late_corner)
    assert event is not None and event.observed.kind == NORMAL, "no normal fragment for the late corner"
    flags = event.observed.beats[5] & 0xFFFFFFFFFFFFFFFF
    assert (flags >> 14) & 3 == FLAG_FORCED, f"tower 7 flag {(flags >> 14) & 3} after a late corner halo"
    gap, kept = kept_gap_channels(run, event, 7)
    assert gap and kept == gap, f"tower 7 kept {kept} of the channels {gap} between the thresholds"
    event = event_reading(run, scenario.last_on_time)
    assert event is not None and event.observed.kind == NORMAL
    flags = event.observed.beats[5] & 0xFFFFFFFFFFFFFFFF
    assert (flags >> 46) & 3 in (FLAG_HIGH_NB, FLAG_FORCED), "tower 23 not raised by an on-time east halo"

    assert run.invariant.fragments >= 20 and run.invariant.halo_towers > 0 and run.invariant.channels > 0
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert model.checked == len(model.events) >= 20
