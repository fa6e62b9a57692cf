import os
import time
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge

from gt_model.config import trigger_writes
from gt_model.events import ReadoutModel
from gt_model.halo import HaloInputs, out_offset, score_out_words
from gt_model.regs import REGS
from gt_model.settings import RegisterTimeline
from gt_model.timing import BC0, CYCLES_PER_XING
from gt_model.trigger import TriggerModel
from plan import WINDOW, Plan, rl_lines, tl_lines, trigger_config
from halo_bench import read_log, register_writes, write_lookups
from invariant import check_minimal_readout
from local_daq import LocalDaqCheck, default_local
from readout_env import ReadoutEnv

NUM_LINKS = 32
# cycles that a run may wait at its end for the local port to empty its buffer
LOCAL_DRAIN_LIMIT = 3000
TL_DEPTH = 4608
RL_DEPTH = 1024
COUNTER_MAX = 0xFFFF


def run_seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


@dataclass
class Setup:
    orbit_length: int = 128
    latency: int = 100
    zs_mode: int = 0
    zs_normal: int = 140
    zs_minimal: int = 110
    force_mask: dict = field(default_factory=dict)
    filter_enable: bool = False
    filter_min: int = 0
    filter_max: int = 0xFFFFFFF
    pedestal: int = 0
    threshold_loss: int = 0
    rin_timeout: int = 64
    warn: dict = None
    busy: dict = None
    hyst: dict = None
    srp_low: int = 200
    srp_high: int = 800
    halo_deadline: int = 2
    halo_enable: int = 0
    # transverse-energy settings as TriggerConfig fields (met_enable, met_min, ...), reset values if None
    met: dict = None
    # LDQ_CFG fields and the local sink's (mode, stall percent); READOUT_LDQ decides when None
    ldq: dict = None
    ldq_sink: tuple = None

    def local_port(self):
        fields, sink = default_local()
        return (self.ldq if self.ldq is not None else fields,
                self.ldq_sink if self.ldq_sink is not None else sink or (0, 0))


async def configure_readout(env, setup):
    await env.write_reg("L1B_LATENCY", VALUE=setup.latency)
    await env.write_reg("ZS_CFG", MODE=setup.zs_mode)
    await env.write_reg("ZS_THR", NORMAL=setup.zs_normal, MINIMAL=setup.zs_minimal)
    for link, mask in setup.force_mask.items():
        await env.write_reg("FORCE_MASK", link, MASK=mask)
    await env.write_reg("RIN_TIMEOUT", VALUE=setup.rin_timeout)
    await env.write_reg("FILTER_MIN_STAGE", VALUE=setup.filter_min)
    await env.write_reg("FILTER_MAX_STAGE", VALUE=setup.filter_max)
    await env.command(FILTER_LATCH=1)
    await env.write_reg("FILTER_PEDESTAL", VALUE=setup.pedestal)
    await env.write_reg("FILTER_THR_LOSS", VALUE=setup.threshold_loss)
    await env.write_reg("FILTER_CFG", ENABLE=int(setup.filter_enable))


async def configure(env, setup):
    config = trigger_config(setup.orbit_length, setup.srp_low, setup.srp_high)
    if setup.met:
        config = config.with_changes(**setup.met)
    await env.write_all(trigger_writes(config))
    await configure_readout(env, setup)
    if setup.warn:
        await env.write_reg("THROTTLE_WARN", **setup.warn)
    if setup.busy:
        await env.write_reg("THROTTLE_BUSY", **setup.busy)
    if (setup.halo_deadline, setup.halo_enable) != (2, 0):
        await env.write_reg("SRP_CFG", HALO_DEADLINE=setup.halo_deadline, HALO_ENABLE=setup.halo_enable)
    if setup.hyst:
        await env.write_reg("THROTTLE_HYST", **setup.hyst)
    fields, _ = setup.local_port()
    if fields:
        await env.write_reg("LDQ_CFG", **fields)


class Run:
    """One planned run of gt_readout_tb: plan, load, play, score."""

    def __init__(self, env, setup, seed, crossings, margin=120, tail=200):
        self.tail = tail
        self.env = env
        self.setup = setup
        self.seed = seed
        self.crossings = crossings
        self.margin = margin
        self.planned_resets = []
        self.status_overrides = {}
        self.stale_overrides = {}
        self.ded = set()
        self.log = env.log
        self.halo = None
        self.halo_inputs = None
        self.halo_failures = []
        self.invariant = None
        # local-DAQ checks: the admitted set exactly, tready high from this cycle on, a stopped port at the end
        self.ldq_exact = True
        self.ldq_ready_from = None
        self.ldq_open_end = False
        self.local = None

    async def begin(self):
        self.since = self.env.resets[-1][0]
        first = await self.env.now() + self.margin
        self.plan = Plan(first, self.crossings, self.setup.orbit_length, self.seed, self.tail)
        return self.plan

    def resets(self):
        done = [r for r in self.env.resets if r[0] >= self.since]
        return sorted(done + [r for r in self.planned_resets if r not in done])

    def accesses(self):
        return [a for a in self.env.apb_log if a.cycle >= self.since]

    def timing(self):
        self.plan.timing(self.resets(), [a for a in self.accesses() if a.write and not a.error])
        self.plan.number_l1as(self.resets())
        return self.plan.l1as

    async def start(self):
        plan, env = self.plan, self.env
        self.stimulus = plan.trigger_stimulus(self.resets(), [], self.since)
        self.windows = (plan.end + CYCLES_PER_XING * (plan.tail + 400) - plan.first) // WINDOW + 1
        await env.restart_players()
        await env.load_halo(self.halo)
        await env.load_timing(plan.strobes())
        for bank in range(2):
            await self._load(bank)
        self.feeder = cocotb.start_soon(self._refill())

    def _window(self, index):
        first = -1 if index == 0 else self.plan.first + WINDOW * index
        last = self.plan.first + WINDOW * (index + 1)
        return first, last

    async def _load(self, index):
        first, last = self._window(index)
        tl = [tl_lines(self.stimulus.link_words[link], first, last) for link in range(NUM_LINKS)]
        rl = [rl_lines(self.plan.bursts[link], first, last) for link in range(NUM_LINKS)]
        if max(len(lines) for lines in tl) >= TL_DEPTH or max(len(lines) for lines in rl) >= RL_DEPTH:
            raise AssertionError(f"stimulus window {index} overflows a player bank")
        await self.env.load_bank("tl", index % 2, tl)
        await self.env.load_bank("rl", index % 2, rl)

    async def _refill(self):
        for index in range(2, self.windows):
            await self.env.until(self._window(index - 1)[0] + 256)
            while self.env.switches("tl") < index - 1 or self.env.switches("rl") < index - 1:
                await self.env.until(await self.env.now() + 64)
            await self._load(index)

    async def finish(self, drain=None):
        env = self.env
        drain = CYCLES_PER_XING * self.plan.tail - 64 if drain is None else drain
        await env.until(self.plan.end + drain)
        draining = await self._local_drain()
        await env.flush()
        if self.planned_resets and sorted(self.planned_resets) != sorted(env.resets)[-len(self.planned_resets):]:
            raise AssertionError(f"resets {env.resets} differ from the plan {self.planned_resets}")
        started = time.time()
        resets = self.resets()
        self.stimulus.end = self.plan.end + drain
        self.stimulus.apb = self.accesses()
        self.stimulus.resets = resets
        self.trigger = TriggerModel().run(self.stimulus)
        writes = [a for a in self.accesses() if a.write and not a.error]
        bc0 = [c.start for c in self.trigger.crossings if c.commands & BC0]
        self.registers = RegisterTimeline(writes, bc0, resets)
        self.fragments, self.partial = env.fragments(self.since)
        self.drain = drain
        self.throttle_log = env.throttle()
        self.halo_words = read_log()
        if self.halo is not None:
            self._halo_inputs()
        self.model_time = time.time() - started
        model = self.score()
        await self._local_daq(draining)
        return model

    async def _local_drain(self, idle=64, limit=LOCAL_DRAIN_LIMIT):
        """Wait for the local port to go idle unless the test stops it at the end. Returns True when it
        still sends after `limit` cycles, because the strobes of the plan end soon after."""
        if self.ldq_open_end:
            return False
        quiet = 0
        for _ in range(limit):
            await FallingEdge(self.env.clk)
            quiet = 0 if str(self.env.dut.ldq_axis_tvalid.value) == "1" else quiet + 1
            if quiet >= idle:
                return False
        return True

    async def _local_daq(self, draining=False):
        self.local = LocalDaqCheck(self, exact=self.ldq_exact, ready_from=self.ldq_ready_from,
                                   open_end=self.ldq_open_end or draining, draining=draining)
        failures = self.local.check()
        failures += await self.local.read_registers(self.env)
        self.log.info("local-DAQ port: %s", self.local.summary())
        for text in failures[:20]:
            self.log.error("  local-DAQ %s", text)
        self.failures += [f"local-DAQ {text}" for text in failures]

    def _halo_inputs(self):
        """Halo lookups of every crossing from the words that the neighbour model sent."""
        out_words, sent, unknown = self.halo_words
        out_words = [w for w in out_words if w[0] > self.since]
        sent = [w for w in sent if w.cycle > self.since]
        frames = [f for f in self.trigger.frames if f.capture >= self.plan.first]
        last = self.plan.end + self.drain - 64 * CYCLES_PER_XING
        offset, failures = out_offset(frames, out_words, last=last)
        failures += [text for cycle, text in unknown if cycle is None or cycle > self.since]
        if offset is not None:
            failures += score_out_words(frames, out_words, offset, last=last)
        entries = sorted({w.entry for w in sent})
        if entries and entries[-1] >= len(self.halo.lines):
            failures.append(f"neighbour answered tile word {entries[-1]}, the script has {len(self.halo.lines)}")
        self.halo_failures = failures
        if offset is None:
            return

        def srp_cfg(cycle):
            return (self.registers.field("SRP_CFG", "HALO_DEADLINE", cycle),
                    self.registers.field("SRP_CFG", "HALO_ENABLE", cycle))

        writes = register_writes(self.accesses())
        self.halo_offset = offset
        self.halo_inputs = HaloInputs(frames, sent, offset, srp_cfg, self.resets(), writes,
                                       end=self.stimulus.end).run()
        write_lookups(self.halo_inputs)

    def score(self):
        started = time.time()
        self.model = ReadoutModel(
            crossings=self.trigger.crossings,
            frames=self.trigger.frames,
            registers=self.registers,
            link_words=self.plan.link_words(),
            resets=self.resets(),
            observed=self.fragments,
            throttle=self.throttle_log,
            status_overrides=self.status_overrides,
            ded=self.ded,
            stale_overrides=self.stale_overrides,
            end=self.plan.end + self.drain,
            halos=self.halo_inputs.by_capture if self.halo_inputs is not None else None,
        ).run()
        self.failures = self.model.compare()
        if self.partial:
            self.failures.append(f"{self.partial} beats after the last tlast")
        self.failures += [f"halo: {text}" for text in self.halo_failures]
        self.invariant = check_minimal_readout(self)
        self.failures += self.invariant.failures
        self.log.info("readout invariant: %s", self.invariant.summary())
        self.log.info("models took %.1f s for %d L1As, %d fragments seen, %d compared",
                      self.model_time + time.time() - started, len(self.model.events), len(self.fragments),
                      self.model.checked)
        for text in self.failures[:30]:
            self.log.error("  %s", text)
        for entry in self.model.uncertain[:10]:
            self.log.warning("uncertain: %s", entry)
        return self.model

    # summaries

    def kinds(self):
        counts = {}
        for event in self.model.events:
            counts[event.expected_kind] = counts.get(event.expected_kind, 0) + 1
        return counts

    def throttle_max(self, first=None, last=None):
        first = self.since if first is None else first
        changes = [(c, s) for c, s in self.env.throttle() if c >= self.since]
        states = [s for c, s in changes if first <= c and (last is None or c <= last)]
        states += [s for c, s in changes if c < first][-1:]
        return max(states, default=0)


async def read_counters(env, model, links=range(NUM_LINKS), skip=()):
    """Compare the readout-path counters with the model's. Returns failures."""
    failures = []
    expected = {
        "L1B_ECC_SINGLE": model.counters.l1b_single,
        "L1B_ECC_DOUBLE": model.counters.l1b_double,
        "L1B_STALE": model.counters.l1b_stale,
        "EMPTY_COUNT": model.counters.empty,
        "LOST_COUNT": model.counters.lost,
        "REJECT_COUNT": model.counters.rejected,
        "RUN_MERGES": model.counters.run_merges,
    }
    for name, value in expected.items():
        if name in skip:
            continue
        seen = await env.read_field(name, "COUNT")
        slack = model.counters.rejected_slack if name == "REJECT_COUNT" else 0
        if value - slack <= seen <= value and value < COUNTER_MAX:
            continue
        if seen != min(value, COUNTER_MAX):
            failures.append(f"{name} {seen}, model {value}" + (f" less up to {slack}" if slack else ""))
    for link in links:
        counters = model.links[link].counters
        pairs = {
            ("RL_COUNT_A", "CRC"): counters.crc,
            ("RL_COUNT_A", "LENGTH"): counters.length,
            ("RL_COUNT_B", "MISSING"): counters.missing,
            ("RL_COUNT_B", "TIMEOUT"): counters.timeout,
            ("RL_COUNT_C", "HEADER_MISMATCH"): counters.header_mismatch,
            ("RL_COUNT_C", "STRAY_WORDS"): counters.stray_words,
            ("RL_COUNT_D", "DERAND_SINGLE"): counters.derand_single,
            ("RL_COUNT_D", "DERAND_DOUBLE"): counters.derand_double,
        }
        words = {}
        for (name, field_name), value in pairs.items():
            if field_name in skip:
                continue
            if name not in words:
                words[name] = REGS[name].decode(await env.read_reg(name, link))
            if words[name][field_name] != min(value, COUNTER_MAX):
                failures.append(f"link {link} {field_name} {words[name][field_name]}, model {value}")
                if field_name == "HEADER_MISMATCH":
                    env.log.info("link %d packets discarded by the model (word 1 cycle, event, bunch): %s",
                                 link, model.links[link].discarded)
    return failures


def new_env(dut):
    return ReadoutEnv(dut)


def xings(cycles):
    return cycles / CYCLES_PER_XING
