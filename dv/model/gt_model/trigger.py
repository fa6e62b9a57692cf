from collections import defaultdict
from dataclasses import dataclass, field

from .bxa import RUN_END_CYCLES, Alignment, Histogram, HistMask, NUM_LINKS
from .cluster import find_clusters
from .config import RegisterFile, trigger_from_words
from .frames import UNLOCKED_RECORD, OutputFrame, pack_cluster_lane, pack_output_frame
from .lrx import RECORD_DELAY, LinkReceiver
from .met import transverse_sums
from .regs import ACTIVE_OFFSET, REGS
from .timing import BC0, CYCLES_PER_XING, Timing
from .tpg import PrimitiveGenerator, classes, halo_out, total_energy, CLASS_HIGH

CAPTURE_TO_OUTPUT = 30
RELEASE_TO_ACTIVE = 3
COUNTER_MAX = 0xFFFF
HALO_PORTS = ("n", "ne", "e", "se", "s", "sw", "w", "nw")


@dataclass
class ApbAccess:
    cycle: int
    write: bool
    address: int
    data: int = 0
    strobe: int = 0xF
    read_data: int = None
    error: bool = False


@dataclass
class Stimulus:
    """Everything applied to the block, in absolute cycles."""

    start: int
    end: int
    link_words: list = field(default_factory=lambda: [dict() for _ in range(NUM_LINKS)])
    strobes: dict = field(default_factory=dict)
    resets: list = field(default_factory=list)
    apb: list = field(default_factory=list)

    def add_words(self, link, first_cycle, words, valid=None):
        for offset, word in enumerate(words):
            if valid is None or valid[offset]:
                self.link_words[link][first_cycle + offset] = word


@dataclass
class ExpectedFrame:
    index: int
    capture: int
    xing: int
    bunch: int
    bc0_tag: bool
    out_cycle: int
    lanes: list
    frame: OutputFrame
    aligned: object
    halo: dict
    classes: list
    timing_bunch: int = 0
    towers: object = None
    clusters: object = None
    config: object = None
    met: object = None


@dataclass
class ReadCheck:
    access: ApbAccess
    values: set = field(default_factory=set)


def _saturate(value):
    return min(value, COUNTER_MAX)


class TriggerModel:
    def __init__(self, timing_only=False, switch_offset=0):
        self.timing_only = timing_only
        self.switch_offset = switch_offset
        self.captures = []
        self.regs = RegisterFile()
        self.timing = Timing()
        self.links = [LinkReceiver() for _ in range(NUM_LINKS)]
        self.alignment = Alignment()
        self.histogram = Histogram()
        self.tpg = PrimitiveGenerator()
        self.frames = []
        self.cut_cycles = []
        self.crossings = []
        self.lock_events = []
        self._reset_state()

    def _reset_state(self):
        self.regs.reset()
        self.timing.reset()
        for link in self.links:
            link.reset()
        self.alignment.reset()
        self.histogram.reset()
        self.tpg.reset()
        self.current = [UNLOCKED_RECORD] * NUM_LINKS
        self.pending = [[] for _ in range(NUM_LINKS)]
        self.in_use = self.regs.trigger()
        self.last_capture = None
        self.apply_at = None
        self.oos_cause = set()
        self.irq = set()
        self.lock_lost = [False] * NUM_LINKS
        self.bad_frames = [0] * NUM_LINKS
        self.lock_losses = [0] * NUM_LINKS
        self.mismatches = [0] * NUM_LINKS
        self.delays_applied_pending = False
        self.delays_staged_at = None
        self.run_delays = None
        self.applied_since_run_end = False
        self.run_end = None

    # register reads

    def _read(self, address):
        entry = REGS.lookup(address & ~ACTIVE_OFFSET) if address & ACTIVE_OFFSET else REGS.lookup(address)
        if entry is None:
            return None
        reg, index = entry
        if address & ACTIVE_OFFSET:
            if not reg.shadow:
                return None
            return self.regs.active[address & ~ACTIVE_OFFSET]
        name = reg.name
        timing = self.timing
        hist = self.histogram
        if name == "STATUS":
            return REGS["STATUS"].encode(
                THROTTLE=4 if timing.out_of_sync else 0,
                RUNNING=int(timing.running),
                SYNCED=int(timing.synced),
                HIST_BUSY=int(hist.busy),
            )
        if name in ("BUNCH", "ORBIT"):
            crossing = timing.crossing
            if crossing is None:
                return 0
            return crossing.bunch if name == "BUNCH" else crossing.orbit
        if name == "OOS_CAUSE":
            return REGS["OOS_CAUSE"].encode(**{cause: 1 for cause in self.oos_cause})
        if name == "IRQ_STATUS":
            return REGS["IRQ_STATUS"].encode(**{bit: 1 for bit in self.irq})
        if name == "LRX_LOCKED":
            return sum(int(link.locked) << i for i, link in enumerate(self.links))
        if name == "LRX_LOCK_LOST":
            return sum(int(flag) << i for i, flag in enumerate(self.lock_lost))
        if name == "TL_COUNT_A":
            return REGS["TL_COUNT_A"].encode(
                BAD_FRAMES=_saturate(self.bad_frames[index]), LOCK_LOSSES=_saturate(self.lock_losses[index])
            )
        if name == "TL_COUNT_B":
            return REGS["TL_COUNT_B"].encode(MISMATCHES=_saturate(self.mismatches[index]))
        if name == "HIST_STATUS":
            return REGS["HIST_STATUS"].encode(BUSY=int(hist.busy), DONE=int(hist.done), APPLIED=int(hist.applied))
        if name == "HIST_NO_GAP":
            return sum(int(flag) << i for i, flag in enumerate(hist.no_gap))
        if name == "HIST_OUT_OF_RANGE":
            return sum(int(flag) << i for i, flag in enumerate(hist.out_of_range))
        if name == "HIST_PHASE":
            return sum((hist.phases[4 * index + j] & 0xFF) << (8 * j) for j in range(4))
        if reg.access == "rw" and address in self.regs.staging:
            return self.regs.staging[address]
        if reg.access == "wo":
            return 0
        return None

    # one access

    def _apb(self, access):
        address = access.address
        if not access.write:
            return
        entry = REGS.lookup(address)
        if entry is None:
            return
        reg, index = entry
        name = reg.name
        data = access.data
        if name == "CMD":
            fields = reg.decode(data)
            if fields["HIST_START"]:
                self.histogram.start_command(access.cycle)
                # a run that has not ended is abandoned and stages nothing, and delays staged
                # before the command are applied without APPLIED
                self.delays_staged_at = None
                self.applied_since_run_end = False
                self.delays_applied_pending = False
            if fields["COUNTER_CLEAR"]:
                self.bad_frames = [0] * NUM_LINKS
                self.lock_losses = [0] * NUM_LINKS
                self.mismatches = [0] * NUM_LINKS
            return
        if name == "OOS_CAUSE":
            for cause, value in reg.decode(data).items():
                if value:
                    self.oos_cause.discard(cause)
            return
        if name == "IRQ_STATUS":
            for bit, value in reg.decode(data).items():
                if value:
                    self.irq.discard(bit)
            return
        if name == "LRX_LOCK_LOST":
            for link in range(NUM_LINKS):
                if (data >> link) & 1:
                    self.lock_lost[link] = False
            return
        self.regs.write(address, data, access.strobe)

    # main loop

    def run(self, stimulus, read_window=(24, 2)):
        before, after = read_window
        # a read that completes after the last modelled cycle sampled a value the model never reached
        reads = [ReadCheck(a) for a in stimulus.apb if not a.write and a.cycle <= stimulus.end]
        read_cycles = defaultdict(list)
        for check in reads:
            for cycle in range(check.access.cycle - before, check.access.cycle + after + 1):
                read_cycles[cycle].append(check)
        writes = defaultdict(list)
        for access in stimulus.apb:
            if access.write and not access.error:
                writes[access.cycle].append(access)
        resets = sorted(stimulus.resets)
        self.reads = reads
        in_reset_until = None
        for cycle in range(stimulus.start, stimulus.end):
            for asserted, released in resets:
                if cycle == asserted:
                    self._cut(cycle)
                    in_reset_until = released + RELEASE_TO_ACTIVE
            if in_reset_until is not None:
                if cycle < in_reset_until:
                    self._reset_state()
                    for check in read_cycles.get(cycle, ()):
                        check.values.add(self._read(check.access.address))
                    continue
                in_reset_until = None
            self._cycle(cycle, stimulus)
            for access in writes.get(cycle, ()):
                self._apb(access)
            for check in read_cycles.get(cycle, ()):
                check.values.add(self._read(check.access.address))
        return self

    def _cut(self, cycle):
        self.cut_cycles.append(cycle)

    def _cycle(self, cycle, stimulus):
        # the run ends and stages its delays ahead of the apply and the register writes of the same cycle
        ended = self.histogram.step(cycle)
        if ended is not None:
            self.irq.add("HIST_DONE")
            if ended.delays is not None:
                self._stage_delays(cycle)
        self._logic(cycle, stimulus)
        # the active copies load at the end of the cycle after the strobe, before that cycle's writes,
        # unless the shadow hold is set, which leaves every staged word for a later BC0
        if self.apply_at == cycle:
            self.apply_at = None
            if self.regs.held():
                return
            self.regs.apply()
            if self.delays_staged_at is not None and self.run_end != (cycle, 0):
                self.applied_since_run_end = True
            if self.delays_applied_pending:
                self.delays_applied_pending = False
                self.histogram.applied = True
                self.histogram.log.append((cycle, "applied"))

    def _run_delay_words(self):
        """LINK_DELAY words as the run stages them, where links without a new delay keep their active one."""
        words = {}
        for word in range(NUM_LINKS // 8):
            address = REGS.address("LINK_DELAY", word)
            value = self.regs.active[address]
            for position in range(8):
                delay = self.run_delays.get(8 * word + position)
                if delay is not None:
                    value = (value & ~(0xF << (4 * position))) | (delay << (4 * position))
            words[address] = value
        return words

    def _stage_delays(self, cycle):
        """Write the run's delays to staging, and to the active copies when an apply has passed since
        the capture that ended the run, an apply in that capture's own cycle included."""
        late = self.applied_since_run_end
        self.delays_staged_at = None
        self.applied_since_run_end = False
        for address, value in self._run_delay_words().items():
            self.regs.load(address, value, active=late)
        if late:
            self.histogram.applied = True
            self.histogram.log.append((cycle, "applied"))
        else:
            self.delays_applied_pending = True

    def _logic(self, cycle, stimulus):
        active = self.regs.trigger()
        direct = self.regs.direct()
        orbit_length = active.orbit_length

        strobe = cycle in stimulus.strobes
        logged = len(self.timing.oos_log)
        crossing = self.timing.step(cycle, strobe, stimulus.strobes.get(cycle, 0), orbit_length)
        for _, cause in self.timing.oos_log[logged:]:
            self.oos_cause.add(cause)
            self.irq.add("OUT_OF_SYNC")
        if crossing is not None:
            self.crossings.append(crossing)
            if crossing.commands & BC0:
                self.apply_at = cycle + 1
                self.histogram.bc0(cycle, crossing, direct)

        for index, receiver in enumerate(self.links):
            word = stimulus.link_words[index].get(cycle)
            if word is None:
                continue
            losses = receiver.lock_losses
            bad = receiver.bad_frames
            record = receiver.word(cycle, word, direct.unlock_count)
            self.bad_frames[index] += receiver.bad_frames - bad
            if receiver.lock_losses != losses:
                self.lock_losses[index] += 1
                self.lock_lost[index] = True
                self.irq.add("LOCK_LOST")
            for entry in receiver.log[-1:]:
                if entry[0] == cycle:
                    self.lock_events.append((index,) + entry)
            if record is not None:
                self.pending[index].append((cycle + RECORD_DELAY, record))
        for index in range(NUM_LINKS):
            queue = self.pending[index]
            while queue and queue[0][0] <= cycle:
                self.current[index] = queue.pop(0)[1]

        timing = self.timing
        if timing.running and timing.phase == active.capture_phase:
            if self.last_capture is None or cycle - self.last_capture >= CYCLES_PER_XING:
                self.last_capture = cycle
                self._capture(cycle, timing.crossing, active, direct)

    def _capture(self, cycle, crossing, active, direct):
        records = list(self.current)
        self.captures.append((cycle, crossing.xing, crossing.bunch))
        if self.timing_only:
            return
        mask = HistMask.from_fields(REGS["HIST_MASK"].decode(self.regs.active[REGS.address("HIST_MASK")]))
        ending = self.histogram.capture(cycle, crossing, records, active.orbit_length, mask)
        if ending is not None and ending.delays is not None:
            self.run_delays = ending.delays
            self.delays_staged_at = cycle + RUN_END_CYCLES
            self.applied_since_run_end = False
            self.delays_applied_pending = False
            # with BX_OFFSET 0 an apply in this cycle belongs to this capture, already aligned with the old
            # delays, so it does not count for the run
            self.run_end = (cycle, active.bx_offset)

        bunch = (crossing.bunch - active.bx_offset) % active.orbit_length
        if bunch == self.switch_offset % active.orbit_length:
            pending = self.apply_at is not None and not self.regs.held()
            self.in_use = self.regs.trigger("staging") if pending else active
            # the trigger path runs a cycle behind the ports, so it takes delays staged in the next cycle
            if self.delays_staged_at == cycle + 1 and (pending or self.applied_since_run_end):
                self.in_use = self._with_run_delays("staging" if pending else "active")
        config = self.in_use
        aligned = self.alignment.capture(cycle, crossing, records, config.with_changes(
            orbit_len=active.orbit_len, bx_offset=active.bx_offset))
        for link in range(NUM_LINKS):
            if aligned.links[link].mismatch:
                self.mismatches[link] += 1
        towers = self.tpg.step(aligned.strips, aligned.link_flags, config)
        sums = total_energy(towers.et, config)
        frame = OutputFrame(
            bunch=aligned.bunch,
            bc0_tag=aligned.bc0_tag,
            cet=towers.cet,
            fine_grain=towers.fine_grain,
            tower_error=towers.tower_error,
            quadrant=sums["quadrant"],
            total=sums["total"],
            above_min=sums["above_min"],
            above_max=sums["above_max"],
            in_window=sums["in_window"],
            xing=aligned.xing,
        )
        clusters = find_clusters(towers.et, towers.tower_error, towers.fine_grain, config)
        lanes = pack_output_frame(frame)
        met = transverse_sums(towers.et, towers.tower_error, config.met)
        lanes.append(pack_cluster_lane(aligned.bunch, aligned.bc0_tag, clusters.count, clusters.words, met.words))
        tower_classes = classes(towers.et, config)
        high_interest = [c == CLASS_HIGH or e for c, e in zip(tower_classes, towers.tower_error)]
        self.frames.append(
            ExpectedFrame(
                index=aligned.index,
                capture=cycle,
                xing=aligned.xing,
                bunch=aligned.bunch,
                bc0_tag=aligned.bc0_tag,
                out_cycle=cycle + CAPTURE_TO_OUTPUT,
                lanes=lanes,
                frame=frame,
                aligned=aligned,
                halo=halo_out(high_interest),
                classes=tower_classes,
                timing_bunch=crossing.bunch,
                towers=towers,
                clusters=clusters,
                config=config,
                met=met,
            )
        )

    def _with_run_delays(self, copy):
        words = self._run_delay_words()
        word = self.regs.word(copy)
        return trigger_from_words(lambda name, index=0: words.get(REGS.address(name, index), word(name, index)))

    # expected output words by cycle

    def expected_words(self):
        words = {}
        for frame in self.frames:
            for offset in range(8):
                words[frame.out_cycle + offset] = tuple(lane[offset] for lane in frame.lanes) + (frame,)
        for cut in self.cut_cycles:
            for cycle in [c for c, entry in words.items() if c >= cut and entry[-1].capture < cut]:
                del words[cycle]
        return words
