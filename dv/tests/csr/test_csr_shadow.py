"""Shadowed registers: apply at BC0, write in the apply cycle, parity scrub and configuration ports."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from csr_env import (ACTIVE_OFFSET, BROADCAST_BC0, BXA_CFG, CAL_CFG, CAL_STEP, INJECT,
                     LDQ_CFG, LDQ_SELECT, READOUT_CFG, SEGMENT,
                     SRP_CFG, TET_CFG, THROTTLE_CFG, THROTTLE_LEVEL, TIME_CFG, TIMING, TIMING_CFG,
                     TPG_CFG, Env, layout, member)

LEVEL = layout(THROTTLE_LEVEL)
MET_CFG = layout([("enable", 1, 1), ("min_et", 16, 1), ("shift", 4, 1), ("coef_x", 12, 32),
                  ("coef_y", 12, 32)])
INJECT_CONFIG = 4


class Model:
    """Register values as software wrote them: staging, active and plain words."""

    def __init__(self, env):
        self.env = env
        self.words = {}
        self.active = {}
        for reg in env.regs.values():
            for addr, reset in zip(reg.addrs, reg.resets):
                self.words[addr] = reset
                if reg.shadow:
                    self.active[addr] = reset

    def write(self, reg, index, data, strb=0xF):
        addr = reg.addrs[index]
        byte_mask = sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)
        self.words[addr] = (self.words[addr] & ~byte_mask | data & byte_mask) & reg.mask
        if reg.applied_at_write:
            self.active[addr] = self.words[addr]

    def apply(self):
        for addr in self.active:
            self.active[addr] = self.words[addr]

    def latch_filter(self):
        env = self.env
        self.words[env.addr("FILTER_MIN")] = self.words[env.addr("FILTER_MIN_STAGE")]
        self.words[env.addr("FILTER_MAX")] = self.words[env.addr("FILTER_MAX_STAGE")]

    def value(self, name, index=0):
        reg = self.env.reg(name)
        addr = reg.addrs[index]
        return self.active[addr] if reg.shadow else self.words[addr]

    def field(self, name, field, index=0):
        return self.env.reg(name).field_value(self.value(name, index), field)


def pack(places, values):
    word = 0
    for name, value in values.items():
        if isinstance(value, list):
            lsb, width, _ = places[name]
            for index, item in enumerate(value):
                word |= item << (lsb + index * width)
        else:
            word |= value << places[name][0]
    return word


def expected_ports(model):
    """Configuration ports computed from the register values."""
    f = model.field
    orbit_len = min(max(f("ORBIT_LEN", "VALUE"), 64), 4096)
    ports = {}
    ports["csr_timing_cfg"] = pack(TIMING_CFG, dict(
        orbit_len=orbit_len, capture_phase=f("TIMING_CFG", "CAPTURE_PHASE"),
        bx_offset=f("TIMING_CFG", "BX_OFFSET")))

    def level(name):
        return pack(LEVEL, dict(slots=f(name, "SLOTS"), l1a_fifo=f(name, "L1A_FIFO"),
                                block_beats=f(name, "BLOCK_BEATS")))

    ports["csr_throttle_cfg"] = pack(THROTTLE_CFG, dict(warn=level("THROTTLE_WARN"),
                                                        busy=level("THROTTLE_BUSY"),
                                                        hyst=level("THROTTLE_HYST")))
    ports["csr_lrx_cfg"] = f("LRX_CFG", "UNLOCK_COUNT")
    delays = [(model.value("LINK_DELAY", link // 8) >> (4 * (link % 8))) & 0xF for link in range(32)]
    ports["csr_bxa_cfg"] = pack(BXA_CFG, dict(
        delay=delays, hist_auto_align=f("HIST_CFG", "AUTO_ALIGN"),
        hist_orbits=f("HIST_CFG", "ORBITS"), hist_window_start=f("HIST_CFG", "WINDOW_START"),
        hist_gap_len=f("HIST_GAP", "GAP_LEN"), hist_near_empty=f("HIST_GAP", "NEAR_EMPTY"),
        hist_occupancy_level=f("HIST_GAP", "OCC_LEVEL"),
        hist_mask_enable=f("HIST_MASK", "ENABLE"), hist_mask_start=f("HIST_MASK", "START"),
        hist_mask_length=f("HIST_MASK", "LENGTH")))
    strips = [(model.value("STRIP_MAP", slot // 4) >> (8 * (slot % 4))) & 0xFF for slot in range(160)]
    segments = [pack(SEGMENT, dict(start=f("SEGMENT_A", "START", j), base=f("SEGMENT_A", "BASE", j),
                                   slope=f("SEGMENT_B", "SLOPE", j))) for j in range(16)]
    ports["csr_tpg_cfg"] = pack(TPG_CFG, dict(
        strip_map=strips, taps=[f("TPG_TAP", "VALUE", i) for i in range(6)],
        five_tap=f("TPG_CFG", "FIVE_TAP"), shift=f("TPG_CFG", "SHIFT"),
        fg_ratio=f("TPG_CFG", "FG_RATIO"), fg_min_et=f("TPG_FG_MIN", "VALUE"), segment=segments))
    ports["csr_tet_cfg"] = pack(TET_CFG, dict(
        offset=f("TET_OFFSET", "VALUE"), window_min=f("TET_MIN", "VALUE"),
        window_max=f("TET_MAX", "VALUE")))
    ports["csr_srp_cfg"] = pack(SRP_CFG, dict(
        low_thr=[f("SRP_THR", "LOW", t) for t in range(32)],
        high_thr=[f("SRP_THR", "HIGH", t) for t in range(32)],
        halo_deadline=f("SRP_CFG", "HALO_DEADLINE"), halo_enable=f("SRP_CFG", "HALO_ENABLE")))
    ports["csr_readout_cfg"] = pack(READOUT_CFG, dict(
        latency=f("L1B_LATENCY", "VALUE"), zs_mode=f("ZS_CFG", "MODE"),
        zs_normal=f("ZS_THR", "NORMAL"), zs_minimal=f("ZS_THR", "MINIMAL"),
        force_mask=[f("FORCE_MASK", "MASK", link) for link in range(32)],
        timeout=f("RIN_TIMEOUT", "VALUE"), filter_enable=f("FILTER_CFG", "ENABLE"),
        filter_min=f("FILTER_MIN", "VALUE"), filter_max=f("FILTER_MAX", "VALUE"),
        filter_pedestal=f("FILTER_PEDESTAL", "VALUE"), filter_thr_loss=f("FILTER_THR_LOSS", "VALUE"),
        time_cfg=pack(TIME_CFG, dict(
            mode=f("TIME_CFG", "MODE"), window_low=f("TIME_CFG", "TLO"),
            window_high=f("TIME_CFG", "THI"), pedestal=f("TIME_PED", "PEDESTAL"),
            amp_min=f("TIME_AMP", "MIN"))),
        cal_zs_mode=f("CAL_CFG", "ZS_MODE")))
    ports["csr_met_cfg"] = pack(MET_CFG, dict(
        enable=f("MET_CFG", "ENABLE"), min_et=f("MET_CFG", "MIN"), shift=f("MET_CFG", "SHIFT"),
        coef_x=[f("MET_COEF", "CX", t) for t in range(32)],
        coef_y=[f("MET_COEF", "CY", t) for t in range(32)]))
    steps = [pack(CAL_STEP, dict(amplitude=f("CAL_STEP", "AMPLITUDE", j),
                                 count=f("CAL_STEP", "COUNT", j),
                                 tower_mask=f("CAL_MASK", "MASK", j))) for j in range(8)]
    ports["csr_cal_cfg"] = pack(CAL_CFG, dict(
        steps=f("CAL_CFG", "STEPS"), loop_enable=f("CAL_CFG", "LOOP"),
        zs_mode=f("CAL_CFG", "ZS_MODE"), period=f("CAL_CFG", "PERIOD"),
        fire_bunch=f("CAL_FIRE", "FIRE_BUNCH"), delay=f("CAL_FIRE", "DELAY"), step=steps))
    select = pack(LDQ_SELECT, dict(
        normal=f("LDQ_CFG", "SEL_NORMAL"), calibration=f("LDQ_CFG", "SEL_CAL"),
        empty=f("LDQ_CFG", "SEL_EMPTY"), rejected=f("LDQ_CFG", "SEL_REJECTED"),
        lost=f("LDQ_CFG", "SEL_LOST"), flushed=f("LDQ_CFG", "SEL_FLUSHED")))
    ports["csr_ldq_cfg"] = pack(LDQ_CFG, dict(
        enable=f("LDQ_CFG", "ENABLE"), select=select, prescale=f("LDQ_CFG", "PRESCALE")))
    return ports


async def check_ports(env, model, label):
    await FallingEdge(env.dut.clk)
    for name, expected in expected_ports(model).items():
        value = int(getattr(env.csr, name).value)
        assert value == expected, f"{label}: {name} 0x{value:X}, expected 0x{expected:X}"


CONFIG_REGISTERS = [r for r in ("ORBIT_LEN", "TIMING_CFG", "LRX_CFG", "LINK_DELAY", "HIST_CFG",
                                "HIST_GAP", "TPG_CFG", "TPG_FG_MIN", "TPG_TAP", "STRIP_MAP",
                                "SEGMENT_A", "SEGMENT_B", "TET_OFFSET", "TET_MIN", "TET_MAX",
                                "SRP_CFG", "SRP_THR", "L1B_LATENCY", "THROTTLE_WARN",
                                "THROTTLE_BUSY", "THROTTLE_HYST", "ZS_CFG", "ZS_THR", "TIME_CFG",
                                "TIME_PED", "TIME_AMP", "RIN_TIMEOUT", "FORCE_MASK",
                                "FILTER_CFG", "FILTER_MIN_STAGE", "FILTER_MAX_STAGE",
                                "FILTER_PEDESTAL", "FILTER_THR_LOSS", "HIST_MASK", "CAL_CFG",
                                "CAL_FIRE", "CAL_STEP", "CAL_MASK", "MET_CFG", "MET_COEF",
                                "LDQ_CFG")]


async def write_all(env, model, orbit_len=None):
    rng = env.random
    for name in CONFIG_REGISTERS:
        reg = env.reg(name)
        for index in range(len(reg.addrs)):
            data = rng.getrandbits(32)
            if name == "ORBIT_LEN" and orbit_len is not None:
                data = orbit_len
            await env.write_reg(name, data, index)
            model.write(reg, index, data)


@cocotb.test(timeout_time=80, timeout_unit="us")
async def apply_at_bc0(dut):
    """Staged values reach the active copies and the configuration ports only at the apply."""
    env = Env(dut)
    await env.start()
    model = Model(env)
    await check_ports(env, model, "reset")

    for orbit_len in (None, 10, 5000, 64, 4096, 0x1FFF):
        await write_all(env, model, orbit_len)
        await check_ports(env, model, "staged")

        # the timing broadcast alone applies nothing, even a crossing start with bc0
        if not env.top:
            for value in (1 << TIMING["bc0"][0], 1 << TIMING["xing_start"][0], BROADCAST_BC0):
                await env.pulse(dut.tcd_timing, value)
        await check_ports(env, model, "no apply")
        for reg, index, addr in env.shadow_words():
            active = await env.read(addr + ACTIVE_OFFSET)
            assert active == model.active[addr], f"{reg.name}[{index}] active changed early"

        await env.apply()
        model.apply()
        await check_ports(env, model, "applied")
        for reg, index, addr in env.shadow_words():
            assert await env.read(addr) == model.words[addr], f"{reg.name}[{index}] staging"
            active = await env.read(addr + ACTIVE_OFFSET)
            assert active == model.active[addr], f"{reg.name}[{index}] active 0x{active:08X}"

        await env.command("FILTER_LATCH")
        model.latch_filter()
        await check_ports(env, model, "latched")


async def write_near_apply(env, addr, data, delay):
    """Write, and drive the apply in the cycle that completes the transfer plus delay cycles."""
    dut = env.dut
    env.apb.write_nowait(addr, data)
    while True:
        await FallingEdge(dut.clk)
        if int(dut.psel.value) and int(dut.penable.value) and int(dut.pready.value):
            break
    for _ in range(delay):
        await FallingEdge(dut.clk)
    dut.tcd_csr_apply.value = 1
    await FallingEdge(dut.clk)
    dut.tcd_csr_apply.value = 0
    await env.apb.wait()


@cocotb.test(timeout_time=80, timeout_unit="us")
async def write_in_apply_cycle(dut):
    """A write completing in the apply cycle lands in staging only, one a cycle earlier is applied,
    and a word applied at its write keeps the write in either case."""
    env = Env(dut)
    await env.start()
    addr = env.addr("TET_MAX")
    await env.write(addr, 0x0000AAAA)
    await env.apply()

    await write_near_apply(env, addr, 0x00055555, 0)
    assert await env.read(addr) == 0x00055555
    assert await env.read(addr + ACTIVE_OFFSET) == 0x0000AAAA, "write in the apply cycle applied"
    assert int(dut.csr_tet_cfg.value) & 0x1FFFFF == 0x0000AAAA
    await env.apply()
    assert await env.read(addr + ACTIVE_OFFSET) == 0x00055555

    await write_near_apply(env, addr, 0x00012345, 1)
    assert await env.read(addr + ACTIVE_OFFSET) == 0x00012345, "write before the apply cycle lost"

    # a word applied at its write keeps the write when an apply meets it
    reg = env.reg("LDQ_CFG")
    assert reg.applied_at_write
    addr = reg.addrs[0]
    await env.write(addr, 0x00030005)
    for delay, data in ((0, 0x0007007F), (1, 0x0002001A)):
        await write_near_apply(env, addr, data, delay)
        assert await env.read(addr) == data
        assert await env.read(addr + ACTIVE_OFFSET) == data, f"apply {delay} cycles after the write"
        port = int(dut.csr_ldq_cfg.value)
        assert member(port, LDQ_CFG, "prescale") == data >> 16
        assert member(port, LDQ_CFG, "enable") == data & 1


@cocotb.test(timeout_time=80, timeout_unit="us")
async def auto_align_delays(dut):
    """The alignment unit writes the staging delays, software bytes in the same cycle win."""
    env = Env(dut)
    await env.start()
    rng = env.random
    reg = env.reg("LINK_DELAY")
    delays = [rng.randrange(16) for _ in range(32)]
    words = [sum(delays[8 * i + j] << (4 * j) for j in range(8)) for i in range(4)]
    await RisingEdge(dut.clk)
    dut.bxa_csr_delay.value = sum(d << (4 * link) for link, d in enumerate(delays))
    await env.pulse(dut.bxa_csr_delay_write, 1)
    for i in range(4):
        assert await env.read(reg.addrs[i]) == words[i], f"LINK_DELAY{i} staging"
        assert await env.read(reg.addrs[i] + ACTIVE_OFFSET) == 0, f"LINK_DELAY{i} applied early"
    await env.apply()
    await FallingEdge(dut.clk)
    port = int(dut.csr_bxa_cfg.value)
    assert [member(port, BXA_CFG, "delay", link) for link in range(32)] == delays

    # software write to the low half of word 1 in the same cycle as a new auto-align result
    delays = [rng.randrange(16) for _ in range(32)]
    words = [sum(delays[8 * i + j] << (4 * j) for j in range(8)) for i in range(4)]
    dut.bxa_csr_delay.value = sum(d << (4 * link) for link, d in enumerate(delays))
    env.apb.write_nowait(reg.addrs[1], 0x89ABCDEF, strb=0b0011)
    while True:
        await FallingEdge(dut.clk)
        if int(dut.pready.value):
            break
    dut.bxa_csr_delay_write.value = 1
    await FallingEdge(dut.clk)
    dut.bxa_csr_delay_write.value = 0
    await env.apb.wait()
    words[1] = (words[1] & 0xFFFF0000) | 0xCDEF
    for i in range(4):
        value = await env.read(reg.addrs[i])
        assert value == words[i], f"LINK_DELAY{i}: 0x{value:08X}, expected 0x{words[i]:08X}"


async def inject(env, name, index, bit, active_form=False):
    addr = env.addr(name, index)
    await env.write_reg("INJECT_ADDR", addr | (ACTIVE_OFFSET if active_form else 0))
    reg = env.reg("INJECT")
    await env.write_reg("INJECT", reg.place("TARGET", INJECT_CONFIG) | reg.place("BIT_A", bit))


async def watch(env, port, places, name, cycles, index=0):
    values = []
    for _ in range(cycles):
        await FallingEdge(env.dut.clk)
        values.append(member(int(getattr(env.csr, port).value), places, name, index))
    return values


@cocotb.test(timeout_time=80, timeout_unit="us")
async def scrub_repairs_from_applied(dut):
    """A flipped active bit is repaired from the last applied copy, never from staging."""
    env = Env(dut)
    await env.start()
    parity = env.reg("PARITY_STATUS")
    irq = env.reg("IRQ_STATUS")
    tet_min = env.addr("TET_MIN")

    # applied X, staged Y, then bit 5 of the active copy flips
    await env.write(tet_min, 0x0001F00F)
    await env.apply()
    await env.write(tet_min, 0x00000777)
    watcher = cocotb.start_soon(watch(env, "csr_tet_cfg", TET_CFG, "window_min", 400))
    await inject(env, "TET_MIN", 0, 5)
    seen = await watcher
    assert set(seen) == {0x0001F00F}, "the port left the last applied value"
    assert await env.read(tet_min + ACTIVE_OFFSET) == 0x0001F00F
    assert await env.read(tet_min) == 0x00000777
    status = await env.read(parity.addrs[0])
    assert parity.field_value(status, "COUNT") == 1
    assert parity.field_value(status, "LAST_ADDR") == tet_min
    assert irq.field_value(await env.read(irq.addrs[0]), "PARITY") == 1
    assert env.reg("INJECT").field_value(await env.read_reg("INJECT"), "TARGET") == 0

    # interrupt follows the mask, and W1C clears it
    await env.write(irq.addrs[0], 0xFFFFFFFF ^ irq.place("PARITY", 1))
    assert int(dut.irq_o.value) == 0
    await env.write_reg("IRQ_MASK", irq.place("PARITY", 1))
    await FallingEdge(dut.clk)
    assert int(dut.irq_o.value) == 1
    await env.write(irq.addrs[0], irq.place("PARITY", 1))
    await FallingEdge(dut.clk)
    assert int(dut.irq_o.value) == 0

    # a word never applied since reset returns to its reset value, not to the staged one
    thr = env.reg("SRP_THR")
    await env.write(thr.addrs[9], 0x00010002)
    watcher = cocotb.start_soon(watch(env, "csr_srp_cfg", SRP_CFG, "high_thr", 400, 9))
    await inject(env, "SRP_THR", 9, 20, active_form=True)
    seen = await watcher
    assert set(seen) == {0xFFFF}, "the port left the reset value"
    assert await env.read(thr.addrs[9] + ACTIVE_OFFSET) == thr.resets[9]
    status = await env.read(parity.addrs[0])
    assert parity.field_value(status, "COUNT") == 2
    assert parity.field_value(status, "LAST_ADDR") == thr.addrs[9]

    # bits outside the fields, or past the word, flip nothing
    for bit in (25, 40):
        await inject(env, "TET_MIN", 0, bit)
        await env.cycles(200)
        assert parity.field_value(await env.read(parity.addrs[0]), "COUNT") == 2
        assert await env.read(tet_min + ACTIVE_OFFSET) == 0x0001F00F

    # a strip map byte, applied, checked at the port
    strips = env.reg("STRIP_MAP")
    await env.write(strips.addrs[7], 0x11223344)
    await env.apply()
    watcher = cocotb.start_soon(watch(env, "csr_tpg_cfg", TPG_CFG, "strip_map", 400, 31))
    await inject(env, "STRIP_MAP", 7, 31)
    seen = await watcher
    assert set(seen) == {0x11}, "the port left the last applied strip"

    # the count clears with the error counters, the address stays
    await env.command("COUNTER_CLEAR")
    status = await env.read(parity.addrs[0])
    assert parity.field_value(status, "COUNT") == 0
    assert parity.field_value(status, "LAST_ADDR") == strips.addrs[7]


async def inject_behind_scrub(env, name, index, bit):
    """Flip an active bit just after the scrubber has passed the word, so it stays bad for
    most of a scrub round."""
    dut = env.dut
    addr = env.addr(name, index)
    order = [word_addr for _, _, word_addr in env.shadow_words()]
    after = (order.index(addr) + 1) % len(order)
    await env.write_reg("INJECT_ADDR", addr)
    while True:
        await FallingEdge(dut.clk)
        if int(dut.u_scrub.index_s0_q.value) == after:
            break
    reg = env.reg("INJECT")
    await env.write_reg("INJECT", reg.place("TARGET", INJECT_CONFIG) | reg.place("BIT_A", bit))


async def watch_ports(env, model, cycles, changes=None):
    """Compare every configuration port with the model each cycle; changes maps a cycle to a
    model update made before that cycle is compared."""
    expected = expected_ports(model)
    for cycle in range(cycles):
        if changes and cycle in changes:
            changes[cycle]()
            expected = expected_ports(model)
        await FallingEdge(env.dut.clk)
        for name, value in expected.items():
            seen = int(getattr(env.csr, name).value)
            assert seen == value, f"cycle {cycle}: {name} 0x{seen:X}, expected 0x{value:X}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def bad_word_held_at_port(dut):
    """While an active word has bad parity, the ports carry its last applied value and a read
    of the active address returns the stored copy, until the scrubber repairs it."""
    env = Env(dut)
    await env.start()
    model = Model(env)
    parity = env.reg("PARITY_STATUS")
    rng = env.random
    # the scrubber checks one word per cycle, and the flip lands just behind it
    scrub_round = len(env.shadow_words()) + 20
    await write_all(env, model, 128)
    await env.apply()
    model.apply()

    # one word of each kind of consumer, trigger path and readout path
    cases = [("TET_MIN", 0, 3), ("LINK_DELAY", 2, 30), ("SRP_THR", 17, 16), ("ZS_THR", 0, 9),
             ("TIME_CFG", 0, 18), ("TIME_AMP", 0, 17), ("FORCE_MASK", 31, 24), ("ORBIT_LEN", 0, 6),
             ("HIST_MASK", 0, 31), ("CAL_CFG", 0, 9), ("CAL_FIRE", 0, 20), ("CAL_STEP", 7, 16),
             ("CAL_MASK", 3, 0), ("LDQ_CFG", 0, 16)]
    for count, (name, index, bit) in enumerate(cases, start=1):
        reg = env.reg(name)
        addr = reg.addrs[index]
        staged = rng.getrandbits(32) & reg.mask
        await env.write(addr, staged)
        model.write(reg, index, staged)
        # a word applied at its write has the staged value as its last applied copy
        applied = model.active[addr]
        await inject_behind_scrub(env, name, index, bit)
        stored = await env.read(addr + ACTIVE_OFFSET)
        assert stored == applied ^ (1 << bit), f"{name}: active read 0x{stored:08X}"
        await watch_ports(env, model, scrub_round)
        assert await env.read(addr + ACTIVE_OFFSET) == applied, f"{name} not repaired"
        assert await env.read(addr) == staged
        status = await env.read(parity.addrs[0])
        assert parity.field_value(status, "COUNT") == count
        assert parity.field_value(status, "LAST_ADDR") == addr

    # an upset just before the apply: the staged value takes over at the apply
    reg = env.reg("TET_MAX")
    addr = reg.addrs[0]
    await env.write(addr, 0x00012345)
    model.write(reg, 0, 0x00012345)
    await inject_behind_scrub(env, "TET_MAX", 0, 0)
    assert await env.read(addr + ACTIVE_OFFSET) == model.active[addr] ^ 1
    await watch_ports(env, model, 6)
    dut.tcd_csr_apply.value = 1
    await FallingEdge(dut.clk)
    dut.tcd_csr_apply.value = 0
    model.apply()
    for name, value in expected_ports(model).items():
        seen = int(getattr(env.csr, name).value)
        assert seen == value, f"after the apply: {name} 0x{seen:X}, expected 0x{value:X}"
    await watch_ports(env, model, scrub_round)
    assert await env.read(addr + ACTIVE_OFFSET) == 0x00012345


@cocotb.test(timeout_time=80, timeout_unit="us")
async def write_meets_repair(dut):
    """A write of a word applied at its write that completes in the cycle in which the scrubber
    repairs the word is in force: every copy and the port take the written value."""
    env = Env(dut)
    await env.start()
    model = Model(env)
    parity = env.reg("PARITY_STATUS")
    reg = env.reg("LDQ_CFG")
    addr = reg.addrs[0]
    await env.write(addr, 0x00050003)
    model.write(reg, 0, 0x00050003)
    await inject_behind_scrub(env, "LDQ_CFG", 0, 1)
    assert await env.read(addr + ACTIVE_OFFSET) == 0x00050003 ^ 0x2

    # the repair comes two cycles after the word's index is issued, and a write set up in
    # that cycle completes two cycles later
    position = [word_addr for _, _, word_addr in env.shadow_words()].index(addr)
    while True:
        await FallingEdge(dut.clk)
        if int(dut.u_scrub.index_s0_q.value) == position:
            break
    data = 0x0009007E
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = addr
    dut.pwdata.value = data
    dut.pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.pready.value) == 1, "write not completing in the planned cycle"
    assert int(dut.u_scrub.scrub_shadow_repair.value) == 1, "no repair in the write cycle"
    assert int(dut.u_scrub.scrub_shadow_repair_index.value) == position
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    model.write(reg, 0, data)

    await watch_ports(env, model, 8)
    assert await env.read(addr) == data
    assert await env.read(addr + ACTIVE_OFFSET) == data, "the repair overwrote the write"
    assert parity.field_value(await env.read(parity.addrs[0]), "COUNT") == 1


@cocotb.test(timeout_time=80, timeout_unit="us")
async def filter_latch(dut):
    """The filter window moves from the staged pair to the active pair only on the latch command."""
    env = Env(dut)
    await env.start()
    await env.write_reg("FILTER_MIN_STAGE", 0x0123456)
    await env.write_reg("FILTER_MAX_STAGE", 0xFEDCBA9)
    assert await env.read_reg("FILTER_MIN") == 0
    assert await env.read_reg("FILTER_MAX") == 0xFFFFFFF
    port = int(env.csr.csr_readout_cfg.value)
    assert member(port, READOUT_CFG, "filter_min") == 0
    await env.apply()
    assert await env.read_reg("FILTER_MIN") == 0, "filter pair applied at BC0"
    await env.command("FILTER_LATCH")
    assert await env.read_reg("FILTER_MIN") == 0x0123456
    assert await env.read_reg("FILTER_MAX") == 0xFEDCBA9
    port = int(env.csr.csr_readout_cfg.value)
    assert member(port, READOUT_CFG, "filter_min") == 0x0123456
    assert member(port, READOUT_CFG, "filter_max") == 0xFEDCBA9
    await env.write(env.addr("FILTER_MIN"), 0, error=True)


@cocotb.test(timeout_time=80, timeout_unit="us")
async def inject_for_units(dut):
    """Targets 1 to 3 and 5 are offered to the units until done, other codes clear at once."""
    env = Env(dut)
    await env.start()
    reg = env.reg("INJECT")
    for target in (1, 2, 3, 5):
        word = (reg.place("TARGET", target) | reg.place("LINK", 7 + target)
                | reg.place("BIT_A", 9) | reg.place("BIT_B", 70))
        await env.write(reg.addrs[0], word)
        await env.cycles(5)
        port = int(dut.csr_inject.value)
        assert member(port, INJECT, "target") == target
        assert member(port, INJECT, "link") == 7 + target
        assert member(port, INJECT, "bit_a") == 9 and member(port, INJECT, "bit_b") == 70
        assert await env.read(reg.addrs[0]) == word
        await env.pulse(dut.inject_csr_done, 1)
        await env.cycles(1)
        assert await env.read(reg.addrs[0]) == word & ~reg.fields["TARGET"][1]
        assert member(int(dut.csr_inject.value), INJECT, "target") == 0
    for target in (6, 7):
        await env.write(reg.addrs[0], reg.place("TARGET", target) | reg.place("LINK", 3))
        assert await env.read(reg.addrs[0]) == reg.place("LINK", 3)


@cocotb.test(timeout_time=80, timeout_unit="us")
async def hist_start_pulse(dut):
    """CMD.HIST_START gives one pulse to the alignment unit."""
    env = Env(dut)
    await env.start()
    pulses = []

    async def count():
        while True:
            await RisingEdge(dut.clk)
            pulses.append(int(env.csr.csr_bxa_hist_start.value))

    counter = cocotb.start_soon(count())
    await env.command("HIST_START")
    await env.cycles(4)
    await env.write_reg("CMD", 0)
    await env.cycles(4)
    counter.cancel()
    assert sum(pulses) == 1


@cocotb.test(timeout_time=80, timeout_unit="us")
async def cal_start_stop_pulses(dut):
    """CMD.CAL_START and CMD.CAL_STOP give one pulse each in the cycle that completes the write,
    and a write with both bits gives only the stop."""
    env = Env(dut)
    await env.start()
    cmd = env.reg("CMD")
    seen = []

    async def record():
        while True:
            await FallingEdge(dut.clk)
            seen.append((int(env.csr.csr_cal_start.value), int(env.csr.csr_cal_stop.value),
                         int(dut.pready.value) and int(dut.pwrite.value)))

    recorder = cocotb.start_soon(record())
    cases = [(cmd.place("CAL_START", 1), 1, 0), (cmd.place("CAL_STOP", 1), 0, 1),
             (cmd.place("CAL_START", 1) | cmd.place("CAL_STOP", 1), 0, 1),
             (cmd.place("HIST_START", 1), 0, 0)]
    for word, starts, stops in cases:
        seen.clear()
        await env.write_reg("CMD", word)
        await env.cycles(4)
        assert sum(s for s, _, _ in seen) == starts, f"CMD 0x{word:X}: start pulses"
        assert sum(t for _, t, _ in seen) == stops, f"CMD 0x{word:X}: stop pulses"
        for start, stop, completing in seen:
            if start or stop:
                assert completing, f"CMD 0x{word:X}: pulse outside the completing cycle"
    recorder.cancel()
