import copy
import os
import random
from collections import defaultdict

import cocotb

from gt_model.bxa import RUN_END_CYCLES
from gt_model.config import DirectConfig, TriggerConfig, direct_writes
from gt_model.regs import ACTIVE_OFFSET, REGS
from gt_model.stimulus import LinkSetup, captures_of, delays_for, strobe_plan
from gt_model.trigger import Stimulus, TriggerModel
from scenarios import run_seed, seeded
from traffic import configure, finish, start_traffic
from trigger_env import TriggerEnv

ORBIT = 64
XING = 8
NUM_LINKS = 32
CAPTURE_PHASE = 3
FRONT_END = 2
MAX_LAG = 3
# the pass of a run that starts at the BC0 of orbit k covers bunches 56 to 63 of orbit k and 0 to 55 of
# orbit k + 1, so its gaps come from orbit k + 1
WINDOW_START = 56
GAP = 12
GAP_ENDS = range(20, 31)
LATEST_END = 30
# the early link's phase is at least 17 below the reference link's, so its delay is out of range
EARLY_END = 13

# crossings of the commands, counted from the first crossing of the traffic (bunch 0 of orbit 0)
FIRST_COMMAND = 20
IRQ_CLEAR = 200
SECOND_COMMAND = 210
# the pass of the second run crosses the BC0 of this crossing, near which the restart command lands
RESTART_BC0 = 5 * ORBIT
CROSSINGS = 8 * ORBIT + 40
LAST_READ = CROSSINGS - 6
# the last capture of the second run, at bunch 55 of the orbit after its start
SECOND_END = RESTART_BC0 + WINDOW_START - 1
# a command shortly after that capture starts the next run at the BC0 of this crossing
NEXT_BC0 = 6 * ORBIT
NEXT_END = NEXT_BC0 + ORBIT + WINDOW_START - 1
# checks by hand leave out reads this close to the end of a run, where a cycle of read timing decides
END_MARGIN = 2

POLL_SETUP_PHASE = 3
EXTRA_SETUP_PHASE = 7
# an access set up in cycle s completes in s + 2, and the next one may be set up in s + 4
ACCESS_CYCLES = 4
# the new results must read from this many cycles after the capture that ends the run
SETTLE = 24
# a run starts at the first BC0 whose strobe is at most this many cycles before the command completes
START_LEAD = 2

# a first command that completes 0 to 3 cycles after the BC0 strobe of orbit START_ORBIT, with the
# capture in the strobe cycle and a one-orbit window from bunch 0, so that the capture of bunch 0 comes
# before the command and belongs to the run that starts at that BC0
START_ORBIT = 2
START_CAPTURE_PHASE = 0
START_GAP_LEN = 8
START_CROSSINGS = 5 * ORBIT + 16

BUSY, DONE, APPLIED = 1, 2, 4
HIST_DONE_IRQ = REGS["IRQ_STATUS"].encode(HIST_DONE=1)
PHASE_WORDS = [REGS.address("HIST_PHASE", i) for i in range(8)]
STATUS_HIST_BUSY = REGS["STATUS"].encode(HIST_BUSY=1)
EXTRA_READS = ([("HIST_PHASE", i, False) for i in range(8)]
               + [("HIST_NO_GAP", 0, False), ("HIST_OUT_OF_RANGE", 0, False), ("IRQ_STATUS", 0, False),
                  ("STATUS", 0, False)]
               + [("LINK_DELAY", i, False) for i in range(4)]
               + [("LINK_DELAY", i, True) for i in range(4)])


class OrbitGaps:
    """Every frame occupied, except a gap of GAP crossings that ends at a source bunch drawn for every
    link and orbit. In every orbit one link has no gap and the next one ends it early, and both move on
    by three links from one orbit to the next."""

    def __init__(self, seed):
        self.seed = seed
        self.plans = {}

    def plan(self, orbit):
        if orbit not in self.plans:
            rng = random.Random(self.seed * 1_000_003 + 7 * orbit + 1)
            ends = [rng.choice(GAP_ENDS) for _ in range(NUM_LINKS)]
            ends[0] = LATEST_END
            silent = 1 + (3 * orbit + self.seed) % (NUM_LINKS - 1)
            early = 1 + silent % (NUM_LINKS - 1)
            ends[early] = EARLY_END
            ends[silent] = None
            self.plans[orbit] = ends
        return self.plans[orbit]

    def strips(self, crossing, link):
        rng = random.Random((self.seed * 1_000_003 + crossing) * 64 + link)
        strips = [rng.randint(0, 12) for _ in range(5)]
        orbit, bunch = divmod(crossing, ORBIT)
        end = self.plan(orbit)[link]
        if end is not None and end - bunch in range(1, GAP + 1):
            return strips
        strips[rng.randrange(5)] = rng.randint(40, 3000)
        return strips


class CaptureGaps:
    """Every frame occupied, except a gap of START_GAP_LEN captures per link and orbit, placed by the
    capture that takes the frame, so that a link's phase is the end of its gap whatever its lag. In every
    orbit a quarter of the links end the gap at START_GAP_LEN, so that their gap starts at bunch 0, and
    one link has no gap."""

    def __init__(self, seed, lags):
        self.seed = seed
        self.lags = lags
        # crossing of every capture, counted from the first crossing of the traffic
        self.crossings = []
        self.plans = {}

    def plan(self, orbit):
        if orbit not in self.plans:
            rng = random.Random(self.seed * 1_000_003 + 11 * orbit + 5)
            ends = [rng.randint(START_GAP_LEN + 1, ORBIT - 1) for _ in range(NUM_LINKS)]
            for link in range(orbit % 4, NUM_LINKS, 4):
                ends[link] = START_GAP_LEN
            ends[1 + (5 * orbit + self.seed) % (NUM_LINKS - 1)] = None
            self.plans[orbit] = ends
        return self.plans[orbit]

    def strips(self, crossing, link):
        rng = random.Random((self.seed * 1_000_003 + crossing) * 64 + link)
        strips = [rng.randint(0, 12) for _ in range(5)]
        capture = crossing + self.lags[link]
        if 0 <= capture < len(self.crossings):
            orbit, bunch = divmod(self.crossings[capture], ORBIT)
            end = self.plan(orbit)[link]
            if end is not None and end - bunch in range(1, START_GAP_LEN + 1):
                return strips
        strips[rng.randrange(5)] = rng.randint(40, 3000)
        return strips


def bits(flags):
    return sum(int(flag) << link for link, flag in enumerate(flags))


def delay_words(delays):
    return [sum((delays[8 * w + j] & 0xF) << (4 * j) for j in range(8)) for w in range(4)]


def delays_after(result, before):
    """Delays per link once a run has staged its own: the new delay of a link that has one, and the
    active delay of every other link."""
    if result.delays is None:
        return list(before)
    return [result.delays.get(link, before[link]) for link in range(NUM_LINKS)]


def phase_bytes(word, index):
    return {4 * index + j: (word >> (8 * j)) & 0xFF for j in range(4)}


def plan_accesses(first, restart_setup):
    """(setup cycle, write, address, data, label) of every access from the first crossing on: the
    commands, the last of them set up in cycle restart_setup, the interrupt clear, and in every crossing
    a poll of HIST_STATUS and one read of EXTRA_READS in turn, less those that would overlap a write."""
    def cycle(crossing, phase):
        return first + XING * crossing + phase

    command = REGS["CMD"].encode(HIST_START=1)
    writes = [
        (cycle(FIRST_COMMAND, POLL_SETUP_PHASE), True, REGS.address("CMD"), command, "first"),
        (cycle(IRQ_CLEAR, EXTRA_SETUP_PHASE), True, REGS.address("IRQ_STATUS"), HIST_DONE_IRQ, "irq clear"),
        (cycle(SECOND_COMMAND, POLL_SETUP_PHASE), True, REGS.address("CMD"), command, "second"),
        (restart_setup, True, REGS.address("CMD"), command, "restart"),
    ]
    reads = []
    for crossing in range(1, LAST_READ):
        reads.append((cycle(crossing, POLL_SETUP_PHASE), False, REGS.address("HIST_STATUS"), 0, "poll"))
        name, index, active = EXTRA_READS[crossing % len(EXTRA_READS)]
        address = REGS.address(name, index) | (ACTIVE_OFFSET if active else 0)
        reads.append((cycle(crossing, EXTRA_SETUP_PHASE), False, address, 0, "extra"))
    reads = [r for r in reads if all(abs(r[0] - w[0]) >= ACCESS_CYCLES for w in writes)]
    return sorted(writes + reads)


def restart_setup():
    return int(os.environ["HIST_RESTART_OFFSET"]), bool(int(os.environ["HIST_AUTO_ALIGN"]))


async def issue(env, accesses):
    """Make the planned accesses, each in its setup cycle, and return them with their labels."""
    records = []
    for setup, write, address, data, label in accesses:
        record = await env.access(write, address, data, setup_cycle=setup)
        assert record.setup == setup, f"{label} access set up in cycle {record.setup}, planned {setup}"
        assert not (write and record.error), f"{label} write answered with pslverr"
        if address in PHASE_WORDS:
            # the phase of a link without a gap is not specified, so phases are compared per link
            record.check = False
        records.append((label, record))
    return records


def check_result(failures, address, value, result, where):
    """Check a read of a phase word, HIST_NO_GAP or HIST_OUT_OF_RANGE against a run's results. False
    for any other register."""
    if address in PHASE_WORDS:
        index = PHASE_WORDS.index(address)
        wrong = {link: phase for link, phase in phase_bytes(value, index).items()
                 if not result.no_gap[link] and phase != result.phases[link]}
        if wrong:
            failures["phases"].append(f"HIST_PHASE{index} {value:#010x} in {where}: links {sorted(wrong)} read "
                                      f"{[wrong[l] for l in sorted(wrong)]}, model "
                                      f"{[result.phases[l] for l in sorted(wrong)]}")
    elif address == REGS.address("HIST_NO_GAP"):
        if value != bits(result.no_gap):
            failures["results"].append(f"HIST_NO_GAP {value:#010x} in {where}, model {bits(result.no_gap):#010x}")
    elif address == REGS.address("HIST_OUT_OF_RANGE"):
        if value != bits(result.out_of_range):
            failures["results"].append(f"HIST_OUT_OF_RANGE {value:#010x} in {where}, model "
                                       f"{bits(result.out_of_range):#010x}")
    else:
        return False
    return True


def by_kind(records):
    """The writes by label, the HIST_STATUS polls and the other reads."""
    commands = {label: record for label, record in records if record.write}
    polls = [record for label, record in records if label == "poll"]
    extra = [record for label, record in records if label == "extra"]
    return commands, polls, extra


def without_restart(traffic, commands):
    """The model's second run as it ends without the last command."""
    unrestarted = copy.copy(traffic.stimulus)
    unrestarted.apb = [a for a in traffic.stimulus.apb if a is not commands["restart"]]
    return TriggerModel().run(unrestarted).histogram.results[1]


def conclude(dut, traffic, failures):
    failures["model comparison"] += traffic.failures
    failures["model comparison"] += [f"read of {a.address:#06x} in cycle {a.cycle} has no model value"
                                     for a in traffic.reads_unscored]
    failed = {kind: texts for kind, texts in failures.items() if texts}
    for kind, texts in failed.items():
        dut._log.error("%s: %d failures", kind, len(texts))
        for text in texts[:4]:
            dut._log.error("  %s", text)
    assert not failed, "failures: " + ", ".join(f"{kind} {len(texts)}" for kind, texts in failed.items())


async def lagged_links(env, rng, capture_phase):
    """Links with random lags, the first at the largest, configured with delays that align them, and
    their configuration."""
    lags = [rng.randint(0, MAX_LAG) for _ in range(NUM_LINKS)]
    lags[0] = MAX_LAG
    links = [LinkSetup(lag, rng.randint(0, 7)) for lag in lags]
    config = TriggerConfig(orbit_len=ORBIT, capture_phase=capture_phase, bx_offset=MAX_LAG + FRONT_END,
                           delays=delays_for(links), taps=(0, 1, 1, 0, 0, 0), srp_low=(500,) * NUM_LINKS,
                           srp_high=(5000,) * NUM_LINKS)
    await configure(env, config, DirectConfig())
    return lags, links, config


async def one_orbit_runs(dut, rng, auto_align):
    """The environment after reset, with lagged links and one-orbit runs from WINDOW_START set up."""
    env = TriggerEnv(dut)
    await env.reset()
    _, links, config = await lagged_links(env, rng, CAPTURE_PHASE)
    await env.write_all(direct_writes(DirectConfig(hist_auto_align=auto_align, hist_orbits=1,
                                                   hist_window_start=WINDOW_START, hist_gap_len=8,
                                                   hist_near_empty=0, hist_occ_level=16)))
    return env, links, config


@cocotb.test(timeout_time=50, timeout_unit="us")
async def restart_during_pass(dut):
    """CMD.HIST_START while a one-orbit run scans its pass across BC0, completing HIST_RESTART_OFFSET
    cycles after the strobe of that BC0 (before it when negative): the run is abandoned and restarts at
    that BC0 when the strobe came at most two cycles before, else at the next one. DONE and
    APPLIED clear on the command, BUSY stays set and DONE clear until the restarted run ends, the
    results and delays of the run before stay readable until then, and the abandoned run stages nothing.
    HIST_STATUS is polled in every crossing and one other register read after each poll."""
    offset, auto_align = restart_setup()
    seed = run_seed()
    env, links, config = await one_orbit_runs(dut, seeded(seed, 311 + offset + 100 * auto_align), auto_align)
    source = OrbitGaps(seed * 17 + offset + 50 * auto_align)
    traffic = await start_traffic(env, orbit_length=ORBIT, crossings=CROSSINGS, links=links, source=source,
                                  front_end_offset=FRONT_END)
    first = traffic.first

    records = await issue(env, plan_accesses(first, first + XING * RESTART_BC0 + offset - 2))
    model = await finish(env, traffic, dut._log)

    commands, polls, extra = by_kind(records)
    hist = model.histogram
    restart = commands["restart"].cycle
    bc0 = first + XING * RESTART_BC0

    def crossing_of(cycle):
        return (cycle - first) // XING

    # the model: the first run ends at bunch 55 of orbit 2, the second is abandoned by the restart,
    # and the restarted run starts at the BC0 of RESTART_BC0 or the next one and ends at bunch 55 of the
    # orbit after it
    restart_orbit = RESTART_BC0 // ORBIT + (1 if restart - START_LEAD > bc0 else 0)
    assert len(hist.results) == 2, f"model runs that ended: {[crossing_of(r.cycle) for r in hist.results]}"
    before, after = hist.results
    assert crossing_of(before.cycle) == 2 * ORBIT + WINDOW_START - 1, f"model first run ends {before.cycle}"
    assert crossing_of(after.cycle) == (restart_orbit + 1) * ORBIT + WINDOW_START - 1, \
        f"model restarted run ends in crossing {crossing_of(after.cycle)}"
    assert (restart, "run_abandoned") in [entry[:2] for entry in hist.log], "model abandons no run"

    # the abandoned run, as it would have ended without the restart command, must differ from the run
    # before, so that results or delays taken from it would show
    abandoned = without_restart(traffic, commands)
    assert crossing_of(abandoned.cycle) == RESTART_BC0 + WINDOW_START - 1, \
        f"the unrestarted run ends in crossing {crossing_of(abandoned.cycle)}"
    gap_links = [link for link in range(NUM_LINKS) if not before.no_gap[link]]
    kept = delays_after(before, config.delays)
    for name, other in (("abandoned", abandoned), ("restarted", after)):
        assert [other.phases[link] for link in gap_links] != [before.phases[link] for link in gap_links], name
        assert other.no_gap != before.no_gap, f"{name} run has the same links without a gap"
        if auto_align:
            assert other.out_of_range != before.out_of_range, f"{name} run has the same links out of range"
            assert delays_after(other, kept) != kept, f"{name} run stages the same delays"
    dut._log.info("restart command in cycle %d, %d cycles after the BC0 strobe of crossing %d; first run "
                  "ends in crossing %d, abandoned run would end in crossing %d, restarted run ends in "
                  "crossing %d", restart, restart - bc0, RESTART_BC0, crossing_of(before.cycle),
                  crossing_of(abandoned.cycle), crossing_of(after.cycle))

    failures = defaultdict(list)
    run_ends = dict(first=before.cycle, second=after.cycle, restart=after.cycle)

    # BUSY from each command until its run ends, never together with DONE
    for record in polls:
        status = record.read_data
        where = f"HIST_STATUS {status:#x} in cycle {record.cycle} (crossing {crossing_of(record.cycle)})"
        if status & BUSY and status & DONE:
            failures["busy and done"].append(where)
        pending = [label for label, end in run_ends.items() if commands[label].cycle < record.cycle < end]
        if pending and status & (BUSY | DONE) != BUSY:
            failures["status"].append(f"{where}: after the {pending[-1]} command and before the run it starts "
                                      f"ends, BUSY must be set and DONE clear")
        if commands["second"].cycle < record.cycle < after.cycle and status & APPLIED:
            failures["status"].append(f"{where}: APPLIED set before the restarted run ends")
        if record.cycle >= after.cycle + SETTLE and status & (BUSY | DONE) != DONE:
            failures["status"].append(f"{where}: the restarted run has ended, DONE must be set and BUSY clear")

    # the results of the first run until the restarted run ends, then those of the restarted run
    phases_read_late = set()
    for record in extra:
        cycle = record.cycle
        address = record.address
        value = record.read_data
        if before.cycle + SETTLE <= cycle < after.cycle:
            result, when = before, "before the restarted run ends"
        elif cycle >= after.cycle + SETTLE:
            result, when = after, "after the restarted run"
        else:
            continue
        where = f"cycle {cycle} (crossing {crossing_of(cycle)}), {when}"
        if check_result(failures, address, value, result, where):
            if address in PHASE_WORDS and result is before and cycle > abandoned.cycle:
                phases_read_late.add(PHASE_WORDS.index(address))
        elif address == REGS.address("IRQ_STATUS") and cycle > commands["irq clear"].cycle:
            if bool(value & HIST_DONE_IRQ) != (result is after):
                failures["interrupt"].append(f"IRQ_STATUS.HIST_DONE {int(bool(value & HIST_DONE_IRQ))} in {where}")
        elif address == REGS.address("STATUS") and commands["second"].cycle < cycle < after.cycle:
            if not value & STATUS_HIST_BUSY:
                failures["status"].append(f"STATUS.HIST_BUSY clear in {where}")
    if phases_read_late != set(range(8)):
        failures["phases"].append(f"HIST_PHASE words {sorted(set(range(8)) - phases_read_late)} not read between the "
                        f"end of the abandoned run and the end of the restarted run")

    # the abandoned run stages nothing: staging and active delays hold the first run's until the
    # restarted run writes its own
    kept_words = delay_words(kept)
    delay_reads = {REGS.address("LINK_DELAY", w) | active: (w, name) for w in range(4)
                   for active, name in ((0, "staging"), (ACTIVE_OFFSET, "active"))}
    for record in extra:
        if record.address not in delay_reads or not commands["second"].cycle < record.cycle <= after.cycle:
            continue
        word, name = delay_reads[record.address]
        if record.read_data != kept_words[word]:
            failures["delays"].append(f"{name} LINK_DELAY{word} {record.read_data:#010x} in cycle {record.cycle} "
                            f"(crossing {crossing_of(record.cycle)}), the first run's {kept_words[word]:#010x}")

    conclude(dut, traffic, failures)


def end_setup():
    return int(os.environ["HIST_END_OFFSET"]), bool(int(os.environ["HIST_AUTO_ALIGN"]))


@cocotb.test(timeout_time=50, timeout_unit="us")
async def restart_at_run_end(dut):
    """CMD.HIST_START completing HIST_END_OFFSET cycles after the last capture of a one-orbit run. The
    run ends nine cycles after that capture, so an earlier command abandons it: BUSY stays set, DONE
    clear, the results and delays of the run before stay and no interrupt is raised until the next run
    ends. From nine cycles on the run has ended with its results, interrupt and staged delays, and the
    command starts the next run. HIST_STATUS is polled in every crossing and one other register read
    after each poll."""
    offset, auto_align = end_setup()
    seed = run_seed()
    env, links, config = await one_orbit_runs(dut, seeded(seed, 411 + offset + 100 * auto_align), auto_align)
    source = OrbitGaps(seed * 19 + offset + 50 * auto_align)
    planned = {}

    def strobes(first):
        # the last capture of the second run, found by the model from the timing alone
        plan = strobe_plan(first, CROSSINGS, ORBIT)
        probe = Stimulus(env.start, first + XING * CROSSINGS, strobes=plan, resets=env.resets, apb=env.apb_log)
        planned["end"] = next(c.cycle for c in captures_of(probe) if (c.cycle - first) // XING == SECOND_END)
        return plan

    traffic = await start_traffic(env, orbit_length=ORBIT, crossings=CROSSINGS, links=links, source=source,
                                  front_end_offset=FRONT_END, strobes=strobes)
    first = traffic.first
    end = planned["end"]
    records = await issue(env, plan_accesses(first, end + offset - 2))
    model = await finish(env, traffic, dut._log)

    commands, polls, extra = by_kind(records)
    hist = model.histogram
    restart = commands["restart"].cycle
    run_end = end + RUN_END_CYCLES
    abandoned = offset < RUN_END_CYCLES
    assert restart == end + offset, f"the command completes in cycle {restart}, {restart - end} cycles after " \
                                    f"the last capture of the run"

    def crossing_of(cycle):
        return (cycle - first) // XING

    # the second run as it ends without the command, whose last capture must be the planned one
    ended = without_restart(traffic, commands)
    assert ended.cycle == end, f"the model's second run ends with the capture in cycle {ended.cycle}, planned {end}"

    # the model: the first run ends at bunch 55 of orbit 2, the second is abandoned by a command up to eight
    # cycles after its last capture and ends otherwise, and the next run ends at bunch 55 of orbit 7
    aborts = [cycle for cycle, what, *rest in hist.log if what == "run_abandoned"]
    if abandoned:
        assert aborts == [restart], f"model abandons runs at {aborts}, expected at {restart}"
        assert len(hist.results) == 2, f"model runs that ended: {[crossing_of(r.cycle) for r in hist.results]}"
        before, after = hist.results
        shown = before
    else:
        assert not aborts, f"model abandons runs at {aborts}"
        assert len(hist.results) == 3, f"model runs that ended: {[crossing_of(r.cycle) for r in hist.results]}"
        before, middle, after = hist.results
        assert middle == ended, "model's second run differs from the run without the command"
        shown = ended
    assert crossing_of(before.cycle) == 2 * ORBIT + WINDOW_START - 1, f"model first run ends {before.cycle}"
    assert crossing_of(after.cycle) == NEXT_END, f"model's next run ends in crossing {crossing_of(after.cycle)}"

    # the run that ends must differ from the run before, so that results or delays of the wrong one would show
    gap_links = [link for link in range(NUM_LINKS) if not before.no_gap[link]]
    kept = delays_after(before, config.delays)
    staged = delays_after(ended, kept)
    assert [ended.phases[link] for link in gap_links] != [before.phases[link] for link in gap_links], "phases"
    assert ended.no_gap != before.no_gap, "the ending run has the same links without a gap"
    if auto_align:
        assert ended.out_of_range != before.out_of_range, "the ending run has the same links out of range"
        assert staged != kept, "the ending run stages the same delays"
    dut._log.info("command in cycle %d, %d cycles after the last capture of the run in cycle %d (crossing %d); "
                  "first run ends in crossing %d, next run in crossing %d, the run is %s", restart, offset, end,
                  crossing_of(end), crossing_of(before.cycle), crossing_of(after.cycle),
                  "abandoned" if abandoned else "ended")

    failures = defaultdict(list)
    second = commands["second"].cycle

    def near_end(cycle):
        return not abandoned and abs(cycle - run_end) <= END_MARGIN

    def running(cycle):
        """A run is pending from the second command until the next run ends, but for the cycles between
        the end of the second run and the command."""
        if not second < cycle < after.cycle:
            return False
        return abandoned or cycle < run_end - END_MARGIN or cycle > restart

    # BUSY from each command until its run ends, never together with DONE
    for record in polls:
        status = record.read_data
        cycle = record.cycle
        where = f"HIST_STATUS {status:#x} in cycle {cycle} (crossing {crossing_of(cycle)})"
        if status & BUSY and status & DONE:
            failures["busy and done"].append(where)
        if (commands["first"].cycle < cycle < before.cycle or running(cycle)) and status & (BUSY | DONE) != BUSY:
            failures["status"].append(f"{where}: a run is pending, BUSY must be set and DONE clear")
        # the second run's delays are applied after the command, which leaves APPLIED for the next run
        if second < cycle < after.cycle and status & APPLIED:
            failures["status"].append(f"{where}: APPLIED set before the next run ends")
        if cycle >= after.cycle + SETTLE and status & (BUSY | DONE) != DONE:
            failures["status"].append(f"{where}: the next run has ended, DONE must be set and BUSY clear")

    # the first run's results until the second run ends, then those of the run that ended until the next
    # run ends, then the next run's
    irq_clear = commands["irq clear"].cycle
    delay_words_read = {REGS.address("LINK_DELAY", w) | active: (w, name) for w in range(4)
                        for active, name in ((0, "staging"), (ACTIVE_OFFSET, "active"))}
    seen = set()
    for record in extra:
        cycle = record.cycle
        address = record.address
        value = record.read_data
        if address in delay_words_read or near_end(cycle):
            continue
        if before.cycle + SETTLE <= cycle < after.cycle:
            result = before if abandoned or cycle < run_end else shown
            when = "before the second run ends" if result is before else "after the second run"
        elif cycle >= after.cycle + SETTLE:
            result, when = after, "after the next run"
        else:
            continue
        if restart < cycle < after.cycle:
            seen.add(address)
        where = f"cycle {cycle} (crossing {crossing_of(cycle)}), {when}"
        if check_result(failures, address, value, result, where):
            continue
        if address == REGS.address("IRQ_STATUS") and irq_clear < cycle < after.cycle:
            want = not abandoned and cycle > run_end
            if bool(value & HIST_DONE_IRQ) != want:
                failures["interrupt"].append(f"IRQ_STATUS.HIST_DONE {int(bool(value & HIST_DONE_IRQ))} in {where}, "
                                             f"expected {int(want)}")
        elif address == REGS.address("STATUS") and running(cycle) and not value & STATUS_HIST_BUSY:
            failures["status"].append(f"STATUS.HIST_BUSY clear in {where}")

    # staging holds the first run's delays until the second run stages its own, and the active copies
    # until the BC0 after that; an abandoned run stages nothing
    bc0 = first + XING * NEXT_BC0
    delays_seen = set()
    for record in extra:
        cycle = record.cycle
        if record.address not in delay_words_read or not second < cycle <= after.cycle or near_end(cycle):
            continue
        word, name = delay_words_read[record.address]
        if abandoned:
            want = kept
        elif name == "staging":
            want = kept if cycle < run_end else staged
        elif bc0 <= cycle < bc0 + XING:
            continue
        else:
            want = kept if cycle < bc0 else staged
        if cycle > restart and (abandoned or name == "staging" or cycle > bc0):
            delays_seen.add(record.address)
        if record.read_data != delay_words(want)[word]:
            failures["delays"].append(f"{name} LINK_DELAY{word} {record.read_data:#010x} in cycle {cycle} (crossing "
                                      f"{crossing_of(cycle)}), expected {delay_words(want)[word]:#010x}")

    # every result, interrupt and delay word is read between the command and the end of the next run
    results_read = set(PHASE_WORDS) | {REGS.address(name) for name in ("HIST_NO_GAP", "HIST_OUT_OF_RANGE",
                                                                        "IRQ_STATUS", "STATUS")}
    unread = sorted((results_read - seen) | (set(delay_words_read) - delays_seen))
    if unread:
        failures["coverage"].append(f"registers {[hex(a) for a in unread]} not read between the command and the end "
                                    f"of the next run")
    conclude(dut, traffic, failures)


def start_offset():
    return int(os.environ["HIST_START_OFFSET"])


@cocotb.test(timeout_time=40, timeout_unit="us")
async def first_command_near_bc0(dut):
    """A first CMD.HIST_START with no run in progress, completing HIST_START_OFFSET cycles after the BC0
    strobe of orbit START_ORBIT: with 0 to 2 the run starts at that BC0, and counts the capture of bunch 0
    made in the strobe cycle, and with 3 it starts at the next BC0. HIST_STATUS is polled in every
    crossing, and BUSY, DONE and the phases must follow the run that the rule gives, and the model."""
    offset = start_offset()
    seed = run_seed()
    rng = seeded(seed, 613 + offset)
    env = TriggerEnv(dut)
    await env.reset()

    lags, links, config = await lagged_links(env, rng, START_CAPTURE_PHASE)
    await env.write_all(direct_writes(DirectConfig(hist_orbits=1, hist_window_start=0,
                                                   hist_gap_len=START_GAP_LEN, hist_near_empty=0,
                                                   hist_occ_level=16)))
    source = CaptureGaps(seed * 23 + offset, lags)

    def strobes(first):
        # the captures, found by the model from the timing alone, place the gaps
        plan = strobe_plan(first, START_CROSSINGS, ORBIT)
        probe = Stimulus(env.start, first + XING * START_CROSSINGS, strobes=plan, resets=env.resets,
                         apb=env.apb_log)
        source.crossings = [(c.cycle - first) // XING for c in captures_of(probe)]
        return plan

    traffic = await start_traffic(env, orbit_length=ORBIT, crossings=START_CROSSINGS, links=links, source=source,
                                  front_end_offset=FRONT_END, strobes=strobes)
    first = traffic.first
    bc0 = first + XING * ORBIT * START_ORBIT

    command = (bc0 + offset - 2, True, REGS.address("CMD"), REGS["CMD"].encode(HIST_START=1), "command")
    reads = []
    for crossing in range(1, START_CROSSINGS - 6):
        reads.append((first + XING * crossing + POLL_SETUP_PHASE, False, REGS.address("HIST_STATUS"), "poll"))
        names = [("HIST_PHASE", i) for i in range(8)] + [("HIST_NO_GAP", 0), ("STATUS", 0)]
        name, index = names[crossing % len(names)]
        reads.append((first + XING * crossing + EXTRA_SETUP_PHASE, False, REGS.address(name, index), "extra"))
    reads = [(setup, write, address, 0, label) for setup, write, address, label in reads
             if abs(setup - command[0]) >= ACCESS_CYCLES]
    records = await issue(env, sorted(reads + [command]))
    model = await finish(env, traffic, dut._log)

    written = next(record for label, record in records if label == "command")
    assert written.cycle == bc0 + offset, \
        f"the command completes in cycle {written.cycle}, {written.cycle - bc0} cycles after the BC0 strobe"
    polls = [record for label, record in records if label == "poll"]
    extra = [record for label, record in records if label == "extra"]

    def crossing_of(cycle):
        return (cycle - first) // XING

    # the rule: the first BC0 whose strobe is no earlier than START_LEAD cycles before the command
    start_orbit = START_ORBIT if offset <= START_LEAD else START_ORBIT + 1
    run_end = (start_orbit + 1) * ORBIT - 1
    want_phases = source.plan(start_orbit)
    assert source.plan(START_ORBIT) != source.plan(START_ORBIT + 1), "both orbits give the same phases"

    # the model must follow the rule and the plan
    hist = model.histogram
    starts = [entry for entry in hist.log if entry[1] == "run_start"]
    assert [entry[0] for entry in starts] == [first + XING * ORBIT * start_orbit], f"model run starts {starts}"
    assert len(hist.results) == 1, f"model runs that ended: {[crossing_of(r.cycle) for r in hist.results]}"
    result = hist.results[0]
    assert crossing_of(result.cycle) == run_end, f"model run ends in crossing {crossing_of(result.cycle)}"
    model_phases = [None if flag else phase for flag, phase in zip(result.no_gap, result.phases)]
    assert model_phases == want_phases, f"model phases {model_phases}, planned {want_phases}"
    dut._log.info("command %d cycles after the BC0 strobe of crossing %d; run starts at the BC0 of orbit %d and "
                  "ends in crossing %d", offset, START_ORBIT * ORBIT, start_orbit, run_end)

    failures = defaultdict(list)
    end_cycle = result.cycle
    for record in polls:
        status = record.read_data
        where = f"HIST_STATUS {status:#x} in cycle {record.cycle} (crossing {crossing_of(record.cycle)})"
        if record.cycle < written.cycle and status & (BUSY | DONE):
            failures["status"].append(f"{where}: no command yet, BUSY and DONE must be clear")
        elif written.cycle < record.cycle < end_cycle and status & (BUSY | DONE) != BUSY:
            failures["status"].append(f"{where}: the run has not ended, BUSY must be set and DONE clear")
        elif record.cycle >= end_cycle + SETTLE and status & (BUSY | DONE) != DONE:
            failures["status"].append(f"{where}: the run has ended, DONE must be set and BUSY clear")

    late_words = set()
    for record in extra:
        if record.cycle < end_cycle + SETTLE:
            continue
        where = f"cycle {record.cycle} (crossing {crossing_of(record.cycle)})"
        if record.address in PHASE_WORDS:
            index = PHASE_WORDS.index(record.address)
            late_words.add(index)
            wrong = {link: phase for link, phase in phase_bytes(record.read_data, index).items()
                     if want_phases[link] is not None and phase != want_phases[link]}
            if wrong:
                failures["phases"].append(f"HIST_PHASE{index} {record.read_data:#010x} in {where}: links "
                                          f"{sorted(wrong)} read {[wrong[l] for l in sorted(wrong)]}, model "
                                          f"{[want_phases[l] for l in sorted(wrong)]}")
        elif record.address == REGS.address("HIST_NO_GAP") and record.read_data != bits(result.no_gap):
            failures["results"].append(f"HIST_NO_GAP {record.read_data:#010x} in {where}, model "
                                       f"{bits(result.no_gap):#010x}")
    if late_words != set(range(8)):
        failures["phases"].append(f"HIST_PHASE words {sorted(set(range(8)) - late_words)} not read after the run")

    conclude(dut, traffic, failures)
