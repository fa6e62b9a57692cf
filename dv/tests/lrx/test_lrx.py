import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

MARKER = 0xBC
RECORD = [("unlocked", 1), ("error", 1), ("bc0", 1), ("bunch", 12)] + [
    (f"strip{k}", 14) for k in reversed(range(5))
]
UNLOCKED = dict(unlocked=1, error=0, bc0=0, bunch=0, **{f"strip{k}": 0 for k in range(5)})


def unpack(layout, value):
    fields = {}
    for name, width in reversed(layout):
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def crc16(words):
    crc = 0xFFFF
    for word in words:
        for index in reversed(range(32)):
            feedback = ((crc >> 15) ^ (word >> index)) & 1
            crc = (crc << 1) & 0xFFFF
            if feedback:
                crc ^= 0x1021
    return crc


def frame(bunch, bc0, strips):
    words = [(MARKER << 24) | (bc0 << 12) | bunch] + [s & 0x3FFF for s in strips] + [0]
    return words + [crc16(words)]


def solve_gf2(columns, target, unknowns):
    """Any x with sum of columns[i] over the set bits i of x equal to target, over GF(2)."""
    basis = {}
    for index in range(unknowns):
        value, combo = columns[index], 1 << index
        for bit in sorted(basis, reverse=True):
            if value >> bit & 1:
                value ^= basis[bit][0]
                combo ^= basis[bit][1]
        if value:
            basis[value.bit_length() - 1] = (value, combo)
    value, combo = target, 0
    for bit in sorted(basis, reverse=True):
        if value >> bit & 1:
            value ^= basis[bit][0]
            combo ^= basis[bit][1]
    return None if value else combo


def double_framing(rng):
    """Eight words that give a good frame at two positions four words apart."""
    while True:
        words = [rng.getrandbits(14) for _ in range(8)]
        words[0] |= MARKER << 24
        words[4] |= MARKER << 24

        def residual(x):
            trial = list(words)
            for slot in range(3):
                trial[1 + slot] ^= (x >> (16 * slot)) & 0xFFFF
            trial[7] = crc16(trial[:7])
            return crc16(trial[4:8] + trial[:3]) ^ (trial[3] & 0xFFFF), trial

        base, _ = residual(0)
        columns = [residual(1 << bit)[0] ^ base for bit in range(48)]
        x = solve_gf2(columns, base, 48)
        if x is not None:
            value, trial = residual(x)
            assert value == 0
            return trial


class LinkModel:
    """Receiver as specified: every frame ending at a valid word is judged."""

    def __init__(self):
        self.words = []
        self.counts = [0] * 8
        self.locked = False
        self.position = 0
        self.bad = 0

    def word(self, value, unlock_count):
        self.words.append(value)
        k = len(self.words) - 1
        position = k % 8
        good = False
        if k >= 7:
            window = self.words[k - 7:k + 1]
            good = (window[0] >> 24) == MARKER and crc16(window[:7]) == (window[7] & 0xFFFF)
        self.counts[position] = min(self.counts[position] + 1, 3) if good else 0
        limit = unlock_count or 1
        record, events = None, set()
        if self.locked and position == self.position:
            if good:
                self.bad = 0
                record = self.good_record(window)
            else:
                self.bad += 1
                events.add("bad_frame")
                record = dict(UNLOCKED, unlocked=0, error=1)
                if self.bad >= limit:
                    self.locked = False
                    self.bad = 0
                    record["unlocked"] = 1
                    events.add("lock_lost")
        elif good and self.counts[position] == 3:
            self.locked = True
            self.position = position
            self.bad = 0
            record = self.good_record(window)
        return record, events

    @staticmethod
    def good_record(window):
        record = dict(unlocked=0, error=0, bc0=(window[0] >> 12) & 1, bunch=window[0] & 0xFFF)
        for k in range(5):
            record[f"strip{k}"] = window[1 + k] & 0x3FFF
        return record


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = LinkModel()
        self.unlock_count = 4
        self.pending = {}
        self.cycle = 0
        self.held = dict(UNLOCKED)
        self.records = []
        self.unlocks = 0

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.tl_lrx_valid.value = 0
        dut.tl_lrx_data.value = 0
        dut.csr_lrx_cfg.value = self.unlock_count
        Clock(dut.clk, 2, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def tick(self, value=None):
        dut = self.dut
        dut.csr_lrx_cfg.value = self.unlock_count
        dut.tl_lrx_valid.value = int(value is not None)
        dut.tl_lrx_data.value = value or 0
        if value is not None:
            record, events = self.model.word(value, self.unlock_count)
            self.pending[self.cycle + 2] = (record, events, self.model.locked)
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.check()

    def check(self):
        dut = self.dut
        record, events, locked = self.pending.pop(self.cycle, (None, set(), None))
        valid = int(dut.lrx_bxa_rec_valid.value)
        assert valid == (record is not None), f"cycle {self.cycle}: record valid {valid}, expected {record}"
        if record is not None:
            self.held = record
            self.records.append(record)
        got = unpack(RECORD, int(dut.lrx_bxa_rec.value))
        assert got == self.held, f"cycle {self.cycle}: record {got} != {self.held}"
        got_events = int(dut.lrx_csr_events.value)
        expected_events = (int("bad_frame" in events) << 2) | (int("lock_lost" in events) << 1)
        assert got_events == expected_events, f"cycle {self.cycle}: events {got_events:03b} != {events}"
        self.unlocks += "lock_lost" in events
        if locked is not None:
            assert int(dut.lrx_csr_locked.value) == int(locked), f"cycle {self.cycle}: locked"

    async def send(self, words, gap_chance=0.0):
        for value in words:
            while self.rng.random() < gap_chance:
                await self.tick()
            await self.tick(value)

    async def drain(self):
        for _ in range(4):
            await self.tick()

    def frames(self, count, first_bunch=0):
        words = []
        for n in range(count):
            bunch = (first_bunch + n) % 64
            strips = [self.rng.getrandbits(14) for _ in range(5)]
            words += frame(bunch, int(bunch == 0), strips)
        return words


@cocotb.test(timeout_time=100, timeout_unit="us")
async def lock_errors_and_slip(dut):
    rng = random.Random(int(cocotb.RANDOM_SEED))
    bench = Bench(dut, rng)
    await bench.reset()

    # locks on the third good frame and delivers from then on
    await bench.send(bench.frames(3), gap_chance=0.2)
    await bench.drain()
    assert bench.model.locked and len(bench.records) == 1 and not bench.records[0]["error"]
    await bench.send(bench.frames(10, 3), gap_chance=0.1)

    # a single corrupted frame costs only that frame
    words = bench.frames(3, 13)
    words[8 + 3] ^= 1 << 5
    await bench.send(words)
    await bench.drain()
    assert [r["error"] for r in bench.records[-3:]] == [0, 1, 0]

    # unlock after the programmed number of bad frames
    for unlock_count in (rng.randint(1, 15), 0):
        await bench.tick()
        bench.unlock_count = unlock_count
        await bench.send(bench.frames(4, 20))
        words = bench.frames(unlock_count or 1, 24)
        for n in range(unlock_count or 1):
            words[8 * n + 7] ^= 0x100
        before = bench.unlocks
        await bench.send(words)
        await bench.drain()
        assert bench.unlocks == before + 1 and not bench.model.locked
        assert bench.records[-1]["unlocked"] and bench.records[-1]["error"]

    # a word slip relocks at the end of the fourth clean frame, whatever the unlock count
    await bench.tick()
    bench.unlock_count = 15
    await bench.send(bench.frames(5, 40))
    assert bench.model.locked
    slipped = bench.frames(5, 45)
    del slipped[rng.randint(1, 7)]
    await bench.send(slipped[:7])
    old_position = bench.model.position
    await bench.send(slipped[7:])
    await bench.drain()
    assert bench.model.locked and bench.model.position != old_position


@cocotb.test(timeout_time=100, timeout_unit="us")
async def garbage_with_markers(dut):
    rng = random.Random(100 + int(cocotb.RANDOM_SEED))
    bench = Bench(dut, rng)
    await bench.reset()
    for _ in range(400):
        choice = rng.random()
        if choice < 0.5:
            words = []
            for _ in range(rng.randint(1, 20)):
                value = rng.getrandbits(32)
                if rng.random() < 0.3:
                    value = (MARKER << 24) | (value & 0xFFFFFF)
                elif rng.random() < 0.5:
                    value &= 0xFFFF
                words.append(value)
        elif choice < 0.9:
            words = bench.frames(rng.randint(1, 5), rng.randint(0, 63))
        else:
            # two framings that are both good, with markers in strip words
            words = double_framing(rng) * rng.randint(3, 8)
        # the count is read one cycle after the word
        await bench.tick()
        bench.unlock_count = rng.randint(0, 15)
        await bench.send(words, gap_chance=rng.choice([0.0, 0.1, 0.5]))
    await bench.drain()
    assert len(bench.records) > 100


@cocotb.test(timeout_time=100, timeout_unit="us")
async def reset_in_traffic(dut):
    rng = random.Random(200 + int(cocotb.RANDOM_SEED))
    bench = Bench(dut, rng)
    await bench.reset()
    await bench.send(bench.frames(6), gap_chance=0.1)
    assert bench.model.locked

    # reset in the middle of a frame forgets the lock and the history
    words = bench.frames(12, 6)
    await bench.send(words[:rng.randint(1, 7)])
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.lrx_csr_locked.value) == 0 and int(dut.lrx_bxa_rec_valid.value) == 0
    dut.rst_n.value = 1
    bench.model = LinkModel()
    bench.pending.clear()
    bench.held = dict(UNLOCKED)

    # a word in the first cycle after reset counts as word 0
    await bench.send(words[8:])
    await bench.drain()
    assert bench.model.locked and bench.records
