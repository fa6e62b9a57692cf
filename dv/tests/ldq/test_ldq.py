"""Local-DAQ port unit: selection, admission, fill and the local stream against a reference
written from the interface specification."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

BUFFER_BEATS = 1024
MAX_LENGTH = 630
WORDS_PER_BEAT = 4
WORDS_PER_PAIR = 8

NORMAL, EMPTY, REJECTED, LOST, FLUSHED = range(5)
KIND_BITS = {NORMAL: "normal", EMPTY: "empty", REJECTED: "rejected", LOST: "lost",
             FLUSHED: "flushed"}
CAL_BIT = 12

# gt_ldq_cfg_t, most significant field first
CFG_FIELDS = [("enable", 1), ("normal", 1), ("calibration", 1), ("empty", 1), ("rejected", 1),
              ("lost", 1), ("flushed", 1), ("prescale", 16)]
CFG_RESET = dict(enable=0, normal=0, calibration=0, empty=0, rejected=0, lost=0, flushed=0,
                 prescale=1)
EVERY_KIND = dict(enable=1, normal=1, calibration=1, empty=1, rejected=1, lost=1, flushed=1,
                  prescale=1)

# about four times the simulated time of the longest test
WATCHDOG_US = 400
ROUNDS = 12


def pack_cfg(cfg):
    value = 0
    for name, width in CFG_FIELDS:
        value = (value << width) | (cfg[name] & ((1 << width) - 1))
    return value


def header_beat(rng, event, kind, status, length):
    words = [(0xF0 << 24) | event, (kind << 29) | (1 << 25) | rng.getrandbits(12),
             rng.getrandbits(32), (status << 16) | length]
    return sum(word << (32 * k) for k, word in enumerate(words))


def beat_words(beat):
    return [(beat >> (32 * k)) & 0xFFFFFFFF for k in range(WORDS_PER_BEAT)]


class Fragment:
    def __init__(self, rng, event, kind, cal, length, sent):
        status = rng.getrandbits(12) | (cal << CAL_BIT)
        self.kind = kind
        self.cal = cal
        self.length = length
        self.beats = [header_beat(rng, event, kind, status, length)]
        self.beats += [rng.getrandbits(128) for _ in range(sent - 1)]


class Selection:
    """Selection rules of the local-DAQ port, with the prescale count since the last write."""

    def __init__(self):
        self.count = 0

    def restart(self):
        self.count = 0

    def decide(self, cfg, kind, cal):
        physics = kind == NORMAL and not cal
        n = self.count
        if physics:
            self.count += 1
        if not cfg["enable"] or kind > FLUSHED:
            return False
        if cal:
            return bool(cfg["calibration"])
        if kind == NORMAL:
            return bool(cfg["normal"]) and n % max(cfg["prescale"], 1) == 0
        return bool(cfg[KIND_BITS[kind]])


class Pair:
    def __init__(self):
        self.closed = None


class Reference:
    """Fill, admission and the expected local stream, cycle by cycle."""

    def __init__(self):
        self.selection = Selection()
        self.fill = 0
        self.frees = []
        self.decision = None
        self.copy = None
        self.pulses = (0, 0)
        self.words = deque()
        self.port_word = 0
        self.selected = self.copied = self.dropped = 0

    def check_fill(self, cycle, dut_fill):
        # A cut copy frees its unused reservation once its trailer reaches the buffer, within
        # four cycles of the trailer's transfer, so the fill may or may not count a recent one.
        for count in range(len(self.frees) + 1):
            if count < len(self.frees) and self.frees[count][1] <= cycle - 4:
                continue
            value = self.fill - sum(amount for amount, _ in self.frees[:count])
            if value == dut_fill:
                self.fill = value
                self.frees = self.frees[count:]
                return
        raise AssertionError(f"cycle {cycle}: fill {dut_fill}, expected {self.fill} less a "
                             f"prefix of {[amount for amount, _ in self.frees]}")

    def decide(self, cycle, cfg, restart):
        if restart:
            self.selection.restart()
        self.pulses = (0, 0)
        if self.decision is None:
            return
        fragment, self.decision = self.decision, None
        if not self.selection.decide(cfg, fragment.kind, fragment.cal):
            return
        self.selected += 1
        reserve = fragment.length + (fragment.length & 1)
        if self.fill + reserve <= BUFFER_BEATS:
            self.fill += reserve
            self.copied += 1
            self.pulses = (1, 0)
            self.copy = dict(reserve=reserve, beats=0, pair=None)
            self.append(cycle, fragment.beats[0], fragment.beats[0] is fragment.beats[-1])
        else:
            self.dropped += 1
            self.pulses = (0, 1)

    def append(self, cycle, beat, last):
        copy = self.copy
        if copy["beats"] % 2 == 0:
            copy["pair"] = Pair()
        pair = copy["pair"]
        for k, word in enumerate(beat_words(beat)):
            self.words.append(dict(data=word, last=last and k == WORDS_PER_BEAT - 1, pair=pair,
                                   first=copy["beats"] % 2 == 0 and k == 0))
        copy["beats"] += 1
        if copy["beats"] % 2 == 0 or last:
            pair.closed = cycle
        if last:
            used = copy["beats"] + (copy["beats"] & 1)
            if copy["reserve"] > used:
                self.frees.append((copy["reserve"] - used, cycle))
            self.copy = None

    def tap(self, cycle, fragment, index):
        if index == 0:
            self.decision = fragment
        elif self.copy is not None:
            self.append(cycle, fragment.beats[index], index == len(fragment.beats) - 1)

    def port_take(self, word):
        release = (self.port_word % WORDS_PER_PAIR == WORDS_PER_PAIR - 1) or word["last"]
        self.port_word = 0 if word["last"] else self.port_word + 1
        if release:
            self.fill -= 2


class MainPort:
    """The event output as the tap sees it: fragments of random kinds and lengths, cut short
    as a resync cuts them, with gaps and backpressure."""

    def __init__(self, rng):
        self.rng = rng
        self.event = 0
        self.queue = deque()
        self.fragment = None
        self.index = 0
        self.valid_rate = 1.0
        self.ready_rate = 1.0
        self.short = False
        self.lengths = None
        self.presented = None

    def new_fragment(self):
        rng = self.rng
        if self.queue:
            return self.queue.popleft()
        kind = rng.choices([NORMAL, EMPTY, REJECTED, LOST, FLUSHED, 5, 6, 7],
                           [40, 14, 10, 10, 10, 2, 2, 2])[0]
        cal = int(kind in (NORMAL, EMPTY) and rng.random() < 0.15)
        if self.short:
            length = rng.choice([2, 3, 4, 5])
        elif kind in (NORMAL, 5, 6, 7):
            length = rng.choice([rng.randint(2, 40), rng.randint(10, 200),
                                 rng.randint(2, MAX_LENGTH), MAX_LENGTH])
        else:
            length = 2
        sent = length
        if length > 2 and rng.random() < (0.4 if self.short else 0.12):
            sent = rng.randint(2, length - 1)
        self.event += 1
        return Fragment(rng, self.event & 0xFFFFFF, kind, cal, length, sent)

    def reset(self):
        self.fragment = None
        self.presented = None
        self.queue.clear()

    def drive(self, dut, enabled):
        """Drives one cycle and returns (fragment, index) of a transferred beat, or None."""
        rng = self.rng
        if (self.presented is None and (enabled or self.fragment is not None)
                and rng.random() < self.valid_rate):
            if self.fragment is None:
                self.fragment = self.new_fragment()
                self.index = 0
            self.presented = (self.fragment, self.index)
        ready = int(rng.random() < self.ready_rate)
        if self.presented is None:
            dut.axis_ldq_tvalid.value = 0
            dut.axis_ldq_tdata.value = rng.getrandbits(128)
            dut.axis_ldq_tlast.value = rng.randrange(2)
            dut.axis_ldq_tready.value = ready
            return None
        fragment, index = self.presented
        dut.axis_ldq_tvalid.value = 1
        dut.axis_ldq_tdata.value = fragment.beats[index]
        dut.axis_ldq_tlast.value = int(index == len(fragment.beats) - 1)
        dut.axis_ldq_tready.value = ready
        if not ready:
            return None
        self.presented = None
        self.index += 1
        if self.index == len(fragment.beats):
            self.fragment = None
        return fragment, index


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.main = MainPort(self.rng)
        self.ref = Reference()
        self.cycle = 0
        self.cfg = dict(CFG_RESET)
        self.write_next = None
        self.local_ready_rate = 1.0
        self.full_ready_since = 0
        self.main_enabled = True
        self.header_seen = None
        self.write_near_header = 0.0
        self.write_rate = 0.0
        self.cfg_choices = [EVERY_KIND]
        self.hold = None
        self.release_pending = False
        self.stats = dict(decided_at_write=0, truncated=0, sent=0)

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.axis_ldq_tvalid.value = 0
        dut.axis_ldq_tready.value = 0
        dut.axis_ldq_tdata.value = 0
        dut.axis_ldq_tlast.value = 0
        dut.csr_ldq_cfg.value = pack_cfg(CFG_RESET)
        dut.csr_ldq_cfg_write.value = 0
        dut.ldq_axis_tready.value = 0
        Clock(dut.clk, 2, unit="ns").start()
        await self.reset(4)
        await self.step()

    async def reset(self, cycles):
        """Reset for some cycles in mid-traffic. The register block returns LDQ_CFG to its
        reset value, and the main port starts again with a header."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.main.reset()
        self.count_stats()
        self.ref = Reference()
        self.cfg = dict(CFG_RESET)
        self.hold = None
        dut.axis_ldq_tvalid.value = 0
        dut.csr_ldq_cfg.value = pack_cfg(CFG_RESET)
        dut.csr_ldq_cfg_write.value = 0
        for _ in range(cycles - 1):
            await FallingEdge(dut.clk)
            self.cycle += 1
            assert int(dut.ldq_axis_tvalid.value) == 0, "local valid in reset"
            assert int(dut.ldq_csr_copied.value) == 0 and int(dut.ldq_csr_dropped.value) == 0
            dut.ldq_axis_tready.value = self.rng.randrange(2)
        # the next cycle releases the reset and drives its first inputs together
        self.release_pending = True

    def write(self, cfg):
        self.write_next = dict(cfg)

    def local_ready(self):
        rate = self.local_ready_rate
        return int(rate >= 1.0 or (rate > 0.0 and self.rng.random() < rate))

    async def step(self):
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.clk)
        self.cycle += 1
        cycle = self.cycle
        ref = self.ref
        if self.release_pending:
            assert int(dut.ldq_axis_tvalid.value) == 0, "local valid in reset"
            dut.rst_n.value = 1
            self.release_pending = False
            self.full_ready_since = cycle

        # outputs of this cycle
        valid = int(dut.ldq_axis_tvalid.value)
        data = int(dut.ldq_axis_tdata.value) if valid else None
        last = int(dut.ldq_axis_tlast.value) if valid else None
        fill = int(dut.ldq_csr_fill.value)
        pulses = (int(dut.ldq_csr_copied.value), int(dut.ldq_csr_dropped.value))

        # inputs of this cycle
        ready = self.local_ready()
        dut.ldq_axis_tready.value = ready
        if not ready:
            self.full_ready_since = cycle + 1
        write = False
        if self.write_next is None and self.cfg_choices:
            near = self.header_seen is not None and cycle - self.header_seen <= 3
            if rng.random() < (self.write_near_header if near else self.write_rate):
                self.write_next = dict(rng.choice(self.cfg_choices))
                if self.write_next.get("prescale") is None:
                    self.write_next["prescale"] = rng.choice([0, 1, 2, 3, 5])
        if self.write_next is not None:
            self.cfg = self.write_next
            self.write_next = None
            write = True
        dut.csr_ldq_cfg.value = pack_cfg(self.cfg)
        dut.csr_ldq_cfg_write.value = int(write)
        beat = self.main.drive(dut, self.main_enabled)

        # stream rules of the local port
        if self.hold is not None:
            assert valid and (data, last) == self.hold, \
                f"cycle {cycle}: word withdrawn or changed under backpressure"
        self.hold = (data, last) if valid and not ready else None

        ref.check_fill(cycle, fill)
        assert pulses == ref.pulses, f"cycle {cycle}: copied, dropped {pulses}, expected {ref.pulses}"
        if ref.decision is not None and write:
            self.stats["decided_at_write"] += 1
        ref.decide(cycle, self.cfg, write)

        if beat is not None:
            fragment, index = beat
            if index == 0:
                self.header_seen = cycle
            if (index == len(fragment.beats) - 1 and len(fragment.beats) < fragment.length
                    and ref.copy is not None):
                self.stats["truncated"] += 1
            ref.tap(cycle, fragment, index)

        # Word 0 of a pair with nothing ahead of it is presented at most 8 cycles after the
        # pair's last beat, and the words follow one a cycle while the port is ready. Once 8
        # cycles have passed since a pair was closed, the port is never idle while the pair's
        # words wait and it has been ready since.
        head = ref.words[0] if ref.words else None
        if valid:
            assert head is not None, f"cycle {cycle}: local word {data:#x} without a copied beat"
            assert (data, last) == (head["data"], int(head["last"])), (
                f"cycle {cycle}: local word {data:#x} last {last}, "
                f"expected {head['data']:#x} last {int(head['last'])}")
        elif head is not None and head["pair"].closed is not None and self.local_ready_rate >= 1.0:
            since = max(head["pair"].closed, self.full_ready_since)
            assert cycle < since + 8, (f"cycle {cycle}: port idle with a word of a pair closed "
                                       f"in cycle {head['pair'].closed} waiting")
        if valid and ready:
            word = ref.words.popleft()
            ref.port_take(word)
            if word["last"]:
                self.stats["sent"] += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000):
        """Stops the main port, lets the local port take every word and checks that nothing
        is left."""
        self.main_enabled = False
        self.local_ready_rate = 1.0
        self.cfg_choices = []
        for _ in range(limit):
            await self.step()
            if (not self.ref.words and self.main.presented is None
                    and self.main.fragment is None and self.ref.decision is None):
                break
        await self.run(8)
        assert not self.ref.words, f"{len(self.ref.words)} words never left"
        assert self.ref.fill == 0 and int(self.dut.ldq_csr_fill.value) == 0
        assert int(self.dut.ldq_axis_tvalid.value) == 0
        self.main_enabled = True

    def count_stats(self):
        for name in ("selected", "copied", "dropped"):
            self.stats[name] = self.stats.get(name, 0) + getattr(self.ref, name)

    def report(self):
        self.count_stats()
        self.dut._log.info(f"{self.stats}")


async def fill_to_the_brim(bench):
    """With the local port stopped, traffic runs until some 500 beats are left, then the main
    port pauses and two fragments follow, one beat longer than the room left and then exactly
    the room left, so the first is dropped and the second fills the buffer."""
    main = bench.main
    while bench.ref.fill < BUFFER_BEATS - 500:
        await bench.step()
    choices, bench.cfg_choices = bench.cfg_choices, []
    bench.write(dict(bench.cfg, enable=1, empty=1))
    bench.main_enabled = False
    while main.fragment is not None or main.presented is not None:
        await bench.step()
    await bench.run(8)
    room = BUFFER_BEATS - bench.ref.fill
    for length in (room + 1, room):
        main.queue.append(Fragment(bench.rng, 0x5A5A5A, EMPTY, 0, length, length))
    bench.main_enabled = True
    while main.queue or main.fragment is not None:
        await bench.step()
    await bench.run(4)
    assert bench.ref.fill == BUFFER_BEATS, f"fill {bench.ref.fill} after the exact fragment"
    bench.cfg_choices = choices
    await bench.run(400)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stopped_port_admission(dut):
    """Local port stopped: every kind selected, the buffer fills, the fragment of exactly the
    room left is admitted and one beat more is dropped; then the port drains it all. Then
    prescale 3 and 2 with other kinds mixed in, and settings written around headers."""
    bench = Bench(dut)
    await bench.start()
    bench.cfg_choices = []
    bench.write(EVERY_KIND)
    bench.local_ready_rate = 0.0
    bench.main.ready_rate = 0.9
    await fill_to_the_brim(bench)
    assert bench.ref.dropped > 0, "nothing dropped"
    await bench.drain()

    for cfg in (dict(EVERY_KIND, prescale=3), dict(EVERY_KIND, prescale=2, lost=0)):
        bench.write(cfg)
        bench.local_ready_rate = 0.0
        await fill_to_the_brim(bench)
        await bench.drain()
        bench.local_ready_rate = 0.5
        await bench.run(6000)
        await bench.drain()

    bench.cfg_choices = [dict(EVERY_KIND, prescale=3), dict(EVERY_KIND, prescale=2, lost=0),
                         dict(EVERY_KIND, normal=0), dict(EVERY_KIND, enable=0)]
    bench.write_near_header = 0.3
    bench.local_ready_rate = 0.0
    await fill_to_the_brim(bench)
    await bench.drain()
    bench.report()
    assert bench.stats["decided_at_write"] > 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_traffic(dut):
    """Random kinds, lengths and cuts, backpressure on both ports, settings written rarely or
    often and around headers, and resets in mid-traffic."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    bench.cfg_choices = [EVERY_KIND, dict(EVERY_KIND, prescale=None),
                         dict(EVERY_KIND, normal=0, prescale=None),
                         dict(CFG_RESET, enable=1, calibration=1, flushed=1, prescale=None),
                         dict(CFG_RESET, enable=1, normal=1, empty=1, prescale=None),
                         dict(EVERY_KIND, enable=0)]
    bench.write(EVERY_KIND)
    for round_index in range(ROUNDS):
        bench.main.valid_rate = rng.choice([1.0, 0.9, 0.6])
        bench.main.ready_rate = rng.choice([1.0, 0.75, 0.5])
        bench.local_ready_rate = rng.choice([1.0, 1.0, 0.75, 0.25, 0.0])
        busy = round_index % 3 == 0
        bench.write_rate = 0.004 if busy else 0.0002
        bench.write_near_header = 0.1 if busy else 0.0
        await bench.run(rng.randint(1000, 3000))
        if round_index % 4 == 3:
            # reset, then a header and a settings write in the first cycle after it
            await bench.reset(rng.randint(1, 5))
            bench.write(dict(EVERY_KIND, prescale=rng.choice([1, 2])))
        await bench.run(rng.randint(1000, 3000))
    await bench.drain()
    bench.report()
    assert bench.stats["truncated"] > 0


@cocotb.test(timeout_time=60, timeout_unit="us")
async def enable_cleared_with_queue(dut):
    """The enable is cleared under local backpressure with fragments buffered: the copy in
    progress completes, the buffer drains and nothing new is copied; then it is set again."""
    bench = Bench(dut)
    await bench.start()
    bench.cfg_choices = []
    bench.write(EVERY_KIND)
    bench.local_ready_rate = 0.25
    await bench.run(600)
    while not (int(dut.ldq_axis_tvalid.value) and bench.main.fragment is not None):
        await bench.run(1)
    bench.local_ready_rate = 0.0
    await bench.run(1)
    bench.write(dict(EVERY_KIND, enable=0))
    await bench.run(1)
    copied = bench.ref.copied
    bench.local_ready_rate = 0.75
    await bench.run(1500)
    assert bench.ref.copied == copied, "copies made with the enable clear"
    bench.write(EVERY_KIND)
    await bench.run(800)
    assert bench.ref.copied > copied, "no copy after the enable was set again"
    await bench.drain()
    bench.report()


@cocotb.test(timeout_time=80, timeout_unit="us")
async def short_fragments_back_to_back(dut):
    """Fragments of two to five beats, many cut short, back to back on the main port with the
    local port always ready: pairs closed by trailers in consecutive cycles, words back to back
    across fragment boundaries, and the latency from a pair's last beat to its first word."""
    bench = Bench(dut)
    await bench.start()
    bench.cfg_choices = []
    bench.write(EVERY_KIND)
    bench.main.short = True
    bench.local_ready_rate = 1.0
    await bench.run(3000)
    bench.main.ready_rate = 0.8
    bench.local_ready_rate = 0.9
    await bench.run(2000)
    await bench.drain()
    bench.report()
