import cocotb

from gt_model.fragments import NORMAL
from harness import Setup
from scenarios import candidate_events, check_counters, summary, traffic_run

ORBIT = 128


def setup_for(mode, rng_seed):
    return Setup(
        orbit_length=ORBIT,
        latency=60 + 10 * (rng_seed % 4),
        zs_mode=mode,
        zs_normal=140,
        zs_minimal=110,
        force_mask={3: 0x1000001, 17: 0x0000F00, 30: 0x1FFFFFF},
        pedestal=100,
        threshold_loss=20,
        rin_timeout=100,
    )


async def bit_exact(dut, mode, salt):
    from harness import run_seed
    setup = setup_for(mode, run_seed())
    # unsuppressed fragments are about 620 beats, so L1As come further apart
    mean, crossings, quiet = (110, 13 * ORBIT, 240) if mode == 0 else (24, 5 * ORBIT, 48)
    run = await traffic_run(dut, setup, salt=salt, crossings=crossings, mean=mean, stall=25, holes=0.02,
                            quiet=quiet)
    model = await run.finish()
    failures = run.failures + await check_counters(run)
    dut._log.info("mode %d: %s, throttle max %d", mode, summary(run), run.throttle_max())
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert model.checked == len(model.events) >= 10
    assert all(e.expected_kind == NORMAL for e in model.events), "light traffic gives only normal events"
    # showers and medium marks are seeds above the default seed threshold
    carrying = candidate_events(run)
    assert len(carrying) >= len(model.events) // 4, f"{len(carrying)} fragments carry candidates"
    assert all(e.record.count == e.stored.count for e in carrying)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def suppression_off(dut):
    """Poisson L1As, one packet per L1A from every front end, 25% backpressure, suppression off."""
    await bit_exact(dut, 0, 1)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def suppression_global(dut):
    """The same traffic with global suppression at the normal threshold."""
    await bit_exact(dut, 1, 2)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def suppression_selective(dut):
    """The same traffic with selective suppression, showers marking their tower high."""
    await bit_exact(dut, 2, 3)
