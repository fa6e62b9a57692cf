import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from evb_ref import (BUILDERS, LINKS, OK, SLOTS, TIME_FLAG, TIME_OFF, TIME_SUPPRESS,
                     TIME_SUPPRESS_ALT, Config, bcast_word, block_beats,
                     close_word, decide, decision_fields, entry_word, meta_word, random_event,
                     readout_cfg)
from unit_reset import start_in_reset

CLOSE_W = 36
META_W = 54
ENTRY_W = 104
RESYNC_BIT = 1
OK_CLOSE_GAP = 12


def fields(value, width, valid):
    """Elements of a packed array whose valid bit is set, others are None."""
    text = str(value)
    count = len(text) // width
    out = []
    for index in range(count):
        if (valid >> index) & 1:
            out.append(int(text[len(text) - width * (index + 1):len(text) - width * index], 2))
        else:
            out.append(None)
    return out


class Event:
    def __init__(self, number, slot, links, cfg, calibration=False):
        self.number = number
        self.slot = slot
        self.links = links
        self.calibration = calibration
        self.timing = cfg.time_mode != TIME_OFF
        self.decision = decide(links, cfg, calibration)
        self.blocks = [block_beats(b, links, self.timing) for b in range(BUILDERS)]


class Bench:
    """Readout inputs and output handler around the event builder, one call per cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.cfg = Config()
        self.refuse = 0.3
        self.periodic = False
        self.take = 0.75
        self.frozen = False
        self.returns = {}
        self.reset_model()
        self.events_made = 0
        self.decided = 0
        self.blocks_done = 0
        self.releases = 0
        self.first_request = [None] * BUILDERS
        self.length_seen = [None] * BUILDERS
        self.stream_start = [None] * BUILDERS
        self.stream_cycles = [None] * BUILDERS

    def reset_model(self):
        self.slots = [None] * SLOTS
        self.head = 0
        self.count = 0
        self.closes = {}
        self.link_free = [0] * LINKS
        self.bcasts = deque()
        self.timed = 0
        self.calibrations = 0
        self.expect_decisions = deque()
        self.expect_blocks = [deque() for _ in range(BUILDERS)]
        self.current = [None] * BUILDERS
        self.meta_slot = None
        self.slot_changed = True

    async def start(self):
        await start_in_reset(self.dut, (
            "tcd_timing", "csr_readout_cfg", "l1b_rin_bcast", "l1b_rin_bcast_valid",
            "rin_evb_close", "rin_evb_close_valid", "rin_evb_meta",
            "rin_evb_rd_gnt", "rin_evb_rd_valid", "rin_evb_rd_data", "rin_evb_rd_double",
            "out_build_decision_pop", "out_build_len_pop", "out_build_beat_ready"))
        await FallingEdge(self.dut.clk)

    def set_config(self, cfg):
        self.cfg = cfg
        self.dut.csr_readout_cfg.value = readout_cfg(cfg)

    # events

    def free(self):
        return self.count < SLOTS

    def add_event(self, links, spread=40, early=(), soonest=2, calibration=False):
        slot = (self.head + self.count) % SLOTS
        self.count += 1
        event = Event(self.events_made, slot, links, self.cfg, calibration)
        self.events_made += 1
        self.slots[slot] = event
        self.slot_changed = True
        # the slot is broadcast no later than the cycle of its first close
        self.bcasts.append(bcast_word(slot, self.cfg.time_mode, calibration))
        self.calibrations += int(calibration)
        bcast_cycle = self.cycle + len(self.bcasts) - 1
        self.timed += int(event.timing)
        self.expect_decisions.append(event)
        if not event.decision["reject"]:
            for b in range(BUILDERS):
                self.expect_blocks[b].append((event.number, event.blocks[b]))
        for index, link in enumerate(links):
            row = index // 8
            offset = self.rng.randrange(spread + 1)
            if row in early:
                offset = self.rng.randrange(4)
            elif early:
                offset += 3 * spread
            when = max(self.cycle + soonest + offset, self.link_free[index], bcast_cycle)
            while (when, index) in self.closes:
                when += 1
            self.closes[(when, index)] = close_word(slot, link)
            self.link_free[index] = when + (OK_CLOSE_GAP if link.status == OK else 1)
        return event

    # one cycle, driven just after the rising edge

    async def step(self, resync=False):
        dut = self.dut
        cycle = self.cycle

        dut.tcd_timing.value = int(resync) << RESYNC_BIT

        # one slot broadcast a cycle
        dut.l1b_rin_bcast_valid.value = int(bool(self.bcasts))
        if self.bcasts:
            dut.l1b_rin_bcast.value = self.bcasts.popleft()

        # closes of this cycle, none in a resync cycle
        valid = 0
        word = 0
        for index in range(LINKS):
            close = self.closes.pop((cycle, index), None)
            if close is not None and not resync:
                valid |= 1 << index
                word |= close << (CLOSE_W * index)
        dut.rin_evb_close_valid.value = valid
        if valid:
            dut.rin_evb_close.value = word

        # link results of the slot each builder looks at
        meta_slot = int(dut.evb_rin_meta_slot.value)
        if meta_slot != self.meta_slot or self.slot_changed:
            self.meta_slot = meta_slot
            meta = 0
            for index in range(LINKS):
                slot = (meta_slot >> (3 * (index // 8))) & 7
                event = self.slots[slot]
                if event is not None:
                    meta |= meta_word(event.links[index]) << (META_W * index)
            dut.rin_evb_meta.value = meta
            self.slot_changed = False

        # derandomizer reads
        request = int(dut.evb_rin_rd_req.value)
        grant = 0
        if request:
            slots = int(dut.evb_rin_rd_slot.value)
            entries = int(dut.evb_rin_rd_entry.value)
            for index in range(LINKS):
                if (request >> index) & 1:
                    builder = index // 8
                    if self.first_request[builder] is None:
                        self.first_request[builder] = cycle
                    if self.periodic:
                        # a packet of kept channels writes every third cycle
                        if (cycle + index) % 3 == 0:
                            continue
                    elif self.rng.random() < self.refuse:
                        continue
                    grant |= 1 << index
                    slot = (slots >> (3 * index)) & 7
                    entry = (entries >> (5 * index)) & 31
                    event = self.slots[slot]
                    assert event is not None, f"read of free slot {slot} on link {index}"
                    link = event.links[index]
                    assert link.status == OK and entry < len(link.entries), \
                        f"read of entry {entry} of link {index} slot {slot}"
                    self.returns.setdefault(cycle + 2, []).append(
                        (index, entry_word(link.entries[entry]), int(link.doubles[entry])))
        dut.rin_evb_rd_gnt.value = grant
        rd_valid = 0
        rd_double = 0
        rd_data = 0
        for index, data, double in self.returns.pop(cycle, []):
            rd_valid |= 1 << index
            rd_double |= double << index
            rd_data |= data << (ENTRY_W * index)
        dut.rin_evb_rd_valid.value = rd_valid
        dut.rin_evb_rd_double.value = rd_double
        if rd_valid:
            dut.rin_evb_rd_data.value = rd_data

        # release of the oldest slot
        if int(dut.evb_release.value):
            assert self.count > 0, "release with no slot allocated"
            assert self.slots[self.head] is not None, "release of a free slot"
            self.slots[self.head] = None
            self.head = (self.head + 1) % SLOTS
            self.count -= 1
            self.releases += 1
            self.slot_changed = True

        if resync:
            self.do_resync()
            self.resync_outputs()
        else:
            self.output_side()

        await ReadOnly()
        self.settled()
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.cycle += 1

    def output_side(self):
        dut = self.dut
        take = not self.frozen
        pop = 0
        if int(dut.build_out_decision_valid.value) and take and self.rng.random() < self.take:
            assert self.expect_decisions, "decision with no event"
            event = self.expect_decisions.popleft()
            got = decision_fields(int(dut.build_out_decision.value))
            assert got == event.decision, \
                f"event {event.number} decision\n got {got}\n exp {event.decision}"
            self.decided += 1
            pop = 1
        dut.out_build_decision_pop.value = pop

        len_valid = int(dut.build_out_len_valid.value)
        beat_valid = int(dut.build_out_beat_valid.value)
        lengths = fields(dut.build_out_len.value, 8, len_valid)
        beats = fields(dut.build_out_beat.value, 128, beat_valid)
        len_pop = 0
        ready = 0
        for b in range(BUILDERS):
            if (len_valid >> b) & 1 and self.length_seen[b] is None:
                self.length_seen[b] = self.cycle
            if self.current[b] is None:
                if (len_valid >> b) & 1 and take and self.rng.random() < self.take:
                    assert self.expect_blocks[b], f"builder {b} published an unexpected block"
                    number, expected = self.expect_blocks[b].popleft()
                    length = lengths[b]
                    assert length == len(expected), \
                        f"builder {b} event {number} length {length} != {len(expected)}"
                    self.current[b] = (number, expected, [])
                    self.stream_start[b] = self.cycle
                    len_pop |= 1 << b
            elif take and self.rng.random() < self.take:
                ready |= 1 << b
                if (beat_valid >> b) & 1:
                    number, expected, got = self.current[b]
                    got.append(beats[b])
                    if len(got) == len(expected):
                        for k, (g, e) in enumerate(zip(got, expected)):
                            assert g == e, (f"builder {b} event {number} beat {k}\n"
                                            f" got {g:032x}\n exp {e:032x}")
                        self.current[b] = None
                        self.blocks_done += 1
                        self.stream_cycles[b] = self.cycle + 1 - self.stream_start[b]
        dut.out_build_len_pop.value = len_pop
        dut.out_build_beat_ready.value = ready

    def resync_outputs(self):
        dut = self.dut
        dut.out_build_decision_pop.value = 0
        dut.out_build_len_pop.value = 0
        dut.out_build_beat_ready.value = 0

    def settled(self):
        """Reads outputs that depend on this cycle's inputs."""

    def do_resync(self):
        self.reset_model()

    async def reset(self, cycles=3):
        """Reset in the middle of traffic, the readout inputs reset with the builder."""
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("l1b_rin_bcast_valid", "rin_evb_close_valid", "rin_evb_rd_gnt",
                     "rin_evb_rd_valid",
                     "out_build_decision_pop", "out_build_len_pop", "out_build_beat_ready"):
            getattr(dut, name).value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            self.cycle += 1
        self.returns = {}
        self.reset_model()
        dut.rst_n.value = 1

    def beats_held(self):
        held = []
        for b in range(BUILDERS):
            total = sum(len(blk) for _, blk in self.expect_blocks[b])
            held.append(total)
        return held

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000):
        for _ in range(limit):
            if (self.count == 0 and not self.expect_decisions and not self.closes
                    and all(not q for q in self.expect_blocks)
                    and all(c is None for c in self.current)):
                await self.idle(8)
                return
            await self.step()
        raise AssertionError(f"no drain: {self.count} slots, {len(self.expect_decisions)} "
                             f"decisions, blocks {[len(q) for q in self.expect_blocks]}")

    async def traffic(self, events, gap=(0, 60), **kwargs):
        made = 0
        wait = 0
        while made < events:
            if wait <= 0 and self.free():
                style = kwargs.get("style", "mixed")
                bad = kwargs.get("bad_rate", 0.05)
                early = ()
                if self.rng.random() < kwargs.get("early_rate", 0.0):
                    early = (self.rng.randrange(BUILDERS),)
                if "time_modes" in kwargs:
                    self.cfg.time_mode = self.rng.choice(kwargs["time_modes"])
                timing = self.cfg.time_mode != TIME_OFF
                calibration = False
                if "cal_rate" in kwargs:
                    calibration = self.rng.random() < kwargs["cal_rate"]
                self.add_event(random_event(self.rng, style, bad, timing), early=early,
                               calibration=calibration)
                made += 1
                wait = self.rng.randint(*gap)
            wait -= 1
            await self.step()


WATCH = {"abort": 0, "skip": 0, "odd start": 0, "even start": 0, "odd timed start": 0}


async def watch_builders(dut):
    """Counts builder cases so that a run shows it reached them."""
    for key in WATCH:
        WATCH[key] = 0
    builds = [dut.g_builder[b].u_build for b in range(BUILDERS)]
    while True:
        await FallingEdge(dut.clk)
        for u in builds:
            WATCH["abort"] += int(u.abort.value)
            WATCH["skip"] += int(u.skip.value)
            if int(u.load.value):
                odd = int(u.fifo_build_base.value) & 1
                WATCH["odd start" if odd else "even start"] += 1
                WATCH["odd timed start"] += odd & int(u.timing_q.value)


def filter_config(rng, enable=1):
    lo = rng.randrange(0, 400000)
    return Config(enable=enable, minimum=lo, maximum=lo + rng.randrange(100000, 2000000),
                  pedestal=rng.randrange(0, 300), thr_loss=rng.randrange(0, 300))


@cocotb.test(timeout_time=30, timeout_unit="us")
async def random_traffic(dut):
    """Mixed events with errors, filter rejects, refused reads and output backpressure."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    bench.set_config(filter_config(bench.rng))
    seen = cocotb.start_soon(watch_builders(dut))
    await bench.traffic(60, gap=(0, 80), early_rate=0.3, bad_rate=0.03)
    await bench.drain()
    seen.cancel()
    seen = WATCH
    dut._log.info(f"builder cases {seen}")
    assert seen["abort"] and seen["skip"] and seen["odd start"] and seen["even start"]
    assert bench.releases == 60 and bench.decided == 60
    published = bench.blocks_done // BUILDERS
    dut._log.info(f"{published} events published, {60 - published} rejected")
    assert 3 < published < 57, "too few rejects or accepts to be a test"


@cocotb.test(timeout_time=30, timeout_unit="us")
async def timing_traffic(dut):
    """Events with and without timing words side by side, with errors, rejects and backpressure."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 7)
    await bench.start()
    bench.set_config(filter_config(bench.rng))
    seen = cocotb.start_soon(watch_builders(dut))
    modes = (TIME_OFF, TIME_FLAG, TIME_SUPPRESS, TIME_SUPPRESS_ALT)
    await bench.traffic(60, gap=(0, 60), early_rate=0.3, bad_rate=0.05, time_modes=modes)
    await bench.drain()
    seen.cancel()
    dut._log.info(f"builder cases {WATCH}, {bench.timed} of 60 events with timing")
    assert WATCH["odd timed start"] and WATCH["even start"]
    assert 10 < bench.timed < 60, "too few events with or without timing to be a test"
    assert bench.releases == 60 and bench.decided == 60


@cocotb.test(timeout_time=30, timeout_unit="us")
async def reject_under_backpressure(dut):
    """With the output stopped, rejected events still release their slots."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 1)
    await bench.start()
    bench.set_config(Config(enable=1, minimum=(1 << 28) - 2, maximum=(1 << 28) - 1))
    bench.frozen = True
    await bench.traffic(20, gap=(0, 10), style="dense", bad_rate=0.0)
    for _ in range(3000):
        if bench.releases == 20:
            break
        await bench.step()
    assert bench.releases == 20, f"{bench.releases} releases with the output stopped"
    assert int(dut.evb_occupancy.value) == 0
    bench.frozen = False
    await bench.drain()
    assert bench.blocks_done == 0 and bench.decided == 20


@cocotb.test(timeout_time=30, timeout_unit="us")
async def calibration_never_rejected(dut):
    """A window that nothing passes rejects every complete event but the calibration ones."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 2)
    await bench.start()
    bench.set_config(Config(enable=1, minimum=(1 << 28) - 2, maximum=(1 << 28) - 1))
    await bench.traffic(40, gap=(0, 40), bad_rate=0.0, cal_rate=0.4)
    await bench.drain()
    assert bench.releases == 40 and bench.decided == 40
    published = bench.blocks_done // BUILDERS
    dut._log.info(f"{bench.calibrations} calibration events, {published} published")
    assert 5 < bench.calibrations < 35, "too few calibration or physics events to be a test"
    assert published == bench.calibrations


async def fill_block_fifo(dut, seed, time_mode):
    bench = Bench(dut, seed)
    await bench.start()
    bench.set_config(Config(enable=0, time_mode=time_mode))
    timing = time_mode != TIME_OFF
    # a row with every channel kept, two beats longer with timing words
    block = 153 + 2 * int(timing)
    bench.frozen = True
    for _ in range(5):
        while not bench.free():
            await bench.step()
        bench.add_event(random_event(bench.rng, "full", 0.0, timing))
        await bench.idle(30)
    for _ in range(2000):
        if bench.releases == 5:
            break
        await bench.step()
    assert bench.releases == 5
    await bench.idle(10)
    held = bench.beats_held()
    occupancy = int(dut.evb_occupancy.value)
    assert occupancy == max(held) == 5 * block, f"occupancy {occupancy}, held {held}"

    # two more do not fit, so their slots stay allocated
    for _ in range(2):
        bench.add_event(random_event(bench.rng, "full", 0.0, timing))
    await bench.idle(800)
    assert bench.releases == 6, f"{bench.releases} releases with a full block FIFO"
    assert int(dut.evb_occupancy.value) == 6 * block
    bench.frozen = False
    await bench.drain()
    assert bench.releases == 7 and bench.blocks_done == 7 * BUILDERS
    assert int(dut.evb_occupancy.value) == 0


@cocotb.test(timeout_time=30, timeout_unit="us")
async def full_block_fifo(dut):
    """Large blocks fill a block FIFO, the builder waits for room, occupancy is exact."""
    await fill_block_fifo(dut, cocotb.RANDOM_SEED + 2, TIME_OFF)


@cocotb.test(timeout_time=30, timeout_unit="us")
async def full_block_fifo_timing(dut):
    """The same with timing words, 155 beats a block."""
    await fill_block_fifo(dut, cocotb.RANDOM_SEED + 6, TIME_SUPPRESS)


@cocotb.test(timeout_time=30, timeout_unit="us")
async def build_rate(dut):
    """A row with every channel kept, from the first read to the published length.

    The second pass refuses one read in three on every link, the most that the
    derandomizer writes can take.
    """
    for periodic, least, time_mode in ((False, 0.85, TIME_OFF), (True, 0.78, TIME_OFF),
                                       (True, 0.78, TIME_FLAG)):
        bench = Bench(dut, cocotb.RANDOM_SEED + 3)
        await bench.start()
        bench.set_config(Config(enable=0, time_mode=time_mode))
        bench.refuse = 0.0
        bench.periodic = periodic
        bench.take = 1.0
        timing = time_mode != TIME_OFF
        block = 153 + 2 * int(timing)
        bench.add_event(random_event(bench.rng, "full", 0.0, timing), spread=0)
        await bench.drain()
        for b in range(BUILDERS):
            cycles = bench.length_seen[b] - bench.first_request[b]
            rate = block / cycles
            dut._log.info(f"writes every third cycle {periodic}, timing {timing}, builder {b}: "
                          f"{block} beats in {cycles} cycles, {rate:.2f} beats per cycle, "
                          f"streamed in {bench.stream_cycles[b]} cycles")
            assert rate > least, f"builder {b} builds {rate:.2f} beats per cycle"
            # the length is taken a cycle ahead of the first beat
            assert bench.stream_cycles[b] <= block + 2, \
                f"builder {b} streamed {block} beats in {bench.stream_cycles[b]} cycles"


@cocotb.test(timeout_time=30, timeout_unit="us")
async def resync_in_traffic(dut):
    """Resync with blocks written, published and in transfer, then clean traffic from slot 0."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 4)
    await bench.start()
    bench.set_config(filter_config(bench.rng))
    for _ in range(3):
        await bench.traffic(bench.rng.randrange(6, 14), gap=(0, 30), early_rate=0.5)
        await bench.idle(bench.rng.randrange(0, 120))
        await bench.step(resync=True)
        await bench.step()
        assert int(dut.build_out_decision_valid.value) == 0
        assert int(dut.build_out_len_valid.value) == 0
        assert int(dut.evb_occupancy.value) == 0
    released = bench.releases
    await bench.traffic(20, gap=(0, 60), early_rate=0.3)
    await bench.drain()
    assert bench.releases - released == 20


@cocotb.test(timeout_time=30, timeout_unit="us")
async def reset_in_traffic(dut):
    """Reset with blocks in every state, then a close in the first cycle after it."""
    bench = Bench(dut, cocotb.RANDOM_SEED + 5)
    await bench.start()
    bench.set_config(filter_config(bench.rng))
    for _ in range(2):
        await bench.traffic(bench.rng.randrange(6, 12), gap=(0, 30), early_rate=0.5)
        await bench.idle(bench.rng.randrange(0, 100))
        await bench.reset()
        assert int(dut.evb_release.value) == 0
        bench.add_event(random_event(bench.rng, "mixed", 0.0), spread=0, soonest=0)
        await bench.step()
        assert int(dut.build_out_decision_valid.value) == 0
        assert int(dut.build_out_len_valid.value) == 0
        assert int(dut.evb_occupancy.value) == 0
    released = bench.releases
    await bench.traffic(15, gap=(0, 60), early_rate=0.3)
    await bench.drain()
    assert bench.releases - released == 16
