import cocotb

from gt_model.fragments import CLOSE_ERROR, CLOSE_OK
from gt_model.readout import FLAG_LOW
from gt_model.timing import L1A
from harness import run_seed
from plan import seeded
from test_timing_cases import FIRST, FLAG, LAST_CHANNEL, LINKS, SUPPRESS, late_last_packets
from timing_cases import CaseSource, Intent, TimingSetup, default_place, pulse, report, score, timing_run

EVENTS = 5
FIRST_WHOLE, SECOND, CUT, AFTER_CUT, LAST = range(EVENTS)
CUT_WORDS = 2
# the second packet of these links ends on a header marker right after its channel 0
SHORT_SECOND = range(16, 32)
SECOND_WORDS = 5
# idle cycles before the cut packet
GAPS = {link: max(link - 23, 0) for link in LINKS}


def cut_case_packets(source, rng):
    """Late last channels in every packet, and a late channel 0 in the second and in the one after the cut."""
    late_last_packets(source, rng, EVENTS)
    for link in LINKS:
        source.set(SECOND, link, 0, pulse(rng.randint(200, 2000), 2))
        source.set(AFTER_CUT, link, 0, pulse(rng.randint(200, 2000), 2))


def place(plan, l1a, link, words, free):
    if l1a.ordinal == FIRST_WHOLE:
        return default_place(plan, l1a, link, words, free)
    if l1a.ordinal == SECOND and link in SHORT_SECOND:
        return [(free, words[:SECOND_WORDS])]
    if l1a.ordinal == CUT:
        return [(free + GAPS[link], words[:CUT_WORDS])]
    return [(free, words)]


@cocotb.test(timeout_time=120, timeout_unit="us")
async def cut_behind_two_deciding(dut):
    """Packets back to back from L1As 3 crossings apart, the third cut by the next header two words in while
    the second still decides its late last channel. On links 16 to 31 the second packet is itself cut right
    after its channel 0, and links 24 to 31 wait 1 to 8 cycles before the cut packet, so on links 16 to 23
    both cuts come within 8 cycles of the first packet's trailer. Flag mode, then suppress mode."""
    for mode, salt in ((FLAG, 301), (SUPPRESS, 302)):
        rng = seeded(run_seed(), salt)
        source = CaseSource()
        cut_case_packets(source, rng)
        commands = [(FIRST + 3 * k, L1A) for k in range(EVENTS)]
        setup = TimingSetup(time_mode=mode)
        run = await timing_run(dut, setup, salt=salt, crossings=400, commands=commands, source=source,
                               place=place, marks=[(SECOND, 13, "high"), (AFTER_CUT, 26, "medium")])
        model, failures = await score(run)
        intent = Intent(model)
        intent.check(model.checked == EVENTS, f"{model.checked} of {EVENTS} fragments compared")
        for ordinal in range(EVENTS):
            intent.version(ordinal, 2)
        for link in LINKS:
            short = link in SHORT_SECOND
            intent.status(CUT, link, CLOSE_ERROR)
            intent.status(SECOND, link, CLOSE_ERROR if short else CLOSE_OK)
            for ordinal in (FIRST_WHOLE, AFTER_CUT, LAST):
                intent.status(ordinal, link, CLOSE_OK)
            whole = (FIRST_WHOLE, AFTER_CUT, LAST) if short else (FIRST_WHOLE, SECOND, AFTER_CUT, LAST)
            for ordinal in whole:
                blocks = intent.blocks(ordinal)
                if blocks is not None:
                    kept = mode == FLAG or blocks[link].flag != FLAG_LOW
                    intent.channel(ordinal, link, LAST_CHANNEL, kept, True, "late, last in the packet")
            blocks = intent.blocks(AFTER_CUT)
            if blocks is not None:
                kept = mode == FLAG or blocks[link].flag != FLAG_LOW
                intent.channel(AFTER_CUT, link, 0, kept, True, "late, first after the cut")
            length = 2 if short else 1
            intent.check(model.links[link].counters.length == length,
                         f"link {link} counts {model.links[link].counters.length} length errors, the case "
                         f"needs {length}")
        missing = sum(link.counters.missing for link in model.links)
        intent.check(missing == 0, f"{missing} slots closed missing in the model")
        report(run, failures + intent.failures)

