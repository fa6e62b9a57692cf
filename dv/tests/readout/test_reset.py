import cocotb

from gt_model.timing import L1A
from harness import Setup, configure
from plan import poisson_crossings
from scenarios import check_counters, summary, traffic_run

ORBIT = 128
RESET_CYCLES = 5
RESET_CROSSING = 300
RESTART = RESET_CROSSING + 2 * ORBIT + 80


@cocotb.test(timeout_time=200, timeout_unit="us")
async def reset_in_traffic(dut):
    """rst_n with events pending and packets on the links, an access in the first cycle out of reset,
    then traffic again, all scored; from random initial state in its two-state entry."""
    setup = Setup(orbit_length=ORBIT, latency=60, zs_mode=2, rin_timeout=255)
    marks = {}

    def commands(plan, rng):
        for index in poisson_crossings(rng, 76, RESET_CROSSING - 3, mean=10):
            plan.add(index, L1A)
        for index in poisson_crossings(rng, RESTART, RESTART + 300, mean=20):
            plan.add(index, L1A)

    def resets(plan):
        # release four cycles after a strobe
        release = plan.cycle(RESET_CROSSING) + 4
        marks.update(assert_cycle=release - RESET_CYCLES, release=release)
        return [(release - RESET_CYCLES, release)]

    run = await traffic_run(dut, setup, salt=71, crossings=RESTART + 380, commands=commands, stall=25,
                            resets=resets)
    env = run.env
    release = marks["release"]
    await env.reset(length=RESET_CYCLES, assert_cycle=marks["assert_cycle"])
    first = await env.access(True, 0x0004, 0x5A5A0000 | release & 0xFFFF, setup_cycle=release)
    await configure(env, setup)
    scratch = await env.read_reg("SCRATCH")
    model = await run.finish()
    failures = run.failures + await check_counters(run)

    rows = env.reset_rows(marks["assert_cycle"], release + 3)
    active = [c for c in range(marks["assert_cycle"] + 1, release + 2)
              if c in rows and (rows[c]["tvalid"] != "0" or rows[c]["pready"] != "0")]
    before = [e for e in model.events if e.cycle < release]
    after = [e for e in model.events if e.cycle > release]
    cut = [e for e in before if e.resolved == "cut by reset"]
    dut._log.info("%s; %d L1As before the reset (%d cut), %d after; first access done in cycle %d, "
                  "release %d", summary(run), len(before), len(cut), len(after), first.cycle, release)
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert not active, f"stream or register port active in reset or in the release cycle: {active}"
    assert first.cycle >= release + 2 and not first.error
    assert scratch == 0x5A5A0000 | release & 0xFFFF
    assert cut, "the reset found no event pending"
    assert len(after) >= 8 and all(e.observed is not None for e in after)
    assert [e.number for e in after] == list(range(len(after)))
