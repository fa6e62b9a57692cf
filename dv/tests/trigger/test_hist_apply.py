import os
import random
from dataclasses import dataclass, field

import cocotb

from gt_model.config import DirectConfig, TriggerConfig, direct_writes
from gt_model.regs import ACTIVE_OFFSET, REGS
from gt_model.stimulus import LinkSetup
from gt_model.timing import BC0
from scenarios import run_seed, seeded
from traffic import configure, finish, start_traffic
from trigger_env import TriggerEnv

ORBIT = 128
XING = 8
GAP = 12
LATEST = 20
FRONT_END = 2
# window index at which the latest link ends its gap, well inside every window below
GAP_END_INDEX = 80
ORBITS = 2
APPLIED = 4
DONE = 2
# polled reads of HIST_STATUS complete at phase 5, clear of the BC0 strobe and of the apply after it
POLL_SETUP_PHASE = 3
# a read set up as a poll ends completes before the poll of the next crossing
EXTRA_SETUP_PHASE = 6
# the run starts at the BC0 of orbit 2, so a window that ends at bunch 0 ends it in crossing 512
RUN_END_AT_BC0 = (2 + ORBITS) * ORBIT
STAGE_CYCLES = 9
# delays staged after the apply load into the active copies at most this many cycles after it
LATE_LOAD = 9


class GapSource:
    """Every frame occupied, except a gap of GAP crossings per orbit that ends at source bunch gap_end."""

    def __init__(self, seed, gap_end):
        self.seed = seed
        self.gap_end = gap_end

    def strips(self, crossing, link):
        rng = random.Random((self.seed * 1_000_003 + crossing) * 64 + link)
        strips = [rng.randint(0, 12) for _ in range(5)]
        if (self.gap_end - crossing % ORBIT) % ORBIT in range(1, GAP + 1):
            return strips
        strips[rng.randrange(5)] = rng.randint(40, 3000)
        return strips


def window_start():
    return int(os.environ["HIST_WINDOW_START"])


def status_fields(value):
    return f"BUSY {value & 1} DONE {(value & DONE) >> 1} APPLIED {(value & APPLIED) >> 2}"


def delay_words(delays):
    return [sum((delays[8 * w + j] & 0xF) << (4 * j) for j in range(8)) for w in range(4)]


@dataclass
class AutoAlignRun:
    traffic: object
    model: object
    config: object
    polls: list
    extra: dict
    run_end: int
    applied_at: int
    expected: int
    seen: int
    switch: object
    failures: list = field(default_factory=list)


def active_delay_word(crossing):
    return ACTIVE_OFFSET | REGS.address("LINK_DELAY", crossing % 4)


def word_of(delays, word):
    return delay_words(delays)[word]


def in_force_failures(model, polls, extra, initial):
    """The delays that HIST_STATUS.APPLIED and the active LINK_DELAY copies show against those that act.

    The delays act from the BC0-tagged aligned crossing of the BC0 at which APPLIED rises, and no aligned
    crossing uses them before it or other delays after it. An active copy read in cycle c shows the delays
    of the last aligned crossing captured before c, or those that act from the BC0-tagged aligned crossing
    of the last BC0 applied before c."""
    failures = []
    frames = sorted(model.frames, key=lambda f: f.capture)
    applies = [c.start + 1 for c in model.crossings if c.commands & BC0]

    def tagged(apply_cycle):
        return next((f for f in frames if f.bc0_tag and f.capture >= apply_cycle - 1), None)

    # a read completing in cycle c returns the state that cycle c starts with
    def latest_apply(cycle):
        return max((a for a in applies if a < cycle), default=None)

    rise = next((r for _, r in polls if r.read_data & APPLIED), None)
    if rise is None:
        return ["HIST_STATUS.APPLIED never read set"]
    applied = latest_apply(rise.cycle)
    if applied is None or rise.cycle - applied > LATE_LOAD + XING:
        failures.append(f"HIST_STATUS.APPLIED first read set in cycle {rise.cycle}, with no BC0 applied in the "
                        f"crossing before")
    acting = tagged(applied) if applied is not None else None
    new = [f for f in frames if f.config.delays != initial]
    if acting is None or not new:
        failures.append("no aligned crossing takes the new delays")
        return failures
    if new[0] is not acting:
        failures.append(f"APPLIED rises with the BC0 applied in cycle {applied}, whose BC0-tagged aligned "
                        f"crossing is captured in cycle {acting.capture}, but the delays act from the aligned "
                        f"crossing captured in cycle {new[0].capture} (tag {new[0].xing})")
    after = [f.capture for f in frames if f.capture >= new[0].capture and f.config.delays != new[0].config.delays]
    if after:
        failures.append(f"aligned crossings after the switch use other delays, from cycle {after[0]}")

    for crossing, record in sorted(extra.items()):
        address = record.address
        if not address & ACTIVE_OFFSET:
            continue
        word = (address & ~ACTIVE_OFFSET) - REGS.address("LINK_DELAY", 0) >> 2
        if word not in range(4):
            continue
        allowed = set()
        last = [f for f in frames if f.capture < record.cycle]
        if last:
            allowed.add(word_of(last[-1].config.delays, word))
        apply_cycle = latest_apply(record.cycle)
        coming = tagged(apply_cycle) if apply_cycle is not None else None
        if coming is not None:
            allowed.add(word_of(coming.config.delays, word))
        if record.read_data not in allowed:
            failures.append(f"active LINK_DELAY{word} read {record.read_data:#010x} in cycle {record.cycle} "
                            f"(crossing {crossing}), delays in force "
                            f"{' or '.join(f'{v:#010x}' for v in sorted(allowed))}")
    return failures


async def auto_align_run(dut, start, rng, capture_phase=2, bx_offset=LATEST + FRONT_END, extra_reads=None):
    """Two-orbit auto-align run with the window of start, HIST_STATUS polled in every crossing and, after
    each poll, the active copy of one LINK_DELAY word in turn or the read of extra_reads (crossing to
    address), scored against the model."""
    env = TriggerEnv(dut)
    await env.reset()

    # every link ends its gap 0 to 4 window positions before GAP_END_INDEX
    lags = [LATEST - rng.randrange(5) for _ in range(32)]
    lags[0] = LATEST
    links = [LinkSetup(lag, rng.randint(0, 7)) for lag in lags]
    gap_end = (start + GAP_END_INDEX - LATEST) % ORBIT
    # bunch counts that match the aligned bunch at the latest link once the delays are in force
    front_end = (bx_offset - LATEST) % ORBIT
    config = TriggerConfig(orbit_len=ORBIT, capture_phase=capture_phase, bx_offset=bx_offset,
                           taps=(0, 1, 1, 0, 0, 0), srp_low=(500,) * 32, srp_high=(5000,) * 32)
    await configure(env, config, DirectConfig())
    traffic = await start_traffic(env, orbit_length=ORBIT, crossings=8 * ORBIT, links=links,
                                  source=GapSource(run_seed(), gap_end), front_end_offset=front_end)
    bc0 = [traffic.first + XING * ORBIT * k for k in range(8)]

    # the run starts at bc0[2], and its last pass ends in the orbit of bc0[3] or of bc0[4]
    await env.until(bc0[1] + XING * 20)
    await env.write_all(direct_writes(DirectConfig(hist_auto_align=True, hist_orbits=ORBITS,
                                                   hist_window_start=start, hist_gap_len=8,
                                                   hist_near_empty=0, hist_occ_level=16)))
    staged_before = [await env.read_reg("LINK_DELAY", i) for i in range(4)]
    await env.write(REGS.address("CMD"), REGS["CMD"].encode(HIST_START=1))
    polls = []
    extra = {}
    for crossing in range(2 * ORBIT, 6 * ORBIT + 8):
        record = await env.access(False, REGS.address("HIST_STATUS"),
                                  setup_cycle=traffic.first + XING * crossing + POLL_SETUP_PHASE)
        polls.append((crossing, record))
        address = (extra_reads or {}).get(crossing, active_delay_word(crossing))
        extra[crossing] = await env.access(False, address,
                                           setup_cycle=traffic.first + XING * crossing + EXTRA_SETUP_PHASE)
    active = [(await env.read(ACTIVE_OFFSET | REGS.address("LINK_DELAY", i))).read_data for i in range(4)]
    model = await finish(env, traffic, dut._log)

    # the model's run end and apply, in crossings of the traffic
    hist = model.histogram
    log = {what: cycle for cycle, what, *rest in hist.log}
    assert "applied" in log, "the model applies no delays"
    assert not any(hist.no_gap) and hist.result_delays and len(set(hist.result_delays.values())) > 1
    applied_at = log["applied"]
    expected = next(c for c, r in polls if r.cycle >= applied_at)
    seen = next((c for c, r in polls if r.read_data & APPLIED), None)
    last_capture = hist.results[-1].cycle
    run_end = (last_capture - traffic.first) // XING
    switch = next(f for f in model.frames if f.config.delays != config.delays)
    dut._log.info("window start %d, capture phase %d, bunch offset %d: last capture of the run in cycle %d "
                  "(crossing %d, bunch %d), model applies in cycle %d (crossing %d, bunch %d), APPLIED first "
                  "read in crossing %s", start, capture_phase, bx_offset, last_capture, run_end, run_end % ORBIT,
                  applied_at, expected, expected % ORBIT, seen)
    dut._log.info("phases %s, delays %s", sorted(set(hist.phases)), hist.result_delays)
    dut._log.info("model: new delays from the aligned crossing of capture %d (tag %d, aligned bunch %d)",
                  switch.capture, switch.xing, switch.bunch)
    run = AutoAlignRun(traffic, model, config, polls, extra, run_end, applied_at, expected, seen, switch)

    # APPLIED in every poll, the delays and the lanes, against the model
    failures = run.failures
    if seen != expected:
        failures.append(f"HIST_STATUS.APPLIED first read set in crossing {seen}, model crossing {expected}")
    for crossing, record in polls:
        want = record.cycle >= applied_at
        if bool(record.read_data & APPLIED) != want:
            failures.append(f"crossing {crossing} (bunch {crossing % ORBIT}): HIST_STATUS {status_fields(record.read_data)}"
                            f", model APPLIED {int(want)}")
            break
    staged = delay_words(hist.result_delays)
    if active != staged:
        failures.append(f"active LINK_DELAY {[hex(v) for v in active]}, model {[hex(v) for v in staged]}")
    if staged == staged_before:
        failures.append("auto-align leaves the delays as they were, so their apply cannot be seen")
    wrong = [int(line.split()[1]) for line in traffic.failures if line.startswith("capture") and "(word 0" in line]
    if wrong:
        frames = {f.capture: f for f in model.frames}
        first, last = frames[min(wrong)], frames[max(wrong)]
        failures.append(f"{len(wrong)} lane frames differ, from capture {first.capture} (tag {first.xing}, aligned "
                        f"bunch {first.bunch}) to capture {last.capture} (tag {last.xing}, aligned bunch {last.bunch})")
    failures += traffic.failures
    in_force = in_force_failures(model, polls, extra, config.delays)
    for text in in_force[:4]:
        dut._log.error("  in force: %s", text)
    failures += in_force
    return run


def conclude(dut, run):
    for text in run.failures[:12]:
        dut._log.error("  %s", text)
    assert not run.failures, f"{len(run.failures)} failures, first: {run.failures[0]}"


@cocotb.test(timeout_time=120, timeout_unit="us")
async def apply_at_next_bc0(dut):
    """Auto-align with the window of HIST_WINDOW_START: HIST_STATUS.APPLIED polled in every crossing
    reads set from the crossing of the model's apply on, and the lanes take the new delays from the
    aligned crossing that the model gives."""
    start = window_start()
    rng = seeded(run_seed(), 71 + start)
    run = await auto_align_run(dut, start, rng)

    # a BC0 comes right after the run when its window ends at the last bunch
    last_index_bunch = (start - 1) % ORBIT
    assert run.run_end % ORBIT == last_index_bunch, f"model run ends at bunch {run.run_end % ORBIT}"
    next_bc0 = (run.run_end // ORBIT + 1) * ORBIT
    assert run.expected == next_bc0, f"model applies in crossing {run.expected}, the next BC0 is crossing {next_bc0}"
    conclude(dut, run)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def apply_with_done(dut):
    """Window ending at bunch 0 with CAPTURE_PHASE 1 and the BX_OFFSET of HIST_BX_OFFSET: the capture
    that ends the run falls in the apply cycle of its BC0, so the delays are loaded with their staging
    write and APPLIED reads set from the next crossing. The lanes take them from the aligned crossing
    that the model gives, and the active copies read mid-orbit show them."""
    bx_offset = int(os.environ["HIST_BX_OFFSET"])
    rng = seeded(run_seed(), 171 + bx_offset)
    middle = RUN_END_AT_BC0 + ORBIT // 2
    reads = {middle + w: ACTIVE_OFFSET | REGS.address("LINK_DELAY", w) for w in range(4)}
    run = await auto_align_run(dut, 1, rng, capture_phase=1, bx_offset=bx_offset, extra_reads=reads)
    traffic, model = run.traffic, run.model

    # the model's outcome: the last capture of the run is in the apply cycle, and the run ends with its
    # delays staged nine cycles later.
    # With BX_OFFSET 1 that apply counts, so they load with the staging write and act from the BC0-tagged
    # aligned crossing of this BC0. With BX_OFFSET 0 the capture that ends the run is that crossing, so they
    # wait in staging for the next BC0, where APPLIED rises and they act.
    bc0_apply = traffic.first + XING * RUN_END_AT_BC0 + 1
    run_end = model.histogram.results[-1].cycle
    assert run_end == bc0_apply, f"model's last capture of the run in cycle {run_end}, the apply is in cycle {bc0_apply}"
    if bx_offset:
        assert run.applied_at == run_end + STAGE_CYCLES, f"model applies in cycle {run.applied_at}"
        assert run.expected == RUN_END_AT_BC0 + 1, f"model APPLIED from crossing {run.expected}"
    else:
        assert run.applied_at == bc0_apply + XING * ORBIT, f"model applies in cycle {run.applied_at}"
        assert run.expected == RUN_END_AT_BC0 + ORBIT, f"model APPLIED from crossing {run.expected}"
    tagged = RUN_END_AT_BC0 + bx_offset if bx_offset else RUN_END_AT_BC0 + ORBIT
    switch_crossing = (run.switch.capture - traffic.first) // XING
    assert run.switch.bc0_tag and switch_crossing == tagged, \
        f"model uses the new delays from the aligned crossing of crossing {switch_crossing}, expected {tagged}"
    mixed = [f.capture for f in model.frames
             if f.capture >= run.switch.capture and f.config.delays != run.switch.config.delays]
    assert not mixed, f"model falls back to other delays in captures {mixed[:4]}"

    # mid-orbit the active copies hold the delays that the lanes use, new with BX_OFFSET 1, old with 0
    want = delay_words(model.histogram.result_delays if bx_offset else run.config.delays)
    middle_frame = next(f for f in model.frames if (f.capture - traffic.first) // XING == middle)
    dut._log.info("aligned crossing of crossing %d uses delays %s", middle, middle_frame.config.delays)
    assert delay_words(middle_frame.config.delays) == want, "model mid-orbit delays"
    seen = [run.extra[c].read_data for c in sorted(reads)]
    if seen != want:
        run.failures.append(f"active LINK_DELAY mid-orbit {[hex(v) for v in seen]}, model {[hex(v) for v in want]}")
    conclude(dut, run)
