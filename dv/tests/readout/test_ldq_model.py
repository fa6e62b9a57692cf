import cocotb

from gt_model.fragments import CALIBRATION, EMPTY, FLUSHED, LOST, NORMAL, REJECTED, fragment, truncated, words_of
from gt_model.ldq import (
    Admission, LdqConfig, MainFragment, Release, counted, local_fragments, main_fragments, match, pair_releases,
    reservation, select,
)
from gt_model.regs import REGS
from gt_model.trigger import ApbAccess

CFG = REGS.address("LDQ_CFG")
ALL = dict(ENABLE=1, SEL_NORMAL=1, SEL_CAL=1, SEL_EMPTY=1, SEL_REJECTED=1, SEL_LOST=1, SEL_FLUSHED=1)


def cfg_write(cycle, strobe=0xF, **fields):
    return ApbAccess(cycle, True, CFG, REGS["LDQ_CFG"].encode(**fields), strobe)


def make(event, kind, length, status=0):
    return fragment(event, kind, status=status, body=[event << 64 | k for k in range(length - 2)])


def stream(specs, start=100, gap=0):
    """MainFragments sent back to back from `start`, one beat a cycle, `gap` idle cycles between them."""
    result, cycle = [], start
    for beats in specs:
        result.append(MainFragment(list(beats), list(range(cycle, cycle + len(beats)))))
        cycle += len(beats) + gap
    return result


@cocotb.test(timeout_time=20, timeout_unit="us")
async def reservation_sizes(dut):
    """S = 2 ceil(L / 2)."""
    assert [reservation(n) for n in (2, 3, 22, 25, 622, 630, 1023, 1024)] == [2, 4, 22, 26, 622, 630, 1024, 1024]


@cocotb.test(timeout_time=20, timeout_unit="us")
async def config_by_header_cycle(dut):
    """A write is in force from the cycle its access completes, merges its strobes and is undone by reset."""
    config = LdqConfig([cfg_write(50, ENABLE=1, SEL_LOST=1, PRESCALE=7),
                        cfg_write(60, strobe=0x4, PRESCALE=0x3F),
                        cfg_write(70, strobe=0x1, ENABLE=0, SEL_CAL=1),
                        ApbAccess(75, True, CFG, 0xFFFFFFFF, 0xF, error=True),
                        ApbAccess(76, False, CFG, 0, 0xF, read_data=0)],
                       resets=[(90, 96)])
    assert config.at(49) == (REGS["LDQ_CFG"].reset_value(), None) and config.fields(10)["PRESCALE"] == 1
    assert config.fields(50) == dict(config.fields(59)) and config.fields(50)["PRESCALE"] == 7
    assert config.at(50)[1] == 50 and config.fields(50)["SEL_LOST"] == 1 and config.fields(50)["ENABLE"] == 1
    assert config.fields(60)["PRESCALE"] == 0x3F and config.fields(60)["SEL_LOST"] == 1
    assert config.fields(70)["ENABLE"] == 0 and config.fields(70)["SEL_CAL"] == 1
    assert config.fields(70)["SEL_LOST"] == 0 and config.fields(70)["PRESCALE"] == 0x3F
    assert config.at(80)[1] == 70, "a failed write and a read change nothing"
    assert config.at(91) == (REGS["LDQ_CFG"].reset_value(), 90)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def selection_rules(dut):
    """Kinds, the calibration bit whatever the type, prescale 3 counted over physics normal fragments
    only and restarted by every write, and the settings at the header's transfer cycle."""
    kinds = [NORMAL, EMPTY, NORMAL, NORMAL, REJECTED, NORMAL, LOST, FLUSHED, NORMAL, NORMAL, NORMAL]
    frags = [make(k, kind, 4 if kind == NORMAL else 2) for k, kind in enumerate(kinds)]
    frags.insert(3, make(50, NORMAL, 6, CALIBRATION))
    frags.insert(5, make(51, EMPTY, 2, CALIBRATION))
    main = stream(frags, start=200)
    config = LdqConfig([cfg_write(100, PRESCALE=3, **ALL)])
    chosen = [c.selected for c in select(main, config)]
    # physics normal n: 0 . 1 . 2 . . 3 . . 4 5 6; calibration normal and empty both selected
    assert chosen == [True, True, False, True, False, True, True, True, True, True, False, False, True]
    counts = [c.count for c in select(main, config)]
    assert counts == [0, None, 1, None, 2, None, None, 3, None, None, 4, 5, 6]

    # the calibration bit alone: empty calibration yes, plain empty no
    only_cal = LdqConfig([cfg_write(100, ENABLE=1, SEL_CAL=1)])
    assert [c.fragment.event for c in select(main, only_cal) if c.selected] == [50, 51]
    # a write in the cycle of a header restarts the count for that header; the write's data is the same
    again = LdqConfig([cfg_write(100, PRESCALE=3, **ALL), cfg_write(main[6].header_cycle, PRESCALE=3, **ALL)])
    assert [c.count for c in select(main, again)][6:] == [None, 0, None, None, 1, 2, 3]
    assert [c.selected for c in select(main, again)][10:] == [False, False, True]
    # a write one cycle after a normal header restarts the count from the next one
    late = LdqConfig([cfg_write(100, PRESCALE=3, **ALL), cfg_write(main[7].header_cycle + 1, PRESCALE=3, **ALL)])
    assert [c.count for c in select(main, late)][7:] == [3, None, None, 0, 1, 2]
    assert [c.selected for c in select(main, late)][10:] == [True, False, False]
    # disabled: nothing selected, n still counts
    off = LdqConfig([cfg_write(100, PRESCALE=3, **dict(ALL, ENABLE=0)),
                     cfg_write(main[10].header_cycle, strobe=0x1, **ALL)])
    assert [c.selected for c in select(main, off)] == [False] * 10 + [True, False, False]
    # prescale 0 acts as 1, types 5 to 7 never selected
    zero = LdqConfig([cfg_write(100, PRESCALE=0, **ALL)])
    assert all(c.selected for c in select(main, zero))
    odd = stream([fragment(9, 5, body=[])], start=300)
    assert not select(odd, zero)[0].selected
    # reset values: disabled, prescale 1
    assert not any(c.selected for c in select(main, LdqConfig([])))


@cocotb.test(timeout_time=20, timeout_unit="us")
async def admission_with_port_stopped(dut):
    """Fill 1,000: 25 beats (S 26) dropped, 24 beats admitted exactly, then every fragment dropped;
    an odd length fills the room left by its reservation."""
    lengths = [600, 400, 25, 24, 2, 22]
    main = stream([make(k, NORMAL, n) for k, n in enumerate(lengths)], gap=3)
    choices = select(main, LdqConfig([cfg_write(10, **ALL)]))
    admission = Admission(choices).run()
    assert [c.admitted for c in choices] == [True, True, False, True, False, False]
    assert [c.fill for c in choices] == [(0, 0), (600, 600), (1000, 1000), (1000, 1000), (1024, 1024),
                                         (1024, 1024)]
    assert admission.high_water == (1024, 1024)
    assert admission.counters() == ((3, 3), (3, 3)) and admission.drop_irq() == (1, 1)
    assert admission.fill_after(main[-1].trailer_cycle + 10) == (1024, 1024)
    # a counter clear: decisions more than 4 cycles after it count, those within 4 cycles may; the
    # dropped headers 4 and 5 are 5 cycles apart
    headers = [c.fragment.header_cycle for c in choices]
    assert headers[5] - headers[4] == 5
    assert counted(admission.dropped, [headers[4] - 5]) == (2, 2)
    assert counted(admission.dropped, [headers[4] + 4]) == (0, 2)
    assert counted(admission.dropped, [headers[4] + 5]) == (0, 1)
    assert admission.drop_irq([headers[5] + 5]) == (0, 0)

    lengths = [622, 378, 23, 2]
    main = stream([make(k, NORMAL, n) for k, n in enumerate(lengths)], gap=3)
    choices = select(main, LdqConfig([cfg_write(10, **ALL)]))
    Admission(choices).run()
    assert [c.admitted for c in choices] == [True, True, True, False]

    # a fragment larger than the buffer never fits, and an empty run of choices drops nothing
    big = select(stream([make(0, NORMAL, 1025)]), LdqConfig([cfg_write(10, **ALL)]))
    assert Admission(big).run().dropped == big
    nothing = Admission(select(main, LdqConfig([]))).run()
    assert nothing.counters() == ((0, 0), (0, 0)) and nothing.drop_irq() == (0, 0)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def admission_with_releases(dut):
    """A pair leaves the fill in the cycle its last word is taken, counted for a header in that cycle."""
    main = stream([make(0, NORMAL, 600), make(1, NORMAL, 424), make(2, NORMAL, 4), make(3, NORMAL, 4)], gap=20)
    header = main[2].header_cycle
    # released in the header's cycle: the 4-beat fragment fits and the next finds the buffer full again;
    # one cycle later: it is dropped and the next one fits
    for release, expected in ((header, [True, True, True, False]), (header + 1, [True, True, False, True])):
        choices = select(main, LdqConfig([cfg_write(10, **ALL)]))
        Admission(choices, [Release(release, 2), Release(release, 2)]).run()
        assert [c.admitted for c in choices] == expected, release

    # pairs from the local words: 3 beats give two pairs, the second of one beat, at their last words
    words = [(1000 + k, k, k == 11, 1000 + k) for k in range(12)]
    whole, tail = local_fragments(words)
    assert len(whole) == 1 and tail == []
    assert [(r.cycle, r.beats) for r in pair_releases(whole)] == [(1007, 2), (1011, 2)]
    # a fragment not yet ended releases only its whole pairs
    assert [r.cycle for r in pair_releases([], words[:10])] == [1007]


@cocotb.test(timeout_time=20, timeout_unit="us")
async def truncated_copy(dut):
    """A truncated fragment keeps the reservation of the beats it sent; the rest is freed within 4 cycles
    of its trailer, so a decision in those cycles is open and one after them is not."""
    whole = make(0, NORMAL, 900)
    cut = truncated(whole, 11)
    assert len(cut) == 12
    for gap, expected in ((1, None), (3, None), (4, True)):
        main = stream([cut, make(1, NORMAL, 200)], gap=gap - 1)
        choices = select(main, LdqConfig([cfg_write(10, **ALL)]))
        admission = Admission(choices, observed=lambda index: "seen").run()
        assert main[0].truncated and choices[0].admitted
        assert choices[1].open == (expected is None), gap
        assert choices[1].fill == (12, 900) if gap < 4 else (12, 12), (gap, choices[1].fill)
        assert admission.high_water == (900, 1100 if gap < 4 else 900), (gap, admission.high_water)


@cocotb.test(timeout_time=20, timeout_unit="us")
async def local_against_main(dut):
    """Local fragments as an in-order subsequence of the selected main fragments, word for word."""
    frags = [make(k, NORMAL if k % 2 else EMPTY, 2 + k) for k in range(6)]
    main = stream(frags)
    choices = select(main, LdqConfig([cfg_write(10, **ALL)]))

    def local(indices, change=None):
        result = []
        for index in indices:
            words = list(main[index].words)
            if change == index:
                words[5] ^= 1
            result.append([(0, w, k == len(words) - 1, 0) for k, w in enumerate(words)])
        return result

    assert words_of(main[1].beats[0])[0] == main[1].words[0] and len(main[3].words) == 20
    assert match(local([0, 2, 5]), choices) == ([0, 2, 5], [])
    assert match(local([2, 0]), choices)[0] == [2] and len(match(local([2, 0]), choices)[1]) == 1
    assert match(local([1, 3], change=3), choices)[0] == [1]
    # a fragment not selected cannot arrive
    choices[4].selected = False
    assert match(local([4]), choices)[0] == []
    # beats parsed from the main log keep a cut tail apart
    beats = [(c, b, c == 102, c) for c, b in zip(range(100, 103), frags[1])] + [(103, frags[2][0], False, 103)]
    parsed = main_fragments(beats)
    assert len(parsed) == 2 and parsed[0].complete and not parsed[1].complete
    assert parsed[0].words == main[1].words and parsed[0].header_cycle == 100 and parsed[0].trailer_cycle == 102
