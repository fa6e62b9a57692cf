"""Testbench pieces for the register block: register map, APB host and port layouts."""

import random
import subprocess
from dataclasses import dataclass, field
from pathlib import Path

import yaml
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import Apb4Bus, ApbMaster

ROOT = Path(__file__).resolve().parents[3]
CLOCK_PS = 2604
ACTIVE_OFFSET = 0x8000
SPY_BEATS = 512


@dataclass
class Register:
    name: str
    access: str
    shadow: bool
    ram: bool
    apply: str = "bc0"
    addrs: list = field(default_factory=list)
    resets: list = field(default_factory=list)
    fields: dict = field(default_factory=dict)

    @property
    def applied_at_write(self):
        """A shadowed register applied by its own write as well as at BC0."""
        return self.shadow and self.apply == "write"

    @property
    def mask(self):
        value = 0
        for shift_mask in self.fields.values():
            value |= shift_mask[1]
        return value

    def field_value(self, word, name):
        shift, mask = self.fields[name]
        return (word & mask) >> shift

    def place(self, name, value):
        shift, mask = self.fields[name]
        return (value << shift) & mask


def load_map(folder):
    """Register names and access from the description, addresses and resets from the C header."""
    description = yaml.safe_load((ROOT / "sw" / "gt_regs.yaml").read_text())["registers"]
    lines = ["#include <stdio.h>", '#include "gt_regs.h"', "int main(void) {"]
    for raw in description:
        name = raw["name"]
        if raw.get("count", 1) > 1:
            lines.append(f"  for (unsigned i = 0; i < GT_{name}_COUNT; i++)")
            lines.append(f'    printf("R {name} %u %u\\n", (unsigned)GT_{name}_ADDR(i),'
                         f" (unsigned)GT_{name}_RESET(i));")
        else:
            lines.append(f'  printf("R {name} %u %u\\n", (unsigned)GT_{name}_ADDR,'
                         f" (unsigned)GT_{name}_RESET);")
        for fld in raw["fields"]:
            macro = f"GT_{name}_{fld['name']}"
            lines.append(f'  printf("F {name} {fld["name"]} %u %u\\n", (unsigned){macro}_SHIFT,'
                         f" (unsigned){macro}_MASK);")
    lines += ["  return 0;", "}"]
    folder = Path(folder).resolve()
    source = folder / "regmap.c"
    program = folder / "regmap"
    source.write_text("\n".join(lines) + "\n")
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-I", str(ROOT / "sw"),
                    "-o", str(program), str(source)], check=True)
    output = subprocess.run([str(program)], check=True, capture_output=True, text=True).stdout

    registers = {raw["name"]: Register(raw["name"], raw["access"], bool(raw.get("shadow")),
                                       bool(raw.get("ram")), raw.get("apply", "bc0"))
                 for raw in description}
    for line in output.splitlines():
        words = line.split()
        if words[0] == "R":
            registers[words[1]].addrs.append(int(words[2]))
            registers[words[1]].resets.append(int(words[3]))
        else:
            registers[words[1]].fields[words[2]] = (int(words[3]), int(words[4]))
    return registers


# packed struct layouts, first member in the high bits
def layout(members):
    """members: (name, width, count) in declaration order; returns name -> (lsb, width, count)."""
    position = sum(width * count for _, width, count in members)
    places = {}
    for name, width, count in members:
        position -= width * count
        places[name] = (position, width, count)
    return places


def member(value, places, name, index=0):
    lsb, width, count = places[name]
    assert index < count
    return (value >> (lsb + index * width)) & ((1 << width) - 1)


NUM_LINKS = 32
NUM_TOWERS = 32

TIMING = layout([("running", 1, 1), ("xing_start", 1, 1), ("phase", 3, 1), ("bunch", 12, 1),
                 ("orbit", 32, 1), ("xing", 16, 1), ("bc0", 1, 1), ("l1a", 1, 1),
                 ("resync", 1, 1), ("ecr", 1, 1)])
TIMING_CFG = layout([("orbit_len", 13, 1), ("capture_phase", 3, 1), ("bx_offset", 12, 1)])
THROTTLE_LEVEL = [("slots", 4, 1), ("l1a_fifo", 7, 1), ("block_beats", 11, 1)]
THROTTLE_CFG = layout([("warn", 22, 1), ("busy", 22, 1), ("hyst", 22, 1)])
BXA_CFG = layout([("delay", 4, NUM_LINKS), ("hist_auto_align", 1, 1), ("hist_orbits", 8, 1),
                  ("hist_window_start", 12, 1), ("hist_gap_len", 8, 1),
                  ("hist_near_empty", 8, 1), ("hist_occupancy_level", 14, 1),
                  ("hist_mask_enable", 1, 1), ("hist_mask_start", 12, 1),
                  ("hist_mask_length", 12, 1)])
TPG_CFG = layout([("strip_map", 8, 160), ("taps", 10, 6), ("five_tap", 1, 1), ("shift", 4, 1),
                  ("fg_ratio", 8, 1), ("fg_min_et", 16, 1), ("segment", 36, 16)])
SEGMENT = layout([("start", 16, 1), ("base", 8, 1), ("slope", 12, 1)])
TET_CFG = layout([("offset", 22, 1), ("window_min", 21, 1), ("window_max", 21, 1)])
SRP_CFG = layout([("low_thr", 16, NUM_TOWERS), ("high_thr", 16, NUM_TOWERS),
                  ("halo_deadline", 4, 1), ("halo_enable", 8, 1)])
TIME_CFG = layout([("mode", 2, 1), ("window_low", 8, 1), ("window_high", 8, 1),
                   ("pedestal", 16, 1), ("amp_min", 18, 1)])
READOUT_CFG = layout([("latency", 10, 1), ("zs_mode", 2, 1), ("zs_normal", 16, 1),
                      ("zs_minimal", 16, 1), ("force_mask", 25, NUM_LINKS), ("timeout", 8, 1),
                      ("filter_enable", 1, 1), ("filter_min", 28, 1), ("filter_max", 28, 1),
                      ("filter_pedestal", 16, 1), ("filter_thr_loss", 16, 1),
                      ("time_cfg", 52, 1), ("cal_zs_mode", 2, 1)])
CAL_STEP = layout([("amplitude", 12, 1), ("count", 8, 1), ("tower_mask", 32, 1)])
CAL_CFG = layout([("steps", 4, 1), ("loop_enable", 1, 1), ("zs_mode", 2, 1), ("period", 8, 1),
                  ("fire_bunch", 12, 1), ("delay", 10, 1), ("step", 52, 8)])
CAL_STATUS = layout([("armed", 1, 1), ("running", 1, 1), ("done", 1, 1), ("pending", 1, 1),
                     ("step", 3, 1), ("pulse", 8, 1), ("passes", 16, 1)])
CAL_EVENTS = layout([("fired", 1, 1), ("read_out", 1, 1), ("refused", 1, 1), ("missed", 1, 1),
                     ("skipped", 1, 1), ("done", 1, 1)])
LDQ_SELECT = layout([("normal", 1, 1), ("calibration", 1, 1), ("empty", 1, 1),
                     ("rejected", 1, 1), ("lost", 1, 1), ("flushed", 1, 1)])
LDQ_CFG = layout([("enable", 1, 1), ("select", 6, 1), ("prescale", 16, 1)])
INJECT = layout([("target", 3, 1), ("link", 5, 1), ("bit_a", 7, 1), ("bit_b", 7, 1), ("word", 2, 1)])
TL_EVENTS = layout([("bad_frame", 1, 1), ("lock_lost", 1, 1), ("mismatch", 1, 1)])
RL_EVENTS = layout([("crc", 1, 1), ("length", 1, 1), ("timeout", 1, 1), ("missing", 1, 1),
                    ("header_mismatch", 1, 1), ("stray_word", 1, 1), ("derand_single", 1, 1),
                    ("derand_double", 1, 1), ("listed", 5, 1)])
RL_EVENTS_W = 13
L1B_EVENTS = layout([("ecc_single", 1, 1), ("ecc_double", 1, 1), ("stale", 1, 1),
                     ("empty_event", 1, 1), ("lost_event", 1, 1), ("run_merge", 1, 1)])
HIST_STATUS = layout([("busy", 1, 1), ("done", 1, 1), ("applied", 1, 1), ("no_gap", 1, NUM_LINKS),
                      ("out_of_range", 1, NUM_LINKS), ("phase", 8, NUM_LINKS)])
OOS_CAUSE = layout([("strobe_missing", 1, 1), ("strobe_phase", 1, 1), ("bc0_missing", 1, 1),
                    ("bc0_early", 1, 1)])

INPUTS = ["psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot", "tcd_timing",
          "tcd_csr_apply", "inject_csr_done", "tcd_csr_throttle", "tcd_csr_running",
          "tcd_csr_synced", "tcd_csr_oos_cause", "lrx_csr_locked", "lrx_csr_events",
          "bxa_csr_mismatch", "bxa_csr_hist_status", "bxa_csr_delay_write", "bxa_csr_delay_apply", "bxa_csr_delay",
          "srp_csr_halo_missing",
          "l1b_csr_events", "l1b_csr_next_event", "rin_csr_events", "evb_csr_reject",
          "evb_csr_occupancy", "cal_csr_status", "cal_csr_events", "axis_csr_tdata", "axis_csr_tlast", "axis_csr_tvalid",
          "axis_csr_tready", "ldq_csr_fill", "ldq_csr_copied", "ldq_csr_dropped"]

TOP_INPUTS = ["psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot", "tl_data_i",
              "tl_valid_i", "rl_data_i", "rl_valid_i", "fc_cmd_i", "fc_strobe_i", "m_axis_tready"]
TOP_INPUTS += [f"halo_{d}_in_{s}_i" for d in ("n", "ne", "e", "se", "s", "sw", "w", "nw")
               for s in ("valid", "stamp", "edge")]

# crossing start with BC0 on the timing broadcast, which applies nothing by itself
BROADCAST_BC0 = (1 << TIMING["xing_start"][0]) | (1 << TIMING["bc0"][0])
FC_BC0 = 1 << 1


class Env:
    def __init__(self, dut, folder="."):
        self.dut = dut
        self.regs = load_map(folder)
        self.random = random.Random(1)
        self.apb = None
        self.top = dut._name == "gt_top"
        self.csr = dut.u_csr if self.top else dut
        self.strobes = None
        self.bc0_request = None

    async def start(self):
        for name in TOP_INPUTS if self.top else INPUTS:
            getattr(self.dut, name).value = 0
        self.dut.rst_n.value = 0
        Clock(self.dut.clk, CLOCK_PS, unit="ps").start()
        self.apb = ApbMaster(Apb4Bus.from_entity(self.dut), self.dut.clk)
        self.apb.return_int = True
        await self.reset()

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        await self.cycles(cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        # the top synchronizes the release over two edges
        await self.cycles(self.release_edges)

    @property
    def release_edges(self):
        return 2 if self.top else 1

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def reg(self, name):
        return self.regs[name]

    def addr(self, name, index=0):
        return self.regs[name].addrs[index]

    async def read(self, addr, error=False):
        return await self.apb.read(addr, error_expected=error)

    async def write(self, addr, data, strb=0xF, error=False):
        await self.apb.write(addr, data & 0xFFFFFFFF, strb=strb, error_expected=error)

    async def read_reg(self, name, index=0):
        return await self.read(self.addr(name, index))

    async def write_reg(self, name, data, index=0, strb=0xF):
        await self.write(self.addr(name, index), data, strb)

    async def run_strobes(self):
        """Fast-command strobes every crossing, carrying BC0 when one is asked for."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            dut.fc_strobe_i.value = 1
            dut.fc_cmd_i.value = FC_BC0 if self.bc0_request else 0
            request, self.bc0_request = self.bc0_request, None
            await RisingEdge(dut.clk)
            dut.fc_strobe_i.value = 0
            dut.fc_cmd_i.value = 0
            if request:
                request.set()
            await self.cycles(6)

    async def apply(self):
        """Make one apply cycle of the shadow copies: the apply input of the unit, or a strobe
        carrying BC0 on the top level, applied in the cycle after the strobe."""
        if self.top:
            if self.strobes is None:
                self.strobes = cocotb.start_soon(self.run_strobes())
            self.bc0_request = Event()
            await self.bc0_request.wait()
            await self.cycles(2)
        else:
            await RisingEdge(self.dut.clk)
            self.dut.tcd_csr_apply.value = 1
            await RisingEdge(self.dut.clk)
            self.dut.tcd_csr_apply.value = 0

    async def command(self, name):
        await self.write_reg("CMD", self.reg("CMD").place(name, 1))

    async def pulse(self, signal, value, cycles=1):
        await RisingEdge(self.dut.clk)
        signal.value = value
        await self.cycles(cycles)
        signal.value = 0

    async def settle(self):
        await ReadOnly()

    def shadow_words(self):
        """(register, index, staging address) of every shadowed word in address order."""
        words = [(r, i, a) for r in self.regs.values() if r.shadow for i, a in enumerate(r.addrs)]
        return sorted(words, key=lambda word: word[2])
