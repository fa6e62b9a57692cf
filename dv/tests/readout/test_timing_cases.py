import cocotb

from gt_model.crc import crc16_words
from gt_model.fragments import CLOSE_ERROR, CLOSE_OK, CLOSE_TIMEOUT, FLUSHED
from gt_model.readout import FLAG_FORCED, FLAG_HIGH_NB, FLAG_LOW, FLAG_MEDIUM, SAMPLE_MAX
from gt_model.timing import L1A, RESYNC
from harness import run_seed
from plan import CYCLES_PER_XING, seeded
from timing_cases import (
    FLAG_NAMES, CaseSource, Intent, TimingSetup, at_bound, data_blocks, default_place,
    observed_status, pulse, random_channel, report, score, timing_run, version_of, weighted, write_timing,
)

# the trigger links lock and the first records are written well before this crossing
FIRST = 100
FLAG, SUPPRESS, SUPPRESS_ALSO = 1, 2, 3
GLOBAL, SELECTIVE_ALSO = 1, 3
LINKS = range(32)
PACKET_WORDS = 78
LAST_CHANNEL = 24
NORTH = 1
HIGH_TOWER, MEDIUM_TOWER = 19, 30


def late_last_packets(source, rng, events):
    """Random channels, with a late channel last on every link."""
    for ordinal in range(events):
        for link in LINKS:
            for channel in range(LAST_CHANNEL):
                source.set(ordinal, link, channel, random_channel(rng))
            source.set(ordinal, link, LAST_CHANNEL, pulse(rng.randint(200, 3000), rng.choice((-2, 1, 2))))


@cocotb.test(timeout_time=120, timeout_unit="us")
async def back_to_back_late_last(dut):
    """L1As 3 crossings apart, packets on consecutive cycles, channel 24 late: no slot closed missing, in
    flag mode and then in suppress mode."""
    count = 6
    for mode, salt in ((FLAG, 101), (SUPPRESS, 102)):
        rng = seeded(run_seed(), salt)
        source = CaseSource()
        late_last_packets(source, rng, count + 1)
        commands = [(FIRST + 3 * k, L1A) for k in range(count)] + [(FIRST + 3 * count + 60, L1A)]

        def place(plan, l1a, link, words, free):
            if 0 < l1a.ordinal < count:
                return [(free, words)]
            return default_place(plan, l1a, link, words, free)

        setup = TimingSetup(time_mode=mode)
        run = await timing_run(dut, setup, salt=salt, crossings=400, commands=commands, source=source,
                               place=place, marks=[(2, 13, "high"), (3, 26, "medium")])
        model, failures = await score(run)
        intent = Intent(model)
        for ordinal in range(count):
            blocks = intent.blocks(ordinal)
            for link in LINKS:
                intent.status(ordinal, link, CLOSE_OK)
                if blocks is not None:
                    kept = mode == FLAG or blocks[link].flag != FLAG_LOW
                    intent.channel(ordinal, link, LAST_CHANNEL, kept, True, "late, last in the packet")
        missing = sum(link.counters.missing for link in model.links)
        intent.check(missing == 0, f"{missing} slots closed missing in the model")
        report(run, failures + intent.failures)


TIMEOUT = 16


@cocotb.test(timeout_time=50, timeout_unit="us")
async def timeout_after_trailer(dut):
    """Slot timeouts 5 to 8 cycles after the trailer while the last decisions are in flight (closed
    normally), 1 to 4 cycles after it (either way), and 5 to 8 cycles before it (timed out)."""
    rng = seeded(run_seed(), 111)
    source = CaseSource()
    late_last_packets(source, rng, 3)
    special = 1
    commands = [(FIRST, L1A), (FIRST + 24, L1A), (FIRST + 64, L1A)]

    def trailer_gap(link):
        """Cycles from the trailer to the timeout, negative when the timeout comes first."""
        if link < 8:
            return 5 + link % 4
        if link < 16:
            return 1 + link % 4
        if link < 20:
            return -5 - link % 4
        return None

    def place(plan, l1a, link, words, free):
        gap = trailer_gap(link)
        if l1a.ordinal != special or gap is None:
            return default_place(plan, l1a, link, words, free)
        expiry = l1a.cycle + CYCLES_PER_XING * TIMEOUT
        start = expiry - gap - (PACKET_WORDS - 1)
        assert start >= max(free, l1a.cycle + 3 * CYCLES_PER_XING)
        return [(start, words)]

    setup = TimingSetup(time_mode=FLAG, rin_timeout=TIMEOUT)
    run = await timing_run(dut, setup, salt=111, crossings=300, commands=commands, source=source, place=place)
    model, failures = await score(run)
    intent = Intent(model)
    for link in LINKS:
        gap = trailer_gap(link)
        if gap is None or gap >= 5:
            intent.status(special, link, CLOSE_OK)
            intent.channel(special, link, LAST_CHANNEL, True, True, "late, last in the packet")
        elif gap <= -5:
            intent.status(special, link, CLOSE_TIMEOUT)
    chosen = observed_status(model.events[special]) or {}
    run.log.info("trailer 1 to 4 cycles before the timeout, links 8 to 15 closed as %s (0 normally, "
                 "2 timed out)", [chosen.get(link) for link in range(8, 16)])
    report(run, failures + intent.failures)


# link: words of the first packet sent before the next packet's header, each right after a late channel
CUTS = {4: 77, 5: 77, 6: 77, 7: 77, 8: 32, 9: 32, 10: 32, 11: 32, 12: 33, 13: 33, 14: 33, 15: 33,
        16: 5, 17: 5, 18: 2, 19: 2}


@cocotb.test(timeout_time=50, timeout_unit="us")
async def header_inside_packet(dut):
    """The next packet's header right after a late channel of the packet before, which closes that slot
    with a length error while its decisions are in flight; the next packet fills its own slot."""
    rng = seeded(run_seed(), 121)
    source = CaseSource()
    for link in LINKS:
        for channel in range(25):
            source.set(0, link, channel, random_channel(rng))
            source.set(1, link, channel, pulse(rng.randint(100, 2000)))
            source.set(2, link, channel, random_channel(rng))
        for channel in (0, 9, 10, 23, 24):
            source.set(0, link, channel, pulse(rng.randint(200, 2000), rng.choice((-2, 2))))
        for channel in (0, 1):
            source.set(1, link, channel, pulse(rng.randint(200, 2000), 2))
    commands = [(FIRST, L1A), (FIRST + 3, L1A), (FIRST + 40, L1A)]

    def place(plan, l1a, link, words, free):
        if l1a.ordinal == 0:
            start = l1a.cycle + 6 * CYCLES_PER_XING
            return [(start, words[:CUTS.get(link, PACKET_WORDS)])]
        if l1a.ordinal == 1:
            return [(free, words)]
        return default_place(plan, l1a, link, words, free)

    setup = TimingSetup(time_mode=SUPPRESS)
    run = await timing_run(dut, setup, salt=121, crossings=260, commands=commands, source=source, place=place)
    model, failures = await score(run)
    intent = Intent(model)
    for link in LINKS:
        intent.status(0, link, CLOSE_ERROR if link in CUTS else CLOSE_OK)
        intent.status(1, link, CLOSE_OK)
        intent.channel(1, link, 0, False, True, "late")
        intent.channel(1, link, 24, True, False, "in time")
        if link in CUTS:
            intent.check(model.links[link].counters.length == 1, f"link {link} counts no length error")
    report(run, failures + intent.failures)


EDGE_LOW, EDGE_HIGH = 45, 83
TIME_STEP = 32


@cocotb.test(timeout_time=50, timeout_unit="us")
async def window_edges(dut):
    """32 W exactly at TLO x S and at THI x S (in time), one count outside each (late) and one inside."""
    source = CaseSource()
    cases = [
        (EDGE_LOW, 0, False, "at TLO"),
        (EDGE_LOW, -1, True, "one below TLO"),
        (EDGE_LOW, 1, False, "one above TLO"),
        (EDGE_HIGH, 0, False, "at THI"),
        (EDGE_HIGH, 1, True, "one above THI"),
        (EDGE_HIGH, -1, False, "one below THI"),
        (EDGE_LOW, -TIME_STEP, True, "one step below TLO"),
        (EDGE_HIGH, TIME_STEP, True, "one step above THI"),
    ]
    for ordinal in range(2):
        for link in LINKS:
            for channel, (bound, offset, _, _) in enumerate(cases):
                total, weight = at_bound(bound, offset, 150 + 29 * link + 7 * channel + 400 * ordinal)
                source.set(ordinal, link, channel, weighted(total, weight))
    setup = TimingSetup(time_mode=FLAG, time_low=EDGE_LOW, time_high=EDGE_HIGH, time_amplitude=10)
    commands = [(FIRST, L1A), (FIRST + 20, L1A)]
    run = await timing_run(dut, setup, salt=131, crossings=220, commands=commands, source=source,
                           marks=[(1, 20, "medium")])
    model, failures = await score(run)
    intent = Intent(model)
    for ordinal in range(2):
        for link in LINKS:
            for channel, (_, _, late, why) in enumerate(cases):
                intent.channel(ordinal, link, channel, True, late, why)
    report(run, failures + intent.failures)


MIN_AMPLITUDE = 300


@cocotb.test(timeout_time=50, timeout_unit="us")
async def amplitude_edges(dut):
    """S exactly at A is not timed and S = A + 1 is: late-shaped channels kept and dropped in suppress mode."""
    source = CaseSource()
    a = MIN_AMPLITUDE
    cases = [
        (a, 4 * a, True, False, "S at A, late shape"),
        (a + 1, 4 * (a + 1), False, True, "S at A + 1, late shape"),
        (a, 2 * a, True, False, "S at A, in time"),
        (a + 1, 2 * (a + 1), True, False, "S at A + 1, in time"),
        (a - 1, 0, True, False, "S below A, early shape"),
        (a + 1, 0, False, True, "S at A + 1, early shape"),
    ]
    for link in LINKS:
        for channel, (total, weight, _, _, _) in enumerate(cases):
            source.set(0, link, channel, weighted(total, weight))
    setup = TimingSetup(time_mode=SUPPRESS, time_amplitude=a)
    run = await timing_run(dut, setup, salt=141, crossings=200, commands=[(FIRST, L1A)], source=source)
    model, failures = await score(run)
    intent = Intent(model)
    for link in LINKS:
        for channel, (_, _, kept, late, why) in enumerate(cases):
            intent.channel(0, link, channel, kept, late, why)
    report(run, failures + intent.failures)


HIGH_PEDESTAL = 400
# (samples, late) with P 400: every a_i clamps at 0 below the pedestal
BELOW_PEDESTAL = [
    ([300] * 6, False),
    ([399] * 6, False),
    ([100, 100, 100, 100, 600, 700], True),
    ([700, 600, 100, 100, 100, 100], True),
    ([0, 0, 900, 560, 300, 0], False),
    ([400, 400, 900, 400, 400, 400], False),
    ([401, 401, 401, 401, 401, 900], True),
    ([0, 400, 900, 700, 400, 400], False),
]


@cocotb.test(timeout_time=50, timeout_unit="us")
async def below_pedestal(dut):
    """Samples below TIME_PED clamp at 0: S = 0 is never timed, and clamping decides in or out of time."""
    source = CaseSource()
    for link in LINKS:
        for channel, (samples, _) in enumerate(BELOW_PEDESTAL):
            source.set(0, link, channel, samples)
    setup = TimingSetup(time_mode=FLAG, time_pedestal=HIGH_PEDESTAL, time_amplitude=0)
    run = await timing_run(dut, setup, salt=151, crossings=200, commands=[(FIRST, L1A)], source=source)
    model, failures = await score(run)
    intent = Intent(model)
    for link in LINKS:
        for channel, (samples, late) in enumerate(BELOW_PEDESTAL):
            intent.channel(0, link, channel, True, late, f"samples {samples}")
    report(run, failures + intent.failures)


TOP = SAMPLE_MAX
# (samples, late) with P 0, A 0 and the window 16 to 80
SATURATED = [
    ([TOP] * 6, False),
    ([0, 0, 0, 0, 0, TOP], True),
    ([TOP, 0, 0, 0, 0, 0], True),
    ([TOP] * 5 + [TOP - 1], False),
    ([TOP - 1] + [TOP] * 5, True),
    ([TOP, TOP, TOP, 0, 0, 0], False),
    ([0, 0, TOP, TOP, TOP, TOP], True),
]


@cocotb.test(timeout_time=50, timeout_unit="us")
async def saturated(dut):
    """Samples at 32767 with no pedestal: the widest S, W and window products, at and around THI."""
    source = CaseSource()
    for ordinal in range(2):
        for link in LINKS:
            for channel, (samples, _) in enumerate(SATURATED):
                source.set(ordinal, link, channel + 10 * ordinal, samples)
    setup = TimingSetup(time_mode=FLAG, time_low=16, time_high=80, time_pedestal=0, time_amplitude=0)
    run = await timing_run(dut, setup, salt=161, crossings=220, commands=[(FIRST, L1A), (FIRST + 4, L1A)],
                           source=source)
    model, failures = await score(run)
    intent = Intent(model)
    for ordinal in range(2):
        for link in LINKS:
            for channel, (samples, late) in enumerate(SATURATED):
                intent.channel(ordinal, link, channel + 10 * ordinal, True, late, "saturated")
    report(run, failures + intent.failures)


FORCED_LINKS = {3: (1 << 0) | (1 << 5) | (1 << 24), 17: (1 << 25) - 1}


@cocotb.test(timeout_time=50, timeout_unit="us")
async def force_mask_late(dut):
    """Suppress mode on LOW towers: a late channel kept by the force mask is kept and listed, a forced
    channel below the threshold is kept and not judged, and a late channel without the bit is dropped."""
    rng = seeded(run_seed(), 171)
    source = CaseSource()
    for ordinal in range(2):
        for link in LINKS:
            for channel in range(25):
                source.set(ordinal, link, channel, random_channel(rng))
            source.set(ordinal, link, 0, pulse(30, 2))
            source.set(ordinal, link, 5, pulse(rng.randint(200, 2000), 2))
            source.set(ordinal, link, 10, pulse(rng.randint(200, 2000), -2))
            source.set(ordinal, link, 24, pulse(rng.randint(200, 2000)))
    setup = TimingSetup(time_mode=SUPPRESS, force_mask=dict(FORCED_LINKS))
    run = await timing_run(dut, setup, salt=171, crossings=220, commands=[(FIRST, L1A), (FIRST + 9, L1A)],
                           source=source)
    model, failures = await score(run)
    intent = Intent(model)
    for ordinal in range(2):
        for link in LINKS:
            mask = FORCED_LINKS.get(link, 0)
            intent.channel(ordinal, link, 0, bool(mask & 1), False, "late shape under the threshold")
            intent.channel(ordinal, link, 5, bool(mask >> 5 & 1), True, "late")
            intent.channel(ordinal, link, 10, bool(mask >> 10 & 1), True, "early")
            intent.channel(ordinal, link, 24, True, False, "in time")
    report(run, failures + intent.failures)


def flag_packets(source, rng, events):
    """Channel 0 late above the normal threshold, 1 late between the thresholds, 2 and 3 in time, 24 early."""
    for ordinal in range(events):
        for link in LINKS:
            for channel in range(4, 24):
                source.set(ordinal, link, channel, random_channel(rng))
            source.set(ordinal, link, 0, pulse(rng.randint(300, 3000), 2))
            source.set(ordinal, link, 1, pulse(rng.randint(15, 35), 2))
            source.set(ordinal, link, 2, pulse(rng.randint(300, 3000)))
            source.set(ordinal, link, 3, pulse(rng.randint(15, 35)))
            source.set(ordinal, link, 24, pulse(rng.randint(300, 3000), -2))


FLAG_MARKS = [(k, tower, level) for k in range(3) for tower, level in ((HIGH_TOWER, "high"),
                                                                       (MEDIUM_TOWER, "medium"))]


def flags_seen(intent, events):
    seen = set()
    for ordinal in range(events):
        blocks = intent.blocks(ordinal)
        if blocks is not None:
            seen |= {tower.flag for tower in blocks.values()}
    return seen


@cocotb.test(timeout_time=50, timeout_unit="us")
async def suppress_by_flag(dut):
    """Selective suppression and timing suppress (modes 3 and 3): late channels dropped on LOW towers
    only, kept and listed on MEDIUM, HIGH_NB and FORCED towers (row 0, north halo missing)."""
    rng = seeded(run_seed(), 181)
    source = CaseSource()
    flag_packets(source, rng, 3)
    setup = TimingSetup(zs_mode=SELECTIVE_ALSO, time_mode=SUPPRESS_ALSO, time_amplitude=20, halo_enable=NORTH)
    commands = [(FIRST, L1A), (FIRST + 5, L1A), (FIRST + 30, L1A)]
    run = await timing_run(dut, setup, salt=181, crossings=240, commands=commands, source=source,
                           marks=FLAG_MARKS, halo=True)
    model, failures = await score(run)
    intent = Intent(model)
    for ordinal in range(3):
        blocks = intent.blocks(ordinal)
        for link in LINKS if blocks else ():
            low = blocks[link].flag == FLAG_LOW
            intent.channel(ordinal, link, 0, not low, True, "late above the normal threshold")
            intent.channel(ordinal, link, 1, not low, not low, "late between the thresholds")
            intent.channel(ordinal, link, 2, True, False, "in time")
            intent.channel(ordinal, link, 24, not low, True, "early")
    seen = flags_seen(intent, 3)
    intent.check(seen == {FLAG_LOW, FLAG_MEDIUM, FLAG_HIGH_NB, FLAG_FORCED},
                 f"flags {sorted(FLAG_NAMES[f] for f in seen)} seen, the case needs all four")
    report(run, failures + intent.failures)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def global_mode_drop(dut):
    """Global suppression and timing suppress: late channels dropped on every tower but FORCED ones and
    force-mask channels, whatever the tower's interest."""
    rng = seeded(run_seed(), 191)
    source = CaseSource()
    flag_packets(source, rng, 3)
    force = {13: 1 << 0, 22: 1 << 24}
    setup = TimingSetup(zs_mode=GLOBAL, time_mode=SUPPRESS, time_amplitude=20, halo_enable=NORTH,
                        force_mask=force)
    commands = [(FIRST, L1A), (FIRST + 5, L1A), (FIRST + 30, L1A)]
    run = await timing_run(dut, setup, salt=191, crossings=240, commands=commands, source=source,
                           marks=FLAG_MARKS, halo=True)
    model, failures = await score(run)
    intent = Intent(model)
    for ordinal in range(3):
        blocks = intent.blocks(ordinal)
        for link in LINKS if blocks else ():
            forced = blocks[link].flag == FLAG_FORCED
            mask = force.get(link, 0)
            intent.channel(ordinal, link, 0, forced or bool(mask & 1), True, "late above the normal threshold")
            intent.channel(ordinal, link, 1, False, False, "late under the normal threshold")
            intent.channel(ordinal, link, 24, forced or bool(mask >> 24 & 1), True, "early")
    seen = flags_seen(intent, 3)
    intent.check(seen == {FLAG_LOW, FLAG_MEDIUM, FLAG_HIGH_NB, FLAG_FORCED},
                 f"flags {sorted(FLAG_NAMES[f] for f in seen)} seen, the case needs all four")
    report(run, failures + intent.failures)


def corrupt_crc(words):
    words = list(words)
    words[75] ^= 1 << 3
    return words


def bad_length(words):
    words = list(words)
    words[1] = (words[1] & ~0xFFF) | 74
    words[77] = (0xDA << 24) | crc16_words(words[:77])
    return words


def bad_trailer(words):
    words = list(words)
    words[77] ^= 1 << 24
    return words


BAD_PACKETS = {5: corrupt_crc, 6: bad_length, 7: bad_trailer, 8: corrupt_crc}


@cocotb.test(timeout_time=50, timeout_unit="us")
async def crc_error_late(dut):
    """Packets with late channels and a CRC, length or trailer error close with error: empty kept and
    late masks, nothing listed, while the other events of those links count their late channels."""
    rng = seeded(run_seed(), 201)
    source = CaseSource()
    for ordinal in range(4):
        for link in LINKS:
            for channel in range(25):
                source.set(ordinal, link, channel, random_channel(rng))
            for channel in (0, 12, 24):
                source.set(ordinal, link, channel, pulse(rng.randint(200, 2000), 2))
    special = 1

    def place(plan, l1a, link, words, free):
        if l1a.ordinal == special and link in BAD_PACKETS:
            words = BAD_PACKETS[link](words)
        return default_place(plan, l1a, link, words, free)

    setup = TimingSetup(time_mode=FLAG)
    commands = [(FIRST + 14 * k, L1A) for k in range(4)]
    run = await timing_run(dut, setup, salt=201, crossings=280, commands=commands, source=source, place=place)
    model, failures = await score(run)
    intent = Intent(model)
    blocks = intent.blocks(special)
    for link in LINKS if blocks else ():
        if link in BAD_PACKETS:
            intent.status(special, link, CLOSE_ERROR)
            intent.check(blocks[link].kept == blocks[link].late == 0, f"link {link} masks not empty")
        else:
            intent.channel(special, link, 12, True, True, "late")
    for link in BAD_PACKETS:
        others = sum(bin(data_blocks(model.events[k].beats)[link].late).count("1") for k in range(4) if k != special)
        intent.check(model.links[link].counters.listed == others,
                     f"link {link} lists {model.links[link].counters.listed}, its good packets {others}")
    report(run, failures + intent.failures)


RESYNC_INDEX = FIRST + 60
LONG_EVENT, CUT_EVENT = 0, 1


@cocotb.test(timeout_time=50, timeout_unit="us")
async def resync_in_pipeline(dut):
    """A resync 1 to 8 cycles after the trailers of late-last packets, and 2 cycles after a late channel
    inside a packet: the packets are dropped, nothing closes, and event 0 after the resync is correct. An
    earlier event with every channel kept is still on the stream at the resync and is cut."""
    rng = seeded(run_seed(), 211)
    source = CaseSource()
    for ordinal in range(5):
        for link in LINKS:
            for channel in range(25):
                source.set(ordinal, link, channel, random_channel(rng))
    for link in LINKS:
        for channel in range(25):
            source.set(LONG_EVENT, link, channel, pulse(rng.randint(200, 2000), -2 if channel == 5 else 0))
        for channel in (18, 19, 20, 21, 22, 23, 24):
            source.set(CUT_EVENT, link, channel, pulse(rng.randint(200, 2000), rng.choice((-2, 2))))
        # after the resync the channels that the old decisions name are in time
        for ordinal in (2, 3, 4):
            for channel in range(18, 25):
                source.set(ordinal, link, channel, pulse(rng.randint(200, 2000)))
            source.set(ordinal, link, 0, pulse(rng.randint(200, 2000), 2))
    commands = [(RESYNC_INDEX - 50, L1A), (RESYNC_INDEX - 20, L1A), (RESYNC_INDEX, RESYNC | L1A),
                (RESYNC_INDEX + 4, L1A), (RESYNC_INDEX + 20, L1A)]

    def place(plan, l1a, link, words, free):
        if l1a.ordinal != CUT_EVENT:
            return default_place(plan, l1a, link, words, free)
        resync = plan.cycle(RESYNC_INDEX)
        if link < 16:
            start = resync - (1 + link % 8) - (PACKET_WORDS - 1)
        elif link < 24:
            channel = 18 + link % 4
            start = resync - 2 - (4 + 3 * channel)
        else:
            start = resync - 20 - (PACKET_WORDS - 1)
        assert start >= max(free, l1a.cycle + 3 * CYCLES_PER_XING)
        return [(start, words)]

    setup = TimingSetup(time_mode=FLAG)
    run = await timing_run(dut, setup, salt=211, crossings=320, commands=commands, source=source, place=place)
    model, failures = await score(run, resync=True)
    intent = Intent(model)
    long, cut, after = model.events[LONG_EVENT].observed, model.events[CUT_EVENT].observed, model.events[2:]
    intent.check(long is not None and long.is_truncated and version_of(long.beats) == 2,
                 "the long version 2 fragment was not cut by the resync")
    intent.check(cut is not None and cut.kind == FLUSHED,
                 f"the event in the decision pipeline gave {cut.kind if cut else None}, not a flushed fragment")
    intent.check([e.number for e in after] == [0, 1, 2], f"numbers after the resync {[e.number for e in after]}")
    for ordinal in (2, 3, 4):
        for link in LINKS:
            intent.status(ordinal, link, CLOSE_OK)
            intent.channel(ordinal, link, 0, True, True, "late")
            for channel in range(18, 25):
                intent.channel(ordinal, link, channel, True, False, "in time after the resync")
    report(run, failures + intent.failures)


ORBIT = 128
# (staged in crossing, TIME_CFG mode, TLO, THI, TIME_PED, TIME_AMP), each applied at the next BC0
SETTINGS = [
    (None, FLAG, 48, 90, 100, 60),
    (ORBIT + 22, SUPPRESS, 30, 110, 120, 20),
    (2 * ORBIT + 44, FLAG, 90, 40, 100, 60),
    (3 * ORBIT + 36, 0, 48, 80, 100, 60),
]
# L1A crossing and the settings in force for its slot
SETTING_EVENTS = [(110, 0), (170, 0), (253, 0), (256, 1), (290, 1), (381, 1), (384, 2), (400, 2), (509, 2),
                  (512, 3), (540, 3)]


def settings_channels(source, ordinal, link, rng):
    source.set(ordinal, link, 0, pulse(400))
    source.set(ordinal, link, 1, weighted(400, 480))
    source.set(ordinal, link, 2, weighted(400, 1160))
    source.set(ordinal, link, 3, [100, 100, 100, 100, 100, 150])
    source.set(ordinal, link, 4, pulse(rng.randint(200, 2000), 2))
    for channel in range(5, 25):
        source.set(ordinal, link, channel, random_channel(rng))


@cocotb.test(timeout_time=80, timeout_unit="us")
async def settings_mid_orbit(dut):
    """TIME_CFG, TIME_PED and TIME_AMP written mid-orbit take effect for the first slot opened after the
    BC0 apply, never for an earlier slot whose packets arrive after it, and mode 0 returns to version 1."""
    rng = seeded(run_seed(), 221)
    source = CaseSource()
    for ordinal in range(len(SETTING_EVENTS)):
        for link in LINKS:
            settings_channels(source, ordinal, link, rng)
    first = SETTINGS[0]
    setup = TimingSetup(orbit_length=ORBIT, time_mode=first[1], time_low=first[2], time_high=first[3],
                        time_pedestal=first[4], time_amplitude=first[5])
    commands = [(index, L1A) for index, _ in SETTING_EVENTS]

    def place(plan, l1a, link, words, free):
        return [(max(l1a.cycle + 5 * CYCLES_PER_XING + link % 4, free), words)]

    run = await timing_run(dut, setup, salt=221, crossings=620, commands=commands, source=source, place=place,
                           marks=[(4, 9, "medium")])

    async def writes():
        for index, mode, low, high, pedestal, amplitude in SETTINGS[1:]:
            await run.env.until(run.plan.cycle(index))
            await write_timing(run.env, mode, low, high, pedestal, amplitude)

    await writes()
    model, failures = await score(run)
    intent = Intent(model)
    for ordinal, (_, which) in enumerate(SETTING_EVENTS):
        mode, low, high = SETTINGS[which][1:4]
        intent.version(ordinal, 2 if mode else 1)
        for link in LINKS:
            if which == 0:
                intent.channel(ordinal, link, 1, True, True, "mean 1.2 samples, window 48 to 90")
                intent.channel(ordinal, link, 2, True, True, "mean 2.9 samples, window 48 to 90")
                intent.channel(ordinal, link, 3, True, False, "S 50 at or below A 60")
            elif which == 1:
                blocks = intent.blocks(ordinal)
                low_flag = blocks is not None and blocks[link].flag == FLAG_LOW
                intent.channel(ordinal, link, 1, True, False, "mean 1.2 samples, window 30 to 110")
                intent.channel(ordinal, link, 2, True, False, "mean 2.9 samples, window 30 to 110")
                intent.channel(ordinal, link, 3, not low_flag, True, "S 30 above A 20 with P 120, late")
            elif which == 2:
                intent.channel(ordinal, link, 0, True, True, "window with TLO above THI")
            else:
                intent.channel(ordinal, link, 4, True, False, "timing off")
    report(run, failures + intent.failures)

