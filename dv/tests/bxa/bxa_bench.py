import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

LINKS, STRIPS, STRIP_BITS = 32, 5, 14
L1A, BC0, RESYNC = 1, 2, 4
UNLOCKED = (1, 0, 0, (0,) * STRIPS)


def pack(values, width):
    result = 0
    for index, value in enumerate(values):
        result |= (value & ((1 << width) - 1)) << (index * width)
    return result


def split(value, width, count):
    return [(value >> (index * width)) & ((1 << width) - 1) for index in range(count)]


class PortTiming:
    """Phase and counts of every cycle, as the specification defines them."""

    def __init__(self):
        self.running = False
        self.phase = 0
        self.xing = self.bunch = self.orbit = 0

    def cycle(self, strobe, cmd, orbit_len):
        length = min(max(orbit_len, 64), 4096)
        begins = False
        if strobe and not self.running:
            begins = True
            self.xing = self.bunch = self.orbit = 0
            self.running = True
        elif self.running:
            self.phase = (self.phase + 1) % 8
            if self.phase == 0 or (strobe and cmd & RESYNC):
                begins = True
                bc0 = strobe and cmd & BC0
                self.bunch = 0 if bc0 or self.bunch >= length - 1 else self.bunch + 1
                self.orbit += self.bunch == 0
                self.xing = (self.xing + 1) & 0xFFFF
        if begins:
            self.phase = 0
        return begins


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.timing = PortTiming()
        self.cycle_index = 0
        self.log = []
        self.cfg = dict(orbit_len=64, capture_phase=2, bx_offset=0, auto_align=0, orbits=1,
                        window_start=0, gap_len=8, near_empty=0, occupancy_level=16,
                        mask_enable=0, mask_start=0, mask_length=0)
        self.delays = [0] * LINKS
        self.records = [UNLOCKED] * LINKS
        self.last_capture = None
        self.driven = {}
        self.driven_records = list(self.records)

    async def reset(self, start_clock=True):
        dut = self.dut
        if not start_clock:
            await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.drive(0, 0, 0)
        if start_clock:
            Clock(dut.clk, 2, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def set(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def drive(self, strobe, cmd, hist_start):
        self.set("fc_strobe", strobe)
        self.set("fc_cmd", cmd)
        self.set("hist_start", hist_start)
        for name, value in self.cfg.items():
            self.set(name, value)
        self.set("delays", pack(self.delays, 4))
        self.set("rec_unlocked", pack([r[0] for r in self.records], 1))
        self.set("rec_error", pack([r[1] for r in self.records], 1))
        self.set("rec_bunch", pack([r[2] for r in self.records], 12))
        self.set("rec_strips", pack([pack(r[3], STRIP_BITS) for r in self.records], STRIPS * STRIP_BITS))
        changed = [int(r != d) for r, d in zip(self.records, self.driven_records)]
        self.set("rec_valid", pack(changed, 1))
        self.driven_records = list(self.records)

    def read_registered(self):
        dut = self.dut
        out = dict(valid=int(dut.aligned_valid.value), mismatch=int(dut.mismatch.value),
                   busy=int(dut.hist_busy.value), done=int(dut.hist_done.value),
                   applied=int(dut.hist_applied.value), delay_write=int(dut.delay_write.value),
                   delay_apply=int(dut.delay_apply.value))
        if out["valid"]:
            out.update(tag=int(dut.aligned_bc0_tag.value), bunch=int(dut.aligned_bunch.value),
                       xing=int(dut.aligned_xing.value), flag=int(dut.aligned_flag.value),
                       strips=int(dut.aligned_strips.value))
        if out["delay_write"]:
            out["delay"] = split(int(dut.delay.value), 4, LINKS)
        return out

    async def cycle(self, strobe=0, cmd=0, hist_start=0):
        """One clock cycle: inputs of this cycle, its capture and its registered outputs."""
        await FallingEdge(self.dut.clk)
        registered = self.read_registered()
        self.drive(strobe, cmd, hist_start)
        begins = self.timing.cycle(strobe, cmd, self.cfg["orbit_len"])
        await ReadOnly()
        capture = int(self.dut.capture.value)
        entry = dict(n=self.cycle_index, strobe=strobe, cmd=cmd, hist_start=hist_start, begins=begins,
                     running=self.timing.running, phase=self.timing.phase, xing=self.timing.xing,
                     bunch=self.timing.bunch, orbit=self.timing.orbit, capture=capture,
                     records=list(self.records), delays=list(self.delays), cfg=dict(self.cfg),
                     out=registered)
        self.log.append(entry)
        self.cycle_index += 1
        return entry

    def orbit_length(self):
        return min(max(self.cfg["orbit_len"], 64), 4096)

    def next_phase(self, strobe, cmd):
        """Port phase of the coming cycle for the given strobe."""
        if strobe and (cmd & RESYNC or not self.timing.running):
            return 0
        return (self.timing.phase + 1) % 8 if self.timing.running else None

    def placed_strobe(self):
        """Strobe and BC0 for a crossing that begins in the coming cycle at phase 0."""
        if self.timing.running and self.timing.bunch >= self.orbit_length() - 1:
            return 1, BC0
        return 1, 0

    def expected_captures(self):
        captures, last = [], None
        for entry in self.log:
            if (entry["running"] and entry["phase"] == entry["cfg"]["capture_phase"]
                    and (last is None or entry["n"] - last >= 8)):
                captures.append(entry)
                last = entry["n"]
        return captures

    def check_captures(self):
        expected = [e["n"] for e in self.expected_captures()]
        got = [e["n"] for e in self.log if e["capture"]]
        assert got == expected, f"capture cycles {got[:20]} != {expected[:20]}"
        return expected


def aligned_model(bench):
    """Expected aligned crossing of every capture, keyed by the cycle it is valid in."""
    expected = {}
    captures = bench.expected_captures()
    in_use = [0] * LINKS
    for index, entry in enumerate(captures):
        length = min(max(entry["cfg"]["orbit_len"], 64), 4096)
        aligned_bunch = (entry["bunch"] - entry["cfg"]["bx_offset"]) % length
        tag = int(aligned_bunch == 0)
        if tag:
            in_use = list(entry["delays"])
        flags = mismatch = strips = 0
        for link in range(LINKS):
            delay = in_use[link]
            record = captures[index - delay]["records"][link] if index >= delay else UNLOCKED
            unlocked, error, bunch, link_strips = record
            bad = unlocked or error
            miss = not bad and bunch != aligned_bunch
            flags |= int(bad or miss) << link
            mismatch |= int(miss) << link
            strips |= pack(link_strips, STRIP_BITS) << (link * STRIPS * STRIP_BITS)
        expected[entry["n"] + 2] = dict(tag=tag, bunch=aligned_bunch, xing=entry["xing"], flag=flags,
                                        strips=strips, mismatch=mismatch)
    return expected


def check_aligned(bench):
    expected = aligned_model(bench)
    for entry in bench.log:
        out = entry["out"]
        want = expected.get(entry["n"])
        assert out["valid"] == int(want is not None), f"cycle {entry['n']}: aligned valid"
        if want is None:
            assert out["mismatch"] == 0, f"cycle {entry['n']}: mismatch without valid"
            continue
        for key in ("tag", "bunch", "xing", "flag", "strips", "mismatch"):
            assert out[key] == want[key], (
                f"cycle {entry['n']}: aligned {key} {out[key]:#x} != {want[key]:#x}")
    return len(expected)

