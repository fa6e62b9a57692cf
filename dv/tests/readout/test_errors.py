import cocotb

from gt_model.crc import crc16_words
from gt_model.fragments import CLOSE_ERROR, CLOSE_MISSING, CLOSE_OK, CLOSE_TIMEOUT, INCOMPLETE
from gt_model.readout import packet
from gt_model.showers import ShowerSource
from gt_model.timing import L1A
from harness import Setup, run_seed
from plan import CYCLES_PER_XING
from scenarios import check_counters, summary, traffic_run

ORBIT = 128
SPACING = 60
TIMEOUT = 40


def corrupt_crc(words):
    words = list(words)
    words[20] ^= 0x10
    return words


def bad_length(words):
    words = list(words)
    words[1] = (words[1] & ~0xFFF) | 74
    words[77] = (0xDA << 24) | crc16_words(words[:77])
    return words


def bad_trailer_marker(words):
    words = list(words)
    words[77] = (0xDB << 24) | (words[77] & 0xFFFF)
    return words


def wrong_event(words):
    words = list(words)
    words[0] = (words[0] & ~0xFFFFFF) | ((words[0] + 7) & 0xFFFFFF)
    return words


def wrong_bunch(words):
    words = list(words)
    words[1] ^= 1 << 12
    return words


STRAYS = [0x00001234, 0x00350000, 0x7F00FFFF]
FOLLOWED = (4, 6, 10, 13)

# (L1A, link): what the front end sends, and how the link must close the slot
CASES = {
    (1, 5): ("crc", CLOSE_ERROR),
    (2, 6): ("length field", CLOSE_ERROR),
    (3, 7): ("trailer marker", CLOSE_ERROR),
    (4, 8): ("truncated, next packet at once", CLOSE_ERROR),
    (5, 8): ("packet right after a truncated one", CLOSE_OK),
    (6, 9): ("missing", CLOSE_MISSING),
    (8, 10): ("late past the timeout", CLOSE_TIMEOUT),
    (10, 11): ("wrong event number", CLOSE_MISSING),
    (12, 12): ("stray words ahead", CLOSE_OK),
    (13, 13): ("wrong bunch", CLOSE_MISSING),
}


@cocotb.test(timeout_time=200, timeout_unit="us")
async def readout_link_errors(dut):
    """Every readout error of the packet checks, each on its own link and event, bit-exact."""
    source = ShowerSource(run_seed() * 31 + 41)

    def commands(plan, rng):
        # an L1A that follows its predecessor by two crossings has its packet arrive within the
        # timeout, so it can follow a truncated packet at once or close an older slot as missing
        index = 76
        for k in range(16):
            plan.add(index, L1A)
            index += 2 if k in FOLLOWED else SPACING

    def mutate(plan, l1a, link, words):
        case = CASES.get((l1a.ordinal, link), (None,))[0]
        if case == "crc":
            return corrupt_crc(words), 0
        if case == "length field":
            return bad_length(words), 0
        if case == "trailer marker":
            return bad_trailer_marker(words), 0
        if case == "truncated, next packet at once":
            following = plan.l1as[l1a.ordinal + 1]
            return words[:40] + packet(following.number, following.bunch, source.samples(following.ordinal, link)), 0
        if case == "packet right after a truncated one":
            return None, 0
        if case == "missing":
            return None, 0
        if case == "late past the timeout":
            return words, CYCLES_PER_XING * (TIMEOUT + 2)
        if case == "wrong event number":
            return wrong_event(words), 0
        if case == "stray words ahead":
            return STRAYS + list(words), 0
        if case == "wrong bunch":
            return wrong_bunch(words), 0
        return words, 0

    setup = Setup(orbit_length=ORBIT, latency=60, zs_mode=2, rin_timeout=TIMEOUT)
    run = await traffic_run(dut, setup, salt=41, crossings=16 * SPACING + 150, commands=commands,
                            mutate=mutate, source=source, stall=25)
    model = await run.finish()
    failures = run.failures + await check_counters(run)
    events = model.events
    dut._log.info("%s", summary(run))
    assert not failures, f"{len(failures)} mismatches, first: {failures[0]}"
    for (k, link), (name, want) in CASES.items():
        got = events[k].slot.result[link][0].status
        assert got == want, f"{name}: L1A {k} link {link} closed {got} in the model, the plan needs {want}"
    for k in {k for (k, _), (_, want) in CASES.items() if want != CLOSE_OK}:
        assert events[k].observed.status & INCOMPLETE, f"L1A {k} is not marked incomplete"
    assert not events[5].observed.status & INCOMPLETE, "the packet after a truncated one was lost"
    assert not events[12].observed.status & INCOMPLETE
    links = model.links
    assert links[5].counters.crc == 1 and links[6].counters.length == 1 and links[7].counters.length == 1
    assert links[8].counters.length == 1 and links[9].counters.missing == 1
    assert links[10].counters.timeout == 1 and links[12].counters.stray_words == 3
