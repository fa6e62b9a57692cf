import re
from dataclasses import dataclass

import cocotb

from gt_model.config import trigger_from_words, trigger_writes
from gt_model.regs import ACTIVE_OFFSET, REGS
from gt_model.stimulus import PulseSource, random_links
from gt_model.trigger import TriggerModel
from scenarios import random_config, run_seed, seeded
from traffic import configure, finish, start_traffic
from trigger_env import TriggerEnv

ORBIT = 64
XING = 8
INJECT_CONFIG = 4
# completion cycle of a write less its setup cycle
WRITE_CYCLES = 2
# two passes of the scrubber over every active word
SCRUB_WAIT = 320
SETTLE_ORBITS = 1
AFTER_ORBITS = 2

# injection cycles around the apply (a) and the BC0-tagged capture (c)
PHASES = [("a", -1), ("a", 1), ("c", -8), ("c", -2), ("c", 0), ("c", 1), ("c", 6), ("c", 16), ("c", 28)]

# candidate upsets of each kind, as (register, index, bit of the word); each upset tries them from
# its own starting place until one shows in the model
UPSETS = {
    "primitives": [("TPG_TAP", 2, 8), ("TPG_CFG", 0, 0), ("TPG_TAP", 1, 7), ("TPG_CFG", 0, 1)],
    "sums": [("TET_OFFSET", 0, 17), ("TET_MIN", 0, 17), ("TET_OFFSET", 0, 16), ("TET_MAX", 0, 17),
             ("TET_MIN", 0, 16)],
    "candidates": [("CLU_CFG", 0, 0), ("CLU_SEED", 0, 9), ("CLU_CFG", 0, 1), ("CLU_SEED", 0, 10)],
}
KINDS = list(UPSETS)


@dataclass
class Upset:
    kind: str
    anchor: str
    offset: int
    target: int
    capture: int
    apply_cycle: int
    name: str
    index: int
    bit: int

    @property
    def address(self):
        return REGS.address(self.name, self.index)

    def __str__(self):
        return f"{self.name}[{self.index}] bit {self.bit} in cycle {self.target}"

    def phase(self):
        return f"{self.offset:+d} from the {'apply' if self.anchor == 'a' else 'tagged capture'}"


def upset_config(config, address, bit):
    words = dict(trigger_writes(config))
    words[address] ^= 1 << bit
    return trigger_from_words(lambda name, index=0: words[REGS.address(name, index)])


class UpsetModel(TriggerModel):
    """The model in which one active word, flipped, is copied at a tagged capture and kept until the next."""

    def __init__(self, capture, address, bit):
        super().__init__()
        self.upset_capture = capture
        self.upset_address = address
        self.upset_bit = bit

    def _capture(self, cycle, crossing, active, direct):
        if cycle == self.upset_capture:
            active = upset_config(active, self.upset_address, self.upset_bit)
        super()._capture(cycle, crossing, active, direct)


def outputs(frame):
    return dict(
        primitives=(frame.frame.cet, frame.frame.fine_grain),
        sums=(frame.frame.quadrant, frame.frame.total, frame.frame.above_min, frame.frame.above_max,
              frame.frame.in_window),
        candidates=tuple(frame.clusters.words),
    )


def changed_kinds(clean, upset, first, last):
    """Kinds of output that differ between two models in captures first to last."""
    frames = {f.capture: f for f in upset.frames}
    kinds = set()
    for frame in clean.frames:
        if first <= frame.capture <= last and frame.capture in frames:
            want, got = outputs(frame), outputs(frames[frame.capture])
            kinds |= {kind for kind in want if want[kind] != got[kind]}
    return kinds


def tagged_captures(model):
    return [f.capture for f in model.frames if f.bc0_tag]


def differing_frames(failures, plan):
    """Frames whose lanes failed in the orbit of each upset, from its apply to the next apply."""
    captures = {int(m.group(1)) for m in (re.match(r"capture (\d+) crossing \d+ bunch", text) for text in failures)
                if m}
    counts = []
    for number, upset in enumerate(plan):
        first = upset.apply_cycle
        last = plan[number + 1].apply_cycle if number + 1 < len(plan) else first + XING * ORBIT
        counts.append(sum(1 for capture in captures if first <= capture < last))
    return counts


def percentile(values, fraction):
    values = sorted(values)
    return values[min(len(values) - 1, int(fraction * len(values)))]


def exercised(model, first, last):
    """Failures where the clean model's outputs in captures first to last are trivial."""
    frames = [f for f in model.frames if first <= f.capture <= last]
    failures = []
    if sum(1 for f in frames if any(f.frame.cet)) < len(frames) // 2:
        failures.append("primitives are zero in most crossings")
    if sum(1 for f in frames if f.frame.total) < len(frames) // 2:
        failures.append("the total is zero in most crossings")
    for name in ("above_min", "above_max", "in_window"):
        if len({getattr(f.frame, name) for f in frames}) < 2:
            failures.append(f"{name} never changes")
    if sum(1 for f in frames if f.clusters.count) < len(frames) // 4:
        failures.append("candidates in fewer than a quarter of the crossings")
    return failures


@cocotb.test(timeout_time=70, timeout_unit="us")
async def upset_before_copy(dut):
    """Active trigger-path words flipped around the BC0 apply and the tagged capture, scored against the
    model with the settings last applied; PARITY_STATUS and IRQ_STATUS.PARITY after each repair."""
    seed = run_seed()
    rng = seeded(seed, 41)
    env = TriggerEnv(dut)
    await env.reset()

    links = random_links(rng, max_lag=(3, 7, 5)[seed % 3])
    config = random_config(rng, ORBIT, links).with_changes(
        tet_offset=rng.randint(-3000, 3000),
        clu_seed=rng.randint(150, 900),
        clu_shift=rng.randint(3, 6),
        clu_iso_frac=rng.randint(20, 200),
    )
    await configure(env, config)
    injections = len(PHASES)
    orbits = SETTLE_ORBITS + injections + AFTER_ORBITS
    source = PulseSource(seed + 300, occupancy=0.1, amplitude=(30, 6000))
    traffic = await start_traffic(env, orbit_length=ORBIT, crossings=orbits * ORBIT, links=links,
                                  source=source)

    # window thresholds from the totals of the planned traffic, applied at the first BC0
    dry = TriggerModel().run(traffic.stimulus)
    totals = [f.frame.total for f in dry.frames[ORBIT:]]
    tet_min, tet_max = percentile(totals, 0.35), percentile(totals, 0.75)
    await env.write(REGS.address("TET_MIN"), tet_min)
    await env.write(REGS.address("TET_MAX"), tet_max)
    assert await env.now() < traffic.first - 4, "window thresholds written after the first BC0"
    clean = TriggerModel().run(traffic.stimulus)
    tagged = tagged_captures(clean)
    bc0 = [traffic.first + XING * ORBIT * k for k in range(orbits)]
    dut._log.info("BX_OFFSET %d, capture phase %d, window %d to %d, tagged captures %s",
                  config.bx_offset, config.capture_phase, tet_min, tet_max, tagged[:4])

    # one upset an orbit: the kind turns with the seed, the phase with the orbit
    plan = []
    for number, (anchor, offset) in enumerate(PHASES):
        orbit = SETTLE_ORBITS + number
        kind = KINDS[(number + seed) % len(KINDS)]
        apply_cycle = bc0[orbit] + 1
        capture = next(c for c in tagged if c > apply_cycle)
        target = (apply_cycle if anchor == "a" else capture) + offset
        candidates = UPSETS[kind]
        start = (number // len(KINDS) + seed) % len(candidates)
        for name, index, bit in candidates[start:] + candidates[:start]:
            upset = Upset(kind, anchor, offset, target, capture, apply_cycle, name, index, bit)
            model = UpsetModel(capture, upset.address, bit).run(traffic.stimulus)
            if kind in changed_kinds(clean, model, capture, capture + XING * ORBIT):
                break
        else:
            raise AssertionError(f"no {kind} upset shows in the model after capture {capture}")
        plan.append(upset)
        dut._log.info("upset %d (%s): %s, %s, tagged capture %d", number, kind, upset, upset.phase(), capture)

    inject = REGS["INJECT"]
    parity = REGS["PARITY_STATUS"]
    irq = REGS["IRQ_STATUS"]
    failures = []
    status = parity.decode((await env.read(REGS.address("PARITY_STATUS"), check=False)).read_data)
    count = status["COUNT"]
    flags = irq.decode((await env.read(REGS.address("IRQ_STATUS"), check=False)).read_data)
    assert not flags["PARITY"], "IRQ_STATUS.PARITY set before any upset"

    for upset in plan:
        await env.write(REGS.address("INJECT_ADDR"), ACTIVE_OFFSET + upset.address)
        record = await env.access(True, REGS.address("INJECT"),
                                  inject.encode(TARGET=INJECT_CONFIG, BIT_A=upset.bit, BIT_B=upset.bit),
                                  setup_cycle=upset.target - WRITE_CYCLES)
        assert record.cycle == upset.target and not record.error, \
            f"INJECT write completed in cycle {record.cycle}, planned {upset.target}"

        # the repair is counted once, unless the apply replaced the word before the scrubber found it
        await env.until(upset.target + SCRUB_WAIT)
        status = parity.decode((await env.read(REGS.address("PARITY_STATUS"), check=False)).read_data)
        flags = irq.decode((await env.read(REGS.address("IRQ_STATUS"), check=False)).read_data)
        await env.read(ACTIVE_OFFSET + upset.address)
        reloaded = upset.anchor == "a" and upset.offset < 0 and status["COUNT"] == count
        if not reloaded:
            if status["COUNT"] != count + 1:
                failures.append(f"{upset}: PARITY_STATUS.COUNT {status['COUNT']}, expected {count + 1}")
            if status["LAST_ADDR"] != upset.address:
                failures.append(f"{upset}: PARITY_STATUS.LAST_ADDR {status['LAST_ADDR']:#x}, "
                                f"expected {upset.address:#x}")
            if not flags["PARITY"]:
                failures.append(f"{upset}: IRQ_STATUS.PARITY not set after the repair")
        elif flags["PARITY"]:
            failures.append(f"{upset}: IRQ_STATUS.PARITY set with no repair counted")
        dut._log.info("%s: PARITY_STATUS count %d last %#x, IRQ_STATUS.PARITY %d%s", upset,
                      status["COUNT"], status["LAST_ADDR"], flags["PARITY"],
                      " (replaced by the apply)" if reloaded else "")
        count = status["COUNT"]
        await env.write(REGS.address("IRQ_STATUS"), irq.encode(PARITY=1))

    model = await finish(env, traffic, dut._log)
    first_upset = plan[0].target
    traffic.failures += [f"traffic: {text}" for text in exercised(model, first_upset, traffic.end)]
    checked = sum(1 for f in model.frames if f.capture >= first_upset)
    dut._log.info("%d upsets, %d frames compared from the first upset, %d repairs counted",
                  len(plan), checked, count)
    differing = differing_frames(traffic.failures, plan)
    for upset, frames in zip(plan, differing):
        dut._log.info("%s, %s: %d frames of its orbit differ", upset, upset.phase(), frames)
    for text in failures:
        dut._log.error("  %s", text)
    assert not traffic.failures, (f"{len(traffic.failures)} mismatches, frames per upset {differing}, "
                                  f"first: {traffic.failures[0]}")
    assert not failures, f"{len(failures)} status failures, first: {failures[0]}"
    assert traffic.checked >= orbits * ORBIT - 8, f"only {traffic.checked} frames compared"
