import os

import cocotb

from gt_model.fragments import EMPTY, LOST, MET_ENABLED
from gt_model.ldq import EVERY_KIND
from gt_model.showers import ShowerSource
from harness import Setup, run_seed
from ldq_bench import relative_stream, relative_throttle
from plan import seeded
from readout_env import SINK_HOLD, SINK_RANDOM
from scenarios import check_counters, check_sums, random_met, summary, traffic_run

CROSSINGS = int(os.environ.get("READOUT_THROUGHPUT_CROSSINGS", "3000"))
WARNING, BUSY = 1, 2
OCCUPANCY_TARGET = 512


async def throughput(dut, name, *, mode, minimal, salt, tail=260, started=None, met=None, ldq=None, ldq_sink=None,
                     **options):
    """options go to traffic_run, and started(run) runs once the run has started."""
    setup = Setup(orbit_length=256, latency=100, zs_mode=mode, zs_normal=140, zs_minimal=minimal,
                  rin_timeout=255, met=met, ldq=ldq, ldq_sink=ldq_sink)
    seed = run_seed()
    options.setdefault("source", ShowerSource(seed * 31 + salt))
    run = await traffic_run(dut, setup, salt=salt, crossings=CROSSINGS, mean=48, stall=25, medium=0.0,
                            tail=tail, quiet=160, **options)
    if started is not None:
        await started(run)
    first = run.plan.l1as[0].cycle
    last = run.plan.l1as[-1].cycle
    model = await run.finish()
    failures = run.failures + await check_counters(run)
    occupancy = await run.env.read_reg("OCCUPANCY")
    high_water = (occupancy >> 16) & 0x7FF
    throttle = run.throttle_max(first, last)
    sent = [f for f in run.fragments]
    beats = sum(len(f.beats) for f in sent)
    normal = [len(f.beats) for f in sent if f.kind == 0]
    cycles = sent[-1].last_taken - first if sent else 1
    line = (f"{name}: {len(model.events)} L1As over {(last - first) // 8} crossings, throttle max {throttle}, "
            f"occupancy high-water {high_water} beats, mean normal fragment "
            f"{sum(normal) / max(len(normal), 1):.1f} beats, output load {beats / cycles:.3f} beats per cycle, "
            f"{run.kinds().get(EMPTY, 0)} empty, {run.kinds().get(LOST, 0)} lost")
    dut._log.info("%s; %s", line, summary(run))
    with open("throughput.txt", "a") as handle:
        handle.write(line + "\n")
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert model.checked == len(model.events), "every L1A gives a fragment"
    return throttle, high_water, run


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def target(dut):
    """1 MHz Poisson L1As, 25% backpressure, shower and noise model, selective suppression."""
    throttle, high_water, _ = await throughput(dut, "selective, minimal 110", mode=2, minimal=110, salt=61)
    assert throttle <= WARNING, f"throttle reached {throttle}"
    assert high_water < OCCUPANCY_TARGET, f"occupancy high-water {high_water} beats"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def stress_minimal_zero(dut):
    """The same traffic with the minimal threshold at 0, reported beside the target."""
    await throughput(dut, "selective, minimal 0", mode=2, minimal=0, salt=62)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def suppression_off(dut):
    """The same traffic unsuppressed: the throttle reaches BUSY and no L1A loses its fragment."""
    # queued unsuppressed fragments take up to about 800 crossings to drain
    throttle, _, run = await throughput(dut, "suppression off", mode=0, minimal=110, salt=63, tail=1100)
    assert throttle >= BUSY, f"throttle only reached {throttle}"
    assert run.kinds().get(LOST, 0) == 0


async def with_and_without_sums(dut, name, **case):
    """One case run twice on the same traffic, with the sums off and then on with random coefficients:
    the throttle, the output high-water mark, the event types and the fragment lengths must not change."""
    met = random_met(seeded(run_seed(), 64))
    throttle, high_water, plain = await throughput(dut, name, **case)
    figures = dict(throttle=throttle, high_water=high_water, kinds=plain.kinds(),
                   lengths=[len(f.beats) for f in plain.fragments])
    throttle, high_water, run = await throughput(dut, name + ", sums on", met=met, **case)
    sums, _ = check_sums(run)
    enabled = sum(1 for f in run.fragments if f.status & MET_ENABLED)
    dut._log.info("sums on: MET_MIN %d, MET_SHIFT %d, %d of %d fragments with status bit 13",
                  met["met_min"], met["met_shift"], enabled, len(run.fragments))
    assert not sums, f"{len(sums)} sum mismatches, first: {sums[0]}"
    assert enabled >= len(run.fragments) - run.kinds().get(LOST, 0) > 0
    assert throttle == figures["throttle"], f"throttle reached {throttle}, {figures['throttle']} with the sums off"
    assert high_water == figures["high_water"], \
        f"high-water {high_water} beats, {figures['high_water']} with the sums off"
    assert run.kinds() == figures["kinds"], f"event types {run.kinds()}, {figures['kinds']} with the sums off"
    assert [len(f.beats) for f in run.fragments] == figures["lengths"], "fragment lengths changed"
    return throttle, high_water, run


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def met_selective(dut):
    """The target case with the transverse-energy sums off and on."""
    throttle, high_water, _ = await with_and_without_sums(dut, "selective, minimal 110", mode=2, minimal=110,
                                                          salt=61)
    assert throttle <= WARNING, f"throttle reached {throttle}"
    assert high_water < OCCUPANCY_TARGET, f"occupancy high-water {high_water} beats"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def met_unsuppressed(dut):
    """The unsuppressed case with the sums off and on: BUSY, the same empty events and none lost."""
    throttle, _, run = await with_and_without_sums(dut, "suppression off", mode=0, minimal=110, salt=63,
                                                   tail=1100)
    assert throttle >= BUSY, f"throttle only reached {throttle}"
    assert run.kinds().get(LOST, 0) == 0


async def with_and_without_local(dut, name, sink, **case):
    """One case run twice on the same traffic, with the local port left at reset and then with every kind
    selected, prescale 1: the main stream, the throttle changes and the output high-water mark must not
    change. The local figures are reported."""
    throttle, high_water, plain = await throughput(dut, name, **case)
    seen = relative_stream(plain), relative_throttle(plain)
    stopped = sink[0] == SINK_HOLD
    local_name = f"{name}, local port {'stopped' if stopped else f'with {sink[1]}% backpressure'}"

    async def started(run):
        run.ldq_open_end = stopped

    local_throttle, local_high_water, run = await throughput(dut, local_name, ldq=dict(EVERY_KIND), ldq_sink=sink,
                                                             started=started, **case)
    registers = run.local.registers
    line = (f"{local_name}: LDQ_COPIED {registers['copied']}, LDQ_DROPPED {registers['dropped']}, "
            f"LDQ_STATUS.HIGH_WATER {registers['high_water']} beats; {run.local.summary()}")
    dut._log.info("%s", line)
    with open("throughput.txt", "a") as handle:
        handle.write(line + "\n")
    assert relative_stream(run) == seen[0], "the main stream differs with the local port"
    assert relative_throttle(run) == seen[1], "the throttle changes differ with the local port"
    assert local_high_water == high_water, f"high-water {local_high_water} beats, {high_water} without the local port"
    assert registers["copied"] > 0 and (stopped or len(run.local.final.arrived) > 0)
    return throttle, high_water, run


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def local_every_kind(dut):
    """The target case without the local port and with every kind copied under 25% local backpressure."""
    throttle, high_water, _ = await with_and_without_local(dut, "selective, minimal 110", (SINK_RANDOM, 25),
                                                           mode=2, minimal=110, salt=61)
    assert throttle <= WARNING, f"throttle reached {throttle}"
    assert high_water < OCCUPANCY_TARGET, f"occupancy high-water {high_water} beats"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def local_unsuppressed(dut):
    """The unsuppressed case without the local port and with every kind copied under 25% local backpressure."""
    throttle, _, run = await with_and_without_local(dut, "suppression off", (SINK_RANDOM, 25), mode=0, minimal=110,
                                                    salt=63, tail=1100)
    assert throttle >= BUSY, f"throttle only reached {throttle}"
    assert run.kinds().get(LOST, 0) == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def local_stopped(dut):
    """The target case without the local port and with every kind selected and ldq_axis_tready low throughout."""
    throttle, high_water, run = await with_and_without_local(dut, "selective, minimal 110", (SINK_HOLD, 0), mode=2,
                                                             minimal=110, salt=61)
    assert throttle <= WARNING, f"throttle reached {throttle}"
    assert high_water < OCCUPANCY_TARGET, f"occupancy high-water {high_water} beats"
    assert not run.local.final.words and run.local.registers["dropped"] > 0
