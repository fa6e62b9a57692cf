import cocotb

from gt_model.bxa import NUM_LINKS, Histogram, HistMask
from gt_model.config import DirectConfig
from gt_model.frames import LinkRecord
from gt_model.timing import Crossing

ORBIT = 128
GAP = 12
GAP_END = 70
BUSY = LinkRecord(strips=(0, 40, 0, 0, 0))
QUIET = LinkRecord(strips=(3, 0, 0, 0, 0))
PULSED = LinkRecord(strips=(3, 0, 0, 0, 0))
SETTINGS = DirectConfig(hist_auto_align=True, hist_orbits=3, hist_window_start=0, hist_gap_len=8,
                        hist_near_empty=0, hist_occ_level=16)


def record(bunch, link, pulse_links, pulse_bunches, amplitude=60):
    in_gap = (GAP_END - bunch) % ORBIT in range(1, GAP + 1)
    if bunch in pulse_bunches and link in pulse_links:
        return LinkRecord(strips=tuple(s + amplitude for s in QUIET.strips))
    return QUIET if in_gap else BUSY


def run(mask=HistMask(), pulse_links=(), pulse_bunches=(), settings=SETTINGS, orbits=4):
    """Feed whole orbits of captures, the first one carrying BC0, and return the finished run."""
    histogram = Histogram()
    histogram.start_command(0)
    xing = 0
    for orbit in range(orbits):
        for bunch in range(ORBIT):
            crossing = Crossing(start=8 * xing, xing=xing, bunch=bunch, orbit=orbit, commands=0)
            if bunch == 0 and orbit == 0:
                histogram.bc0(crossing.start, crossing, settings)
            records = [record(bunch, link, pulse_links, pulse_bunches) for link in range(NUM_LINKS)]
            # let the cycles up to the capture pass, so a run ends nine cycles after its last capture
            histogram.step(crossing.start + 2)
            histogram.capture(crossing.start + 2, crossing, records, ORBIT, mask)
            xing += 1
    assert histogram.done, "the run did not end"
    return histogram


@cocotb.test(timeout_time=20, timeout_unit="us")
async def mask_keeps_gap(dut):
    """A pulse two positions before the gap end gives the wrong phase unless the mask covers it."""
    pulsed = set(range(0, NUM_LINKS, 3))
    clean = run()
    assert set(clean.phases) == {GAP_END} and not any(clean.no_gap)

    bunches = {GAP_END - 2}
    unmasked = run(pulse_links=pulsed, pulse_bunches=bunches)
    for link in range(NUM_LINKS):
        want = GAP_END - 2 if link in pulsed else GAP_END
        assert unmasked.phases[link] == want, f"link {link}: phase {unmasked.phases[link]}, want {want}"
    assert unmasked.result_delays == {link: (2 if link in pulsed else 0) for link in range(NUM_LINKS)}

    masked = run(HistMask(True, GAP_END - 3, 2), pulsed, bunches)
    assert masked.phases == clean.phases and masked.result_delays == clean.result_delays

    # a mask that misses the pulse by one bunch changes nothing
    short = run(HistMask(True, GAP_END - 4, 2), pulsed, bunches)
    assert short.phases == unmasked.phases

    # the same mask with ENABLE clear
    disabled = run(HistMask(False, GAP_END - 3, 2), pulsed, bunches)
    assert disabled.phases == unmasked.phases


@cocotb.test(timeout_time=20, timeout_unit="us")
async def mask_counts_as_empty(dut):
    """A masked busy position counts as empty on every link, so a mask can also make a gap."""
    late_end = (GAP_END + 6) % ORBIT
    widened = run(HistMask(True, GAP_END, 6))
    assert set(widened.phases) == {late_end}
    for index in range(6):
        assert all(widened.counts[(GAP_END + index, link)] == 0 for link in range(NUM_LINKS))
    assert all(widened.counts[(late_end, link)] == 3 for link in range(NUM_LINKS))


@cocotb.test(timeout_time=20, timeout_unit="us")
async def mask_bounds(dut):
    """The masked bunches are START to START + LENGTH - 1 modulo the orbit, with LENGTH 0 masking
    nothing and a START at or past the orbit length taken modulo the orbit length."""
    cases = [
        (HistMask(True, 10, 0), set()),
        (HistMask(True, 10, 1), {10}),
        (HistMask(True, ORBIT - 2, 4), {ORBIT - 2, ORBIT - 1, 0, 1}),
        (HistMask(True, ORBIT + 5, 2), {5, 6}),
        (HistMask(True, 4095, 3), {4095 % ORBIT, (4095 + 1) % ORBIT, (4095 + 2) % ORBIT}),
        (HistMask(True, 0, ORBIT), set(range(ORBIT))),
        (HistMask(True, 7, 4095), set(range(ORBIT))),
        (HistMask(False, 0, ORBIT), set()),
    ]
    for mask, want in cases:
        seen = {bunch for bunch in range(ORBIT) if mask.covers(bunch, ORBIT)}
        assert seen == want, f"{mask}: masks {sorted(seen)}, want {sorted(want)}"
    assert {b for b in range(100) if HistMask(True, 98, 4).covers(b, 100)} == {98, 99, 0, 1}


@cocotb.test(timeout_time=20, timeout_unit="us")
async def mask_window_across_bc0(dut):
    """With the window starting after the gap, a mask across BC0 is taken in the pass that holds it."""
    settings = DirectConfig(hist_auto_align=True, hist_orbits=2, hist_window_start=100, hist_gap_len=8,
                            hist_near_empty=0, hist_occ_level=16)
    pulsed = set(range(NUM_LINKS))
    bunches = {GAP_END - 2}
    unmasked = run(pulse_links=pulsed, pulse_bunches=bunches, settings=settings)
    masked = run(HistMask(True, GAP_END - 3, 3), pulsed, bunches, settings=settings)
    clean = run(settings=settings)
    assert set(clean.phases) == {(GAP_END - 100) % ORBIT}
    assert set(unmasked.phases) == {(GAP_END - 2 - 100) % ORBIT}
    assert masked.phases == clean.phases
