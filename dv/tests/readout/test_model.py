import random
import zlib
from types import SimpleNamespace

import cocotb

from gt_model.crc import crc16_bitwise
from gt_model.events import LatencyBuffer, ReadoutModel, srp_flags
from gt_model.fragments import (
    CAND_BAD, CAND_SINGLE, CLOSE_ERROR, CLOSE_MISSING, CLOSE_OK, CLOSE_TIMEOUT, EMPTY, FLAG_BAD, FLAG_SINGLE,
    FLUSHED, Fragment, LOST, MET_ENABLED, NORMAL, PRIM_BAD, PRIM_SINGLE, REJECTED, RENUMBERED, TriggerRecord,
    beat, crc32_beats, data_block, decide, flag_block, fragment, injected_status, structure_errors, truncated,
    words_of, LinkResult,
)
from gt_model.frames import OutputFrame
from gt_model.met import MetSums, sum_word
from gt_model.halo import PORTS as HALO_PORT_NAMES, HaloInputs, HaloWord, selective_flags
from gt_model.readout import (
    FLAG_FORCED, FLAG_HIGH_NB, FLAG_LOW, FLAG_MEDIUM, ReadoutLink, Slot, Suppression, out_of_time, packet, suppress,
    timing_sums,
)
from gt_model.regs import REGS
from gt_model.showers import ShowerSource, SparseSource, shifted_shape
from gt_model.runs import JOIN, MERGE, RunQueue
from gt_model.settings import RegisterTimeline
from gt_model.throttle import (
    BUSY, FULL, READY, WARNING, check_trace, interval_trace, level_trace, throttle_trace,
)
from gt_model.timing import BC0, L1A, RESYNC, ECR, Crossing
from gt_model.trigger import ApbAccess
from invariant import check_minimal_readout

QUIET = [[100] * 6 for _ in range(25)]


def crc32_bitwise(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def crc16_bits(words):
    crc = 0xFFFF
    for word in words:
        crc = crc16_bitwise(crc, word, 32)
    return crc


def slot(event, bunch, flags=None, settings=Suppression(), opened=0, timeout=10**9):
    return Slot(event, bunch, flags or [FLAG_LOW] * 32, settings, opened, timeout)


def feed(link, start, words):
    for offset, word in enumerate(words):
        link.word(start + offset, word)
    return start + len(words)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def crc_against_bitwise(dut):
    """Fragment trailers against a bitwise CRC-32 and zlib, packet trailers against a bitwise CRC-16."""
    assert crc32_bitwise(b"123456789") == 0xCBF43926 == zlib.crc32(b"123456789")
    rng = random.Random(3)
    for _ in range(20):
        body = [rng.getrandbits(128) for _ in range(rng.randint(0, 6))]
        beats = fragment(rng.getrandbits(24), NORMAL, 5, 9, 0, body)
        data = b"".join(b.to_bytes(16, "little") for b in beats[:-1])
        assert words_of(beats[-1])[0] == crc32_bitwise(data) == zlib.crc32(data)
        assert not structure_errors(Fragment(beats))
        samples = [[rng.randrange(0x8000) for _ in range(6)] for _ in range(25)]
        words = packet(rng.getrandbits(24), rng.getrandbits(12), samples)
        assert len(words) == 78 and words[77] >> 24 == 0xDA
        assert words[77] & 0xFFFF == crc16_bits(words[:77])
        assert all(w >> 24 not in (0xA5, 0xDA) for w in words[2:77])


@cocotb.test(timeout_time=20, timeout_unit="us")
async def fragment_layout(dut):
    """Header, trailer and data block fields at their specified bit positions."""
    beats = fragment(0x123456, EMPTY, 0xABC, 0xDEADBEEF, 0x1F3, [])
    head, tail = words_of(beats[0]), words_of(beats[1])
    assert head == [0xF0123456, (1 << 29) | (1 << 25) | 0xABC, 0xDEADBEEF, (0x1F3 << 16) | 2]
    assert Fragment(beats).version == 1 and Fragment(beats).kind == EMPTY and not structure_errors(Fragment(beats))
    assert (CAND_SINGLE, CAND_BAD, RENUMBERED) == (1 << 10, 1 << 11, 1 << 9)
    old = fragment(5, NORMAL, 1, 2, 0, [], version=0)
    assert words_of(old[0])[1] == 1 and structure_errors(Fragment(old)) == ["header version 0"]
    for word, value in ((1, 1 << 12), (1, 1 << 24), (3, 1 << 30), (3, 1 << 31)):
        words = words_of(beats[0])
        words[word] |= value
        changed = [sum(w << (32 * k) for k, w in enumerate(words))]
        assert "header reserved bits set" in structure_errors(Fragment(changed + [beats[1]])), (word, value)
    for bit in (CAND_SINGLE, CAND_BAD, MET_ENABLED):
        assert not structure_errors(Fragment(fragment(1, EMPTY, 0, 0, bit)))
    assert tail[1] == 0xF1000002 and tail[2] == 0 and tail[3] == 0
    assert tail[0] == zlib.crc32(beats[0].to_bytes(16, "little"))
    cut = truncated(fragment(7, NORMAL, body=[1, 2, 3]), 2)
    assert len(cut) == 3 and words_of(cut[-1])[1] == 0xF1000003 and words_of(cut[-1])[2] == 1
    assert words_of(cut[-1])[0] == crc32_beats(cut[:2])

    results = [LinkResult(status=CLOSE_OK, flag=j % 4) for j in range(8)]
    results[2] = LinkResult(status=CLOSE_OK, flag=2, kept=[0, 24],
                            samples={0: [1, 2, 3, 4, 5, 6], 24: [7, 8, 9, 10, 11, 12]})
    results[5] = LinkResult(status=CLOSE_TIMEOUT, flag=1, kept=[3], samples={3: [0] * 6})
    block = data_block(2, results)
    words = [w for b in block for w in words_of(b)]
    assert len(words) == 16 and words[15] == 0
    assert words[0] == (0xB2 << 24) | (4 << 16) | (2 << 10)
    assert words[3] == (2 << 30) | (1 << 24) | 1
    assert words[6] == (1 << 30), "a timed-out link shows an empty mask"
    assert words[9:15] == [0x20001, 0x40003, 0x60005, 0x80007, 0xA0009, 0xC000B]

    record = TriggerRecord(cet=list(range(32)), fine_grain=[1] + [0] * 31, tower_error=[0, 1] + [0] * 30,
                           quadrant=[1, 2, 3, 0x7FFFF], total=0x1FFFFF, above_min=1, in_window=1, bunch=77,
                           bc0_tag=1)
    trig = record.trigger_block()
    assert words_of(trig[0])[1] == 0x07060504 and words_of(trig[1])[3] == 0x1F1E1D1C
    assert words_of(trig[2]) == [1, 2, (1 << 31) | (1 << 29) | (1 << 12) | 77, 0x1FFFFF]
    assert words_of(trig[3]) == [1, 2, 3, 0x7FFFF]
    record.status = PRIM_BAD
    assert record.trigger_block() == [0, 0, 2 << 32, 0], "the tower-error word comes from the flag part"
    record.status = PRIM_BAD | FLAG_BAD
    assert record.trigger_block() == [0, 0, 0, 0]

    # candidate block: marker and count, then two 16-bit positions to a word, even one low
    record = TriggerRecord(count=3, candidates=[0x1234, 0xABCD, 0x5678] + [0] * 5)
    block = record.candidate_block()
    assert len(block) == 2
    assert words_of(block[0]) == [0xC0000003, 0, 0, 0]
    assert words_of(block[1]) == [0xABCD1234, 0x5678, 0, 0]
    full = TriggerRecord(count=8, candidates=[0x1000 * k + k for k in range(1, 9)])
    assert words_of(full.candidate_block()[0])[0] == 0xC0000008
    assert words_of(full.candidate_block()[1]) == [0x20021001, 0x40043003, 0x60065005, 0x80087007]
    flags_before = flag_block(full, decide([], 0, 0, 0, 1, 0))
    for status in (CAND_BAD, CAND_BAD | CAND_SINGLE):
        full.status = status
        assert full.candidate_block() == [0xC0000000, 0], "a bad candidate part gives count 0 and zeros"
        assert flag_block(full, decide([], 0, 0, 0, 1, 0)) == flags_before
    full.status = CAND_SINGLE
    assert words_of(full.candidate_block()[0])[0] == 0xC0000008, "a corrected part keeps its candidates"


@cocotb.test(timeout_time=20, timeout_unit="us")
async def suppression_rules(dut):
    """Keep rules of the three modes, the force mask and the kept sums."""
    samples = [[100, 100, 100 + c * 3, 100, 100, 100] for c in range(25)]
    off = suppress(samples, FLAG_LOW, 0, Suppression(mode=0, normal=140, minimal=110))
    assert off[0] == list(range(25)) and off[3] == 25 and off[2] == 0
    glob = suppress(samples, FLAG_HIGH_NB, 1 << 2, Suppression(mode=1, normal=140, minimal=110))
    assert glob[0] == [2] + list(range(14, 25)), glob[0]
    assert glob[2] == 1 and glob[3] == 11 and glob[1] == sum(100 + 3 * c for c in glob[0])
    for flag, first in ((FLAG_LOW, 14), (FLAG_MEDIUM, 4), (FLAG_HIGH_NB, 4), (FLAG_FORCED, 4)):
        kept = suppress(samples, flag, 0, Suppression(mode=3, normal=140, minimal=110))[0]
        assert kept == list(range(first, 25)), (flag, kept)
    # a peak equal to the threshold is not kept
    assert suppress([[110] * 6] * 25, FLAG_MEDIUM, 0, Suppression(mode=2, normal=140, minimal=110))[0] == []

    links = [LinkResult(status=CLOSE_OK, kept_sum=1000, forced=2, others=3) for _ in range(31)]
    links.append(LinkResult(status=CLOSE_ERROR, kept_sum=99999, forced=9, others=9))
    decision = decide(links, pedestal=100, threshold_loss=7, low=20000, high=30000, enabled=True)
    assert decision.energy == 31 * (1000 - 200 + 21) and decision.incomplete and not decision.reject
    assert decision.forced == 62 and decision.others == 93 and decision.above_min and not decision.above_max
    assert decide(links[:31], 5000, 0, 0, 1, True).energy == 0
    assert decide(links[:31], 0, 0, 10**6, 10**7, True).reject


@cocotb.test(timeout_time=20, timeout_unit="us")
async def packet_checks(dut):
    """Missing, mismatch, truncation followed by a good packet, CRC, length, timeout and resync."""
    link = ReadoutLink(3)
    a, b, c = slot(10, 100), slot(11, 200), slot(12, 300)
    for s in (a, b, c):
        link.open_slot(s)
    cycle = feed(link, 50, [0x123])
    assert link.counters.stray_words == 1
    cycle = feed(link, cycle, packet(11, 200, QUIET))
    assert a.result[3][0].status == CLOSE_MISSING and b.result[3][0].status == CLOSE_OK
    assert link.counters.missing == 1
    cycle = feed(link, cycle, packet(12, 301, QUIET))
    assert link.counters.header_mismatch == 1 and 3 not in c.result
    truncated_packet = packet(12, 300, QUIET)[:40]
    cycle = feed(link, cycle, truncated_packet)
    d = slot(13, 400)
    link.open_slot(d)
    cycle = feed(link, cycle, packet(13, 400, QUIET))
    assert c.result[3][0].status == CLOSE_ERROR and link.counters.length == 1
    assert d.result[3][0].status == CLOSE_OK, "the packet after a truncated one must fill its slot"

    e, f = slot(14, 1), slot(15, 2)
    link.open_slot(e)
    link.open_slot(f)
    bad = packet(14, 1, QUIET)
    bad[10] ^= 1
    cycle = feed(link, cycle, bad)
    assert e.result[3][0].status == CLOSE_ERROR and link.counters.crc == 1
    wrong_length = packet(15, 2, QUIET, length=74)
    cycle = feed(link, cycle, wrong_length)
    assert f.result[3][0].status == CLOSE_ERROR and link.counters.length == 2

    g = slot(16, 3, timeout=cycle + 100)
    link.open_slot(g)
    link.expire(cycle + 100)
    assert g.result[3] == (g.result[3][0], cycle + 100) and g.result[3][0].status == CLOSE_TIMEOUT

    # a trailer before word 77 ends the packet, and the words after it are outside
    k = slot(20, 5)
    link.open_slot(k)
    early = packet(20, 5, QUIET)
    cycle = feed(link, cycle, early[:30] + [early[77]] + early[31:40])
    assert k.result[3][0].status == CLOSE_ERROR and link.counters.length == 3
    assert link.counters.stray_words == 1 + 9

    # the rest of a packet dropped by a resync is neither stray nor counted
    m = slot(21, 6)
    link.open_slot(m)
    cycle = feed(link, cycle, packet(21, 6, QUIET)[:50])
    link.resync(cycle)
    cycle = feed(link, cycle, packet(21, 6, QUIET)[50:])
    assert link.counters.stray_words == 10 and 3 not in m.result

    # two resyncs: an old packet whose number matches a new slot differs in bunch
    link.resync(cycle + 200)
    h = slot(1, 50)
    link.open_slot(h)
    cycle = feed(link, cycle + 300, packet(1, 49, QUIET))
    assert 3 not in h.result and link.counters.header_mismatch == 2
    cycle = feed(link, cycle, packet(1, 50, QUIET))
    assert h.result[3][0].status == CLOSE_OK


def around_resync(link, strobe, words):
    """Feed words by cycle to a link, with a resync strobed at the ports in cycle strobe."""
    taken = False
    for cycle in sorted(words):
        if not taken and cycle >= strobe - 1:
            link.resync_inputs(strobe)
            taken = True
        link.word(cycle, words[cycle])
    link.resync(strobe)
    link.leave(float("inf"))


def placed(start, words):
    return {start + offset: word for offset, word in enumerate(words)}


@cocotb.test(timeout_time=20, timeout_unit="us")
async def packets_around_resync(dut):
    """Packets placed by header and word 1 around a resync, the end of a checked packet, and closes as missing
    or timed out that leave the link by the cycle after the strobe or are dropped."""
    strobe = 1000

    # an old packet matches no slot wherever it is checked
    for shift in range(-5, 5):
        link = ReadoutLink(0)
        around_resync(link, strobe, placed(strobe + shift, packet(7, 70, QUIET)))
        # word 1 by two cycles before the strobe, or the header from two cycles after it
        checked = shift + 1 <= -2 or shift >= 2
        assert link.counters.header_mismatch == int(checked), shift
        assert link.counters.stray_words == 0, shift

    # a header of a dropped packet inside another dropped packet is dropped with it
    link = ReadoutLink(0)
    words = placed(strobe - 1, packet(7, 70, QUIET)[:2])
    words.update(placed(strobe + 1, packet(8, 80, QUIET)))
    words.update(placed(strobe + 79, packet(9, 90, QUIET)))
    around_resync(link, strobe, words)
    assert link.counters.header_mismatch == 1 and link.counters.length == 0 and link.counters.stray_words == 0

    # CRC counts only with the trailer by two cycles before the strobe
    for last, counted in ((strobe - 2, 1), (strobe - 1, 0)):
        link = ReadoutLink(0)
        a = slot(5, 50)
        link.open_slot(a)
        bad = packet(5, 50, QUIET)
        bad[20] ^= 1
        around_resync(link, strobe, placed(last - 77, bad))
        assert link.counters.crc == counted and (0 in a.result) == bool(counted), last

    # passed slots close 3 cycles after word 1 and leave one per cycle from 2 cycles later
    for first, counted in ((strobe - 6, 2), (strobe - 5, 2), (strobe - 4, 1), (strobe - 3, 0)):
        link = ReadoutLink(0)
        old = [slot(1, 10), slot(2, 20)]
        for s in old + [slot(3, 30)]:
            link.open_slot(s)
        around_resync(link, strobe, placed(first - 1, packet(3, 30, QUIET)[:10]))
        assert link.counters.missing == counted, first
        assert [0 in s.result for s in old] == [k < counted for k in range(2)], first

    # slots that time out together close one per cycle from 3 cycles after the strobe of their crossing
    for timeout, counted in ((strobe - 8, 2), (strobe - 5, 2), (strobe - 4, 1), (strobe - 3, 0)):
        link = ReadoutLink(0)
        for s in (slot(1, 10, timeout=timeout), slot(2, 20, timeout=timeout)):
            link.open_slot(s)
        link.expire(timeout)
        around_resync(link, strobe, {})
        assert link.counters.timeout == counted, timeout

    # with no resync every close counts
    link = ReadoutLink(0)
    for s in (slot(1, 10), slot(2, 20), slot(3, 30), slot(4, 40, timeout=500)):
        link.open_slot(s)
    feed(link, 400, packet(3, 30, QUIET))
    link.expire(500)
    link.leave(float("inf"))
    assert link.counters.missing == 2 and link.counters.timeout == 1


def fake_frame(capture, xing, bunch, high_tower=None):
    classes = [0] * 32
    if high_tower is not None:
        classes[high_tower] = 2
    out = OutputFrame(bunch=bunch, bc0_tag=bunch == 0, cet=[xing & 0xFF] * 32, fine_grain=[0] * 32,
                      tower_error=[0] * 32, quadrant=[1, 2, 3, 4], total=10, above_min=True, above_max=False,
                      in_window=True)
    count = xing % 9
    words = [((4 * k + 1) << 11) | ((xing + k) & 0xFF) for k in range(count)] + [0] * (8 - count)
    # sums enabled in two crossings of three, with a value and bits that tell the crossings apart
    met = MetSums(enable=xing % 3 != 0, error=xing % 7 == 0, saturated_x=xing % 5 == 0, ex=1000 * xing - 5000,
                  ey=-3 * xing - 1) if xing % 3 else MetSums()
    return SimpleNamespace(capture=capture, xing=xing, bunch=bunch, bc0_tag=bunch == 0, frame=out,
                           classes=classes, clusters=SimpleNamespace(count=count, words=words), met=met)


def timeline(commands, count):
    crossings, frames = [], []
    for index in range(count):
        start = 1000 + 8 * index
        crossings.append(Crossing(start, index, index % 64, index // 64, commands.get(index, 0)))
        frames.append(fake_frame(start + 2, index, index % 64, high_tower=index % 32))
    return crossings, frames


def observed_stream(expected, first_cycle, spacing=4):
    """Fragments seen one after another, each beat one cycle."""
    result, cycle = [], first_cycle
    for beats in expected:
        result.append(Fragment(beats, first_valid=cycle, first_taken=cycle, last_taken=cycle + len(beats) - 1))
        cycle += len(beats) + spacing
    return result


@cocotb.test(timeout_time=20, timeout_unit="us")
async def events_and_overflow(dut):
    """Stale records after reset, consecutive numbers, L1A FIFO overflow into lost fragments, resync flush."""
    commands = {i: L1A for i in range(20, 120, 1)}
    commands[150] = RESYNC | L1A
    crossings, frames = timeline(commands, 400)
    registers = RegisterTimeline([ApbAccess(900, True, 0x0400, 10)], [c.start for c in crossings if c.bunch == 0],
                                 [(0, 10)])
    # nothing leaves the stream until the resync: 64 entries, then lost L1As
    pending = [fragment(n, LOST) for n in range(64, 100)]
    model = ReadoutModel(crossings, frames, registers, [dict() for _ in range(32)], resets=[(0, 10)],
                         observed=[], end=5000).run()
    events = model.events
    assert [e.number for e in events[:100]] == list(range(100))
    assert [e.kind for e in events[:9]] == [NORMAL] * 8 + [EMPTY], "no packets, so the slots stay open"
    assert all(e.kind != LOST for e in events[:64])
    assert all(e.kind == LOST for e in events[64:100]), [e.kind for e in events[60:70]]
    assert all(e.resolved == "flushed" for e in events[:100])
    assert events[100].number == 0 and events[100].kind == NORMAL
    assert model.counters.lost == 36
    assert pending[0] != fragment(64, FLUSHED)

    # records: crossings before the latency reach back past reset and are stale
    early = ReadoutModel(crossings, frames, RegisterTimeline([ApbAccess(900, True, 0x0400, 30)], [], [(0, 10)]),
                         [dict() for _ in range(32)], resets=[(0, 10)], end=5000).run()
    first = early.events[0]
    assert first.record.status == PRIM_BAD | FLAG_BAD | CAND_BAD and first.record.flags == [FLAG_FORCED] * 32
    assert first.record.count == 0 and first.record.candidates == [0] * 8
    later = [e for e in early.events if e.crossing.xing >= 31][0]
    assert later.record.status == 0 and later.record.cet[0] == later.crossing.xing - 30
    tag = later.crossing.xing - 30
    assert later.record.count == tag % 9 and later.record.candidates[0] == ((1 << 11) | tag if tag % 9 else 0)
    stale = [e for e in early.events if e.record is not None and e.record.status]
    assert stale and early.counters.l1b_stale == 3 * len(stale), "a stale row counts once per part"

    # a sent stream: every fragment whole, each L1A normal, ECR restarts numbering
    commands = {10: L1A, 14: L1A, 18: ECR | L1A, 22: L1A}
    crossings, frames = timeline(commands, 60)
    model = ReadoutModel(crossings, frames, RegisterTimeline([], [], [(0, 10)]), [dict() for _ in range(32)],
                         resets=[(0, 10)], end=3000).run()
    assert [e.number for e in model.events] == [0, 1, 0, 1]
    assert srp_flags([0] * 9 + [2] + [1] * 22, [0] * 32)[:12] == [2, 2, 2, 0, 0, 0, 0, 0, 2, 2, 2, 1]
    assert srp_flags([0] * 32, [0] * 31 + [1])[22:24] == [FLAG_FORCED, FLAG_FORCED]
    buffer = LatencyBuffer(frames)
    assert buffer.read(5, 2000, 0).xing == 5 and buffer.read(5, 2000, 1500) is None


@cocotb.test(timeout_time=20, timeout_unit="us")
async def candidate_part_status(dut):
    """Candidate-part single, double and stale errors: counters, header bits, zeroed candidates and
    unchanged flags, beside errors of the other parts."""
    commands = {i: L1A for i in range(40, 52)}
    crossings, frames = timeline(commands, 200)
    registers = RegisterTimeline([ApbAccess(900, True, REGS.address("L1B_LATENCY"), 10)], [], [(0, 10)])
    overrides = {1: CAND_BAD | PRIM_SINGLE, 8: CAND_SINGLE, 9: CAND_BAD, 10: CAND_SINGLE | FLAG_SINGLE}
    stale = {2: CAND_BAD, 11: CAND_BAD | FLAG_BAD}
    model = ReadoutModel(crossings, frames, registers, [dict() for _ in range(32)], resets=[(0, 10)],
                         status_overrides=overrides, stale_overrides=stale, end=3000).run()
    events = model.events
    # no packets arrive, so slots stay open: eight normal events, then empty ones
    assert [e.kind for e in events] == [NORMAL] * 8 + [EMPTY] * 4
    assert model.counters.l1b_single == 4 and model.counters.l1b_double == 2 and model.counters.l1b_stale == 3
    for event in events:
        tag = event.crossing.xing - 10
        assert event.stored.count == tag % 9 and event.stored.flags != [FLAG_FORCED] * 32
        bad = event.record.status & CAND_BAD
        assert event.record.count == (0 if bad else tag % 9), event.name
        assert event.record.candidates == ([0] * 8 if bad else event.stored.candidates)
        forced = event.record.status & FLAG_BAD
        assert event.record.flags == ([FLAG_FORCED] * 32 if forced else event.stored.flags), event.name
    assert [e.record.status for e in events[8:]] == [CAND_SINGLE, CAND_BAD, CAND_SINGLE | FLAG_SINGLE,
                                                      CAND_BAD | FLAG_BAD]
    # every link times out, so the normal fragments are whole too
    for event in events:
        assert event.beats is not None, event.name
        assert (words_of(event.beats[0])[3] >> 16) & 0xC0F == event.record.status, event.name
        if event.kind == NORMAL:
            assert event.beats[7:9] == event.record.candidate_block()
            assert words_of(event.beats[7])[0] == 0xC0000000 | event.record.count
            assert event.beats[5:7] == flag_block(event.record, event.decision)
    assert words_of(events[1].beats[7])[0] == 0xC0000000 and events[1].stored.count > 0


@cocotb.test(timeout_time=20, timeout_unit="us")
async def transverse_sums_in_fragments(dut):
    """Sum words in the candidate block and status bit 13 from the record that the L1A reads, zero
    with a bad candidate part, the checks that need no model, and the codeword select of INJECT."""
    record = TriggerRecord(count=2, candidates=[0x1111, 0x2222] + [0] * 6,
                           met_x=sum_word(1, 0, 1, -2), met_y=sum_word(1, 0, 0, 0x7FFFFF))
    assert words_of(record.candidate_block()[0]) == [0xC0000002, 0xA0FFFFFE, 0x807FFFFF, 0]
    assert record.met_status == MET_ENABLED == 1 << 13
    record.status = CAND_SINGLE
    assert words_of(record.candidate_block()[0])[1:3] == [0xA0FFFFFE, 0x807FFFFF]
    record.status = CAND_BAD
    assert record.candidate_block() == [0xC0000000, 0] and record.met_status == 0
    assert TriggerRecord().candidate_block() == [0xC0000000, 0] and TriggerRecord().met_status == 0

    # sum words against the header, on a normal fragment with the candidate block in place
    def normal(status, words):
        body = [0] * 6 + [beat([0xC0000000] + words + [0]), 0]
        return Fragment(fragment(3, NORMAL, 1, 2, status, body))
    enabled = [sum_word(1, 1, 0, 5), sum_word(1, 1, 1, -5)]
    assert not structure_errors(normal(MET_ENABLED, enabled))
    assert not structure_errors(normal(0, [0, 0]))
    assert not structure_errors(normal(MET_ENABLED | CAND_SINGLE, enabled))
    assert not structure_errors(normal(CAND_BAD, [0, 0]))
    for status, words in ((0, enabled), (0, [0, 5]), (MET_ENABLED, [5, 5]), (MET_ENABLED, [enabled[0], 5]),
                          (MET_ENABLED, [enabled[0], sum_word(1, 0, 0, 5)]),
                          (MET_ENABLED, [enabled[0] | 1 << 24, enabled[1]]), (MET_ENABLED | CAND_BAD, [0, 0])):
        assert structure_errors(normal(status, words)), (hex(status), [hex(w) for w in words])
    for kind in (LOST, FLUSHED):
        assert structure_errors(Fragment(fragment(1, kind, 0, 0, MET_ENABLED)))

    # INJECT: one bit corrected, two make the part bad, WORD 3 and bits past 71 flip nothing
    assert injected_status(5, 2, 7, 7) == CAND_SINGLE
    assert injected_status(5, 2, 5, 40) == CAND_BAD
    assert injected_status(5, 0, 0, 71) == injected_status(5, 1, 3, 4) == CAND_BAD
    assert injected_status(5, 2, 9, 72) == injected_status(5, 1, 100, 9) == CAND_SINGLE
    assert injected_status(5, 2, 72, 127) == injected_status(5, 3, 5, 40) == injected_status(5, 3, 5, 5) == 0
    assert injected_status(1, 3, 5, 40) == PRIM_BAD and injected_status(2, 3, 6, 6) == FLAG_SINGLE
    assert injected_status(0, 2, 5, 40) == injected_status(3, 2, 5, 40) == 0

    # records at latency 10 carry the sums of their own crossing, not of the L1A crossing
    latency = 10
    commands = {i: L1A for i in range(40, 60)}
    crossings, frames = timeline(commands, 200)
    registers = RegisterTimeline([ApbAccess(900, True, REGS.address("L1B_LATENCY"), latency)], [], [(0, 10)])
    overrides = {4: CAND_BAD, 5: CAND_SINGLE, 7: CAND_BAD}
    model = ReadoutModel(crossings, frames, registers, [dict() for _ in range(32)], resets=[(0, 10)],
                         status_overrides=overrides, end=3000).run()
    by_xing = {f.xing: f for f in frames}
    assert [e.kind for e in model.events] == [NORMAL] * 8 + [EMPTY] * 12
    assert model.counters.l1b_single == 1 and model.counters.l1b_double == 2
    differs = 0
    for event in model.events:
        read, own = by_xing[event.crossing.xing - latency].met, by_xing[event.crossing.xing].met
        bad = event.ordinal in (4, 7)
        assert (event.record.met_x, event.record.met_y) == ((0, 0) if bad else read.words), event.name
        assert (event.stored.met_x, event.stored.met_y) == read.words
        differs += read.words != own.words
        status = words_of(event.beats[0])[3] >> 16
        assert status & MET_ENABLED == (0 if bad or not read.enable else MET_ENABLED), event.name
        if event.kind == NORMAL:
            assert words_of(event.beats[7])[1:3] == [event.record.met_x, event.record.met_y]
            assert not structure_errors(Fragment(event.beats)), event.name
    assert differs == len(model.events)
    enabled = [e for e in model.events if e.record.met_status]
    assert any(e.kind == EMPTY for e in enabled) and any(e.kind == NORMAL for e in enabled)
    assert any(e.kind == EMPTY and not e.record.met_status for e in model.events)


def halo_frames(count, orbit_length, first_bunch=0, start=1000):
    return [SimpleNamespace(capture=start + 8 * i, xing=i, bunch=(first_bunch + i) % orbit_length)
            for i in range(count)]


@cocotb.test(timeout_time=20, timeout_unit="us")
async def halo_lookup_rules(dut):
    """In-port ring and lookups: deadline edges, wrong stamps, a silent port, a disabled port, the
    orbit wrap, the counters and the flags that a halo gives."""
    offset, deadline = 18, 4
    frames = halo_frames(300, 100, first_bunch=40)
    out = {f.xing: f.capture + offset for f in frames}
    lookup = {x: c + 8 * deadline for x, c in out.items()}
    words = []
    for frame in frames:
        for port in range(8):
            if port == 1 and frame.xing == 20:
                words.append(HaloWord(lookup[20], 1, frame.bunch, 1))          # at the lookup cycle
            elif port == 2 and frame.xing == 21:
                words.append(HaloWord(lookup[21] - 1, 2, frame.bunch, 0xF))    # the cycle before it
            elif port == 3 and frame.xing == 22:
                words.append(HaloWord(out[22] + 2, 3, frame.bunch + 16, 1))    # another crossing's stamp
            elif port == 4 and 100 <= frame.xing < 140:
                continue                                                        # silent for 40 crossings
            elif port == 5 and frame.xing == 30:
                words.append(HaloWord(lookup[30] + 9, 5, frame.bunch, 1))      # late on a disabled port
            else:
                words.append(HaloWord(out[frame.xing] + 1 + port % 5, port, frame.bunch, frame.xing & 1))
    enable = 0xFF & ~(1 << 5)
    writes = [(lookup[200] + 3, "counter_clear", 0), (lookup[200] + 3, "missing_clear", 0xFF)]
    halo = HaloInputs(frames, words, offset, lambda cycle: (deadline, enable), writes=writes).run()
    results = {r.xing: r for r in halo.lookups}
    assert results[20].missing == 1 << 1 and results[21].on_time["e"] == 0xF
    assert results[22].missing == 1 << 3, "a word stamped 16 bunches ahead is not on time"
    assert [x for x in range(100, 141) if results[x].missing] == list(range(100, 140))
    assert not results[30].missing and "sw" not in results[30].on_time
    # bunches 96 to 99 and 0 to 3 of every wrap, 60 and 160 crossings in, are all on time
    assert not any(results[x].missing for x in list(range(55, 65)) + list(range(155, 165)))
    assert halo.count(4, lookup[199] + 1) == 40 and halo.count(1, lookup[199] + 1) == 1
    assert halo.count(4, lookup[250]) == 0 and halo.sticky(lookup[250]) == 0
    assert halo.sticky(lookup[199] + 1) == 0b11010 and halo.irq(lookup[250])

    # flags: a missing north halo forces row 0, a missing corner its tower, an on-time bit raises
    # the three towers next to it
    classes = [0] * 32
    assert selective_flags(classes, [0] * 32, missing=["n"])[:9] == [FLAG_FORCED] * 8 + [FLAG_LOW]
    assert selective_flags(classes, [0] * 32, missing=["ne"]) == [FLAG_LOW] * 7 + [FLAG_FORCED] + [FLAG_LOW] * 24
    flags = selective_flags(classes, [0] * 32, on_time={"s": 1 << 3})
    assert [t for t in range(32) if flags[t] == FLAG_HIGH_NB] == [26, 27, 28]
    flags = selective_flags([1] + [0] * 31, [0] * 32, on_time={"w": 1 << 2}, missing=["sw"])
    assert flags[0] == FLAG_MEDIUM and flags[8] == flags[16] == FLAG_HIGH_NB and flags[24] == FLAG_FORCED


class InvariantRun:
    """The parts of a run that the readout invariant check reads, for one L1A."""

    def __init__(self, kept, flags, classes, halo=(), enable=0xFF, gap=None, version=1, candidates=True, late=None):
        self.since = 0
        self.l1a = Crossing(400, 50, 9, 3, L1A)
        latency = 20
        writes = [ApbAccess(1, True, REGS.address("ZS_CFG"), REGS["ZS_CFG"].encode(MODE=2)),
                  ApbAccess(2, True, REGS.address("ZS_THR"), REGS["ZS_THR"].encode(NORMAL=140, MINIMAL=110)),
                  ApbAccess(3, True, REGS.address("L1B_LATENCY"), latency),
                  ApbAccess(4, True, REGS.address("SRP_CFG"), REGS["SRP_CFG"].encode(HALO_DEADLINE=2,
                                                                                       HALO_ENABLE=enable))]
        self.registers = RegisterTimeline(writes, [8], [])
        samples = {link: [[100] * 6 for _ in range(25)] for link in range(32)}
        for link, channel in (gap or {}).items():
            samples[link][channel] = [100, 110, 125, 118, 108, 104]
        link_words = [dict() for _ in range(32)]
        for link in range(32):
            for offset, word in enumerate(packet(7, self.l1a.bunch, samples[link])):
                link_words[link][430 + offset] = word
        self.plan = SimpleNamespace(crossing_list=[self.l1a], link_words=lambda: link_words)
        reference = self.l1a.start - 8 * latency + 20
        record_bunch = 88
        self.halo_words = ([(reference, "1" * 8, {p: (record_bunch, 0) for p in HALO_PORT_NAMES})],
                           [SimpleNamespace(cycle=reference + 3, port=port, edge=bits, reference=reference)
                            for port, bits in halo], [])
        results = [LinkResult(CLOSE_OK, flags[t], sorted(kept.get(t, ())),
                              {c: samples[t][c] for c in kept.get(t, ())}, late=sorted((late or {}).get(t, ())))
                   for t in range(32)]
        record = TriggerRecord(flags=flags, classes=classes, bunch=record_bunch, count=2,
                               candidates=[0xB123, 0xB0B0] + [0] * 6)
        body = record.trigger_block() + flag_block(record, decide(results, 0, 0, 0, 1 << 27, 0))
        if candidates:
            body += record.candidate_block()
        for builder in range(4):
            body += data_block(builder, results[8 * builder:8 * builder + 8], timing=version == 2)
        beats = fragment(7, NORMAL, self.l1a.bunch, self.l1a.orbit, 0, body, version=version)
        self.fragments = [Fragment(beats, first_valid=700, first_taken=700, last_taken=700 + len(beats))]

    def resets(self):
        return []


@cocotb.test(timeout_time=20, timeout_unit="us")
async def invariant_catches_suppression(dut):
    """The readout invariant check passes a fragment that keeps every protected channel and fails one
    that drops a channel above the minimal threshold from a medium tower, a high 3 x 3 or a halo edge."""
    low = [FLAG_LOW] * 32
    medium = [0] * 10 + [1] + [0] * 21
    flags = low[:10] + [FLAG_MEDIUM] + low[11:]
    assert not check_minimal_readout(InvariantRun({10: [5]}, flags, medium, gap={10: 5})).failures
    result = check_minimal_readout(InvariantRun({}, flags, medium, gap={10: 5}))
    assert len(result.failures) == 1 and "tower 10 (medium" in result.failures[0], result.failures

    high = [0] * 12 + [2] + [0] * 19
    result = check_minimal_readout(InvariantRun({}, low, high, gap={21: 7}))
    assert len(result.failures) == 1 and "3 x 3 of tower 12" in result.failures[0], result.failures

    # an edge tower whose neighbour sent a set bit, read as if the halo had been ignored
    halo = [(HALO_PORT_NAMES.index("s"), 1 << 2)]
    result = check_minimal_readout(InvariantRun({}, low, [0] * 32, halo=halo, gap={26: 3}))
    assert len(result.failures) == 1 and "halo s bit 2" in result.failures[0], result.failures
    assert result.halo_towers == 3
    disabled = InvariantRun({}, low, [0] * 32, halo=halo, enable=0x7F & ~(1 << 4), gap={26: 3})
    assert not check_minimal_readout(disabled).failures, "a disabled port protects nothing"

    # blocks are found by the header's format version: version 0 has no candidate block
    old = InvariantRun({}, flags, medium, gap={10: 5}, version=0, candidates=False)
    result = check_minimal_readout(old)
    assert len(result.failures) == 1 and "tower 10 (medium" in result.failures[0], result.failures
    assert not check_minimal_readout(InvariantRun({10: [5]}, flags, medium, gap={10: 5}, version=0,
                                                  candidates=False)).failures
    for version, candidates in ((1, False), (0, True)):
        result = check_minimal_readout(InvariantRun({10: [5]}, flags, medium, version=version,
                                                    candidates=candidates))
        assert len(result.failures) == 1 and "block 0 header" in result.failures[0], result.failures
    result = check_minimal_readout(InvariantRun({10: [5]}, flags, medium, version=3))
    assert len(result.failures) == 1 and "unknown format version 3" in result.failures[0], result.failures

    # version 2: timing words after the tower words, and a late channel of a protected tower is kept
    listed = InvariantRun({10: [5]}, flags, medium, gap={10: 5}, version=2, late={10: [5], 0: [3]})
    result = check_minimal_readout(listed)
    assert not result.failures and result.late_kept == 1, (result.failures, result.late_kept)
    dropped = InvariantRun({}, flags, medium, gap={10: 5}, version=2, late={10: [5]})
    result = check_minimal_readout(dropped)
    assert len(result.failures) == 2 and any("dropped late channels [5] by timing" in f for f in result.failures)
    result = check_minimal_readout(InvariantRun({10: [5]}, flags, medium, gap={10: 5}, version=2, late={10: [5, 7]}))
    assert len(result.failures) == 1 and "dropped late channels [7]" in result.failures[0], result.failures
@cocotb.test(timeout_time=20, timeout_unit="us")
async def run_queue_and_throttle_levels(dut):
    """Run queue joins and merges with their numbers and marks, the deferred ECR, and level hysteresis."""

    def l1a(number):
        return SimpleNamespace(number=number)

    # sixteen runs from ECRs, then an L1A after one more ECR joins the newest run and is lost
    queue = RunQueue()
    for number in (0, 1, 2):
        assert queue.append(l1a(number)) is None
    for _ in range(15):
        queue.counter_reset()
        assert queue.append(l1a(0)) is None
    assert len(queue) == 16 and queue.full
    joined = l1a(0)
    queue.counter_reset()
    assert queue.append(joined) == JOIN and len(queue) == 16
    taken = [queue.select(lambda event, run: event is not joined) for _ in range(19)]
    assert [number for _, number, _ in taken] == [0, 1, 2] + [0] * 15 + [1]
    assert [mark for _, _, mark in taken] == [False] * 17 + [True, True]
    assert len(queue) == 0

    # sixteen runs from resyncs, then a resync with an L1A merges the two oldest
    queue = RunQueue()
    for number in (5, 6, 7):
        queue.append(l1a(number))
    for _ in range(15):
        queue.resync()
        queue.append(l1a(0))
    queue.resync()
    assert queue.append(l1a(0)) == MERGE and len(queue) == 16
    taken = [queue.select(lambda event, run: True) for _ in range(19)]
    assert [number for _, number, _ in taken] == [5, 6, 7, 8] + [0] * 15
    assert [mark for _, _, mark in taken] == [True] * 4 + [False] * 15

    # after a loss every L1A is lost until resync and an ECR is deferred
    commands = {i: L1A for i in range(20, 90)}
    commands.update({95: ECR, 96: L1A, 99: ECR | L1A, 110: RESYNC | L1A})
    crossings, frames = timeline(commands, 300)
    model = ReadoutModel(crossings, frames, RegisterTimeline([], [], [(0, 10)]), [dict() for _ in range(32)],
                         resets=[(0, 10)], observed=[], end=4000).run()
    events = model.events
    assert [e.number for e in events] == list(range(72)) + [0]
    assert [e.kind for e in events[64:72]] == [LOST] * 8 and events[72].kind == NORMAL
    assert model.lost_intervals == [[events[64].cycle, events[72].cycle]]

    # warning at 4 and busy at 8 entries with a margin of 2, and without one
    warn = dict(SLOTS=15, L1A_FIFO=4, BLOCK_BEATS=2047)
    busy = dict(SLOTS=15, L1A_FIFO=8, BLOCK_BEATS=2047)
    fill = [(10, 3), (20, 4), (30, 3), (40, 2), (50, 1), (60, 4), (70, 8), (80, 7), (90, 6), (100, 5), (110, 3),
            (120, 3)]
    changes = [(cycle, "L1A_FIFO", value) for cycle, value in fill]
    margin = dict(SLOTS=0, L1A_FIFO=2, BLOCK_BEATS=0)
    levels = level_trace(changes, warn, busy, margin, resyncs=[120])
    assert levels == [(20, WARNING), (50, READY), (60, WARNING), (70, BUSY), (100, WARNING), (120, READY)]
    assert level_trace(changes, warn, busy, dict(margin, L1A_FIFO=0)) == [
        (20, WARNING), (30, READY), (60, WARNING), (70, BUSY), (80, WARNING), (110, READY)]
    shown = throttle_trace(levels, full=[(75, 95)], early={95: 8})
    assert shown == [(20, WARNING, 0), (50, READY, 0), (60, WARNING, 0), (70, BUSY, 0), (75, FULL, 0),
                     (95, BUSY, 8), (100, WARNING, 0), (120, READY, 0)]
    conditions = [(levels, 0), (interval_trace([(75, 95)], FULL), 8)]
    observed = [(cycle + 3, state) for cycle, state, _ in shown]
    assert check_trace(observed, conditions, 0, 200, lag=5) == []
    # a toggle that the margin forbids, a late change and a missing one
    assert check_trace(observed[:1] + [(40, READY), (45, WARNING)] + observed[1:], conditions, 0, 200, lag=5)
    assert check_trace([(c + 9, s) for c, s in observed], conditions, 0, 200, lag=5)
    assert check_trace(observed[:1] + observed[2:], conditions, 0, 200, lag=5)


def timed(low=48, high=80, pedestal=100, amplitude=60, mode=2, zs=2, force=()):
    return Suppression(mode=zs, normal=140, minimal=110, force_mask=tuple(force) + (0,) * (32 - len(force)),
                       time_mode=mode, time_low=low, time_high=high, time_pedestal=pedestal, time_amplitude=amplitude)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def channel_timing_rule(dut):
    """Amplitude and weighted sum worked by hand: S at A, the window bounds and one count outside each,
    samples below the pedestal, saturated samples, and which channels are judged, kept and dropped."""
    # below the pedestal every term clamps to zero, so S is 0 and never above A, even with A 0
    assert timing_sums([90, 95, 100, 50, 0, 99], 100) == (0, 0)
    assert not out_of_time([90, 95, 100, 50, 0, 99], timed(low=200, high=0, amplitude=0))

    # S exactly at A is not timed, one count more is, and lies before a window from 3.0 samples
    assert timing_sums([100, 100, 160, 100, 100, 100], 100) == (60, 120)
    assert not out_of_time([100, 100, 160, 100, 100, 100], timed(low=96, high=128))
    assert timing_sums([100, 100, 161, 100, 100, 100], 100) == (61, 122)
    assert out_of_time([100, 100, 161, 100, 100, 100], timed(low=96, high=128)), "3904 < 96 x 61 = 5856"

    # exactly at TLO (32 W = 9600 = 48 S) is in time, one count on sample 1 puts it 16 below
    assert timing_sums([100, 200, 200, 100, 100, 100], 100) == (200, 300)
    assert not out_of_time([100, 200, 200, 100, 100, 100], timed())
    assert timing_sums([100, 201, 200, 100, 100, 100], 100) == (201, 301)
    assert out_of_time([100, 201, 200, 100, 100, 100], timed()), "9632 < 48 x 201 = 9648"
    assert not out_of_time([100, 201, 200, 100, 100, 100], timed(low=47)), "9632 >= 47 x 201 = 9447"

    # exactly at THI (32 W = 16000 = 80 S) is in time, one count on sample 3 puts it 16 above
    assert timing_sums([100, 100, 200, 200, 100, 100], 100) == (200, 500)
    assert not out_of_time([100, 100, 200, 200, 100, 100], timed())
    assert timing_sums([100, 100, 200, 201, 100, 100], 100) == (201, 503)
    assert out_of_time([100, 100, 200, 201, 100, 100], timed()), "16096 > 80 x 201 = 16080"

    # six saturated samples without pedestal: the largest S and W, mean exactly 2.5 samples
    saturated = [32767] * 6
    assert timing_sums(saturated, 0) == (196602, 491505)
    assert 196602 < 1 << 18 and 491505 < 1 << 19 and 32 * 491505 == 15728160 == 80 * 196602
    assert not out_of_time(saturated, timed(pedestal=0))
    assert out_of_time(saturated, timed(pedestal=0, high=79))
    assert not out_of_time(saturated, timed(pedestal=0, low=80, high=80))
    assert timing_sums([100] + [32767] * 5, 100) == (163335, 490005)
    assert out_of_time([100] + [32767] * 5, timed()), "15680160 > 80 x 163335 = 13066800"
    assert timing_sums(saturated, 0xFFFF) == (0, 0) and not out_of_time(saturated, timed(pedestal=0xFFFF))
    # a window with TLO above THI has every timed channel out of time
    assert out_of_time([100, 200, 200, 100, 100, 100], timed(low=50, high=40))

    # one link: 0 late, 1 in time (2.69 samples), 2 late at peak 135, 3 late and forced, 4 forced at
    # peak 125 with S 55, the rest pedestal; window 2.0 to 3.25 samples
    samples = [[100] * 6 for _ in range(25)]
    samples[0] = [100, 100, 100, 400, 1100, 800]      # S 2000, 32 W 268800 > 104 S 208000
    samples[1] = [100, 400, 1100, 800, 500, 300]      # S 2600, 166400 <= 32 W 224000 <= 270400
    samples[2] = [100, 100, 100, 125, 135, 135]       # S 95, 32 W 12480 > 104 S 9880
    samples[3] = list(samples[0])
    samples[4] = [100, 100, 100, 110, 125, 120]       # S 55, at most A
    force = (1 << 3) | (1 << 4)
    peaks = {0: 1100, 1: 1100, 2: 135, 3: 1100, 4: 125}
    window = dict(low=64, high=104)
    cases = [
        # (zero suppression, timing mode, flag): kept, late
        ((2, 2, FLAG_LOW), [1, 3, 4], [0, 3]),
        ((3, 3, FLAG_LOW), [1, 3, 4], [0, 3]),
        ((2, 2, FLAG_MEDIUM), [0, 1, 2, 3, 4], [0, 2, 3]),
        ((2, 2, FLAG_HIGH_NB), [0, 1, 2, 3, 4], [0, 2, 3]),
        ((2, 2, FLAG_FORCED), [0, 1, 2, 3, 4], [0, 2, 3]),
        ((1, 2, FLAG_LOW), [1, 3, 4], [0, 3]),
        ((1, 2, FLAG_MEDIUM), [1, 3, 4], [0, 3]),
        ((1, 2, FLAG_HIGH_NB), [1, 3, 4], [0, 3]),
        ((1, 2, FLAG_FORCED), [0, 1, 3, 4], [0, 3]),
        ((2, 1, FLAG_LOW), [0, 1, 3, 4], [0, 3]),
        ((1, 1, FLAG_MEDIUM), [0, 1, 3, 4], [0, 3]),
        ((2, 0, FLAG_LOW), [0, 1, 3, 4], []),
        ((0, 2, FLAG_LOW), list(range(25)), []),
    ]
    for (zs, mode, flag), kept, late in cases:
        got = suppress(samples, flag, force, timed(mode=mode, zs=zs, **window))
        assert got[0] == kept and got[4] == late, ((zs, mode, flag), got[0], got[4])
        if zs:
            assert got[1] == sum(peaks[c] for c in kept), "a dropped channel adds nothing to the sum"
            assert got[2] == 2 and got[3] == len(kept) - 2
    # the dropped channel 0 costs its peak and one count of the others
    assert suppress(samples, FLAG_LOW, force, timed(**window))[1:4] == (1100 + 1100 + 125, 2, 1)

    # link: late masks of a slot closed normally, counted as listed; empty for one closed in error
    link = ReadoutLink(4)
    settings = timed(force=(0, 0, 0, 0, force), **window)
    good, bad = slot(30, 7, settings=settings), slot(31, 8, settings=settings)
    link.open_slot(good)
    link.open_slot(bad)
    cycle = feed(link, 100, packet(30, 7, samples))
    result = good.result[4][0]
    assert result.status == CLOSE_OK and result.kept == [1, 3, 4] and result.late == [0, 3]
    assert result.late_mask == 0b1001 and result.kept_mask == 0b11010 and link.counters.listed == 2
    broken = packet(31, 8, samples)
    broken[20] ^= 1 << 4
    feed(link, cycle, broken)
    assert bad.result[4][0].status == CLOSE_ERROR and bad.result[4][0].late_mask == 0
    assert link.counters.listed == 2 and link.counters.crc == 1

    # version 2 data block: eight timing words after the eight tower words, two beats more
    results = [LinkResult(status=CLOSE_OK, flag=FLAG_LOW) for _ in range(8)]
    results[1] = result
    results[6] = LinkResult(status=CLOSE_TIMEOUT, flag=FLAG_MEDIUM, late=[2])
    words = [w for b in data_block(1, results, timing=True) for w in words_of(b)]
    plain = [w for b in data_block(1, results) for w in words_of(b)]
    assert len(words) == 4 * 7 and len(plain) == 4 * 5 and words[0] == (0xB1 << 24) | (7 << 16) | (2 << 12)
    assert plain[0] == (0xB1 << 24) | (5 << 16) | (2 << 12) and words[1:9] == plain[1:9]
    assert words[9:17] == [0, 0b1001, 0, 0, 0, 0, 0, 0], "a timed-out link shows an empty late mask"
    assert words[17:26] == plain[9:18] and words[26:] == [0, 0]

    # settings in force when the slot opens: staged, applied at BC0
    writes = [ApbAccess(100, True, REGS.address("TIME_CFG"), REGS["TIME_CFG"].encode(MODE=2, TLO=48, THI=80)),
              ApbAccess(101, True, REGS.address("TIME_PED"), 100),
              ApbAccess(102, True, REGS.address("TIME_AMP"), 60)]
    registers = RegisterTimeline(writes, [50, 500], [])
    before, after = registers.suppression(300), registers.suppression(502)
    assert (before.time_mode, before.time_low, before.time_high, before.time_pedestal) == (0, 0, 255, 0)
    assert (after.time_mode, after.time_low, after.time_high, after.time_pedestal, after.time_amplitude) == (
        2, 48, 80, 100, 60)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def timing_fragment_version(dut):
    """Normal fragments carry version 2 and eight timing words a block while timing is in force, every
    other fragment version 1; the listed count of the link; pile-up leaves the default traffic alone."""
    commands = {20: L1A, 80: L1A, 140: L1A}
    crossings, frames = timeline(commands, 400)
    bc0 = [c.start for c in crossings if c.bunch == 0]
    writes = [ApbAccess(900, True, REGS.address("L1B_LATENCY"), 10),
              ApbAccess(1100, True, REGS.address("TIME_CFG"), REGS["TIME_CFG"].encode(MODE=1)),
              ApbAccess(1600, True, REGS.address("TIME_CFG"), REGS["TIME_CFG"].encode(MODE=0))]
    model = ReadoutModel(crossings, frames, RegisterTimeline(writes, bc0, [(0, 10)]), [dict() for _ in range(32)],
                         resets=[(0, 10)], end=6000).run()
    # the write in crossing 12 applies at the BC0 of crossing 64, the one in crossing 75 at crossing 128
    versions = [Fragment(e.beats).version for e in model.events]
    lengths = [len(e.beats) for e in model.events]
    assert versions == [1, 2, 1] and lengths[1] == lengths[0] + 8 == lengths[2] + 8, (versions, lengths)
    assert [e.slot.settings.time_mode for e in model.events] == [0, 1, 0]
    assert not structure_errors(Fragment(model.events[1].beats))
    assert structure_errors(Fragment(fragment(1, EMPTY, version=2))) == ["header version 2"]

    # pile-up: shifted shapes, no pulse in the shower's tower, and unchanged samples without it
    assert shifted_shape(2) == (0.0, 0.0, 0.0, 0.3, 1.0, 0.7) and shifted_shape(-2) == (1.0, 0.7, 0.4, 0.2, 0.0, 0.0)
    assert sum(i * w for i, w in enumerate(shifted_shape(2))) / sum(shifted_shape(2)) == 4.2
    digest = {}
    for name, source in (("shower", ShowerSource(7)), ("sparse", SparseSource(7))):
        data = b"".join(v.to_bytes(2, "little") for o in range(12) for link in (0, 5, 31)
                        for channel in source.samples(o, link) for v in channel)
        digest[name] = zlib.crc32(data)
    assert digest == {"shower": 0x0AAB9096, "sparse": 0x4AA3F953}, "default traffic changed"
    plain, piled = ShowerSource(7), ShowerSource(7, pileup=0.05)
    pulses = 0
    for ordinal in range(40):
        shower = piled.shower(ordinal)
        for link in range(32):
            extra = piled.pileup(ordinal, link)
            assert not (shower is not None and shower.tower == link and extra)
            assert all(100 <= amplitude <= 2000 and shift in (-2, 2) for amplitude, shift in extra.values())
            a, b = plain.samples(ordinal, link), piled.samples(ordinal, link)
            assert all(a[c] == b[c] for c in range(25) if c not in extra)
            pulses += len(extra)
    assert 0.03 * 40 * 800 < pulses < 0.07 * 40 * 800, pulses
