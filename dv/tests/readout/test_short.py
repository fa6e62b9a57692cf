import cocotb

from gt_model.config import TriggerConfig, trigger_writes
from gt_model.fragments import NORMAL, NUM_BUILDERS, LINKS_PER_BUILDER, REJECTED
from gt_model.ldq import EVERY_KIND
from gt_model.showers import ShowerSource
from gt_model.timing import L1A
from harness import Run, Setup, configure_readout, run_seed
from plan import seeded, trigger_config
from readout_env import SINK_RANDOM, ReadoutEnv
from scenarios import SETTLE, check_counters, shower_marks, summary

ORBIT = 64
# L1A crossings after the first whose record is written, and the event without a shower
L1AS = (0, 4, 9, 13, 18)
QUIET_EVENT = 2
CROSSINGS = 80
TAIL = 60


def short_setup():
    # noise alone keeps almost nothing at the normal threshold, so only the shower events pass
    return Setup(orbit_length=ORBIT, latency=20, zs_mode=2, rin_timeout=64, filter_enable=True,
                 filter_min=1500, filter_max=0xFFFFFFF, pedestal=90, threshold_loss=3,
                 force_mask={4: 0x3, 20: 0x1000000}, ldq=dict(EVERY_KIND), ldq_sink=(SINK_RANDOM, 25))


class OneQuiet(ShowerSource):
    """A shower in every event but one."""

    def shower(self, ordinal):
        return None if ordinal == QUIET_EVENT else super().shower(ordinal)


async def configure_changes(env, setup):
    """The settings of the run, with the trigger path written only where it differs from reset."""
    config = trigger_config(setup.orbit_length, setup.srp_low, setup.srp_high)
    await env.write_all(trigger_writes(config, TriggerConfig()))
    await configure_readout(env, setup)


@cocotb.test(timeout_time=15, timeout_unit="us")
async def few_events(dut):
    """Five L1As with selective suppression through every builder, one rejected by the filter, each copied
    to the local port with every kind selected and 25% backpressure on both ports."""
    seed = run_seed()
    rng = seeded(seed, 71)
    setup = short_setup()
    env = ReadoutEnv(dut)
    await env.stop_stimulus()
    await env.reset()
    await configure_changes(env, setup)
    await env.write_reg("LDQ_CFG", **setup.ldq)
    await env.sink(SINK_RANDOM, 25, seed * 977 + 71)
    await env.ldq_sink(*setup.ldq_sink, seed * 991 + 71)

    run = Run(env, setup, seed, CROSSINGS, tail=TAIL)
    plan = await run.begin()
    for offset in L1AS:
        plan.add(setup.latency + SETTLE + offset, L1A)
    run.timing()
    source = OneQuiet(seed * 31 + 71, fraction=1.0, energy=(3000, 8000))
    shower_marks(run, source, rng)
    plan.place_packets(source, rng)
    await run.start()
    model = await run.finish()
    failures = run.failures + await check_counters(run, links=())

    kinds = run.kinds()
    normal = [e for e in model.events if e.expected_kind == NORMAL]
    builders = sorted({link // LINKS_PER_BUILDER for e in normal for link, entry in e.slot.result.items()
                       if entry[0].kept})
    dut._log.info("%s; builders with kept channels %s", summary(run), builders)
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert model.checked == len(model.events) == len(L1AS), f"{model.checked} of {len(model.events)} compared"
    assert kinds.get(REJECTED, 0) == 1 and kinds.get(NORMAL, 0) == len(L1AS) - 1, kinds
    assert model.events[QUIET_EVENT].expected_kind == REJECTED, "the event without a shower passed"
    assert builders == list(range(NUM_BUILDERS)), f"kept channels only in builders {builders}"
    copies = run.local.final.arrived
    assert len(copies) == len(L1AS) and run.local.registers["copied"] == len(L1AS), \
        f"{len(copies)} fragments on the local port, LDQ_COPIED {run.local.registers['copied']}"
