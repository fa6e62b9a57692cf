"""Status registers, sticky W1C bits, interrupt and error counters."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from csr_env import (CAL_EVENTS, CAL_STATUS, HIST_STATUS, L1B_EVENTS, OOS_CAUSE, RL_EVENTS,
                     RL_EVENTS_W, TIMING, TL_EVENTS, Env)

NUM_LINKS = 32
THROTTLE_FULL = 3
THROTTLE_OUT_OF_SYNC = 4
RL_NAMES = ["crc", "length", "timeout", "missing", "header_mismatch", "stray_word",
            "derand_single", "derand_double"]
RL_FIELDS = {"crc": ("RL_COUNT_A", "CRC"), "length": ("RL_COUNT_A", "LENGTH"),
             "timeout": ("RL_COUNT_B", "TIMEOUT"), "missing": ("RL_COUNT_B", "MISSING"),
             "header_mismatch": ("RL_COUNT_C", "HEADER_MISMATCH"),
             "stray_word": ("RL_COUNT_C", "STRAY_WORDS"),
             "derand_single": ("RL_COUNT_D", "DERAND_SINGLE"),
             "derand_double": ("RL_COUNT_D", "DERAND_DOUBLE")}
# late channels of a slot, 0 to 25
MAX_LISTED = 25
SINGLE_FIELDS = {"ecc_single": "L1B_ECC_SINGLE", "ecc_double": "L1B_ECC_DOUBLE",
                 "stale": "L1B_STALE", "empty_event": "EMPTY_COUNT", "lost_event": "LOST_COUNT",
                 "run_merge": "RUN_MERGES"}


def bit(places, name, index=0):
    lsb, width, _ = places[name]
    return 1 << (lsb + index * width)


class Events:
    """Random event pulses on every counted input, with their expected counts."""

    def __init__(self, env):
        self.env = env
        self.tl = {name: [0] * NUM_LINKS for name in ("bad_frame", "lock_lost")}
        self.mismatch = [0] * NUM_LINKS
        self.rl = {name: [0] * NUM_LINKS for name in RL_NAMES}
        self.listed = [0] * NUM_LINKS
        self.halo = [0] * 8
        self.single = {name: 0 for name in SINGLE_FIELDS}
        self.reject = 0

    async def drive(self, cycles, probability):
        dut = self.env.dut
        rng = self.env.random
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            tl = mismatch = rl = halo = l1b = 0
            for link in range(NUM_LINKS):
                for name in self.tl:
                    if rng.random() < probability:
                        tl |= bit(TL_EVENTS, name) << (3 * link)
                        self.tl[name][link] += 1
                if rng.random() < probability:
                    mismatch |= 1 << link
                    self.mismatch[link] += 1
                for name in RL_NAMES:
                    if rng.random() < probability:
                        rl |= bit(RL_EVENTS, name) << (RL_EVENTS_W * link)
                        self.rl[name][link] += 1
                if rng.random() < probability:
                    listed = rng.choice([1, 2, MAX_LISTED, rng.randrange(MAX_LISTED + 1)])
                    rl |= listed << (RL_EVENTS["listed"][0] + RL_EVENTS_W * link)
                    self.listed[link] += listed
            for port in range(8):
                if rng.random() < probability:
                    halo |= 1 << port
                    self.halo[port] += 1
            for name in self.single:
                if rng.random() < probability:
                    l1b |= bit(L1B_EVENTS, name)
                    self.single[name] += 1
            reject = int(rng.random() < probability)
            self.reject += reject
            dut.lrx_csr_events.value = tl
            dut.bxa_csr_mismatch.value = mismatch
            dut.rin_csr_events.value = rl
            dut.srp_csr_halo_missing.value = halo
            dut.l1b_csr_events.value = l1b
            dut.evb_csr_reject.value = reject
        await RisingEdge(dut.clk)
        for name in ("lrx_csr_events", "bxa_csr_mismatch", "rin_csr_events",
                     "srp_csr_halo_missing", "l1b_csr_events", "evb_csr_reject"):
            getattr(dut, name).value = 0
        await self.env.cycles(3)

    async def check(self, cap=0xFFFF):
        env = self.env

        def expect(value):
            return min(value, cap)

        for link in range(NUM_LINKS):
            reg = env.reg("TL_COUNT_A")
            word = await env.read(reg.addrs[link])
            assert reg.field_value(word, "BAD_FRAMES") == expect(self.tl["bad_frame"][link])
            assert reg.field_value(word, "LOCK_LOSSES") == expect(self.tl["lock_lost"][link])
            reg = env.reg("TL_COUNT_B")
            word = await env.read(reg.addrs[link])
            assert reg.field_value(word, "MISMATCHES") == expect(self.mismatch[link]), f"link {link}"
            words = {}
            for name in RL_NAMES:
                reg_name, field = RL_FIELDS[name]
                reg = env.reg(reg_name)
                if reg_name not in words:
                    words[reg_name] = await env.read(reg.addrs[link])
                value = reg.field_value(words[reg_name], field)
                assert value == expect(self.rl[name][link]), f"link {link} {name}: {value}"
            reg = env.reg("RL_COUNT_E")
            value = reg.field_value(await env.read(reg.addrs[link]), "LISTED")
            assert value == expect(self.listed[link]), f"link {link} listed: {value}"
        for port in range(8):
            reg = env.reg("HALO_COUNT")
            assert await env.read(reg.addrs[port]) == expect(self.halo[port]), f"halo port {port}"
        for name, reg_name in SINGLE_FIELDS.items():
            value = await env.read_reg(reg_name)
            assert value == expect(self.single[name]), f"{reg_name}: {value}"
        assert await env.read_reg("REJECT_COUNT") == expect(self.reject)


@cocotb.test(timeout_time=690, timeout_unit="us")
async def counters_count_and_clear(dut):
    """Every counter counts its own event pulses, and COUNTER_CLEAR clears them all."""
    env = Env(dut)
    await env.start()
    events = Events(env)
    await events.drive(300, 0.2)
    await events.check()
    await env.command("COUNTER_CLEAR")
    await Events(env).check()


@cocotb.test(timeout_time=690, timeout_unit="us")
async def counters_saturate(dut):
    """Counters stop at 0xFFFF under a held event."""
    env = Env(dut)
    await env.start()
    held = 0x10000 + 20
    await RisingEdge(dut.clk)
    dut.bxa_csr_mismatch.value = 1 << 5
    dut.lrx_csr_events.value = bit(TL_EVENTS, "bad_frame") << (3 * 30)
    flags = sum(bit(RL_EVENTS, name) for name in RL_NAMES)
    dut.rin_csr_events.value = (flags | MAX_LISTED) << (RL_EVENTS_W * 9)
    dut.srp_csr_halo_missing.value = 1 << 2
    dut.l1b_csr_events.value = (1 << 6) - 1
    dut.evb_csr_reject.value = 1
    await env.cycles(held)
    for name in ("lrx_csr_events", "bxa_csr_mismatch", "rin_csr_events",
                 "srp_csr_halo_missing", "l1b_csr_events", "evb_csr_reject"):
        getattr(dut, name).value = 0
    await env.cycles(3)
    assert await env.read(env.addr("TL_COUNT_B", 5)) == 0xFFFF
    assert await env.read(env.addr("TL_COUNT_B", 4)) == 0
    assert await env.read(env.addr("TL_COUNT_A", 30)) == 0xFFFF
    for name in ("RL_COUNT_A", "RL_COUNT_B", "RL_COUNT_C", "RL_COUNT_D"):
        assert await env.read(env.addr(name, 9)) == 0xFFFFFFFF, name
    assert await env.read(env.addr("RL_COUNT_E", 9)) == 0xFFFF
    assert await env.read(env.addr("RL_COUNT_E", 8)) == 0
    assert await env.read(env.addr("HALO_COUNT", 2)) == 0xFFFF
    for name in list(SINGLE_FIELDS.values()) + ["REJECT_COUNT"]:
        assert await env.read_reg(name) == 0xFFFF, name
    await env.command("COUNTER_CLEAR")
    assert await env.read(env.addr("RL_COUNT_C", 9)) == 0


@cocotb.test(timeout_time=690, timeout_unit="us")
async def occupancy_high_water(dut):
    """OCCUPANCY shows the current fill and its high-water mark until cleared."""
    env = Env(dut)
    await env.start()
    reg = env.reg("OCCUPANCY")
    rng = env.random
    values = [rng.randrange(2048) for _ in range(50)]
    for value in values:
        await RisingEdge(dut.clk)
        dut.evb_csr_occupancy.value = value
    await env.cycles(3)
    word = await env.read(reg.addrs[0])
    assert reg.field_value(word, "CURRENT") == values[-1]
    assert reg.field_value(word, "HIGH_WATER") == max(values)
    dut.evb_csr_occupancy.value = 17
    await env.command("COUNTER_CLEAR")
    await env.cycles(3)
    word = await env.read(reg.addrs[0])
    assert reg.field_value(word, "HIGH_WATER") == 17


@cocotb.test(timeout_time=690, timeout_unit="us")
async def status_registers(dut):
    """Read-only status words show the unit states in their fields."""
    env = Env(dut)
    await env.start()
    rng = env.random
    for _ in range(5):
        throttle = rng.randrange(5)
        running, synced = rng.randrange(2), rng.randrange(2)
        bunch, orbit, event = rng.getrandbits(12), rng.getrandbits(32), rng.getrandbits(24)
        locked = rng.getrandbits(32)
        busy, done, applied = rng.randrange(2), rng.randrange(2), rng.randrange(2)
        no_gap, out_of_range = rng.getrandbits(32), rng.getrandbits(32)
        phases = [rng.getrandbits(8) for _ in range(NUM_LINKS)]
        await RisingEdge(dut.clk)
        dut.tcd_csr_throttle.value = throttle
        dut.tcd_csr_running.value = running
        dut.tcd_csr_synced.value = synced
        dut.tcd_timing.value = (bunch << TIMING["bunch"][0]) | (orbit << TIMING["orbit"][0])
        dut.l1b_csr_next_event.value = event
        dut.lrx_csr_locked.value = locked
        hist = (busy << HIST_STATUS["busy"][0]) | (done << HIST_STATUS["done"][0])
        hist |= applied << HIST_STATUS["applied"][0]
        hist |= no_gap << HIST_STATUS["no_gap"][0]
        hist |= out_of_range << HIST_STATUS["out_of_range"][0]
        hist |= sum(p << (HIST_STATUS["phase"][0] + 8 * link) for link, p in enumerate(phases))
        dut.bxa_csr_hist_status.value = hist
        await env.cycles(2)

        status = env.reg("STATUS")
        word = await env.read_reg("STATUS")
        assert status.field_value(word, "THROTTLE") == throttle
        assert status.field_value(word, "RUNNING") == running
        assert status.field_value(word, "SYNCED") == synced
        assert status.field_value(word, "HIST_BUSY") == busy
        assert await env.read_reg("BUNCH") == bunch
        assert await env.read_reg("ORBIT") == orbit
        assert await env.read_reg("NEXT_EVENT") == event
        assert await env.read_reg("LRX_LOCKED") == locked
        hist_status = env.reg("HIST_STATUS")
        word = await env.read_reg("HIST_STATUS")
        assert [hist_status.field_value(word, f) for f in ("BUSY", "DONE", "APPLIED")] == [
            busy, done, applied]
        assert await env.read_reg("HIST_NO_GAP") == no_gap
        assert await env.read_reg("HIST_OUT_OF_RANGE") == out_of_range
        for index in range(8):
            expected = sum(phases[4 * index + j] << (8 * j) for j in range(4))
            assert await env.read(env.addr("HIST_PHASE", index)) == expected
        assert await env.read_reg("ID") == env.reg("ID").resets[0]


@cocotb.test(timeout_time=690, timeout_unit="us")
async def sticky_bits_and_interrupt(dut):
    """W1C status bits set on events, clear on a written 1, and drive irq_o through the mask."""
    env = Env(dut)
    await env.start()
    irq = env.reg("IRQ_STATUS")
    oos = env.reg("OOS_CAUSE")

    async def irq_status():
        return await env.read(irq.addrs[0])

    # out-of-sync causes
    for name, field in (("bc0_early", "BC0_EARLY"), ("strobe_missing", "STROBE_MISSING")):
        await env.pulse(dut.tcd_csr_oos_cause, bit(OOS_CAUSE, name))
    await env.cycles(3)
    word = await env.read(oos.addrs[0])
    assert word == oos.place("BC0_EARLY", 1) | oos.place("STROBE_MISSING", 1)
    await env.write(oos.addrs[0], oos.place("BC0_EARLY", 1))
    assert await env.read(oos.addrs[0]) == oos.place("STROBE_MISSING", 1)

    # the causes raise OUT_OF_SYNC, throttle states alone raise nothing
    assert await irq_status() == irq.place("OUT_OF_SYNC", 1)
    await env.write(irq.addrs[0], 0xFFFFFFFF)
    assert await irq_status() == 0
    for state in (THROTTLE_FULL, THROTTLE_FULL, THROTTLE_OUT_OF_SYNC, 0):
        await RisingEdge(dut.clk)
        dut.tcd_csr_throttle.value = state
        await env.cycles(3)
    assert await irq_status() == 0

    # one source at a time, each into its own bit
    sources = [
        ("LOCK_LOST", dut.lrx_csr_events, bit(TL_EVENTS, "lock_lost") << (3 * 17)),
        ("ECC_DOUBLE", dut.l1b_csr_events, bit(L1B_EVENTS, "ecc_double")),
        ("HALO_MISSING", dut.srp_csr_halo_missing, 1 << 6),
        ("READOUT_ERROR", dut.rin_csr_events, bit(RL_EVENTS, "timeout") << (RL_EVENTS_W * 3)),
        ("HIST_DONE", dut.bxa_csr_hist_status, bit(HIST_STATUS, "done")),
        ("FULL", dut.l1b_csr_events, bit(L1B_EVENTS, "lost_event")),
        ("RUN_MERGE", dut.l1b_csr_events, bit(L1B_EVENTS, "run_merge")),
        ("CAL_DONE", dut.cal_csr_events, bit(CAL_EVENTS, "done")),
    ]
    for field, signal, value in sources:
        await env.pulse(signal, value)
        await env.cycles(3)
        assert await irq_status() == irq.place(field, 1), field
        assert int(dut.irq_o.value) == 0, "interrupt without its mask bit"
        await env.write_reg("IRQ_MASK", irq.place(field, 1))
        await FallingEdge(dut.clk)
        assert int(dut.irq_o.value) == 1, field
        await env.write_reg("IRQ_MASK", 0x7FF ^ irq.place(field, 1))
        await FallingEdge(dut.clk)
        assert int(dut.irq_o.value) == 0, field
        await env.write(irq.addrs[0], irq.place(field, 1))
        assert await irq_status() == 0
        await env.write_reg("IRQ_MASK", 0)

    # events that do not raise an interrupt
    quiet = sum(bit(RL_EVENTS, name) for name in ("header_mismatch", "stray_word",
                                                   "derand_single", "derand_double"))
    for signal, value in ((dut.rin_csr_events, (quiet | MAX_LISTED) << (RL_EVENTS_W * 4)),
                          (dut.l1b_csr_events, bit(L1B_EVENTS, "ecc_single")),
                          (dut.lrx_csr_events, bit(TL_EVENTS, "bad_frame"))):
        await env.pulse(signal, value)
    await env.cycles(3)
    assert await irq_status() == 0
    assert await env.read_reg("LRX_LOCK_LOST") == 1 << 17
    assert await env.read_reg("HALO_MISSING") == 1 << 6
    await env.write_reg("LRX_LOCK_LOST", 1 << 17)
    await env.write_reg("HALO_MISSING", 0xFF)
    assert await env.read_reg("LRX_LOCK_LOST") == 0
    assert await env.read_reg("HALO_MISSING") == 0


@cocotb.test(timeout_time=690, timeout_unit="us")
async def out_of_sync_interrupt_per_cause(dut):
    """Every out-of-sync cause raises OUT_OF_SYNC again, also while the throttle shows OUT_OF_SYNC."""
    env = Env(dut)
    await env.start()
    irq = env.reg("IRQ_STATUS")
    await env.write_reg("IRQ_MASK", irq.place("OUT_OF_SYNC", 1))

    await env.pulse(dut.tcd_csr_oos_cause, bit(OOS_CAUSE, "strobe_missing"))
    dut.tcd_csr_throttle.value = THROTTLE_OUT_OF_SYNC
    for name in ("bc0_missing", "strobe_phase", "bc0_early", "bc0_early"):
        await env.cycles(3)
        assert await env.read(irq.addrs[0]) == irq.place("OUT_OF_SYNC", 1), f"before {name}"
        await FallingEdge(dut.clk)
        assert int(dut.irq_o.value) == 1, f"irq_o before {name}"
        await env.write(irq.addrs[0], irq.place("OUT_OF_SYNC", 1))
        await env.cycles(3)
        assert await env.read(irq.addrs[0]) == 0, f"cleared before {name}"
        await FallingEdge(dut.clk)
        assert int(dut.irq_o.value) == 0, f"irq_o cleared before {name}"

        # a further cause while the throttle still shows OUT_OF_SYNC
        assert int(dut.tcd_csr_throttle.value) == THROTTLE_OUT_OF_SYNC
        await env.pulse(dut.tcd_csr_oos_cause, bit(OOS_CAUSE, name))
    await env.cycles(3)
    assert await env.read(irq.addrs[0]) == irq.place("OUT_OF_SYNC", 1), "after the last cause"


@cocotb.test(timeout_time=690, timeout_unit="us")
async def event_wins_over_clear(dut):
    """An event setting a bit in the cycle of the W1C write that clears it leaves the bit set."""
    env = Env(dut)
    await env.start()
    reg = env.reg("HALO_MISSING")

    async def clear_with_event(addr):
        # the input is registered once, so a pulse in the wait state of the
        # access phase sets the bit at the edge that completes the write
        env.apb.write_nowait(addr, 0xFFFFFFFF)
        while True:
            await FallingEdge(dut.clk)
            if int(dut.psel.value) and int(dut.penable.value):
                break
        dut.srp_csr_halo_missing.value = 0x10
        await FallingEdge(dut.clk)
        dut.srp_csr_halo_missing.value = 0
        await env.apb.wait()
        await env.cycles(3)
        return await env.read(addr)

    irq = env.reg("IRQ_STATUS")
    await env.pulse(dut.srp_csr_halo_missing, 0x81)
    await env.cycles(3)
    assert await clear_with_event(reg.addrs[0]) == 0x10, "missing halo in the clearing cycle lost"
    assert await clear_with_event(irq.addrs[0]) == irq.place("HALO_MISSING", 1), "interrupt lost"
    await env.write(reg.addrs[0], 0xFF)
    assert await env.read(reg.addrs[0]) == 0


async def listed_near_clear(env, link, listed, offset):
    """Pulse a late-channel count on a link in the cycle of the counter clear plus offset cycles.
    The inputs are registered once, so a pulse in the wait state meets the clear."""
    dut = env.dut
    env.apb.write_nowait(env.addr("CMD"), env.reg("CMD").place("COUNTER_CLEAR", 1))
    while True:
        await FallingEdge(dut.clk)
        if int(dut.psel.value) and int(dut.penable.value):
            break
    for _ in range(offset):
        await FallingEdge(dut.clk)
    dut.rin_csr_events.value = listed << (RL_EVENTS["listed"][0] + RL_EVENTS_W * link)
    await FallingEdge(dut.clk)
    dut.rin_csr_events.value = 0
    await env.apb.wait()
    await env.cycles(3)
    reg = env.reg("RL_COUNT_E")
    return reg.field_value(await env.read(reg.addrs[link]), "LISTED")


@cocotb.test(timeout_time=690, timeout_unit="us")
async def listed_sum_saturates_and_clears(dut):
    """RL_COUNT_E adds the late channels of each pulse, holds at 0xFFFF, and a clear in the
    cycle of a pulse leaves it at zero."""
    env = Env(dut)
    await env.start()
    reg = env.reg("RL_COUNT_E")
    shift = RL_EVENTS["listed"][0]

    # 2,621 pulses of 25 reach 65,525, and the next one would pass the top
    await RisingEdge(dut.clk)
    dut.rin_csr_events.value = (MAX_LISTED << (shift + RL_EVENTS_W * 20)) | (
        7 << (shift + RL_EVENTS_W * 21))
    await env.cycles(2621)
    dut.rin_csr_events.value = 0
    await env.cycles(3)
    assert reg.field_value(await env.read(reg.addrs[20]), "LISTED") == 2621 * MAX_LISTED
    assert reg.field_value(await env.read(reg.addrs[21]), "LISTED") == 2621 * 7
    await env.pulse(dut.rin_csr_events, 9 << (shift + RL_EVENTS_W * 20))
    await env.cycles(3)
    assert reg.field_value(await env.read(reg.addrs[20]), "LISTED") == 65534
    await env.pulse(dut.rin_csr_events, MAX_LISTED << (shift + RL_EVENTS_W * 20))
    await env.cycles(3)
    assert reg.field_value(await env.read(reg.addrs[20]), "LISTED") == 0xFFFF
    await env.pulse(dut.rin_csr_events, 1 << (shift + RL_EVENTS_W * 20))
    await env.cycles(3)
    assert reg.field_value(await env.read(reg.addrs[20]), "LISTED") == 0xFFFF
    for link in range(NUM_LINKS):
        if link not in (20, 21):
            assert await env.read(reg.addrs[link]) == 0, f"link {link} counted another link"

    # the clear wins over a pulse in its own cycle, and a pulse one cycle later counts
    assert await listed_near_clear(env, 20, 17, 0) == 0
    assert await env.read(reg.addrs[21]) == 0
    assert await listed_near_clear(env, 20, 17, 1) == 17


CAL_FIELDS = {"fired": ("CAL_COUNT_A", "FIRED"), "read_out": ("CAL_COUNT_A", "READ_OUT"),
              "refused": ("CAL_COUNT_B", "REFUSED"), "missed": ("CAL_COUNT_B", "MISSED"),
              "skipped": ("CAL_COUNT_C", "SKIPPED")}


async def cal_counts(env):
    words = {name: await env.read_reg(name) for name in ("CAL_COUNT_A", "CAL_COUNT_B", "CAL_COUNT_C")}
    return {kind: env.reg(reg).field_value(words[reg], field)
            for kind, (reg, field) in CAL_FIELDS.items()}


async def cal_pulse_near_clear(env, kind, offset):
    """Pulse one calibration event in the cycle of the counter clear plus offset cycles."""
    dut = env.dut
    env.apb.write_nowait(env.addr("CMD"), env.reg("CMD").place("COUNTER_CLEAR", 1))
    while True:
        await FallingEdge(dut.clk)
        if int(dut.psel.value) and int(dut.penable.value):
            break
    for _ in range(offset):
        await FallingEdge(dut.clk)
    dut.cal_csr_events.value = bit(CAL_EVENTS, kind)
    await FallingEdge(dut.clk)
    dut.cal_csr_events.value = 0
    await env.apb.wait()
    await env.cycles(3)
    return (await cal_counts(env))[kind]


@cocotb.test(timeout_time=690, timeout_unit="us")
async def calibration_status_and_counters(dut):
    """CAL_STATUS shows the sequencer state, the five calibration counters count their own
    pulses, saturate and clear, and a clear in the cycle of a pulse leaves zero."""
    env = Env(dut)
    await env.start()
    rng = env.random
    reg = env.reg("CAL_STATUS")

    for _ in range(20):
        fields = dict(armed=rng.randrange(2), running=rng.randrange(2), done=rng.randrange(2),
                      pending=rng.randrange(2), step=rng.randrange(8), pulse=rng.randrange(256),
                      passes=rng.randrange(1 << 16))
        dut.cal_csr_status.value = sum(value << CAL_STATUS[name][0] for name, value in fields.items())
        word = await env.read(reg.addrs[0])
        for name, field in (("armed", "ARMED"), ("running", "RUNNING"), ("done", "DONE"),
                            ("pending", "PENDING"), ("step", "STEP"), ("pulse", "PULSE"),
                            ("passes", "PASS")):
            assert reg.field_value(word, field) == fields[name], f"CAL_STATUS.{field}"
    await env.write(reg.addrs[0], 0, error=True)
    dut.cal_csr_status.value = 0

    # random pulses, the done pulse counts nowhere
    expected = dict.fromkeys(CAL_FIELDS, 0)
    for _ in range(400):
        await RisingEdge(dut.clk)
        value = 0
        for name in list(CAL_FIELDS) + ["done"]:
            if rng.random() < 0.3:
                value |= bit(CAL_EVENTS, name)
                if name in expected:
                    expected[name] += 1
        dut.cal_csr_events.value = value
    await RisingEdge(dut.clk)
    dut.cal_csr_events.value = 0
    await env.cycles(3)
    assert await cal_counts(env) == expected
    await env.command("COUNTER_CLEAR")
    assert await cal_counts(env) == dict.fromkeys(CAL_FIELDS, 0)

    # FIRED held for 65,540 cycles stops at 0xFFFF, the others stay at zero
    await RisingEdge(dut.clk)
    dut.cal_csr_events.value = bit(CAL_EVENTS, "fired")
    await env.cycles(65540)
    dut.cal_csr_events.value = 0
    await env.cycles(3)
    counts = await cal_counts(env)
    assert counts["fired"] == 0xFFFF, f"FIRED {counts['fired']}"
    assert all(counts[name] == 0 for name in CAL_FIELDS if name != "fired")

    # a clear and a pulse in one cycle leave zero, a pulse one cycle later counts
    for kind in CAL_FIELDS:
        assert await cal_pulse_near_clear(env, kind, 0) == 0, f"{kind} counted over the clear"
        assert await cal_pulse_near_clear(env, kind, 1) == 1, f"{kind} lost after the clear"
