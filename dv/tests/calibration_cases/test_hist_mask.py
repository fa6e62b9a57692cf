import cocotb

from bench import PULSE_OFFSET, Case, CalSetup, Step, arm, plan_index, score, stop
from cases import GapTraffic, central_pulses, conclude, planned_run, read_at, write_at
from gt_model.config import DirectConfig, direct_writes
from gt_model.regs import REGS
from gt_model.trigger import TriggerModel
from harness import Setup, run_seed
from trigger_env import read_checks

ORBIT = 128
LATENCY = 20
DELAY = LATENCY + PULSE_OFFSET
GAP_END = 100
GAP = 12
# the front end puts the pulse into the strips captured one crossing after the firing
FIRE_BUNCH = GAP_END - 3
PULSED = 0x0000_F000
MASK = dict(START=GAP_END - 5, LENGTH=5)
# the window is the whole orbit, so the run of orbits 3 and 4 ends at the last bunch and its delays
# apply at the BC0 of orbit 5
WINDOW_START = 0
PHASE = GAP_END
HIST_START = 2 * ORBIT + 4
APPLY = 5 * ORBIT
# read two crossings after that BC0, clear of the delays loaded up to nine cycles after the apply and
# an orbit ahead of the next BC0, which would apply them too.
READ = APPLY + 2
CROSSINGS = 6 * ORBIT
HIST = DirectConfig(hist_auto_align=True, hist_orbits=2, hist_window_start=WINDOW_START, hist_gap_len=8,
                    hist_near_empty=0, hist_occ_level=16)
RESULTS = [("HIST_STATUS", 0)] + [("HIST_PHASE", i) for i in range(8)] + [("HIST_NO_GAP", 0), ("HIST_OUT_OF_RANGE", 0)]


def in_gap(index):
    return (GAP_END - index) % ORBIT in range(1, GAP + 1)


async def hist_run(dut, masked, salt):
    """A histogram run with auto-align over orbits whose gap carries a test pulse on four links, and the
    model's phases of the same traffic without the pulses and without the mask."""
    seed = run_seed()
    cfg = Setup(orbit_length=ORBIT, latency=LATENCY, zs_mode=1, rin_timeout=64)
    case = Case(CalSetup([Step(0x100, 1, PULSED)], loop=True, fire_bunch=FIRE_BUNCH, delay=DELAY))
    # the pulses end before the BC0 that applies the delays, which move the pulse on the links that
    # the run without the mask misaligns
    pulses = central_pulses(case, ORBIT, APPLY - DELAY - 8)
    marks = {}

    def trigger(plan):
        # physics showers stay out of the gap, so that only the test pulse can break it
        marks.update({k: v for k, v in plan.trigger.pulses.items() if not in_gap(k[0])})
        return GapTraffic(seed * 13 + salt, ORBIT, GAP_END, GAP, marks)

    run = await planned_run(dut, cfg, case, pulses, salt=salt, crossings=CROSSINGS, trigger=trigger)
    env = run.env
    await env.write_all(direct_writes(HIST))
    await env.write_reg("HIST_MASK", ENABLE=int(masked), **MASK)
    await arm(run)
    await write_at(run, HIST_START, "CMD", HIST_START=1)
    # the looped sequence ends with its last crossing pending, before the delays apply
    await stop(run, pulses[-1].fire + 4)
    reads = []
    for name, index in RESULTS + [("LINK_DELAY", i) for i in range(4)]:
        reads.append(await read_at(run, READ, name, index))
    for index in range(4):
        reads.append(await read_at(run, READ, "LINK_DELAY", index, active=True))
    model, failures = await score(run)

    # the same stimulus without the pulses and with the mask disabled
    plan = run.plan
    plan.trigger = GapTraffic(seed * 13 + salt, ORBIT, GAP_END, GAP, marks)
    clean = plan.trigger_stimulus(run.resets(), [], run.since)
    mask_address = REGS.address("HIST_MASK")
    clean.apb = [a for a in run.stimulus.apb if not (a.write and a.address == mask_address)]
    clean.end = run.stimulus.end
    reference = TriggerModel().run(clean).histogram

    scored, unscored, read_failures = read_checks(run.trigger, reads)
    failures += read_failures
    failures += [f"read of {a.address:#06x} in cycle {a.cycle} has no model value" for a in unscored]
    histogram = run.trigger.histogram
    applied = [cycle for cycle, what, *rest in histogram.log if what == "applied"]
    if len(applied) != 1 or plan_index(run.plan, applied[0]) != APPLY or applied[0] >= reads[0].cycle:
        failures.append(f"model applies the delays in cycles {applied}, expected once in crossing {APPLY} "
                        f"(from cycle {run.plan.cycle(APPLY)}) before the read in cycle {reads[0].cycle}")
    phases = [b for r in reads[1:9] for b in r.read_data.to_bytes(4, "little")]
    run.log.info("phases seen %s, model %s, without pulses %s; delays model %s, without pulses %s",
                 phases, histogram.phases, reference.phases, histogram.result_delays, reference.result_delays)
    if phases != histogram.phases:
        failures.append(f"HIST_PHASE {phases}, model {histogram.phases}")
    if not histogram.done or set(reference.phases) != {PHASE} or any(reference.no_gap):
        failures.append(f"the run without pulses found phases {reference.phases}, no gap {reference.no_gap}")
    return run, model, histogram, reference, failures


@cocotb.test(timeout_time=300, timeout_unit="us")
async def mask_on(dut):
    """HIST_MASK over the pulse: the phases and auto-align delays of a run without pulses."""
    run, model, histogram, reference, failures = await hist_run(dut, True, 601)
    if (histogram.phases, histogram.result_delays) != (reference.phases, reference.result_delays):
        failures.append(f"model with the mask: phases {histogram.phases} delays {histogram.result_delays}, "
                        f"without pulses {reference.phases} {reference.result_delays}")
    conclude(run, failures)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def mask_off(dut):
    """No mask: the pulse two crossings before the gap end gives its links a phase 2 early and a delay of
    2, as the model predicts."""
    run, model, histogram, reference, failures = await hist_run(dut, False, 602)
    wrong = [link for link in range(32) if histogram.phases[link] != reference.phases[link]]
    pulsed = [link for link in range(32) if (PULSED >> link) & 1]
    if wrong != pulsed or any(histogram.phases[link] != PHASE - 2 for link in pulsed):
        failures.append(f"model without the mask moves the phases of links {wrong} to "
                        f"{[histogram.phases[l] for l in wrong]}, expected links {pulsed} at {PHASE - 2}")
    if histogram.result_delays != {link: 2 if link in pulsed else 0 for link in range(32)}:
        failures.append(f"model without the mask gives delays {histogram.result_delays}")
    conclude(run, failures)
