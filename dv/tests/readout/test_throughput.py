import os

import cocotb

from gt_model.fragments import EMPTY, LOST
from gt_model.showers import ShowerSource
from harness import Setup, run_seed
from scenarios import check_counters, summary, traffic_run

CROSSINGS = int(os.environ.get("READOUT_THROUGHPUT_CROSSINGS", "3000"))
WARNING, BUSY = 1, 2
OCCUPANCY_TARGET = 512


async def throughput(dut, name, *, mode, minimal, salt, tail=260, started=None, **options):
    """options go to traffic_run, and started(run) runs once the run has started."""
    setup = Setup(orbit_length=256, latency=100, zs_mode=mode, zs_normal=140, zs_minimal=minimal,
                  rin_timeout=255)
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
