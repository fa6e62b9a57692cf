"""The event builder with its output handler, from readout closes to fragments."""

import zlib
from collections import deque

import cocotb

from evb_ref import (BUILDERS, TIME_FLAG, TIME_OFF, TIME_SUPPRESS, TIME_SUPPRESS_ALT,
                     random_event)
from packing import DESC
from test_evb_smoke import Bench, filter_config

NORMAL, EMPTY, REJECTED, LOST, FLUSHED = range(5)
TRIGGER_BEATS = 4
FLAG_BEATS = 2
VERSION = 1
# normal fragments whose event has timing on
VERSION_TIMING = 2
MASK32 = (1 << 32) - 1


def words_beat(words):
    return sum((w & MASK32) << (32 * k) for k, w in enumerate(words))


def descriptor(kind, number, bunch, orbit, slot):
    """gt_frag_desc_t with an all-zero trigger record."""
    return DESC.pack(event_type=kind, event_number=number, bunch=bunch, orbit=orbit, slot=slot)


def fragment(kind, number, bunch, orbit, decision=None, blocks=(), timing=False):
    status = 0
    body = []
    if decision is not None:
        status = ((decision["filter_enable"] << 4) | (decision["above_min"] << 5)
                  | (decision["above_max"] << 6) | (decision["in_window"] << 7)
                  | (decision["incomplete"] << 8))
    if kind == NORMAL:
        body += [0] * TRIGGER_BEATS
        body += [0, words_beat([decision["energy"],
                                (decision["forced_count"] << 16) | decision["other_count"],
                                0, 0])]
        # candidate block of the zero record, no candidates
        body += [words_beat([0xC0 << 24, 0, 0, 0]), 0]
        for block in blocks:
            body += block
    length = len(body) + 2
    version = VERSION_TIMING if kind == NORMAL and timing else VERSION
    header = words_beat([0xF0000000 | number, (kind << 29) | (version << 25) | bunch, orbit,
                         (status << 16) | length])
    beats = [header] + body
    beats.append(trailer(beats))
    return beats


def trailer(beats, truncated=False):
    crc = zlib.crc32(b"".join(b.to_bytes(16, "little") for b in beats))
    return words_beat([crc, 0xF1000000 | (len(beats) + 1), int(truncated), 0])


class FullBench(Bench):
    """Adds the latency-buffer descriptors and the AXI4-Stream sink."""

    def reset_model(self):
        super().reset_model()
        self.ready = 0
        self.descriptors = deque()
        self.fragments = deque()
        self.received = []
        self.event_number = 0
        self.open = False
        self.truncating = False
        self.resync_due = False
        self.truncated = []

    def add_normal(self, links, **kwargs):
        event = self.add_event(links, **kwargs)
        number = self.event_number
        self.event_number += 1
        bunch = self.rng.getrandbits(12)
        orbit = self.rng.getrandbits(32)
        self.descriptors.append(descriptor(NORMAL, number, bunch, orbit, event.slot))
        kind = REJECTED if event.decision["reject"] else NORMAL
        self.fragments.append(fragment(kind, number, bunch, orbit, event.decision,
                                       event.blocks, event.timing))
        return event

    def add_empty(self):
        number = self.event_number
        self.event_number += 1
        bunch = self.rng.getrandbits(12)
        orbit = self.rng.getrandbits(32)
        self.descriptors.append(descriptor(EMPTY, number, bunch, orbit, 0))
        self.fragments.append(fragment(EMPTY, number, bunch, orbit))

    def output_side(self):
        dut = self.dut
        dut.l1b_evb_desc_valid.value = int(bool(self.descriptors))
        if self.descriptors:
            dut.l1b_evb_desc.value = self.descriptors[0]
        self.ready = int(not self.frozen and self.rng.random() < self.take)
        dut.m_axis_tready.value = self.ready

    def resync_outputs(self):
        self.output_side()

    def do_resync(self):
        """The evb side restarts, while the descriptors wait to be flushed below."""
        kept = (self.descriptors, self.fragments, self.received, self.open, self.truncated)
        super().do_resync()
        self.descriptors, self.fragments, self.received, self.open, self.truncated = kept
        self.resync_due = True

    def flush(self):
        """A fragment in transmission may end cut, every pending event becomes flushed."""
        self.truncating = self.open
        in_flight = [self.fragments[0]] if self.open else []
        numbers = [DESC.unpack(desc)["event_number"] for desc in self.descriptors]
        self.descriptors = deque(descriptor(FLUSHED, n, 0, 0, 0) for n in numbers)
        self.fragments = deque(in_flight + [fragment(FLUSHED, n, 0, 0) for n in numbers])
        self.resync_due = False

    def settled(self):
        dut = self.dut
        if int(dut.evb_l1b_desc_pop.value):
            self.descriptors.popleft()
            self.open = True
        if self.ready and int(dut.m_axis_tvalid.value):
            assert int(dut.m_axis_tkeep.value) == 0xFFFF
            self.received.append(int(dut.m_axis_tdata.value))
            if int(dut.m_axis_tlast.value):
                assert self.fragments, "fragment with no L1A"
                expected = self.fragments.popleft()
                got = self.received
                self.received = []
                self.open = False
                if self.truncating and got[-1] != expected[-1]:
                    # any prefix holding the header, then a truncated trailer
                    assert 2 <= len(got) <= len(expected), f"truncated fragment of {len(got)} beats"
                    expected = expected[:len(got) - 1] + [trailer(got[:-1], truncated=True)]
                    self.truncated.append(expected[0])
                self.truncating = False
                assert len(got) == len(expected), \
                    f"fragment of {len(got)} beats, expected {len(expected)}"
                for k, (g, e) in enumerate(zip(got, expected)):
                    assert g == e, f"fragment beat {k}\n got {g:032x}\n exp {e:032x}"
                self.blocks_done += 1
        if self.resync_due:
            self.flush()

    async def start(self):
        self.dut.l1b_evb_desc_valid.value = 0
        self.dut.l1b_evb_desc.value = 0
        self.dut.m_axis_tready.value = 0
        await super().start()

    async def finish(self, limit=30000):
        for _ in range(limit):
            if not self.fragments and self.count == 0 and not self.closes:
                return
            await self.step()
        raise AssertionError(f"{len(self.fragments)} fragments still expected")


@cocotb.test(timeout_time=40, timeout_unit="us")
async def fragments_in_order(dut):
    """Normal, rejected and empty events with output backpressure, checked beat by beat."""
    bench = FullBench(dut, cocotb.RANDOM_SEED + 10)
    await bench.start()
    bench.set_config(filter_config(bench.rng))
    while bench.event_number < 40:
        if bench.rng.random() < 0.2:
            bench.add_empty()
        elif bench.free():
            early = (bench.rng.randrange(BUILDERS),) if bench.rng.random() < 0.3 else ()
            bench.add_normal(random_event(bench.rng, "mixed", 0.03), early=early)
        await bench.idle(bench.rng.randrange(0, 70))
    await bench.finish()
    assert bench.blocks_done == 40


@cocotb.test(timeout_time=40, timeout_unit="us")
async def reject_with_output_stopped(dut):
    """Rejects decide, release and later give their two-beat fragments in order."""
    bench = FullBench(dut, cocotb.RANDOM_SEED + 11)
    await bench.start()
    cfg = filter_config(bench.rng)
    cfg.minimum = (1 << 28) - 2
    cfg.maximum = (1 << 28) - 1
    bench.set_config(cfg)
    bench.frozen = True
    for _ in range(12):
        while not bench.free():
            await bench.step()
        bench.add_normal(random_event(bench.rng, "dense", 0.0))
        await bench.idle(20)
    for _ in range(1000):
        if bench.releases == 12:
            break
        await bench.step()
    assert bench.releases == 12, "rejects waited on the stopped output"
    bench.frozen = False
    await bench.finish()
    assert bench.blocks_done == 12


TIME_MODES = (TIME_OFF, TIME_FLAG, TIME_SUPPRESS, TIME_SUPPRESS_ALT)


def add_timed(bench, bad_rate, style="mixed"):
    """A normal event with a random timing mode in force at its broadcast."""
    bench.cfg.time_mode = bench.rng.choice(TIME_MODES)
    timing = bench.cfg.time_mode != TIME_OFF
    early = (bench.rng.randrange(BUILDERS),) if bench.rng.random() < 0.3 else ()
    return bench.add_normal(random_event(bench.rng, style, bad_rate, timing), early=early)


def version_of(beats):
    return (beats[0] >> 57) & 0xF


@cocotb.test(timeout_time=40, timeout_unit="us")
async def timing_fragments(dut):
    """Version 2 fragments beside version 1 ones, with links in error, rejects and empties."""
    bench = FullBench(dut, cocotb.RANDOM_SEED + 12)
    await bench.start()
    bench.set_config(filter_config(bench.rng))
    timed = 0
    while bench.event_number < 50:
        if bench.rng.random() < 0.15:
            bench.add_empty()
        elif bench.free():
            add_timed(bench, 0.08)
            if version_of(bench.fragments[-1]) == VERSION_TIMING:
                timed += 1
        await bench.idle(bench.rng.randrange(0, 70))
    await bench.finish()
    assert bench.blocks_done == 50
    dut._log.info(f"{timed} version 2 fragments of 50")
    assert timed > 5, "too few version 2 fragments to be a test"


@cocotb.test(timeout_time=60, timeout_unit="us")
async def resync_with_timing(dut):
    """Resyncs cut version 1 and version 2 fragments, pending events are flushed in order."""
    bench = FullBench(dut, cocotb.RANDOM_SEED + 13)
    await bench.start()
    bench.set_config(filter_config(bench.rng, enable=0))
    bench.take = 0.5
    for _ in range(6):
        for _ in range(bench.rng.randrange(3, 8)):
            while not bench.free():
                await bench.step()
            add_timed(bench, 0.05, style="dense")
            await bench.idle(bench.rng.randrange(0, 40))
        await bench.idle(bench.rng.randrange(0, 200))
        await bench.step(resync=True)
    for _ in range(5):
        while not bench.free():
            await bench.step()
        add_timed(bench, 0.05)
        await bench.idle(bench.rng.randrange(0, 40))
    await bench.finish()
    versions = [version_of([beat]) for beat in bench.truncated]
    dut._log.info(f"truncated fragments of versions {versions}")
    assert VERSION_TIMING in versions, "no version 2 fragment was cut by a resync"
