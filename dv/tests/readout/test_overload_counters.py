import cocotb

from gt_model.fragments import FLUSHED, REJECTED
from gt_model.readout import RESYNC_FIRST_NEW, RESYNC_LAST_CHECKED, is_header
from gt_model.timing import L1A, RESYNC
from harness import Setup
from readout_env import SINK_HOLD, SINK_READY
from scenarios import check_counters, start_sink_schedule, summary, traffic_run

XING = 8

# rejects decided while the output is held, then flushed
REJECT_ORBIT = 64
REJECT_FIRST = 76
REJECT_HELD = 66
REJECT_SPACING = 10
REJECT_RELEASE = 68

# front ends that fall far behind L1As three crossings apart
BEHIND_ORBIT = 128
BEHIND_FIRST = 76
BEHIND_L1AS = 120
BEHIND_SPACING = 3
BEHIND_AFTER = 30
BEHIND_TAIL_L1AS = 5

# cycle of a packet header relative to the strobe cycle of the resync, by link, for the links placed
AROUND_STROBE = dict(enumerate([-3, -2, -1, 0, 1, 2, 3, 4, 8] * 2))


def reject_setup():
    # noise alone keeps almost nothing at the normal threshold, so only showers pass the window
    return Setup(orbit_length=REJECT_ORBIT, latency=60, zs_mode=2, rin_timeout=255, filter_enable=True,
                 filter_min=1500, filter_max=60000, pedestal=90, threshold_loss=3)


def reject_plan(marks):
    def commands(plan, rng):
        count = REJECT_HELD + REJECT_RELEASE // REJECT_SPACING
        for k in range(count):
            plan.add(REJECT_FIRST + REJECT_SPACING * k, L1A)
        marks["release"] = REJECT_FIRST + REJECT_SPACING * (REJECT_HELD - 1) + 2
        marks["resync"] = marks["release"] + REJECT_RELEASE
        plan.add(marks["resync"], RESYNC)
        for k in range(1, 6):
            plan.add(marks["resync"] + 20 * k, L1A)
    return commands


@cocotb.test(timeout_time=300, timeout_unit="us")
async def reject_then_flushed(dut):
    """Output held while L1As ten crossings apart are decided, many of them rejected, released for a while
    and then a resync that flushes the rest: REJECT_COUNT counts the decisions of the flushed events too."""
    marks = {}
    run = await traffic_run(dut, reject_setup(), salt=91, crossings=REJECT_FIRST + 1200, stall=0,
                            commands=reject_plan(marks))
    plan = run.plan
    start_sink_schedule(run, [(plan.cycle(REJECT_FIRST - 2), SINK_HOLD, 0),
                              (plan.cycle(marks["release"]), SINK_READY, 0),
                              (plan.cycle(marks["resync"]) + 16 * XING, SINK_READY, 0)])
    model = await run.finish()
    failures = run.failures + await check_counters(run)
    flushed = [e for e in model.events if e.resolved == "flushed"]
    flushed_rejects = [e for e in flushed if e.decision is not None and e.decision.reject]
    dut._log.info("%s; %d flushed, %d of them decided as rejects before the resync; REJECT_COUNT model %d "
                  "(%d to %d)", summary(run), len(flushed), len(flushed_rejects), model.counters.rejected,
                  model.counters.rejected - model.counters.rejected_slack, model.counters.rejected)
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert model.counters.rejected_slack == 0, "a reject decision falls within the resync's latitude"
    assert len(flushed) >= 40 and len(flushed_rejects) >= 10
    assert any(f.kind == REJECTED for f in run.fragments) and any(f.kind == FLUSHED for f in run.fragments)


def shift_packet(plan, link, cycle, word):
    """Delay the last packet of a link whose given word comes by cycle, and every burst after it, so that
    word arrives in cycle. Returns the new start of the packet."""
    bursts = plan.bursts[link]
    heads = [b for b in bursts if is_header(b.words[0]) and b.start + word <= cycle]
    if not heads:
        return None
    start = heads[-1].start
    delay = cycle - (start + word)
    for burst in bursts:
        if burst.start >= start:
            burst.start += delay
    return start + delay


def behind_plan(marks):
    def commands(plan, rng):
        for k in range(BEHIND_L1AS):
            plan.add(BEHIND_FIRST + BEHIND_SPACING * k, L1A)
        marks["resync"] = BEHIND_FIRST + BEHIND_SPACING * BEHIND_L1AS + BEHIND_AFTER
        plan.add(marks["resync"], RESYNC)
        for k in range(1, BEHIND_TAIL_L1AS + 1):
            plan.add(marks["resync"] + 20 * k, L1A)
    return commands


@cocotb.test(timeout_time=600, timeout_unit="us")
async def mismatch_behind(dut):
    """L1As three crossings apart, so that the front ends fall hundreds of crossings behind and their slots
    time out, then a resync while packets of the old events still arrive, with headers placed from three
    cycles before the strobe cycle to eight after it: HEADER_MISMATCH of every link against the model."""
    marks = {}
    setup = Setup(orbit_length=BEHIND_ORBIT, latency=60, zs_mode=2, rin_timeout=255)
    placed = {}

    def place(run):
        resync = run.plan.cycle(marks["resync"])
        for link, shift in AROUND_STROBE.items():
            placed[link] = (shift, shift_packet(run.plan, link, resync + shift, 0))

    crossings = BEHIND_FIRST + BEHIND_SPACING * BEHIND_L1AS + 1400
    run = await traffic_run(dut, setup, salt=92, crossings=crossings, stall=0, commands=behind_plan(marks),
                            before_start=place)
    plan = run.plan
    resync = plan.cycle(marks["resync"])
    model = await run.finish()
    failures = run.failures + await check_counters(run)

    # how far the front ends are behind at the resync, and what each placed packet gives
    before = [l1a.cycle for l1a in plan.l1as if l1a.cycle < resync]
    headers = [b.start for b in plan.bursts[0] if is_header(b.words[0])]
    late = max(start - cycle for start, cycle in zip(headers, before))
    for link, (shift, start) in sorted(placed.items()):
        readout = model.links[link]
        checked = [c for c, _, _ in readout.discarded if c == start + 1]
        after = sum(1 for c, _, _ in readout.discarded if c >= resync)
        dut._log.info("link %d: header %+d cycles from the strobe, %s; %d discards after the resync, "
                      "HEADER_MISMATCH model %d", link, shift, "counted" if checked else "not counted", after,
                      readout.counters.header_mismatch)
        kept = start + 1 <= resync + RESYNC_LAST_CHECKED or start >= resync + RESYNC_FIRST_NEW
        assert bool(checked) == kept, f"model on link {link}"
    dut._log.info("%s; resync in cycle %d, front end of link 0 up to %.0f crossings behind", summary(run), resync,
                  late / XING)
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    assert late > 400 * XING and all(len(link.discarded) > 50 for link in model.links)
