import cocotb

from gt_model.fragments import EMPTY, FLUSHED, LOST, NORMAL, REJECTED, RENUMBERED, TYPE_NAMES
from gt_model.runs import JOIN, MERGE
from gt_model.timing import ECR, L1A, RESYNC
from harness import Setup
from readout_env import SINK_HOLD, SINK_RANDOM, SINK_READY
from scenarios import check_counters, start_sink_schedule, summary, traffic_run

ORBIT = 128
XING = 8
FULL = 3
RUN_DEPTH = 16
# cycles within which the throttle follows a change of its conditions
THROTTLE_LAG = 8


def setup(mode=2):
    return Setup(orbit_length=ORBIT, latency=60, zs_mode=mode, rin_timeout=255)


def full_states(run, first, last):
    """Throttle states seen from cycle first to last."""
    changes = [(c, s) for c, s in run.env.throttle() if c >= run.since]
    states = [s for c, s in changes if first <= c <= last]
    states += [s for c, s in changes if c < first][-1:]
    return set(states)


@cocotb.test(timeout_time=250, timeout_unit="us")
async def merged_runs_after_breaks(dut):
    """Twenty ECR and resync breaks with tready held: the run queue fills, joins and merges, then drains."""
    marks = {}

    def commands(plan, rng):
        index = 76
        marks["first"] = index
        for k in range(3):
            plan.add(index + 4 * k, L1A)
        index += 12
        # fifteen runs after ECRs fill the queue, the sixteenth ECR joins its L1A to the newest run
        for _ in range(16):
            plan.add(index, ECR | L1A)
            index += 4
        plan.add(index, L1A)
        index += 4
        # every resync break merges the two oldest runs, with the L1A in the resync crossing or later
        for k in range(4):
            if k % 2:
                plan.add(index, RESYNC | L1A)
            else:
                plan.add(index, RESYNC)
                plan.add(index + 3, L1A)
            index += 7
        marks["last_break"] = index - 7
        marks["release"] = index + 20
        for k in range(5):
            plan.add(marks["release"] + 30 + 20 * k, L1A)

    run = await traffic_run(dut, setup(), salt=41, crossings=700, commands=commands, stall=25, flush=True)
    plan = run.plan
    release = plan.cycle(marks["release"])
    start_sink_schedule(run, [(plan.cycle(marks["first"] - 2), SINK_HOLD, 0), (release, SINK_RANDOM, 25)])
    model = await run.finish()
    failures = run.failures + await check_counters(run, skip=("EMPTY_COUNT",))
    merges = await run.env.read_field("RUN_MERGES", "COUNT")
    irq = await run.env.read_field("IRQ_STATUS", "RUN_MERGE")
    actions = [action for _, action, _ in model.merges]
    marked = [e for e in model.events if e.observed is not None and e.observed.status & RENUMBERED]
    renumbered = [e for e in model.events if e.renumbered]
    moved = [e for e in renumbered if e.out_number != e.number]
    intervals = model.queue_full_intervals
    dut._log.info("%s; %s; %d fragments marked, %d with another number; run queue full %s; RUN_MERGES %d",
                  summary(run), actions, len(marked), len(moved), intervals, merges)
    for entry in model.uncertain[:10]:
        dut._log.info("uncertain: %s", entry)
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"

    # one fragment per L1A, in L1A order, numbered as the run queue gives
    assert len(run.fragments) == len(model.events) == model.checked
    assert [f.event for f in run.fragments] == [e.out_number for e in model.events]
    assert all(e.observed is run.fragments[k] for k, e in enumerate(model.events))

    # one join, then a merge at every resync break, each counted and flagged
    assert actions == [JOIN] + [MERGE] * 4, actions
    assert merges == model.counters.run_merges == 5 and irq == 1

    # the mark on exactly the fragments of merged runs, and lost numbers past each merge point
    assert not [e for e in model.events if e.mark_either], "a fragment presented next to a merging L1A"
    assert [e.ordinal for e in marked] == [e.ordinal for e in renumbered]
    assert len(renumbered) >= 9 and len(moved) >= 4
    assert all(e.observed.kind == FLUSHED for e in moved)

    # FULL from the sixteenth run until the output takes the oldest one
    assert len(intervals) == 1 and intervals[0][1] is not None and intervals[0][1] > release
    first, end = intervals[0]
    assert FULL not in full_states(run, run.since, first - 1)
    assert full_states(run, first + THROTTLE_LAG, end - THROTTLE_LAG) == {FULL}
    assert FULL not in full_states(run, end + THROTTLE_LAG, run.plan.end)
    # the L1A of the last resync crossing finds the queue still at its limit
    last = next(e for e in model.events if e.cycle == plan.cycle(marks["last_break"]))
    dut._log.info("L1A of the last resync crossing: %s fragment", TYPE_NAMES[last.observed.kind])
    assert last.queue_full and not last.renumbered and last.observed.kind in (NORMAL, REJECTED, EMPTY)
    after = [e for e in model.events if e.cycle > release]
    assert len(after) == 5 and all(e.observed.kind in (NORMAL, REJECTED) and not e.renumbered for e in after)


@cocotb.test(timeout_time=250, timeout_unit="us")
async def lost_until_resync(dut):
    """After a loss every L1A is lost until resync, also once the L1A FIFO has drained, and ECRs wait."""
    marks = {}

    def commands(plan, rng):
        first = 76
        marks["first"] = first
        for k in range(68):
            plan.add(first + 4 * k, L1A)
        marks["last"] = first + 4 * 67
        marks["release"] = marks["last"] + 10
        late = marks["last"] + 560
        marks["late"] = late
        plan.add(late, L1A)
        plan.add(late + 4, ECR)
        plan.add(late + 6, L1A)
        plan.add(late + 10, ECR | L1A)
        plan.add(late + 14, L1A)
        marks["resync"] = late + 30
        plan.add(marks["resync"], RESYNC)
        for k in range(1, 5):
            plan.add(marks["resync"] + 20 * k, L1A)

    run = await traffic_run(dut, setup(), salt=42, crossings=1350, commands=commands, stall=25, flush=True)
    plan = run.plan
    start_sink_schedule(run, [(plan.cycle(marks["first"] - 2), SINK_HOLD, 0),
                              (plan.cycle(marks["release"]), SINK_READY, 0)])
    model = await run.finish()
    failures = run.failures + await check_counters(run)
    late = [e for e in model.events if plan.cycle(marks["late"]) <= e.cycle < plan.cycle(marks["resync"])]
    after = [e for e in model.events if e.cycle >= plan.cycle(marks["resync"])]
    fill = [value for cycle, _, value in model.fifo_changes() if cycle < plan.cycle(marks["late"])]
    kinds = run.kinds()
    dut._log.info("%s; late L1As %s numbered %s; L1A FIFO fill before them %s", summary(run),
                  [e.kind for e in late], [e.observed.event for e in late], fill[-1:])
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert kinds.get(LOST, 0) == 3 + 4, kinds
    assert fill and fill[-1] == 0, "the L1A FIFO must drain before the late L1As"
    assert [e.kind for e in late] == [LOST] * 4
    # the ECRs after the loss wait for the resync, so the numbers run on
    assert [e.observed.event for e in late] == [68, 69, 70, 71]
    assert [e.observed.event for e in after] == [0, 1, 2, 3]
    assert all(e.observed.kind in (NORMAL, REJECTED, EMPTY) for e in after)
    loss = model.lost_intervals
    assert len(loss) == 1 and loss[0][1] == plan.cycle(marks["resync"])
    assert full_states(run, loss[0][0] + THROTTLE_LAG, loss[0][1] - 1) == {FULL}
    assert FULL not in full_states(run, loss[0][1] + THROTTLE_LAG, run.plan.end)
    assert FULL not in full_states(run, run.since, loss[0][0] - 1)
