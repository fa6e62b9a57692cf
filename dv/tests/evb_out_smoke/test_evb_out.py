import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from fragments import (
    BUILDERS, DECISION, EMPTY, FLUSHED, LOST, NORMAL, beat_words, expected_fragment,
    random_block, random_decision, random_record, trailer_beat,
)
from packing import CAL_MARK, DESC, RECORD, TIMING, array_pack

EVENT_MASK = (1 << 24) - 1


class Event:
    def __init__(self, rng, number, kind, reject, max_block, cal_rng=None):
        self.number = number
        self.kind = kind
        self.desc = dict(renumbered=int(rng.random() < 0.2), event_type=kind, event_number=number,
                         bunch=rng.getrandbits(12), orbit=rng.getrandbits(32),
                         slot=rng.getrandbits(3), record=random_record(rng))
        self.decision = random_decision(rng, reject) if kind == NORMAL else None
        self.blocks = None
        if kind == NORMAL and not reject:
            self.blocks = [random_block(rng, b, rng.randint(1, max_block))
                           for b in range(BUILDERS)]
        self.flush_cycle = None
        # a calibration mark on some normal and empty events, never on a rejected one, drawn from
        # its own generator so that the other stimulus stays as it was
        if cal_rng is not None and kind in (NORMAL, EMPTY) and not reject and cal_rng.random() < 0.3:
            mark = dict(calibration=1, step=cal_rng.getrandbits(3), pulse=cal_rng.getrandbits(8),
                        amplitude=cal_rng.getrandbits(12))
            self.desc["cal_mark"] = mark
            self.desc["cal"] = CAL_MARK.pack(**mark)

    def shown(self, now):
        """The descriptor as the latency buffer shows it in cycle `now`."""
        if self.flush_cycle is not None and self.flush_cycle <= now:
            # the handler must ignore whatever else a flushed descriptor holds
            return dict(self.desc, event_type=FLUSHED)
        return self.desc

    def packed(self, now):
        desc = self.shown(now)
        return DESC.pack(**dict(desc, record=RECORD.pack(**desc["record"])))

    def expected(self, now):
        """Fragment for a pop in cycle `now`, against the descriptor the handler took."""
        if self.flush_cycle is not None and self.flush_cycle < now:
            return expected_fragment(dict(self.desc, event_type=FLUSHED))
        return expected_fragment(self.desc, self.decision, self.blocks)


class Bench:
    def __init__(self, dut, seed, ready_chance=0.75, beat_chance=0.8, event_chance=0.025,
                 max_block=12, mix=(6, 2, 2, 1), resyncs=()):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cal_rng = random.Random(seed + 1000)
        self.ready_chance = ready_chance
        self.beat_chance = beat_chance
        self.event_chance = event_chance
        self.max_block = max_block
        self.mix = mix
        self.resyncs = set(resyncs)
        self.now = 0
        self.next_number = 0
        self.pending = deque()
        self.head_visible = 0
        self.decisions = deque()
        self.lengths = [deque() for _ in range(BUILDERS)]
        self.beats = [deque() for _ in range(BUILDERS)]
        self.expected = deque()
        self.fragments = []
        self.current = []
        self.accept_cycles = []
        self.truncated = 0
        self.generated = 0
        self.resync_cases = {}

    # stimulus
    def add_event(self):
        normal, empty, reject, lost = self.mix
        kind = self.rng.choices([NORMAL, EMPTY, LOST, "reject"], [normal, empty, lost, reject])[0]
        reject = kind == "reject"
        if reject:
            kind = NORMAL
        event = Event(self.rng, self.next_number, kind, reject, self.max_block, self.cal_rng)
        self.next_number = (self.next_number + 1) & EVENT_MASK
        self.pending.append(event)
        self.generated += 1
        if kind == NORMAL:
            decided = self.now + self.rng.randint(1, 40)
            self.decisions.append((event.decision, decided))
            if event.blocks:
                for builder, block in enumerate(event.blocks):
                    published = decided + self.rng.randint(0, 20)
                    self.lengths[builder].append((len(block), published))
                    self.beats[builder].extend((beat, published) for beat in block)

    def flush(self):
        for event in self.pending:
            if event.flush_cycle is None:
                event.flush_cycle = self.now
        self.next_number = 0

    def drive(self):
        dut = self.dut
        resync = self.now in self.resyncs
        if resync:
            self.flush()
        dut.tcd_timing.value = TIMING.pack(resync=int(resync))

        head = self.pending[0] if self.pending else None
        if head is not None and self.now >= self.head_visible:
            dut.l1b_evb_desc.value = head.packed(self.now)
            dut.l1b_evb_desc_valid.value = 1
        else:
            dut.l1b_evb_desc.value = self.rng.getrandbits(DESC.width)
            dut.l1b_evb_desc_valid.value = 0

        if self.decisions and self.decisions[0][1] <= self.now:
            dut.build_out_decision.value = DECISION.pack(**self.decisions[0][0])
            dut.build_out_decision_valid.value = 1
        else:
            dut.build_out_decision.value = self.rng.getrandbits(DECISION.width)
            dut.build_out_decision_valid.value = 0

        len_valid, lens, beat_valid, beats = 0, [], 0, []
        for builder in range(BUILDERS):
            queue = self.lengths[builder]
            if queue and queue[0][1] <= self.now:
                len_valid |= 1 << builder
                lens.append(queue[0][0])
            else:
                lens.append(self.rng.getrandbits(8))
            queue = self.beats[builder]
            if queue and queue[0][1] <= self.now and self.rng.random() < self.beat_chance:
                beat_valid |= 1 << builder
                beats.append(queue[0][0])
            else:
                beats.append(self.rng.getrandbits(128))
        dut.build_out_len_valid.value = len_valid
        dut.build_out_len.value = array_pack(lens, 8)
        dut.build_out_beat_valid.value = beat_valid
        dut.build_out_beat.value = array_pack(beats, 128)
        dut.m_axis_tready.value = int(self.rng.random() < self.ready_chance)
        return resync, len_valid, beat_valid

    def sample(self, resync, len_valid, beat_valid):
        dut = self.dut
        desc_pop = int(dut.evb_l1b_desc_pop.value)
        decision_pop = int(dut.out_build_decision_pop.value)
        len_pop = int(dut.out_build_len_pop.value)
        beat_ready = int(dut.out_build_beat_ready.value)
        taken = beat_ready & beat_valid
        assert not (resync and (decision_pop or len_pop or taken)), \
            f"builder queue popped in resync cycle {self.now}"

        if resync:
            self.classify_resync(desc_pop)
        if desc_pop:
            assert int(dut.l1b_evb_desc_valid.value), f"pop without a descriptor at {self.now}"
            event = self.pending.popleft()
            self.expected.append(event.expected(self.now))
            self.head_visible = self.now + 1 + self.rng.randint(0, 2)
        if decision_pop:
            assert self.decisions and self.decisions[0][1] <= self.now
            self.decisions.popleft()
        for builder in range(BUILDERS):
            if len_pop >> builder & 1:
                assert len_valid >> builder & 1
                self.lengths[builder].popleft()
            if taken >> builder & 1:
                self.beats[builder].popleft()

        if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value):
            self.current.append(int(dut.m_axis_tdata.value))
            self.accept_cycles.append(self.now)
            if int(dut.m_axis_tlast.value):
                self.check_fragment(self.current)
                self.current = []

        if resync:
            self.decisions.clear()
            for builder in range(BUILDERS):
                self.lengths[builder].clear()
                self.beats[builder].clear()

    def classify_resync(self, desc_pop):
        """Which part of a fragment the stream shows in a resync cycle."""
        valid = int(self.dut.m_axis_tvalid.value)
        if valid and int(self.dut.m_axis_tlast.value):
            case = "trailer"
        elif desc_pop:
            case = "header first cycle"
        elif valid and not self.current:
            case = "header held"
        elif valid:
            case = "body"
        elif self.current:
            case = "gap"
        else:
            case = "idle"
        self.resync_cases[case] = self.resync_cases.get(case, 0) + 1

    def check_fragment(self, beats):
        index = len(self.fragments)
        assert self.expected, f"fragment {index} without a popped descriptor"
        expected = self.expected.popleft()
        trailer = beat_words(beats[-1])
        truncated = trailer[2] & 1
        if truncated:
            self.truncated += 1
            sent = beats[:-1]
            assert sent and sent == expected[:len(sent)], \
                f"truncated fragment {index} is not a prefix of its expected beats"
            assert beats[-1] == trailer_beat(sent, truncated=True), \
                f"truncated trailer of fragment {index}: {trailer}"
        else:
            for position, (got, want) in enumerate(zip(beats, expected)):
                assert got == want, (f"fragment {index} beat {position}: "
                                     f"{beat_words(got)} != {beat_words(want)}")
            assert len(beats) == len(expected), \
                f"fragment {index}: {len(beats)} beats, expected {len(expected)}"
        self.fragments.append((beats, self.accept_cycles))
        self.accept_cycles = []

    async def step(self, generate):
        await FallingEdge(self.dut.clk)
        if generate and self.rng.random() < self.event_chance:
            self.add_event()
        resync, len_valid, beat_valid = self.drive()
        await ReadOnly()
        self.sample(resync, len_valid, beat_valid)
        self.now += 1

    async def run(self, cycles, drain=20000):
        for _ in range(cycles):
            await self.step(True)
        for _ in range(drain):
            if not self.pending and not self.expected and not self.current:
                break
            await self.step(False)
        assert not self.pending and not self.expected, \
            f"{len(self.pending)} descriptors and {len(self.expected)} fragments left"
        assert len(self.fragments) == self.generated, \
            f"{self.generated} events gave {len(self.fragments)} fragments"


def idle_inputs(dut):
    dut.tcd_timing.value = 0
    dut.l1b_evb_desc_valid.value = 0
    dut.l1b_evb_desc.value = 0
    dut.build_out_decision_valid.value = 0
    dut.build_out_decision.value = 0
    dut.build_out_timing.value = 0
    dut.build_out_len_valid.value = 0
    dut.build_out_len.value = 0
    dut.build_out_beat_valid.value = 0
    dut.build_out_beat.value = 0
    dut.m_axis_tready.value = 0


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2.604, unit="ns").start())
    dut.rst_n.value = 0
    idle_inputs(dut)
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def seed():
    return int(cocotb.RANDOM_SEED)


@cocotb.test(timeout_time=130, timeout_unit="us")
async def test_fragments(dut):
    """Every fragment type under backpressure and builder stalls."""
    await start(dut)
    bench = Bench(dut, seed())
    await bench.run(8000)
    kinds = {beat_words(beats[0])[1] >> 29 for beats, _ in bench.fragments}
    assert kinds >= {0, 1, 2, 3}, f"fragment types seen: {sorted(kinds)}"


@cocotb.test(timeout_time=130, timeout_unit="us")
async def test_long_blocks(dut):
    """Blocks up to the largest size, with heavy backpressure."""
    await start(dut)
    bench = Bench(dut, seed() + 1, ready_chance=0.4, max_block=160, event_chance=0.002,
                  mix=(1, 0, 0, 0))
    await bench.run(6000, drain=20000)


@cocotb.test(timeout_time=130, timeout_unit="us")
async def test_full_rate(dut):
    """One beat per cycle inside a fragment when the stream and builders never stall."""
    await start(dut)
    bench = Bench(dut, seed() + 2, ready_chance=1.0, beat_chance=1.0, event_chance=0.008,
                  mix=(1, 0, 0, 0), max_block=40)
    await bench.run(4000)
    for beats, cycles in bench.fragments:
        assert cycles[-1] - cycles[0] == len(beats) - 1, \
            f"fragment of {len(beats)} beats took {cycles[-1] - cycles[0] + 1} cycles"
    gaps = [later[1][0] - earlier[1][-1] for earlier, later
            in zip(bench.fragments, bench.fragments[1:])]
    dut._log.info("%d fragments, shortest gap between fragments %d cycles",
                  len(bench.fragments), min(gaps))


@cocotb.test(timeout_time=130, timeout_unit="us")
async def test_resync(dut):
    """Resyncs under traffic truncate the fragment in transmission and flush the rest."""
    await start(dut)
    rng = random.Random(seed() + 3)
    resyncs = sorted(rng.sample(range(200, 9000), 60))
    # pairs in consecutive cycles and one crossing apart
    resyncs += [9200, 9201, 9400, 9408]
    bench = Bench(dut, seed() + 3, event_chance=0.08, max_block=30, resyncs=resyncs)
    await bench.run(9600)
    dut._log.info("resync cases %s", bench.resync_cases)
    for case in ("trailer", "header first cycle", "body", "gap", "idle"):
        assert bench.resync_cases.get(case), f"no resync with the stream in case {case}"
    assert bench.truncated >= 10, f"only {bench.truncated} truncated fragments"
    flushed = sum(beat_words(beats[0])[1] >> 29 == FLUSHED for beats, _ in bench.fragments)
    assert flushed >= 10, f"only {flushed} flushed fragments"


@cocotb.test(timeout_time=130, timeout_unit="us")
async def test_reset_mid_fragment(dut):
    """Reset while a fragment is sent, then a clean run right after."""
    await start(dut)
    bench = Bench(dut, seed() + 4, event_chance=0.1, mix=(1, 0, 0, 0), max_block=30)
    for _ in range(3000):
        await bench.step(True)
        if bench.current and len(bench.current) > 3:
            break
    assert bench.current, "no fragment in transmission"
    # the neighbours are reset with the handler
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    idle_inputs(dut)
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.m_axis_tvalid.value) == 0
        assert int(dut.evb_l1b_desc_pop.value) == 0
    dut.rst_n.value = 1
    bench = Bench(dut, seed() + 5)
    bench.head_visible = 0
    await bench.step(True)
    assert int(dut.m_axis_tvalid.value) == 0, "beat presented in the cycle reset ends"
    await bench.run(3000)
    assert bench.fragments, "no fragment after reset"
