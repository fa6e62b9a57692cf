import pickle
from dataclasses import dataclass, field

from gt_model.config import DirectConfig, TriggerConfig, direct_writes, trigger_writes
from gt_model.regs import REGS
from gt_model.stimulus import captures_of, place_frames, strobe_plan
from gt_model.trigger import TriggerModel
from trigger_env import read_checks, report, score_halos, score_lanes

CYCLES_PER_XING = 8
NUM_LINKS = 32

# an access of TopEnv.access takes its setup cycle, one wait state, the completing cycle and an idle cycle
READ_CYCLES = 4
READ_MARGIN = 2 * CYCLES_PER_XING
# the model scores a read against its values in the 24 cycles before it completes
READ_WINDOW = 24


@dataclass
class Traffic:
    stimulus: object
    captures: list
    placed: dict
    first: int
    end: int
    orbit_length: int
    model: object = None
    failures: list = field(default_factory=list)
    checked: int = 0
    halo_offsets: set = field(default_factory=set)
    reads_scored: list = field(default_factory=list)
    reads_unscored: list = field(default_factory=list)


async def configure(env, config, direct=None, base=TriggerConfig()):
    await env.write_all(trigger_writes(config, base))
    if direct is not None:
        await env.write_all(direct_writes(direct))


async def start_traffic(env, *, orbit_length, crossings, links, source, mutate=None, strobes=None,
                        lead=4, resets=None, adjust=None, machine_bunch=False, margin=100,
                        front_end_offset=2, idles=None):
    """Plan strobes and frames ahead of time, then load them into the link and timing models."""
    first = await env.now() + margin
    end = first + CYCLES_PER_XING * crossings
    stimulus = env.stimulus(end)
    stimulus.strobes = strobes(first) if strobes is not None else strobe_plan(first, crossings, orbit_length)
    probe_resets = list(env.resets) + (resets(first) if resets is not None else [])
    stimulus.resets = probe_resets
    captures = captures_of(stimulus)
    stimulus.resets = env.resets
    if machine_bunch:
        for capture in captures:
            capture.bunch = ((capture.cycle - first) // CYCLES_PER_XING) % orbit_length
    placed = place_frames(stimulus, captures, links, source, orbit_length, mutate=mutate, lead=lead,
                          front_end_offset=front_end_offset, idles=idles)
    traffic = Traffic(stimulus, captures, placed, first, end, orbit_length)
    traffic.planned_resets = probe_resets
    if adjust is not None:
        adjust(stimulus)
    await env.load(stimulus)
    return traffic


async def finish(env, traffic, log, halos=True, compare_from=None):
    await env.until(traffic.end)
    await env.flush()
    if traffic.planned_resets != env.resets:
        raise AssertionError(f"resets {env.resets} differ from the plan {traffic.planned_resets}")
    # kept beside the logs, so that a failing run can be replayed through the model alone
    with open(f"stimulus_{traffic.first}.pkl", "wb") as handle:
        pickle.dump(traffic.stimulus, handle)
    model = TriggerModel().run(traffic.stimulus)
    traffic.model = model
    first = env.start if compare_from is None else compare_from
    checked, failures = score_lanes(model, env.lanes(), first, traffic.end - 1)
    traffic.checked = checked
    traffic.failures += report(log, "trigger lanes", failures)
    if halos:
        offsets, halo_failures = score_halos(model, env.halos(), first, traffic.end - 64)
        traffic.halo_offsets = offsets
        traffic.failures += report(log, "halo out", halo_failures)
    scored, unscored, read_failures = read_checks(model, env.apb_log)
    traffic.reads_scored = scored
    traffic.reads_unscored = unscored
    traffic.failures += report(log, "registers", read_failures)
    log.info("%d frames bit-exact of %d expected in cycles %d to %d", checked - sum(
        1 for f in failures if f.startswith("capture")), len(model.frames), first, traffic.end)
    return model


def link_counters():
    return [REGS.address(name, link) for link in range(NUM_LINKS) for name in ("TL_COUNT_A", "TL_COUNT_B")]


async def read_before_end(env, traffic, addresses):
    """Read back to back, so that the last read completes while the links and the timing still run.

    Counters are read before the stimulus ends because afterwards every locked link is captured
    again with its old bunch count and counts a mismatch on every crossing.
    """
    await env.until(access_start(traffic, len(addresses)))
    return [(await env.read(address)).read_data for address in addresses]


def access_start(traffic, accesses, idle=0):
    """Cycle from which that many back-to-back accesses and idle cycles complete before the stimulus ends."""
    return traffic.end - READ_MARGIN - READ_CYCLES * accesses - idle


def counter_summary(traffic):
    """Scored reads of the per-link counters, and how many matched a single model value."""
    addresses = set(link_counters())
    counters = [c for c in traffic.reads_scored if c.access.address in addresses]
    exact = sum(1 for c in counters if len({v for v in c.values if v is not None}) == 1)
    return len(counters), exact


def frames_between(model, first, last):
    return [f for f in model.frames if first <= f.capture <= last]
