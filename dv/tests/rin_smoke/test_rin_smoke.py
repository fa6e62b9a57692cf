import binascii
import random
from collections import Counter, deque

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from packing import pack
from rin_ref import (CHANNELS, ERROR, FLAG_FORCED, FLAG_HIGH_NB, FLAG_LOW, FLAG_MEDIUM, MISSING,
                     OK, SLOTS, TIME_FLAG, TIME_OFF, TIME_SUPPRESS, TIMEOUT, RinRef, TimeSettings,
                     packet)
from unit_reset import start_in_reset

LINK = 5
INJECT_DERAND = 3
# cycles from the trailer on the port to the close, and the largest the specification allows
CLOSE_LATENCY = 6
CLOSE_LATENCY_MAX = 8
LISTED_BITS = 5
EVENT_BITS = ["derand_double", "derand_single", "stray_word", "header_mismatch", "missing",
              "timeout", "length", "crc"]
PACKET_COUNTS = ["crc", "length", "timeout", "missing", "header_mismatch", "stray_word"]
TIME_BITS = 52


def time_value(timing):
    return ((timing.mode << 50) | (timing.low << 42) | (timing.high << 34)
            | (timing.pedestal << 18) | timing.amp_min)


def bcast_value(slot, event, bunch, flags, mode, normal, minimal, timing=None):
    flag_bits = sum(f << (2 * t) for t, f in enumerate(flags))
    zs = ((slot << 134) | (event << 110) | (bunch << 98) | (flag_bits << 34) | (mode << 32)
          | (normal << 16) | minimal)
    # the calibration bit, lowest, is for the event builder and stays clear here
    return ((zs << TIME_BITS) | time_value(timing or TimeSettings())) << 1


def inject_value(target, link, bit_a, bit_b):
    # the codeword select, lowest, concerns the latency buffer only and stays 0
    return pack([(target, 3), (link, 5), (bit_a, 7), (bit_b, 7), (0, 2)])


PULSE = (0, 0.3, 1.0, 0.7, 0.4, 0.2, 0, 0)


def noise_samples(rng, hot=(), shifted=()):
    """Pedestal noise, with pulses on the hot channels, moved by -2 to 2 samples on the
    shifted ones as pile-up from another crossing."""
    samples = []
    for channel in range(CHANNELS):
        base = [max(0, min(0x7FFF, int(rng.gauss(100, 2)))) for _ in range(6)]
        if channel in hot:
            amplitude = rng.randrange(20, 3000)
            shift = rng.choice([-2, -1, 1, 2]) if channel in shifted else 0
            shape = [PULSE[i - shift] if 0 <= i - shift < len(PULSE) else 0 for i in range(6)]
            base = [min(0x7FFF, b + int(amplitude * f)) for b, f in zip(base, shape)]
        samples.append(base)
    return samples


def random_timing(rng):
    return TimeSettings(mode=rng.choice([0, 1, 2, 3]), low=rng.randrange(32, 80),
                        high=rng.randrange(72, 128), pedestal=rng.randrange(90, 110),
                        amp_min=rng.choice([0, rng.randrange(0, 600)]))


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ref = RinRef()
        self.cycle = 0
        self.closes = []
        self.events = Counter()
        self.reads = deque()
        self.granted = deque()
        self.read_data = []
        self.refused = 0
        self.inject_done = 0
        self.inject = 0
        self.force_mask = 0
        self.deferred = None
        self.sequence = 0
        self.word_cycles = []

    def later(self, effective, order, op):
        """Applies op to the reference in the order the unit applies it.

        A word takes effect three cycles after it is on the port, a control in its own
        cycle. Timeout and resync act before a word of the same cycle, broadcast and
        release after it.
        """
        self.sequence += 1
        self.deferred.append(((effective, order, self.sequence), op))

    def settle(self, cycle):
        ready = sorted(d for d in self.deferred if d[0][0] <= cycle)
        self.deferred = [d for d in self.deferred if d[0][0] > cycle]
        for _, op in ready:
            op()

    async def start(self):
        await start_in_reset(self.dut, (
            "tcd_timing", "rl_rin_data", "rl_rin_valid", "csr_rin_force_mask", "csr_inject",
            "l1b_rin_bcast", "l1b_rin_bcast_valid", "l1b_rin_timeout", "l1b_rin_timeout_slot",
            "evb_rin_release", "evb_rin_meta_slot", "evb_rin_rd_req", "evb_rin_rd_slot",
            "evb_rin_rd_entry"))

    async def step(self, word=None, bcast=None, timeout=None, release=False, resync=False,
                   meta_slot=0):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rl_rin_valid.value = int(word is not None)
        if word is not None:
            dut.rl_rin_data.value = word
        dut.l1b_rin_bcast_valid.value = int(bcast is not None)
        if bcast is not None:
            dut.l1b_rin_bcast.value = bcast
        dut.l1b_rin_timeout.value = int(timeout is not None)
        dut.l1b_rin_timeout_slot.value = timeout or 0
        dut.evb_rin_release.value = int(release)
        dut.tcd_timing.value = int(resync) << 1
        dut.csr_rin_force_mask.value = self.force_mask
        dut.csr_inject.value = self.inject
        dut.evb_rin_meta_slot.value = meta_slot
        dut.evb_rin_rd_req.value = int(bool(self.reads))
        if self.reads:
            dut.evb_rin_rd_slot.value, dut.evb_rin_rd_entry.value = self.reads[0]
        await FallingEdge(dut.clk)
        self.sample()
        if self.deferred is not None:
            if word is not None:
                self.later(self.cycle + 3, 1, lambda: self.ref.word(word))
            if timeout is not None:
                self.later(self.cycle, 0, lambda: self.ref.timeout(timeout))
            if resync:
                self.later(self.cycle, 0, self.ref.resync)
            if release:
                self.later(self.cycle, 2, self.ref.release)
            self.settle(self.cycle)
        self.cycle += 1

    def sample(self):
        dut = self.dut
        if dut.rin_evb_rd_gnt.value:
            self.granted.append((self.cycle,) + self.reads.popleft())
        elif dut.evb_rin_rd_req.value:
            self.refused += 1
        if dut.rin_evb_rd_valid.value:
            cycle, slot, entry = self.granted.popleft()
            assert cycle == self.cycle - 2, "read data not two cycles after the grant"
            self.read_data.append((slot, entry, int(dut.rin_evb_rd_data.value),
                                   int(dut.rin_evb_rd_double.value)))
        events = int(dut.rin_csr_events.value)
        listed = events & ((1 << LISTED_BITS) - 1)
        # a close that meets a resync leaves the register but is dropped by the event builder,
        # and the readout input counts nothing for it
        resync = int(dut.tcd_timing.value) >> 1 & 1
        if dut.rin_evb_close_valid.value and resync:
            assert listed == 0, "listed count for a close dropped by the resync"
        elif dut.rin_evb_close_valid.value:
            v = int(dut.rin_evb_close.value)
            self.closes.append((self.cycle, (v >> 33) & 7, (v >> 31) & 3, (v >> 10) & 0x1FFFFF,
                                (v >> 5) & 31, v & 31, listed))
        else:
            assert listed == 0, "listed count without a close"
        for bit, name in enumerate(EVENT_BITS):
            self.events[name] += (events >> (bit + LISTED_BITS)) & 1
        self.inject_done += int(dut.rin_csr_inject_done.value)

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def send(self, words, gap=0.0):
        last = None
        self.word_cycles = []
        for w in words:
            while self.rng.random() < gap:
                await self.step()
            last = self.cycle
            self.word_cycles.append(last)
            await self.step(word=w)
            if self.deferred is None:
                self.ref.word(w)
        return last

    async def broadcast(self, slot, event, bunch, flag, mode=2, normal=140, minimal=110,
                        timing=None):
        flags = [self.rng.randrange(4) for _ in range(32)]
        flags[LINK] = flag
        await self.step(bcast=bcast_value(slot, event, bunch, flags, mode, normal, minimal, timing))
        self.ref.broadcast(slot, event, bunch, flag, mode, normal, minimal, self.force_mask, timing)

    def random_tags(self, count):
        return [(self.rng.getrandbits(24), self.rng.getrandbits(12)) for _ in range(count)]

    async def open_slots(self, tags, **options):
        """Broadcast one tag per slot from slot 0, then let the last broadcast settle."""
        for slot, tag in enumerate(tags):
            await self.broadcast(slot, *tag, **options)
        await self.idle(4)

    async def timeout(self, slot):
        await self.step(timeout=slot)
        self.ref.timeout(slot)

    async def release(self):
        await self.step(release=True)
        self.ref.release()

    async def resync(self):
        await self.step(resync=True)
        self.ref.resync()

    async def meta(self, slot):
        await self.step(meta_slot=slot)
        v = int(self.dut.rin_evb_meta.value)
        return (v >> 52) & 3, (v >> 50) & 3, (v >> 25) & 0x1FFFFFF, v & 0x1FFFFFF

    async def read_all(self):
        self.read_data = []
        wanted = sorted(self.ref.entries)
        self.reads.extend(wanted)
        while self.reads or self.granted:
            await self.step()
        return wanted

    def check_closes(self):
        # Closes of one slot keep their order. A good close waits for its last decision, so
        # it may follow a close of another slot that the reference makes later.
        def by_slot(closes):
            slots = {}
            for close in closes:
                slots.setdefault(close[0], []).append(close)
            return slots
        got = [c[1:] for c in self.closes]
        assert by_slot(got) == by_slot(self.ref.closes), \
            f"closes\n got {got}\n exp {self.ref.closes}"

    def check_counts(self):
        for name in PACKET_COUNTS:
            assert self.events[name] == self.ref.counts[name], \
                f"{name}: got {self.events[name]}, expected {self.ref.counts[name]}"

    async def check_meta(self):
        for slot, s in enumerate(self.ref.slots):
            if s is None or s.state != "closed":
                continue
            got = await self.meta(slot)
            expected = (s.status, s.flag, s.kept_mask, s.late_mask)
            assert got == expected, f"slot {slot} meta {got} expected {expected}"

    async def check_reads(self):
        ok_slots = {c[0] for c in self.ref.closes if c[1] == OK}
        self.ref.entries = {k: v for k, v in self.ref.entries.items() if k[0] in ok_slots}
        wanted = await self.read_all()
        assert len(self.read_data) == len(wanted)
        for (slot, entry, data, double), key in zip(self.read_data, wanted):
            assert (slot, entry) == key
            assert not double, f"double error on {key}"
            expected = self.ref.entries[key]
            assert data == expected, f"entry {key}: {data:#x} != {expected:#x}"
        return len(wanted)

    async def check_all(self):
        self.check_closes()
        self.check_counts()
        await self.check_meta()
        return await self.check_reads()


@cocotb.test(timeout_time=170, timeout_unit="us")
async def clean_packets(dut):
    """Packets in every mode, checked for closes, latency, meta and every entry."""
    assert binascii.crc_hqx(b"123456789", 0xFFFF) == 0x29B1
    bench = Bench(dut, 1)
    await bench.start()
    rng = bench.rng
    # channels 0 to 11 carry the threshold cases below and are never forced
    bench.force_mask = rng.getrandbits(CHANNELS) & rng.getrandbits(CHANNELS) & ~0xFFF
    settings = [(0, 2), (1, 2), (2, 2), (3, 2), (0, 1), (2, 0), (1, 3), (0, 2)]
    tags = []
    for slot, (flag, mode) in enumerate(settings):
        tag = (rng.getrandbits(24), rng.getrandbits(12))
        tags.append(tag)
        await bench.broadcast(slot, *tag, flag=flag, mode=mode)
    await bench.idle(4)
    latencies = []
    for slot, tag in enumerate(tags):
        hot = rng.sample(range(CHANNELS), rng.randrange(0, 6))
        samples = noise_samples(rng, hot)
        # peaks at and just above a threshold, in every sample position
        if slot in (0, 2):
            threshold = 140 if slot == 0 else 110
            for channel in range(12):
                samples[channel] = [100] * 6
                samples[channel][channel % 6] = threshold + channel // 6
        words = packet(*tag, samples)
        last = await bench.send(words, gap=0.3 if slot % 2 else 0.0)
        await bench.idle(12)
        # the last decision retires 7 cycles after its data word is on the port
        expected = max(CLOSE_LATENCY, bench.word_cycles[-2] + 9 - last)
        latencies.append((bench.closes[-1][0] - last, expected))
    assert all(got == expected <= CLOSE_LATENCY_MAX for got, expected in latencies), latencies
    assert any(got == CLOSE_LATENCY_MAX for got, _ in latencies), latencies
    assert all(c[1] == OK for c in bench.ref.closes)
    entries = await bench.check_all()
    assert entries > 25, "too few kept channels to be a test"


@cocotb.test(timeout_time=170, timeout_unit="us")
async def packet_errors(dut):
    """Every packet check of the specification on one link, with ring wrap."""
    bench = Bench(dut, 2)
    await bench.start()
    rng = bench.rng
    next_slot = 0
    open_tags = {}

    async def open_slot():
        nonlocal next_slot
        tag = (rng.getrandbits(24), rng.getrandbits(12))
        slot = next_slot
        next_slot = (next_slot + 1) % SLOTS
        await bench.broadcast(slot, *tag, flag=rng.randrange(4))
        open_tags[slot] = tag
        return slot, tag

    async def release(count):
        for _ in range(count):
            await bench.release()
            await bench.idle(2)

    def samples():
        return noise_samples(rng, rng.sample(range(CHANNELS), 3))

    # crc error, length field, good packet
    slots = [await open_slot() for _ in range(3)]
    await bench.idle(4)
    await bench.send(packet(*slots[0][1], samples(), bad_crc=True))
    await bench.send(packet(*slots[1][1], samples(), length=74))
    await bench.send(packet(*slots[2][1], samples()))
    await bench.idle(10)

    # truncated packet followed at once by a good one, then an early trailer
    slots = [await open_slot() for _ in range(3)]
    await bench.idle(4)
    cut = packet(*slots[0][1], samples())[:40]
    await bench.send(cut + packet(*slots[1][1], samples()))
    early = packet(*slots[2][1], samples())
    await bench.send(early[:30] + early[-1:])
    await bench.idle(10)
    await release(6)

    # a younger match closes the older open slots as missing, across the ring wrap
    slots = [await open_slot() for _ in range(5)]
    await bench.idle(4)
    await bench.send(packet(*slots[3][1], samples(), length=70))
    await bench.idle(10)
    await bench.send(packet(*slots[4][1], samples()))
    await bench.idle(12)
    await release(5)

    # stray words, a long packet, header and bunch mismatches
    slots = [await open_slot() for _ in range(2)]
    await bench.idle(4)
    await bench.send([0x1234, 0x00DA0000])
    await bench.send(packet(*slots[0][1], samples()) + [0x55, 0x66])
    wrong_bunch = (slots[1][1][0], slots[1][1][1] ^ 1)
    await bench.send(packet(*wrong_bunch, samples()))
    await bench.send(packet((slots[1][1][0] + 1) & 0xFFFFFF, slots[1][1][1], samples()))
    await bench.send(packet(*slots[1][1], samples()))
    await bench.idle(10)
    await release(2)

    # two open slots with one tag, the older one fills
    first = await open_slot()
    await bench.broadcast(next_slot, *first[1], flag=1)
    next_slot = (next_slot + 1) % SLOTS
    await bench.idle(4)
    await bench.send(packet(*first[1], samples()))
    await bench.send(packet(*first[1], samples(), bad_crc=True))
    await bench.idle(10)
    await release(2)

    # timeout of an open slot and of the slot being filled
    slots = [await open_slot() for _ in range(3)]
    await bench.idle(4)
    await bench.timeout(slots[0][0])
    await bench.idle(3)
    words = packet(*slots[1][1], samples())
    await bench.send(words[:40])
    await bench.timeout(slots[1][0])
    await bench.send(words[40:])
    await bench.idle(3)
    await bench.timeout(slots[1][0])
    await bench.send(packet(*slots[0][1], samples()))
    await bench.send(packet(*slots[2][1], samples()))
    await bench.idle(12)

    statuses = Counter(c[1] for c in bench.ref.closes)
    assert all(statuses[s] for s in (OK, MISSING, TIMEOUT, ERROR)), statuses
    await bench.check_all()


@cocotb.test(timeout_time=170, timeout_unit="us")
async def resync_drops_everything(dut):
    """Resync mid-packet: nothing closes, old packets miss, the ring starts at 0."""
    bench = Bench(dut, 3)
    await bench.start()
    rng = bench.rng
    tags = bench.random_tags(4)
    await bench.open_slots(tags, flag=0)
    await bench.send(packet(*tags[0], noise_samples(rng, [1])))
    await bench.idle(10)
    await bench.release()
    old = packet(*tags[1], noise_samples(rng, [2]))
    await bench.send(old[:20])
    await bench.resync()
    await bench.send(old[20:])
    await bench.idle(10)
    closes_before = len(bench.closes)
    assert closes_before == 1

    # the new sequence starts at slot 0, and old packets match nothing
    new_tags = [(k, rng.getrandbits(12)) for k in range(3)]
    await bench.open_slots(new_tags, flag=1)
    await bench.send(packet(*tags[2], noise_samples(rng, [3])))
    await bench.send(packet(*new_tags[1], noise_samples(rng, [4, 5])))
    await bench.idle(12)
    assert [c[1:3] for c in bench.closes[closes_before:]] == [(0, MISSING), (1, OK)]

    # a header before the resync drops its packet even if the tag is opened again
    late = packet(*new_tags[2], noise_samples(rng, [6]))
    await bench.send(late[:1])
    await bench.resync()
    await bench.broadcast(0, *new_tags[2], flag=2)
    await bench.idle(2)
    await bench.send(late[1:])
    await bench.idle(12)
    assert len(bench.closes) == closes_before + 2

    # a slot broadcast two cycles after word 1 is still matched
    tag = (7, rng.getrandbits(12))
    words = packet(*tag, noise_samples(rng, [7]))
    await bench.send(words[:1])
    for w in words[1:3]:
        await bench.step(word=w)
    flags = [1] * 32
    await bench.step(word=words[3], bcast=bcast_value(1, *tag, flags, 2, 140, 110))
    bench.ref.broadcast(1, *tag, 1, 2, 140, 110, bench.force_mask)
    for w in words[1:4]:
        bench.ref.word(w)
    await bench.send(words[4:])
    await bench.idle(12)
    assert bench.closes[-1][1:3] == (1, OK)
    assert bench.events["header_mismatch"] == 1
    await bench.check_all()


@cocotb.test(timeout_time=170, timeout_unit="us")
async def resync_in_flight(dut):
    """Resync with a tag in the pipeline, and with closes still queued."""
    bench = Bench(dut, 6)
    await bench.start()
    rng = bench.rng

    async def resync_at(words, offset):
        # word 1 on the port, then resync offset cycles later
        await bench.send(words[:1])
        for w in words[1:1 + offset]:
            await bench.step(word=w)
        await bench.step(word=words[1 + offset], resync=True)
        bench.ref.resync()
        for w in words[1:2 + offset]:
            bench.ref.word(w)
        await bench.send(words[2 + offset:])
        await bench.idle(12)

    tag = (rng.getrandbits(24), rng.getrandbits(12))
    await bench.broadcast(0, *tag, flag=0)
    await bench.idle(4)
    await resync_at(packet(*tag, noise_samples(rng, [1])), 2)
    assert not bench.closes
    assert bench.events["header_mismatch"] == 0

    tags = bench.random_tags(4)
    await bench.open_slots(tags, flag=0)
    await resync_at(packet(*tags[3], noise_samples(rng, [1])), 5)
    assert not bench.closes, "a close queued at the resync came out"

    # a broadcast in the resync cycle belongs to the old sequence and is dropped
    stale = (rng.getrandbits(24), rng.getrandbits(12))
    await bench.step(bcast=bcast_value(0, *stale, [0] * 32, 2, 140, 110), resync=True)
    bench.ref.resync()
    await bench.broadcast(0, *tags[0], flag=0)
    await bench.idle(4)
    await bench.send(packet(*stale, noise_samples(rng, [2])))
    await bench.send(packet(*tags[0], noise_samples(rng, [2])))
    await bench.idle(12)
    bench.check_closes()
    bench.check_counts()
    assert len(bench.closes) == 1
    assert bench.events["header_mismatch"] == 1


@cocotb.test(timeout_time=170, timeout_unit="us")
async def reset_mid_traffic(dut):
    """Reset in the middle of a packet and a burst of closes, used at once after."""
    bench = Bench(dut, 8)
    await bench.start()
    rng = bench.rng
    tags = bench.random_tags(4)
    await bench.open_slots(tags, flag=0)
    words = packet(*tags[3], noise_samples(rng, [1]))
    await bench.send(words[:3])
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await bench.idle(3)
    dut.rst_n.value = 1
    bench.ref = RinRef()
    bench.closes = []
    bench.events = Counter()

    # the first cycle out of reset takes a broadcast, the rest of the old packet is stray
    await bench.broadcast(0, *tags[0], flag=0)
    await bench.send(words[3:])
    await bench.send(packet(*tags[0], noise_samples(rng, [2])))
    await bench.idle(12)
    assert [c[1:3] for c in bench.closes] == [(0, OK)]
    assert bench.events["stray_word"] == len(words) - 3
    await bench.check_all()


@cocotb.test(timeout_time=170, timeout_unit="us")
async def reads_during_writes(dut):
    """Builder reads on every cycle while packets stream in back to back."""
    bench = Bench(dut, 4)
    await bench.start()
    rng = bench.rng
    tags = bench.random_tags(SLOTS)
    await bench.open_slots(tags[:4], flag=1, mode=0)
    for slot in range(4):
        await bench.send(packet(*tags[slot], noise_samples(rng)))
    await bench.idle(10)
    done = dict(bench.ref.entries)
    for slot in range(4, SLOTS):
        await bench.broadcast(slot, *tags[slot], flag=1, mode=0)
    words = []
    for slot in range(4, SLOTS):
        words += packet(*tags[slot], noise_samples(rng))
    keys = sorted(done)
    bench.reads.extend(rng.choice(keys) for _ in range(len(words)))
    await bench.send(words)
    while bench.reads or bench.granted:
        await bench.step()
    await bench.idle(10)
    assert bench.refused >= 4 * CHANNELS, f"only {bench.refused} reads refused"
    for slot, entry, data, double in bench.read_data:
        assert not double
        assert data == done[(slot, entry)], f"entry {(slot, entry)} corrupted by a write"
    bench.check_closes()
    await bench.check_reads()


@cocotb.test(timeout_time=170, timeout_unit="us")
async def inject_errors(dut):
    """Injected single and double errors are corrected or flagged and counted."""
    bench = Bench(dut, 5)
    await bench.start()
    rng = bench.rng
    cases = [(LINK, 17, 17), (LINK, 3, 90), (LINK, 108, 108), (LINK + 1, 5, 5)]
    tags = bench.random_tags(len(cases))
    await bench.open_slots(tags, flag=0, mode=0)
    for slot, (tag, (link, bit_a, bit_b)) in enumerate(zip(tags, cases)):
        bench.inject = inject_value(INJECT_DERAND, link, bit_a, bit_b)
        done = bench.inject_done
        await bench.send(packet(*tag, noise_samples(rng)))
        assert bench.inject_done == done + int(link == LINK), "inject done not pulsed once"
        bench.inject = 0
        await bench.idle(10)

    bench.read_data = []
    bench.reads.extend((slot, 0) for slot in range(len(cases)))
    while bench.reads or bench.granted:
        await bench.step()
    for (slot, entry, data, double), (link, bit_a, bit_b) in zip(bench.read_data, cases):
        expected = bench.ref.entries[(slot, entry)]
        if bit_a == bit_b or link != LINK:
            assert (data, double) == (expected, 0), f"slot {slot} not corrected"
        else:
            flipped = expected ^ (1 << bit_a) ^ (1 << bit_b)
            assert double == 1, "double error not flagged"
            assert data == flipped, "double error data not sent as read"
    assert bench.events["derand_single"] == 2
    assert bench.events["derand_double"] == 1
    del bench.ref.entries[(1, 0)]
    await bench.check_reads()


@cocotb.test(timeout_time=170, timeout_unit="us")
async def random_traffic(dut):
    """Packets, errors, broadcasts, releases, timeouts, resyncs and reads at random."""
    bench = Bench(dut, random.getrandbits(32))
    bench.deferred = []
    await bench.start()
    rng = bench.rng
    bench.force_mask = rng.getrandbits(CHANNELS) & rng.getrandbits(CHANNELS)

    head = count = 0
    event = 0
    pending = deque()
    words = deque()
    quiet_since = 0
    closes_seen = 0
    closed = set()
    ok_entries = {}
    reads_out = Counter()
    read_expected = deque()
    packets = 0
    resyncs = 0

    def new_packet():
        kind = rng.choices(["good", "crc", "length", "cut", "early", "long", "wrong", "drop",
                            "stray"], [60, 4, 3, 3, 3, 3, 3, 4, 3])[0]
        if kind == "stray":
            return [(rng.getrandbits(24), False) for _ in range(rng.randrange(1, 4))]
        if not pending:
            return []
        tag = pending.popleft()
        if kind == "drop":
            return []
        if kind == "wrong":
            tag = ((tag[0] + 1) & 0xFFFFFF, tag[1])
        hot = rng.sample(range(CHANNELS), rng.randrange(0, 8))
        samples = noise_samples(rng, hot, shifted=rng.sample(hot, len(hot) // 2))
        w = packet(*tag, samples, length=74 if kind == "length" else 75, bad_crc=kind == "crc")
        if kind == "cut":
            w = w[:rng.randrange(1, 77)]
        if kind == "early":
            w = w[:rng.randrange(2, 76)] + w[-1:]
        # the header, word 1 and the last word can close a slot
        risky = [True, True] + [False] * max(0, len(w) - 3) + [True]
        if kind == "long":
            w = w + [rng.getrandbits(16)]
            risky.append(False)
        return list(zip(w, risky[-len(w):] if len(w) < 3 else risky))

    while packets < 260 or words or bench.deferred:
        word = bcast = timeout = None
        release = resync = False
        if not words and packets < 260 and rng.random() < 0.2:
            words.extend(new_packet())
            packets += 1
        if words and rng.random() < 0.9:
            word, risky = words.popleft()
            # a resync right after a close would drop it from the queue
            if risky:
                quiet_since = bench.cycle
        roll = rng.random()
        if roll < 0.03:
            if count < SLOTS and len(pending) < 12:
                slot = (head + count) % SLOTS
                tag = (event, rng.getrandbits(12))
                event = (event + 1) & 0xFFFFFF
                flag, mode = rng.randrange(4), rng.choice([0, 1, 2, 2, 3])
                flags = [rng.randrange(4) for _ in range(32)]
                flags[LINK] = flag
                timing = random_timing(rng)
                bcast = bcast_value(slot, *tag, flags, mode, 140, 110, timing)
                args = (slot, *tag, flag, mode, 140, 110, bench.force_mask, timing)
                bench.later(bench.cycle, 2, lambda a=args: bench.ref.broadcast(*a))
                closed.discard(slot)
                count += 1
                pending.append(tag)
                if rng.random() < 0.1:
                    # an empty event, which has a packet but no slot
                    pending.append((event, rng.getrandbits(12)))
                    event = (event + 1) & 0xFFFFFF
        elif roll < 0.06:
            if count and head in closed and not reads_out[head]:
                release = True
                closed.discard(head)
                for key in [k for k in ok_entries if k[0] == head]:
                    del ok_entries[key]
                head = (head + 1) % SLOTS
                count -= 1
        elif roll < 0.0615:
            if count:
                timeout = (head + rng.randrange(count)) % SLOTS
                quiet_since = bench.cycle
        elif roll < 0.062:
            if bench.cycle - quiet_since > 12:
                resync = True
                resyncs += 1
                head = count = 0
                closed.clear()
                event = 0
        if ok_entries and not bench.reads and rng.random() < 0.3:
            key = rng.choice(sorted(ok_entries))
            bench.reads.append(key)
            read_expected.append(ok_entries[key])
            reads_out[key[0]] += 1

        await bench.step(word=word, bcast=bcast, timeout=timeout, release=release,
                         resync=resync)

        for close in bench.closes[closes_seen:]:
            slot, status = close[1], close[2]
            closed.add(slot)
            for key in [k for k in ok_entries if k[0] == slot]:
                del ok_entries[key]
            if status == OK:
                ok_entries.update({k: v for k, v in bench.ref.entries.items() if k[0] == slot})
        closes_seen = len(bench.closes)
        for slot, entry, data, double in bench.read_data:
            reads_out[slot] -= 1
            assert not double
            assert data == read_expected.popleft(), f"read {(slot, entry)}"
        bench.read_data = []
        if resync:
            ok_entries.clear()

    await bench.idle(12)
    got = Counter(c[1:] for c in bench.closes)
    expected = Counter(bench.ref.closes)
    assert got == expected, f"closes differ: extra {got - expected}, missing {expected - got}"
    bench.check_counts()
    statuses = Counter(c[1] for c in bench.ref.closes)
    dut._log.info("closes by status %s, events %s, reads refused %d, resyncs %d",
                  dict(statuses), dict(bench.events), bench.refused, resyncs)
    assert all(statuses[s] > 2 for s in (OK, MISSING, TIMEOUT, ERROR)), statuses
    assert resyncs and bench.events["header_mismatch"] > 5 and bench.events["stray_word"] > 5
    listed = sum(c[-1] for c in bench.ref.closes)
    dut._log.info("late channels listed %d, dropped %d", listed, bench.ref.counts["dropped"])
    assert listed > 10 and bench.ref.counts["dropped"] > 5


def shaped(amplitudes, pedestal=100):
    return [pedestal + a for a in amplitudes]


# Window 80 to 112 (mean sample index 2.5 to 3.5), pedestal 100, minimum amplitude 300.
WINDOW = dict(low=80, high=112, pedestal=100, amp_min=300)
V = 400
TIMING_CHANNELS = [
    shaped([0, 0, 0, V, 0, 0]),                      # centre
    shaped([0, 0, V, V, 0, 0]),                      # exactly at TLO
    shaped([0, 0, 0, V, V, 0]),                      # exactly at THI
    shaped([0, 0, V + 1, V, 0, 0]),                  # just before TLO
    shaped([0, 0, 0, V, V + 1, 0]),                  # just after THI
    shaped([0, 300, 0, 0, 0, 0]),                    # S exactly at A
    shaped([0, 301, 0, 0, 0, 0]),                    # S just above A, early
    [40, 60, 100 + V, 100 + V, 20, 0],               # below the pedestal, at TLO
    [40, 100 + V, 50, 0, 0, 0],                      # below the pedestal, early
    [100, 100, 0x7FFF, 0x7FFF, 0x7FFF, 0x7FFF],      # saturated, at THI
    [0x7FFF, 0x7FFF, 100, 100, 100, 100],            # saturated, early
    shaped([V, V // 2, 0, 0, 0, 0]),                 # pile-up from an earlier crossing
    shaped([0, 0, 0, 0, V // 2, V]),                 # pile-up from a later crossing
    shaped([0, 5, 0, 0, 0, 0]),                      # out of time under every threshold
    shaped([V, 0, 0, 0, 0, 0]),                      # early, in the force mask
    shaped([0, 5, 0, 0, 0, 0]),                      # out of time, forced under the threshold
] + [None] * 8 + [shaped([0, 0, 0, 0, 0, V])]       # noise, then late in the last position
FORCED_CHANNELS = (14, 15)
TOWER_CASES = [  # flag, suppression mode, timing mode
    (FLAG_LOW, 2, TIME_SUPPRESS), (FLAG_MEDIUM, 2, TIME_SUPPRESS), (FLAG_HIGH_NB, 3, TIME_SUPPRESS),
    (FLAG_FORCED, 2, TIME_SUPPRESS), (FLAG_MEDIUM, 1, 3), (FLAG_FORCED, 1, TIME_SUPPRESS),
    (FLAG_LOW, 2, TIME_FLAG), (FLAG_LOW, 0, TIME_SUPPRESS)]


def timing_samples(rng):
    noise = noise_samples(rng)
    return [c if c is not None else noise[n] for n, c in enumerate(TIMING_CHANNELS)]


class Ring:
    """Slot ring of a deferred bench: controls take effect in the reference in unit order."""

    def __init__(self, bench):
        self.bench = bench
        self.head = self.count = 0

    async def open(self, flag, mode, timing, tag=None):
        bench = self.bench
        slot = (self.head + self.count) % SLOTS
        tag = tag or (bench.rng.getrandbits(24), bench.rng.getrandbits(12))
        flags = [bench.rng.randrange(4) for _ in range(32)]
        flags[LINK] = flag
        args = (slot, *tag, flag, mode, 140, 110, bench.force_mask, timing)
        bench.later(bench.cycle, 2, lambda: bench.ref.broadcast(*args))
        await bench.step(bcast=bcast_value(slot, *tag, flags, mode, 140, 110, timing))
        self.count += 1
        return slot, tag

    async def release(self, count):
        for _ in range(count):
            await self.bench.step(release=True)
            self.head = (self.head + 1) % SLOTS
            self.count -= 1


@cocotb.test(timeout_time=170, timeout_unit="us")
async def channel_timing(dut):
    """Window edges, the amplitude limit, pedestal and saturation on every kind of tower."""
    bench = Bench(dut, 9)
    bench.deferred = []
    await bench.start()
    rng = bench.rng
    bench.force_mask = sum(1 << c for c in FORCED_CHANNELS)
    ring = Ring(bench)
    tags = []
    for flag, mode, time_mode in TOWER_CASES:
        tags.append((await ring.open(flag, mode, TimeSettings(time_mode, **WINDOW)))[1])
    await bench.idle(4)

    # every packet on consecutive cycles, each ending with a late channel
    words = []
    for tag in tags:
        words += packet(*tag, timing_samples(rng))
    await bench.send(words)
    await bench.idle(16)
    assert all(c[1] == OK for c in bench.ref.closes)
    await bench.check_all()
    listed = [c[-1] for c in bench.ref.closes]
    dut._log.info("listed per slot %s, dropped %d", listed, bench.ref.counts["dropped"])
    assert listed[0] and listed[4] and listed[6] and not listed[7]
    assert bench.ref.counts["dropped"] >= 10
    low_meta = await bench.meta(0)
    assert low_meta[3] & (1 << (CHANNELS - 1)) and not low_meta[2] & (1 << (CHANNELS - 1)), \
        "late last channel of a LOW tower not dropped and listed"


@cocotb.test(timeout_time=170, timeout_unit="us")
async def timing_packet_ends(dut):
    """Errors, a header marker, timeouts and resync while decisions are in flight."""
    bench = Bench(dut, 10)
    bench.deferred = []
    await bench.start()
    rng = bench.rng
    ring = Ring(bench)
    timing = TimeSettings(TIME_SUPPRESS, **WINDOW)

    async def opened(count):
        slots = [await ring.open(FLAG_LOW, 2, timing) for _ in range(count)]
        await bench.idle(4)
        return slots

    # a CRC error and a header marker, each followed at once by a good packet
    slots = await opened(4)
    crc = packet(*slots[0][1], timing_samples(rng), bad_crc=True)
    cut = packet(*slots[2][1], timing_samples(rng))[:74]
    words = crc + packet(*slots[1][1], timing_samples(rng)) + cut
    words += packet(*slots[3][1], timing_samples(rng))
    await bench.send(words)
    await bench.idle(16)
    assert [c[1] for c in sorted(bench.ref.closes)] == [ERROR, OK, ERROR, OK]
    await bench.check_all()
    await ring.release(4)

    # timeouts one cycle after a trailer, with decisions in flight, and four cycles after
    for delay, status in ((1, TIMEOUT), (4, OK)):
        slot, tag = (await opened(1))[0]
        await bench.send(packet(*tag, timing_samples(rng)))
        await bench.idle(delay - 1)
        await bench.step(timeout=slot)
        await bench.idle(12)
        assert bench.ref.closes[-1][:2] == (slot, status)
        await ring.release(1)
    await bench.check_all()

    # resync with the decisions of a packet in flight, mid-packet and after its trailer
    slots = await opened(2)
    words = packet(*slots[0][1], timing_samples(rng))
    await bench.send(words[:40])
    await bench.step(resync=True)
    ring.head = ring.count = 0
    await bench.send(words[40:])
    await bench.idle(12)
    closes = len(bench.closes)
    slots = await opened(1)
    await bench.send(packet(*slots[0][1], timing_samples(rng)))
    await bench.idle(3)
    await bench.step(resync=True)
    await bench.idle(12)
    assert len(bench.closes) == closes, "a slot cut by a resync closed"
    assert bench.ref.closes[-1][:2] == (slots[0][0], OK)
    bench.ref.closes.pop()
    bench.check_closes()
    bench.check_counts()
