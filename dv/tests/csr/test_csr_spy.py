"""Spy buffer: capture of one fragment from the output stream tap."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from csr_env import SPY_BEATS, Env


def fragment(rng, event, beats):
    words = [(0xF0 << 24) | event, rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(32)]
    header = sum(word << (32 * k) for k, word in enumerate(words))
    body = []
    for _ in range(beats - 1):
        beat = rng.getrandbits(128)
        if rng.random() < 0.2:
            # looks like a header of the same event, but is not the first beat
            beat = (beat & ~0xFFFFFFFF) | (0xF0 << 24) | event
        body.append(beat)
    return [header] + body


class Stream:
    """Drives the stream tap, with gaps and backpressure, and keeps the beats taken."""

    def __init__(self, env, valid_rate=0.8, ready_rate=0.75):
        self.env = env
        self.valid_rate = valid_rate
        self.ready_rate = ready_rate
        self.taken = []

    async def send(self, fragments):
        dut = self.env.dut
        rng = self.env.random
        for beats in fragments:
            for index, beat in enumerate(beats):
                last = index == len(beats) - 1
                while rng.random() > self.valid_rate:
                    await RisingEdge(dut.clk)
                    dut.axis_csr_tvalid.value = 0
                    dut.axis_csr_tdata.value = rng.getrandbits(128)
                    dut.axis_csr_tlast.value = rng.randrange(2)
                    dut.axis_csr_tready.value = rng.randrange(2)
                await RisingEdge(dut.clk)
                dut.axis_csr_tvalid.value = 1
                dut.axis_csr_tdata.value = beat
                dut.axis_csr_tlast.value = int(last)
                while True:
                    ready = int(rng.random() < self.ready_rate)
                    dut.axis_csr_tready.value = ready
                    if ready:
                        break
                    await RisingEdge(dut.clk)
                self.taken.append(beat)
        await RisingEdge(dut.clk)
        dut.axis_csr_tvalid.value = 0
        dut.axis_csr_tready.value = 0
        await self.env.cycles(4)


async def read_beat(env, index):
    words = [await env.read(env.addr("SPY_DATA", 4 * index + k)) for k in range(4)]
    return sum(word << (32 * k) for k, word in enumerate(words))


async def check_stored(env, beats):
    for index, beat in enumerate(beats):
        assert await read_beat(env, index) == beat, f"beat {index}"


async def spy_status(env):
    reg = env.reg("SPY_STATUS")
    word = await env.read(reg.addrs[0])
    return {name: reg.field_value(word, name) for name in ("ARMED", "DONE", "TRUNCATED", "BEATS")}


async def arm(env, event):
    await env.write_reg("SPY_CFG", event)
    await env.command("SPY_ARM")


@cocotb.test(timeout_time=80, timeout_unit="us")
async def capture_short_fragment(dut):
    """The first fragment of the selected event is stored from its header beat, and only it."""
    env = Env(dut)
    await env.start()
    rng = env.random
    await Stream(env).send([fragment(rng, 3, 4)])
    assert await spy_status(env) == dict(ARMED=0, DONE=0, TRUNCATED=0, BEATS=0)
    await arm(env, 77)
    assert (await spy_status(env))["ARMED"] == 1
    target = fragment(rng, 77, 5)
    frames = [fragment(rng, 75, 7), fragment(rng, 76, 2), target, fragment(rng, 77, 6)]
    await Stream(env).send(frames)
    assert await spy_status(env) == dict(ARMED=0, DONE=1, TRUNCATED=0, BEATS=5)
    await check_stored(env, target)
    for index in (5, 6, 100, SPY_BEATS - 1):
        assert await read_beat(env, index) == 0, f"beat {index} past the fragment"
    irq = env.reg("IRQ_STATUS")
    assert irq.field_value(await env.read(irq.addrs[0]), "SPY_DONE") == 1

    # a new arm clears the state and the stored beats
    await arm(env, 1000)
    assert await spy_status(env) == dict(ARMED=1, DONE=0, TRUNCATED=0, BEATS=0)
    assert await read_beat(env, 0) == 0


@cocotb.test(timeout_time=80, timeout_unit="us")
async def capture_truncated(dut):
    """A fragment longer than 512 beats keeps its first 512 and sets the truncation bit."""
    env = Env(dut)
    await env.start()
    rng = env.random
    await arm(env, 0xABCDEF)
    target = fragment(rng, 0xABCDEF, 600)
    await Stream(env, valid_rate=0.95, ready_rate=0.9).send([fragment(rng, 1, 3), target])
    assert await spy_status(env) == dict(ARMED=0, DONE=1, TRUNCATED=1, BEATS=SPY_BEATS)
    await check_stored(env, target[:SPY_BEATS])

    # exactly 512 beats is whole
    await arm(env, 9)
    target = fragment(rng, 9, SPY_BEATS)
    await Stream(env, valid_rate=1.0, ready_rate=1.0).send([target])
    assert await spy_status(env) == dict(ARMED=0, DONE=1, TRUNCATED=0, BEATS=SPY_BEATS)
    assert await read_beat(env, SPY_BEATS - 1) == target[-1]


@cocotb.test(timeout_time=80, timeout_unit="us")
async def reads_during_capture(dut):
    """Reads of the window while beats stream in at full rate never lose a beat."""
    env = Env(dut)
    await env.start()
    rng = env.random
    await arm(env, 42)
    target = fragment(rng, 42, 400)
    stream = cocotb.start_soon(Stream(env, valid_rate=1.0, ready_rate=1.0).send([target]))
    seen = []
    while not stream.done():
        index = rng.randrange(len(target))
        word = rng.randrange(4)
        value = await env.read(env.addr("SPY_DATA", 4 * index + word))
        seen.append((index, word, value))
    for index, word, value in seen:
        assert value in (0, (target[index] >> (32 * word)) & 0xFFFFFFFF), f"beat {index} read"
    assert any(value for _, _, value in seen), "no read saw a stored beat"
    assert await spy_status(env) == dict(ARMED=0, DONE=1, TRUNCATED=0, BEATS=len(target))
    await check_stored(env, target)


@cocotb.test(timeout_time=80, timeout_unit="us")
async def rearm_during_capture(dut):
    """Arming again restarts the spy for the new event."""
    env = Env(dut)
    await env.start()
    rng = env.random
    await arm(env, 5)
    first = fragment(rng, 5, 300)
    stream = cocotb.start_soon(Stream(env, valid_rate=1.0, ready_rate=1.0).send([first]))
    await env.cycles(60)
    await arm(env, 6)
    await stream
    status = await spy_status(env)
    assert status == dict(ARMED=1, DONE=0, TRUNCATED=0, BEATS=0), status
    second = fragment(rng, 6, 9)
    await Stream(env).send([fragment(rng, 5, 3), second])
    assert await spy_status(env) == dict(ARMED=0, DONE=1, TRUNCATED=0, BEATS=9)
    await check_stored(env, second)


@cocotb.test(timeout_time=80, timeout_unit="us")
async def spy_window_is_read_only(dut):
    """Writes to the spy window and to SPY_STATUS give pslverr."""
    env = Env(dut)
    await env.start()
    for addr in (env.addr("SPY_DATA", 0), env.addr("SPY_DATA", 2047), env.addr("SPY_STATUS")):
        await env.write(addr, 0x1234, error=True)
    await FallingEdge(dut.clk)
