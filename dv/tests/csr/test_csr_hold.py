"""CTRL.SHADOW_HOLD: no BC0 applies a staged word while it is set, the first one after it clears
applies them all, and the apply cycle uses the hold as it was before a write in that cycle."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from csr_env import ACTIVE_OFFSET, BXA_CFG, Env, member
from test_csr_shadow import Model, check_ports, write_all, write_near_apply

HOLD = 1


async def check_active(env, model, label):
    for reg, index, addr in env.shadow_words():
        active = await env.read(addr + ACTIVE_OFFSET)
        assert active == model.active[addr], (
            f"{label}: {reg.name}[{index}] active 0x{active:08X}, expected 0x{model.active[addr]:08X}")


async def apply_strobes(env, cycles=4):
    """Drive one apply and return the alignment unit's apply strobe over the following cycles."""
    dut = env.dut
    await FallingEdge(dut.clk)
    dut.tcd_csr_apply.value = 1
    await FallingEdge(dut.clk)
    dut.tcd_csr_apply.value = 0
    seen = []
    for _ in range(cycles):
        seen.append(int(dut.csr_bxa_apply.value))
        await FallingEdge(dut.clk)
    return seen


@cocotb.test(timeout_time=200, timeout_unit="us")
async def hold_over_several_bc0(dut):
    """Words staged across several held BC0s stay out of the active copies, then all apply at the
    first BC0 after the hold is cleared."""
    env = Env(dut)
    await env.start()
    model = Model(env)
    ctrl = env.addr("CTRL")
    assert await env.read(ctrl) == 0, "CTRL reset value"

    await env.write(ctrl, 0xFFFFFFFF)
    assert await env.read(ctrl) == HOLD, "CTRL keeps only SHADOW_HOLD"
    for round_index in range(3):
        await write_all(env, model, 128 + round_index)
        strobes = await apply_strobes(env)
        assert not any(strobes), f"held BC0 {round_index} reached the alignment unit"
        await check_ports(env, model, f"held BC0 {round_index}")
        await check_active(env, model, f"held BC0 {round_index}")

    # clearing the hold applies nothing by itself
    await env.write(ctrl, 0)
    await env.cycles(20)
    await check_active(env, model, "hold cleared")

    strobes = await apply_strobes(env)
    model.apply()
    assert strobes[0] == 1 and not any(strobes[1:]), f"apply strobe {strobes}"
    await check_ports(env, model, "first BC0 after the hold")
    await check_active(env, model, "first BC0 after the hold")


@cocotb.test(timeout_time=100, timeout_unit="us")
async def hold_written_in_apply_cycle(dut):
    """The apply cycle uses the hold before a write in that cycle: a write clearing it leaves that
    BC0 held and the next one applies, a write setting it lets that BC0 apply."""
    env = Env(dut)
    await env.start()
    model = Model(env)
    ctrl = env.addr("CTRL")
    reg = env.reg("TET_MAX")
    addr = reg.addrs[0]

    await env.write(ctrl, HOLD)
    await env.write(addr, 0x0000AAAA)
    model.write(reg, 0, 0x0000AAAA)
    await write_near_apply(env, ctrl, 0, 0)
    assert await env.read(ctrl) == 0
    await check_active(env, model, "hold cleared in the apply cycle")
    await env.apply()
    model.apply()
    await check_active(env, model, "next BC0")
    assert await env.read(addr + ACTIVE_OFFSET) == 0x0000AAAA

    await env.write(addr, 0x00055555)
    model.write(reg, 0, 0x00055555)
    await write_near_apply(env, ctrl, HOLD, 0)
    model.apply()
    assert await env.read(ctrl) == HOLD
    await check_active(env, model, "hold set in the apply cycle")
    assert await env.read(addr + ACTIVE_OFFSET) == 0x00055555

    # a write a cycle before the apply is in place for it
    await env.write(addr, 0x00012345)
    model.write(reg, 0, 0x00012345)
    await write_near_apply(env, ctrl, 0, 1)
    model.apply()
    await check_active(env, model, "hold cleared a cycle before the apply")


def delay_value(delays):
    return sum(d << (4 * link) for link, d in enumerate(delays))


def port_delays(env):
    port = int(env.csr.csr_bxa_cfg.value)
    return [member(port, BXA_CFG, "delay", link) for link in range(32)]


@cocotb.test(timeout_time=100, timeout_unit="us")
async def auto_align_waits_for_hold(dut):
    """An auto-align result is staged like any other word: held, applied at the first BC0 after the
    hold, and otherwise applied with its write when the apply came in the same cycle or the one
    before, or when the alignment unit flags an earlier apply."""
    env = Env(dut)
    await env.start()
    rng = env.random
    reg = env.reg("LINK_DELAY")
    ctrl = env.addr("CTRL")

    def words(delays):
        return [sum(delays[8 * i + j] << (4 * j) for j in range(8)) for i in range(4)]

    async def read_active():
        return [await env.read(reg.addrs[i] + ACTIVE_OFFSET) for i in range(4)]

    # held: staged, not applied, no apply strobe
    await env.write(ctrl, HOLD)
    delays = [rng.randrange(16) for _ in range(32)]
    dut.bxa_csr_delay.value = delay_value(delays)
    await env.pulse(dut.bxa_csr_delay_write, 1)
    assert not any(await apply_strobes(env)), "held BC0 reached the alignment unit"
    assert await read_active() == [0] * 4, "held auto-align delays applied"
    assert [await env.read(reg.addrs[i]) for i in range(4)] == words(delays)
    await env.write(ctrl, 0)
    assert (await apply_strobes(env))[0] == 1
    assert await read_active() == words(delays)
    assert port_delays(env) == delays

    # written in the apply cycle, and in the cycle after it
    for offset in (0, 1):
        delays = [rng.randrange(16) for _ in range(32)]
        dut.bxa_csr_delay.value = delay_value(delays)
        await FallingEdge(dut.clk)
        dut.tcd_csr_apply.value = 1
        if offset == 0:
            dut.bxa_csr_delay_write.value = 1
        await FallingEdge(dut.clk)
        dut.tcd_csr_apply.value = 0
        dut.bxa_csr_delay_write.value = offset
        await FallingEdge(dut.clk)
        dut.bxa_csr_delay_write.value = 0
        assert port_delays(env) == delays, f"write {offset} cycles after the apply: port"
        assert await read_active() == words(delays), f"write {offset} cycles after the apply"

    # Flagged by the alignment unit. The flag names an apply that has passed, so a hold set
    # since then does not stop it.
    for held in (False, True):
        delays = [rng.randrange(16) for _ in range(32)]
        await env.write(ctrl, HOLD if held else 0)
        dut.bxa_csr_delay.value = delay_value(delays)
        await RisingEdge(dut.clk)
        dut.bxa_csr_delay_write.value = 1
        dut.bxa_csr_delay_apply.value = 1
        await RisingEdge(dut.clk)
        dut.bxa_csr_delay_write.value = 0
        dut.bxa_csr_delay_apply.value = 0
        assert await read_active() == words(delays), f"flagged write, hold {held}"

    # two cycles after the apply it waits for the next BC0
    await env.write(ctrl, 0)
    before = await read_active()
    delays = [rng.randrange(16) for _ in range(32)]
    dut.bxa_csr_delay.value = delay_value(delays)
    await apply_strobes(env, 1)
    dut.bxa_csr_delay_write.value = 1
    await FallingEdge(dut.clk)
    dut.bxa_csr_delay_write.value = 0
    assert await read_active() == before, "write two cycles after the apply applied"
    await env.apply()
    assert await read_active() == words(delays)
