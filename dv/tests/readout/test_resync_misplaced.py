import cocotb

from gt_model.fragments import (
    CAND_BAD, FLAG_BAD, FLUSHED, NORMAL, PRIM_BAD, RECORD_STATUS, TRIGGER_BEATS, pack_fields, words_of,
)
from gt_model.readout import FLAG_FORCED
from gt_model.regs import REGS
from gt_model.timing import CYCLES_PER_XING, L1A, RESYNC, STROBE_PHASE
from harness import Setup
from plan import trigger_config
from scenarios import check_counters, summary, traffic_run

ORBIT = 128
LATENCY = 60
CAPTURE_PHASE = trigger_config(ORBIT).capture_phase
# plan index of the crossing whose phase-0 L1A the resync cuts short
CUT = 100
STALE = PRIM_BAD | FLAG_BAD | CAND_BAD
STALE_PARTS = 3
# towers made high or medium in the record that the resync crossing's L1A reads
MARKED = {3: 900, 12: 500, 21: 1500, 30: 300}

# the cut crossing: L1A at phase 0, then a misplaced strobe at phase 1 with or without L1A
MISPLACED = dict(l1a_misplaced_l1a=L1A, l1a_misplaced=0)
L1AS_CUT = dict(l1a_misplaced_l1a=2, l1a_misplaced=1, l1a=1, idle=0)
# the misplaced cases with the resync 1 to 3 cycles after their strobe, and the resync alone across the
# crossing, so that the failing phases show
VARIANTS = ([(cut, phase) for cut in MISPLACED for phase in (2, 3, 4)]
            + [("l1a", phase) for phase in range(1, CYCLES_PER_XING)]
            + [("idle", phase) for phase in (1, 2, 3)])


def setup():
    return Setup(orbit_length=ORBIT, latency=LATENCY, zs_mode=2)


def cut_short_commands(cut, resync_phase):
    """Crossing CUT as `cut` names it, then a strobe with resync and L1A at the given phase.

    Every strobe after the resync moves with the new phase 0. The L1As at CUT + LATENCY and one crossing
    later read the records of the cut crossing and of the resync crossing.
    """

    def commands(plan, rng):
        for index in (76, 84, 94):
            plan.add(index, L1A)
        if cut != "idle":
            plan.add(CUT, L1A)
        plan.add(CUT + 1, RESYNC | L1A)
        for index in (CUT + 6, CUT + 12, CUT + LATENCY, CUT + LATENCY + 1, CUT + LATENCY + 8):
            plan.add(index, L1A)
        regular = plan.strobes
        start = plan.cycle(CUT)
        shift = resync_phase - CYCLES_PER_XING

        def strobes():
            moved = {cycle + shift if cycle > start else cycle: command for cycle, command in regular().items()}
            if cut in MISPLACED:
                moved[start + 1] = MISPLACED[cut]
            return moved

        plan.strobes = strobes

    return commands


def mark_resync_record(run):
    plan = run.plan
    resync = next(c.start for c in plan.crossing_list if c.commands & RESYNC)
    l1a = next(entry for entry in plan.l1as if entry.cycle == resync)
    for tower, et in MARKED.items():
        plan.mark_tower(l1a, LATENCY, tower, et)


def frame_read(run, crossing):
    """The trigger frame of the record that an L1A in this crossing reads, or None if it was not captured."""
    tag = (crossing.xing - LATENCY) & 0xFFFF
    found = [f for f in run.trigger.frames if f.xing == tag and f.capture < crossing.start]
    return found[-1] if found else None


@cocotb.test(timeout_time=100, timeout_unit="us")
@cocotb.parametrize(variant=[cocotb.Param(variant, f"{variant[0]}_phase{variant[1]}") for variant in VARIANTS])
async def resync_cuts_crossing_short(dut, variant):
    """Resync with L1A that cuts a crossing short, with and without a misplaced strobe before it."""
    cut, resync_phase = variant
    run = await traffic_run(dut, setup(), salt=61 + resync_phase, crossings=200, tail=80, flush=True,
                            commands=cut_short_commands(cut, resync_phase), before_start=mark_resync_record)
    plan = run.plan
    model = await run.finish()
    failures = run.failures + await check_counters(run, skip=("EMPTY_COUNT",))
    empty_count = await run.env.read_field("EMPTY_COUNT", "COUNT")
    causes = REGS["OOS_CAUSE"].decode(await run.env.read_reg("OOS_CAUSE"))

    start = plan.cycle(CUT)
    crossings = {c.start - start: c for c in run.trigger.crossings
                 if start <= c.start <= start + 2 * CYCLES_PER_XING}
    cut_crossing, resync = crossings[0], crossings[resync_phase]
    events_cut = [e for e in model.events if e.crossing is cut_crossing]
    event_zero = next(e for e in model.events if e.crossing is resync)
    frag = event_zero.observed
    dut._log.info("%s; crossing %d from cycle %d, resync in cycle %d (phase %d); OOS_CAUSE %s; EMPTY_COUNT %d, "
                  "model %d", summary(run), cut_crossing.xing, start, resync.start, resync_phase, causes, empty_count,
                  model.counters.empty)
    if frag is not None:
        dut._log.info("event 0 reads crossing %d: status %#06x, trigger and flag words %s",
                      (resync.xing - LATENCY) & 0xFFFF, frag.status,
                      " ".join(f"{w:08x}" for beat in frag.beats[1:2 + TRIGGER_BEATS] for w in words_of(beat)))

    # the stimulus as the timing unit must see it
    misplaced_seen = [c for c, cause in run.trigger.timing.oos_log if cause == STROBE_PHASE]
    assert misplaced_seen == ([start + 1] if cut in MISPLACED else [])
    expected_causes = {STROBE_PHASE} if cut in MISPLACED else set()
    assert run.trigger.timing.causes == expected_causes
    assert {name for name, value in causes.items() if value} == expected_causes, f"OOS_CAUSE {causes}"
    assert resync.xing == cut_crossing.xing + 1 and resync.commands & RESYNC

    # event 0 reads its own record, tag C - LATENCY, with no part stale
    frame = frame_read(run, resync)
    assert frame is not None, "the record of the resync crossing's L1A was never captured"
    assert frag is not None and event_zero.number == 0 and frag.event == 0
    assert frag.kind == NORMAL and not frag.is_truncated
    assert frag.status & RECORD_STATUS == 0, f"event 0 status {frag.status:#06x}"
    cet = [c & 0xFF for c in frame.frame.cet]
    assert all(cet[tower] for tower in MARKED), "marked towers must give a non-zero trigger block"
    seen_cet = b"".join(frag.beats[1 + k].to_bytes(16, "little") for k in range(2))
    assert list(seen_cet) == cet, "trigger block of event 0 differs from its record"
    flags, classes = words_of(frag.beats[1 + TRIGGER_BEATS])[:2], words_of(frag.beats[1 + TRIGGER_BEATS])[2:]
    assert classes == [pack_fields(frame.classes[:16], 2), pack_fields(frame.classes[16:], 2)]
    assert flags != [pack_fields([FLAG_FORCED] * 16, 2)] * 2, "event 0 has every flag forced"

    # every fragment and counter against the model
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"

    # the cut crossing's L1As are flushed with their own numbers ahead of event 0
    assert len(events_cut) == L1AS_CUT[cut]
    assert all(e.observed is not None and e.observed.kind == FLUSHED for e in events_cut)
    assert [e.observed.event for e in events_cut] == [e.number for e in events_cut]
    assert model.counters.empty <= empty_count <= model.counters.empty + len(events_cut)

    # the resync skips one capture: the cut crossing's at phase 2, or else the resync crossing's
    skipped = cut_crossing if resync_phase <= CAPTURE_PHASE else resync
    for index in (CUT + LATENCY, CUT + LATENCY + 1):
        reader = next(e for e in model.events if e.crossing.xing == (cut_crossing.xing + index - CUT) & 0xFFFF)
        stale = reader.crossing.xing - LATENCY == skipped.xing
        assert (frame_read(run, reader.crossing) is None) == stale
        assert reader.observed.kind == NORMAL
        assert reader.observed.status & RECORD_STATUS == (STALE if stale else 0), \
            f"L1A reading crossing {reader.crossing.xing - LATENCY}: status {reader.observed.status:#06x}"
    assert model.counters.l1b_stale == STALE_PARTS
