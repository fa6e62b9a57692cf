import cocotb

from gt_model.fragments import FLUSHED, NORMAL, REJECTED, TYPE_NAMES
from gt_model.ldq import BUFFER_BEATS, CALIBRATION_KIND, EVERY_KIND
from gt_model.timing import L1A, RESYNC
from harness import Setup
from ldq_bench import MainControl, relative_stream, relative_throttle, spec_admission
from readout_env import SINK_HOLD, SINK_RANDOM, SINK_READY
from scenarios import check_counters, fill_then_resync, summary, traffic_run

ORBIT = 128
XING = 8
FULL = 3
RESYNC_TARGET = 64
UNSUPPRESSED = 622
# the resync settles before the held main port is released
SETTLE = 16

# two-beat fragments ahead of the first long copy: 402 beats, so that copy fills the buffer exactly
TWO_BEAT_COUNT = (BUFFER_BEATS - UNSUPPRESSED) // 2
HELD_BEATS = 100
FIRST = 76
RESYNC_ONE = FIRST + 3 * TWO_BEAT_COUNT + 21
RESYNC_TWO = RESYNC_ONE + 150
LOCAL_START = RESYNC_TWO + 40
SECOND_COPY = RESYNC_TWO + 200
RESYNC_THREE = SECOND_COPY + 60
CROSSINGS = RESYNC_THREE + 140


def resync_setup(mode=0, **changes):
    return Setup(orbit_length=ORBIT, latency=60, zs_mode=mode, rin_timeout=255, **changes)


def without_flushed():
    fields = dict(EVERY_KIND)
    fields["SEL_FLUSHED"] = 0
    return fields


def cut_plan(plan, rng):
    for k in range(TWO_BEAT_COUNT):
        plan.add(FIRST + 3 * k, L1A)
    plan.add(RESYNC_ONE, RESYNC | L1A)
    for k in range(1, 11):
        plan.add(RESYNC_ONE + 3 * k, L1A)
    plan.add(RESYNC_TWO, RESYNC | L1A)
    plan.add(SECOND_COPY, L1A)
    for k in range(1, 6):
        plan.add(SECOND_COPY + 3 * k, L1A)
    plan.add(RESYNC_THREE, RESYNC)
    plan.add(RESYNC_THREE + 10, L1A)


async def drive_main(run, control):
    """Hold the main port through the two-beat phase, then cut each long copy mid-way at a resync."""
    plan = run.plan
    await control.hold_at(plan.cycle(FIRST - 2))
    await control.release_at(plan.cycle(RESYNC_ONE) + SETTLE)
    await control.follow(plan.cycle(RESYNC_TWO), hold_after=HELD_BEATS)
    await control.release_at(plan.cycle(RESYNC_TWO) + SETTLE)
    await control.follow(plan.cycle(RESYNC_THREE), hold_after=HELD_BEATS, after=plan.cycle(SECOND_COPY))
    await control.release_at(plan.cycle(RESYNC_THREE) + SETTLE)


async def software(run, reads):
    env, plan = run.env, run.plan
    await env.until(plan.cycle(RESYNC_TWO + 30))
    reads["status"] = await env.read_reg("LDQ_STATUS")
    reads["dropped"] = await env.read_field("LDQ_DROPPED", "VALUE")
    reads["cycle"] = env.apb_log[-1].cycle
    await env.until(plan.cycle(LOCAL_START))
    await env.ldq_sink(SINK_READY)
    await env.until(plan.cycle(SECOND_COPY - 20))
    await env.write_reg("LDQ_CFG", **without_flushed())


@cocotb.test(timeout_time=400, timeout_unit="us")
async def truncated_copy(dut):
    """Resyncs that cut a long fragment while its copy is in progress: the cut copy equal to the main one,
    the flushed fragments after it selected by SEL_FLUSHED, and the spare reservation freed in time for
    the flushed fragments behind it with the local port stopped and the buffer full."""
    setup = resync_setup(ldq=dict(EVERY_KIND), ldq_sink=(SINK_HOLD, 0))
    run = await traffic_run(dut, setup, salt=81, crossings=CROSSINGS, stall=0, flush=True, commands=cut_plan)
    plan = run.plan
    control = MainControl(run.env)
    main = cocotb.start_soon(drive_main(run, control))
    reads = {}
    await software(run, reads)
    await main
    await run.finish()
    failures = run.failures + await check_counters(run, skip=("EMPTY_COUNT", "LOST_COUNT"))

    segment = run.local.final
    choices = segment.choices
    arrived = set(segment.arrived)
    cuts = [c for c in choices if c.fragment.truncated]
    long_cuts = [c for c in cuts if len(c.fragment.beats) > 2]
    first_cut, second_cut = (long_cuts + [None, None])[:2]
    dut._log.info("%s; cut copies %s", summary(run),
                  [(c.fragment.event, len(c.fragment.beats), c.index in arrived) for c in cuts])
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert len(long_cuts) == 2, f"{len(long_cuts)} fragments cut mid-way, expected 2"
    for cut in long_cuts:
        assert cut.fragment.length == UNSUPPRESSED and len(cut.fragment.beats) < UNSUPPRESSED
        assert cut.selected and cut.index in arrived, f"{cut.fragment.name()} not copied"

    # stopped port: the admissions up to its start by the rule of the specification
    release = plan.cycle(LOCAL_START)
    expected, _ = spec_admission(choices, release)
    exact = choices[first_cut.index]
    wrong = [choices[i].fragment.name() for i, (admitted, _, _) in expected.items() if admitted != (i in arrived)]
    needs_free = [i for i, (admitted, late, _) in expected.items() if late and i > first_cut.index]
    trailer = first_cut.fragment.trailer_cycle
    right_after = [c for c in choices if c.selected and c.fragment.header_cycle == trailer + 1]
    flushed_one = [c for c in choices[first_cut.index + 1:] if c.fragment.type == FLUSHED
                   and c.fragment.header_cycle < plan.cycle(RESYNC_TWO + 20)]
    status = reads["status"]
    at_read, fill = spec_admission(choices, reads["cycle"])
    dut._log.info("first cut copy admitted at fill %d; %d flushed behind it, %d of them admitted only once its "
                  "spare had left; header %s cycle after its trailer; fill %d at cycle %d, LDQ_STATUS %#010x, "
                  "LDQ_DROPPED %d", expected[first_cut.index][2], len(flushed_one), len(needs_free),
                  "in the" if right_after else "not in the", fill, reads["cycle"], status, reads["dropped"])
    assert not wrong, f"admission against the specification's rule: {wrong[:5]}"
    assert expected[exact.index][2] + exact.size == BUFFER_BEATS, "the first cut copy does not fill the buffer"
    assert needs_free, "no fragment needed the spare reservation of the cut copy"
    assert all(c.index not in arrived for c in right_after), "a header right after the trailer saw the free"
    assert len(flushed_one) == 10 and all(c.selected for c in flushed_one)
    assert status & 0x7FF == fill, f"LDQ_STATUS.FILL {status & 0x7FF}, expected {fill}"
    assert status >> 16 & 0x7FF == BUFFER_BEATS, f"LDQ_STATUS.HIGH_WATER {status >> 16 & 0x7FF}"
    dropped = sum(1 for admitted, _, _ in at_read.values() if not admitted)
    assert reads["dropped"] == dropped, f"LDQ_DROPPED {reads['dropped']}, expected {dropped}"

    # SEL_FLUSHED clear at the second cut: the cut copy leaves, the flushed fragments behind it do not
    after = choices[second_cut.index + 1:]
    flushed_two = [c for c in after if c.fragment.type == FLUSHED]
    following = [c for c in after if c.fragment.type in (NORMAL, REJECTED)]
    assert len(flushed_two) == 5 and not any(c.selected or c.index in arrived for c in flushed_two)
    assert following and all(c.index in arrived for c in following)


async def relative_schedule(run, steps):
    for cycle, mode, stall in steps:
        await run.env.until(cycle)
        await run.env.sink(mode, stall, cycle - run.plan.first + 1)


async def recovery(dut, salt, local=None, sink=None):
    """readout_resync's resync_from_full with the given local port; returns the crossings from the resync
    to event 0's last beat and the run, with the main beats and throttle changes it saw."""
    marks = {}
    setup = resync_setup(mode=2, ldq=local, ldq_sink=sink)
    run = await traffic_run(dut, setup, salt=salt, crossings=1100, stall=25, flush=True,
                            commands=lambda plan, rng: fill_then_resync(plan, marks))
    plan = run.plan
    resync = plan.cycle(marks["resync"])
    # the backpressure pattern is seeded from the plan, so every run of the test sees the same one
    steps = [(plan.cycle(marks["first"] - 2), SINK_HOLD, 0), (resync, SINK_RANDOM, 25)]
    cocotb.start_soon(relative_schedule(run, steps))
    run.ldq_open_end = sink is not None and sink[0] == SINK_HOLD
    model = await run.finish()
    failures = run.failures + await check_counters(run, skip=("EMPTY_COUNT", "LOST_COUNT"))
    event_zero = next(e for e in model.events if e.cycle == resync)
    frag = event_zero.observed
    crossings = (frag.last_taken - resync) / XING
    dut._log.info("%s; throttle before the resync %d; event 0 ends %.1f crossings after the resync",
                  summary(run), run.throttle_max(resync - 200, resync - 1), crossings)
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert run.throttle_max(resync - 200, resync - 1) == FULL
    assert event_zero.number == 0 and frag.kind in (NORMAL, REJECTED) and not frag.is_truncated
    # taken now, because the logs of later runs go to the same files
    run.main_seen = relative_stream(run), relative_throttle(run)
    return crossings, run


@cocotb.test(timeout_time=600, timeout_unit="us")
async def recovery_unchanged(dut):
    """The resync target from FULL with an L1A in the resync crossing, without the local port and then with
    every kind selected, tready high and low throughout: the same main stream, throttle and figure."""
    plain, base = await recovery(dut, 21)
    figures = [("without the local port", plain)]
    for name, sink in (("local tready high", (SINK_READY, 0)), ("local tready low", (SINK_HOLD, 0))):
        crossings, run = await recovery(dut, 21, dict(EVERY_KIND), sink)
        local = run.local.final
        kinds = sorted({TYPE_NAMES[c.fragment.type] if c.fragment.kind != CALIBRATION_KIND else "calibration"
                        for c in local.choices if c.selected})
        dut._log.info("%s: %s; selected kinds %s, LDQ_DROPPED %d", name, run.local.summary(), kinds,
                      run.local.registers["dropped"])
        figures.append((name, crossings))
        assert run.main_seen[0] == base.main_seen[0], f"{name}: main stream differs"
        assert run.main_seen[1] == base.main_seen[1], f"{name}: throttle differs"
        assert crossings == plain
        assert local.arrived if sink[0] == SINK_READY else not local.words
        assert "flushed" in kinds and "normal" in kinds
    with open("resync.txt", "w") as handle:
        for name, crossings in figures:
            handle.write(f"{name}: event 0 last beat {crossings:.1f} crossings after the resync\n")
    assert plain <= RESYNC_TARGET, f"event 0 ended {plain:.1f} crossings after the resync"
