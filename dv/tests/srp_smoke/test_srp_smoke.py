import random

import cocotb
from cocotb.triggers import FallingEdge

from packing import et_word, pack, tag_word
from unit_reset import start_in_reset

ROWS, COLS = 4, 8
TOWERS = ROWS * COLS
PORTS = ["n", "ne", "e", "se", "s", "sw", "w", "nw"]
LOW, MEDIUM, HIGH = 0, 1, 2
FLAG_LOW, FLAG_MEDIUM, FLAG_HIGH_NB, FLAG_FORCED = 0, 1, 2, 3
OUT_DELAY = 2       # energies to out words
FLAGS_AFTER_LOOKUP = 3
HALO_BITS = 21
RING = 16


def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


# positions of in bit k, and the tower sent as out bit k, per port
def in_positions(port):
    return {
        "n": [(-1, k) for k in range(8)], "s": [(4, k) for k in range(8)],
        "e": [(k, 8) for k in range(4)], "w": [(k, -1) for k in range(4)],
        "ne": [(-1, 8)], "se": [(4, 8)], "sw": [(4, -1)], "nw": [(-1, -1)],
    }[port]


def out_towers(port):
    return {
        "n": [(0, k) for k in range(8)], "s": [(3, k) for k in range(8)],
        "e": [(k, 7) for k in range(4)], "w": [(k, 0) for k in range(4)],
        "ne": [(0, 7)], "se": [(3, 7)], "sw": [(3, 0)], "nw": [(0, 0)],
    }[port]


def cfg_word(low, high, deadline, enable):
    return pack([(t, 16) for t in reversed(low)] + [(t, 16) for t in reversed(high)]
                + [(deadline, 4), (enable, 8)])


def classify(et, low, high):
    return [HIGH if e > h else MEDIUM if e > l else LOW for e, l, h in zip(et, low, high)]


def near(a, b):
    return abs(a[0] - b[0]) <= 1 and abs(a[1] - b[1]) <= 1


def expected_flags(classes, error, halo):
    """halo: per port None (disabled), 'missing', or the on-time edge bits."""
    high_positions = [divmod(t, COLS) for t in range(TOWERS) if classes[t] == HIGH]
    forced_positions = [divmod(t, COLS) for t in range(TOWERS) if error >> t & 1]
    for port, state in zip(PORTS, halo):
        if state == "missing":
            forced_positions += in_positions(port)
        elif state is not None:
            high_positions += [p for k, p in enumerate(in_positions(port)) if state >> k & 1]
    flags = []
    for t in range(TOWERS):
        here = divmod(t, COLS)
        if any(near(here, p) for p in forced_positions):
            flags.append(FLAG_FORCED)
        elif any(near(here, p) for p in high_positions):
            flags.append(FLAG_HIGH_NB)
        elif classes[t] == MEDIUM:
            flags.append(FLAG_MEDIUM)
        else:
            flags.append(FLAG_LOW)
    return flags


class Bench:
    def __init__(self, dut, rng, deadline, enable, orbit):
        self.dut = dut
        self.rng = rng
        self.deadline = deadline
        self.enable = enable
        self.orbit = orbit
        self.cycle = 0
        self.low = [0xFFFF] * TOWERS
        self.high = [0xFFFF] * TOWERS
        self.csr_low = list(self.low)
        self.csr_high = list(self.high)
        self.out_words = {}      # cycle -> (stamp, per-port edge bits)
        self.lookups = {}        # cycle -> crossing due
        self.flags = {}          # cycle -> expected outputs
        self.halo_words = {}     # cycle -> {port: (stamp, edge)}
        self.rings = [dict() for _ in PORTS]
        self.sent_out = []       # (out cycle, bunch, crossing count) of every out word
        self.checked = 0
        self.missing_seen = 0
        self.uncertain = set()   # tags that may or may not get flags after a deadline cut
        self.bunch = rng.randrange(orbit)
        self.sent = 0
        self.missing_bunches = set()
        self.intended_missing = set()
        self.missing_pairs = set()   # (crossing count, port) of every missing halo

    def write_cfg(self):
        self.dut.csr_srp_cfg.value = cfg_word(self.csr_low, self.csr_high, self.deadline,
                                              self.enable)
        self.dut.csr_srp_orbit_len.value = self.orbit

    def ring_entry(self, stamp, cycle):
        """Entry of a word arriving in this cycle: the crossing count that its
        stamp names, taken near the newest out word sent by the next cycle."""
        newest = None
        for out_cycle, bunch, xing in reversed(self.sent_out):
            if out_cycle <= cycle + 1:
                newest = (bunch, xing)
                break
        if newest is None:
            return stamp % RING
        bunch, xing = newest
        distance = stamp - bunch
        if distance >= self.orbit - self.orbit // 2:
            distance -= self.orbit
        elif distance < -(self.orbit // 2):
            distance += self.orbit
        return (xing + distance) % RING

    async def reset(self):
        self.write_cfg()
        await start_in_reset(self.dut, ("tpg_srp_valid", "tpg_srp_et", "halo_srp_in"), cycles_after=0)
        await FallingEdge(self.dut.clk)

    def effective_deadline(self):
        return self.deadline if self.deadline else 1

    def schedule_neighbours(self, bunch, out_cycle, modes):
        lookup = out_cycle + 8 * self.effective_deadline()
        for port, width in zip(range(len(PORTS)), [8, 1, 4, 1, 8, 1, 4, 1]):
            mode = modes(self.rng, bunch, PORTS[port])
            stamp = bunch
            if mode in ("missing", "late_one", "wrong"):
                self.intended_missing.add((self.sent & 0xFFFF, PORTS[port]))
            if mode == "missing":
                continue
            if mode == "on_time":
                # any free cycle of the window, one word per port and cycle
                first = out_cycle + 1 - OUT_DELAY
                free = [c for c in range(first, lookup) if port not in self.halo_words.get(c, {})]
                if not free:
                    continue
                arrival = self.rng.choice(free)
            elif mode == "last":
                arrival = lookup - 1
            elif mode == "at_deadline":
                arrival = lookup
            elif mode == "late":
                arrival = lookup + self.rng.randint(1, 10)
            elif mode == "late_one":
                arrival = lookup + 1
            elif mode == "ahead":
                # the neighbour's word for the next crossing, before this tile has its classes
                stamp = (bunch + 1) % self.orbit
                arrival = out_cycle + self.rng.randint(1, 6)
            else:
                arrival = out_cycle + self.rng.randint(0, 4)
                stamp = (bunch + self.rng.choice([16, 32, 1, self.orbit - 16])) % self.orbit
            words = self.halo_words.setdefault(arrival, {})
            if port not in words:
                words[port] = (stamp, self.rng.getrandbits(width))

    def lookup(self, crossing):
        halo = []
        bunch = crossing["tag"]["bunch"]
        index = crossing["tag"]["xing"] % RING
        for port in range(len(PORTS)):
            ring = self.rings[port]
            entry = ring.get(index)
            on_time = entry is not None and entry["stamp"] == bunch
            # a word goes when it is used or at the second lookup of its entry
            if entry is not None:
                if on_time or entry["seen"]:
                    del ring[index]
                else:
                    entry["seen"] = True
            if not self.enable >> port & 1:
                halo.append(None)
            elif on_time:
                halo.append(entry["edge"])
            else:
                halo.append("missing")
        missing = sum(1 << p for p, state in enumerate(halo) if state == "missing")
        return dict(tag=tag_word(crossing["tag"]), missing=missing, error=crossing["error"],
                    classes=crossing["classes"],
                    flags=expected_flags(crossing["classes"], crossing["error"], halo))

    def check_outputs(self):
        dut, cycle = self.dut, self.cycle
        halo_out = int(dut.srp_halo_out.value)
        valids = [field(halo_out, HALO_BITS * p + 20, 1) for p in range(len(PORTS))]
        if cycle in self.out_words:
            stamp, edges = self.out_words.pop(cycle)
            assert all(valids), f"cycle {cycle}: out words missing"
            for p in range(len(PORTS)):
                assert field(halo_out, HALO_BITS * p + 8, 12) == stamp, f"port {PORTS[p]} stamp"
                got = field(halo_out, HALO_BITS * p, 8)
                assert got == edges[p], f"cycle {cycle} port {PORTS[p]}: edge {got:x} want {edges[p]:x}"
        else:
            assert not any(valids), f"cycle {cycle}: out word without a crossing"

        valid = int(dut.srp_l1b_valid.value)
        missing = int(dut.srp_csr_halo_missing.value)
        if cycle in self.flags:
            want = self.flags.pop(cycle)
            assert valid, f"cycle {cycle}: flags due"
            word = int(dut.srp_l1b_flags.value)
            got = dict(tag=field(word, 168, 29), missing=field(word, 160, 8),
                       error=field(word, 128, 32),
                       classes=[field(word, 64 + 2 * t, 2) for t in range(TOWERS)],
                       flags=[field(word, 2 * t, 2) for t in range(TOWERS)])
            for key in want:
                assert got[key] == want[key], f"cycle {cycle} {key}: got {got[key]}, want {want[key]}"
            assert missing == want["missing"], f"cycle {cycle}: missing pulses {missing:02x}"
            self.checked += 1
            self.missing_seen += bin(missing).count("1")
            if missing:
                self.missing_bunches.add(field(want["tag"], 16, 12))
            for p in range(len(PORTS)):
                if missing >> p & 1:
                    self.missing_pairs.add((field(want["tag"], 0, 16), PORTS[p]))
        elif valid and field(int(dut.srp_l1b_flags.value), 168, 29) in self.uncertain:
            self.uncertain.remove(field(int(dut.srp_l1b_flags.value), 168, 29))
        else:
            assert not valid, f"cycle {cycle}: flags without a due crossing"
            assert missing == 0, f"cycle {cycle}: missing pulse without a lookup"

    def drive_halo(self):
        words = self.halo_words.pop(self.cycle, {})
        value = 0
        for port in range(len(PORTS)):
            if port in words:
                stamp, edge = words[port]
                value |= pack([(1, 1), (stamp, 12), (edge, 8)]) << (HALO_BITS * port)
                # newest word per entry, kept after this cycle's lookups
                self.rings[port][self.ring_entry(stamp, self.cycle)] = dict(
                    stamp=stamp, edge=edge, seen=False)
            elif self.rng.random() < 0.3:
                value |= pack([(0, 1), (self.rng.getrandbits(12), 12),
                               (self.rng.getrandbits(8), 8)]) << (HALO_BITS * port)
        self.dut.halo_srp_in.value = value

    def random_energies(self):
        et = []
        for t in range(TOWERS):
            pick = self.rng.random()
            if pick < 0.7:
                et.append(self.rng.randint(0, max(self.low[t], self.csr_low[t]) // 2))
            elif pick < 0.8:
                et.append(self.rng.choice([self.low[t], self.high[t], self.low[t] + 1,
                                           self.high[t] + 1]) & 0xFFFF)
            else:
                et.append(self.rng.getrandbits(16))
        return et

    def change_deadline(self, deadline):
        """New deadline from this cycle on, for crossings already sent too."""
        old = self.effective_deadline()
        self.deadline = deadline
        self.write_cfg()
        pending, self.lookups = self.lookups, {}
        for crossing in pending.values():
            lookup = crossing["out_cycle"] + 8 * self.effective_deadline()
            if self.effective_deadline() >= old:
                self.lookups[lookup] = crossing
            else:
                # a crossing whose new lookup cycle has passed, or that waits
                # behind dropped ones, may get no flags at all
                self.uncertain.add(tag_word(crossing["tag"]))

    async def run(self, crossings, modes, spacing=lambda r: 8, error_rate=0.03,
                  threshold_changes=True, deadline_change=None):
        rng = self.rng
        next_crossing = self.cycle + 4
        sent = 0
        last_tagged = -100
        while sent < crossings or self.flags or self.out_words or self.lookups:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            # the lookup sees words that arrived before this cycle
            due = self.lookups.pop(self.cycle, None)
            if due is not None:
                self.flags[self.cycle + FLAGS_AFTER_LOOKUP] = self.lookup(due)
            self.check_outputs()
            self.dut.tpg_srp_valid.value = 0
            if sent < crossings and self.cycle >= next_crossing:
                if deadline_change and sent == deadline_change[0]:
                    self.change_deadline(deadline_change[1])
                bunch = self.bunch
                tag = dict(bc0=int(bunch == 0), bunch=bunch, xing=self.sent & 0xFFFF)
                if tag["bc0"]:
                    self.low, self.high = list(self.csr_low), list(self.csr_high)
                    last_tagged = self.cycle
                et = self.random_energies()
                error = sum(1 << t for t in range(TOWERS) if rng.random() < error_rate)
                classes = classify(et, self.low, self.high)
                self.dut.tpg_srp_et.value = et_word(tag, error, et)
                self.dut.tpg_srp_valid.value = 1
                interest = [classes[t] == HIGH or error >> t & 1 for t in range(TOWERS)]
                edges = [sum(int(interest[r * COLS + c]) << k for k, (r, c) in
                             enumerate(out_towers(port))) for port in PORTS]
                out_cycle = self.cycle + OUT_DELAY
                self.out_words[out_cycle] = (bunch, edges)
                self.sent_out.append((out_cycle, bunch, tag["xing"]))
                self.lookups[out_cycle + 8 * self.effective_deadline()] = dict(
                    tag=tag, error=error, classes=classes, out_cycle=out_cycle)
                self.schedule_neighbours(bunch, out_cycle, modes)
                sent += 1
                self.sent += 1
                self.bunch = (bunch + 1) % self.orbit
                next_crossing = self.cycle + spacing(rng)
            elif threshold_changes and self.cycle == next_crossing - 3 and \
                    self.cycle > last_tagged + 2 and rng.random() < 0.2:
                self.csr_low = [rng.getrandbits(12) for _ in range(TOWERS)]
                self.csr_high = [low + rng.getrandbits(13) for low in self.csr_low]
                self.write_cfg()
            self.drive_halo()
        return self.checked


def weighted(choices):
    names, weights = zip(*choices.items())
    return lambda rng, bunch, port: rng.choices(names, weights)[0]


ALL_ON_TIME = weighted({"on_time": 1})
MIXED = weighted({"on_time": 10, "last": 2, "at_deadline": 2, "late": 2, "missing": 2,
                  "wrong": 2})


@cocotb.test(timeout_time=50, timeout_unit="us")
async def classes_without_halo(dut):
    """All ports disabled: classes, errors, dilation inside the tile and out words."""
    bench = Bench(dut, random.Random(cocotb.RANDOM_SEED), deadline=2, enable=0, orbit=64)
    await bench.reset()
    checked = await bench.run(300, MIXED, error_rate=0.02)
    assert checked == 300
    assert bench.missing_seen == 0


@cocotb.test(timeout_time=50, timeout_unit="us")
async def halo_on_time(dut):
    """Every neighbour sends in time on every enabled port: nothing is missing."""
    bench = Bench(dut, random.Random(cocotb.RANDOM_SEED + 1), deadline=3, enable=0xFF, orbit=64)
    await bench.reset()
    assert await bench.run(200, ALL_ON_TIME) == 200
    assert bench.missing_seen == 0


@cocotb.test(timeout_time=50, timeout_unit="us")
async def halo_mixed_deadlines(dut):
    """Late, missing, wrong-stamp and edge-of-deadline words at several deadlines."""
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    for deadline in (1, 2, 7, 15, 0):
        bench = Bench(dut, rng, deadline=deadline, enable=rng.getrandbits(8) | 0x81,
                      orbit=rng.choice([64, 128, 256]))
        await bench.reset()
        checked = await bench.run(150, MIXED)
        assert checked == 150
        assert bench.missing_seen > 0
        dut._log.info(f"deadline {deadline}: {checked} crossings, {bench.missing_seen} missing")


@cocotb.test(timeout_time=50, timeout_unit="us")
async def halo_irregular_crossings(dut):
    """Crossings further apart, as after a resync phase shift, with an odd orbit."""
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    bench = Bench(dut, rng, deadline=4, enable=0xFF, orbit=100)
    await bench.reset()
    spacing = lambda r: 8 if r.random() < 0.8 else r.randint(9, 19)
    assert await bench.run(250, MIXED, spacing=spacing) == 250


@cocotb.test(timeout_time=50, timeout_unit="us")
async def error_tower_forces_neighbourhood(dut):
    """A tower in error with zero energy still forces its 3 x 3 and sets its out bits."""
    bench = Bench(dut, random.Random(5), deadline=1, enable=0, orbit=64)
    await bench.reset()
    tag = dict(bc0=0, bunch=5, xing=0)
    dut.tpg_srp_et.value = et_word(tag, 1 << 12, [0] * TOWERS)
    dut.tpg_srp_valid.value = 1
    await FallingEdge(dut.clk)
    dut.tpg_srp_valid.value = 0
    flags = None
    for cycle in range(1, 20):
        if cycle == OUT_DELAY:
            halo_out = int(dut.srp_halo_out.value)
            assert field(halo_out, HALO_BITS * PORTS.index("n"), 8) == 0
        if int(dut.srp_l1b_valid.value):
            assert flags is None
            flags = field(int(dut.srp_l1b_flags.value), 0, 64)
            assert cycle == OUT_DELAY + 8 + FLAGS_AFTER_LOOKUP, f"flags in cycle {cycle}"
        await FallingEdge(dut.clk)
    assert flags is not None
    forced = {t for t in range(TOWERS) if (flags >> 2 * t) & 3 == FLAG_FORCED}
    assert forced == {3, 4, 5, 11, 12, 13, 19, 20, 21}, sorted(forced)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def deadline_changes(dut):
    """A raised deadline delays waiting crossings, a lowered one may drop them."""
    rng = random.Random(cocotb.RANDOM_SEED + 4)
    bench = Bench(dut, rng, deadline=3, enable=0xFF, orbit=64)
    await bench.reset()
    assert await bench.run(60, ALL_ON_TIME, deadline_change=(30, 12)) == 60
    checked = bench.checked
    assert await bench.run(60, ALL_ON_TIME, deadline_change=(20, 2)) - checked >= 60 - 12
    assert len(bench.uncertain) <= 12
    assert bench.missing_seen == 0


@cocotb.test(timeout_time=50, timeout_unit="us")
async def silent_neighbour_is_missing(dut):
    """A port that stops sending, last with a late word, stays missing an orbit later."""
    rng = random.Random(cocotb.RANDOM_SEED + 5)
    bench = Bench(dut, rng, deadline=2, enable=0x01, orbit=64)
    await bench.reset()
    await bench.run(70, ALL_ON_TIME)
    assert bench.missing_seen == 0
    await bench.run(1, weighted({"late": 1}))
    await bench.run(140, weighted({"missing": 1}))
    assert bench.missing_seen == 141


@cocotb.test(timeout_time=50, timeout_unit="us")
async def orbit_wrap_keeps_words(dut):
    """With an orbit of 100 the words around each wrap keep entries of their own."""
    rng = random.Random(cocotb.RANDOM_SEED + 6)
    bench = Bench(dut, rng, deadline=7, enable=0xFF, orbit=100)
    await bench.reset()
    assert await bench.run(330, ALL_ON_TIME, threshold_changes=False) == 330
    assert bench.missing_seen == 0


@cocotb.test(timeout_time=240, timeout_unit="us")
async def long_orbit_wrap(dut):
    """Orbit of 3,564 at the longest deadline over two wraps: on-time and early
    words are never missing, and late, wrong-stamp and missing words near the
    wrap still force their edges."""
    orbit = 3564
    rng = random.Random(cocotb.RANDOM_SEED + 7)
    bench = Bench(dut, rng, deadline=15, enable=0xFF, orbit=orbit)
    bench.bunch = orbit - 40
    await bench.reset()
    faults = {(orbit - 2, "n"): "late_one", (orbit - 1, "s"): "wrong", (0, "e"): "missing",
              (1, "w"): "late_one", (orbit - 1, "sw"): "late_one"}

    def modes(rng, bunch, port):
        if (bunch, port) in faults:
            return faults[(bunch, port)]
        return "ahead" if port == "ne" else "on_time"

    crossings = orbit + 80
    assert await bench.run(crossings, modes, threshold_changes=False) == crossings
    # the ahead port has no word for the first crossing
    expected = bench.intended_missing | {(0, "ne")}
    assert bench.missing_pairs == expected, sorted(bench.missing_pairs ^ expected)
    assert bench.missing_seen == 2 * len(faults) + 1
    dut._log.info(f"{crossings} crossings, missing {sorted(bench.missing_bunches)}")
