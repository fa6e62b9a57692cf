import bisect
import dataclasses
import heapq
from dataclasses import dataclass, field

from .calib import CalibrationModel
from .fragments import (
    CALIBRATION, CAND_BAD, CAND_SINGLE, CLOSE_OK, EMPTY, EVENT_MASK, FIRST_BLOCK, FLAG_BAD, FLAG_SINGLE, FLUSHED, LOST,
    MAX_CANDIDATES, NORMAL, PRIM_BAD, PRIM_SINGLE, RECORD_STATUS, REJECTED, RENUMBERED, TYPE_NAMES,
    VERSION, VERSION_TIMING, TriggerRecord, data_block, decide, describe, flag_block, fragment, structure_errors,
    truncated, words_of,
)
from .halo import selective_flags
from .readout import (
    FLAG_FORCED, FLAG_HIGH_NB, FLAG_LOW, FLAG_MEDIUM, NUM_LINKS, RESYNC_LAST_CHECKED, TIME_OFF, ReadoutLink, Slot,
)
from .runs import RunQueue
from .timing import CYCLES_PER_XING, ECR, L1A, RESYNC

NUM_TOWERS = 32
NUM_SLOTS = 8
L1A_FIFO_DEPTH = 64
LB_DEPTH = 1024
XING_MASK = 0xFFFF
THROTTLE_BUSY = 2
# status bits of the latency-buffer parts: primitive, flag, candidate
PARTS = ((PRIM_SINGLE, PRIM_BAD), (FLAG_SINGLE, FLAG_BAD), (CAND_SINGLE, CAND_BAD))

# cycles by which the design may decide or show something later or earlier than the model's
# reference cycle
DECISION_SLACK = 16
RESYNC_SLACK = 16
# a packet with a good trailer closes its slot at most this many cycles after the trailer
CLOSE_AFTER_TRAILER = 8
RESET_QUIET = 2
# a fragment first presented this soon after the strobe of a merging L1A may or may not carry the mark,
# and the output handler may have selected it before that L1A
MARK_WINDOW = 8


def srp_flags(classes, tower_error):
    """Selective-readout flags of the tile with every halo port disabled."""
    return selective_flags(classes, tower_error)


def record_of(frame, halo=None):
    """The latency-buffer record of one expected trigger frame, with the halo found at its lookup."""
    out = frame.frame
    errors = [int(bool(e)) for e in out.tower_error]
    on_time = halo.on_time if halo is not None else None
    missing = halo.missing_ports if halo is not None else ()
    clusters = frame.clusters
    met_x, met_y = frame.met.words
    return TriggerRecord(
        cet=list(out.cet),
        fine_grain=[int(bool(f)) for f in out.fine_grain],
        tower_error=errors,
        quadrant=list(out.quadrant),
        total=out.total,
        above_min=int(out.above_min),
        above_max=int(out.above_max),
        in_window=int(out.in_window),
        bunch=frame.bunch,
        bc0_tag=int(frame.bc0_tag),
        flags=selective_flags(frame.classes, errors, on_time, missing),
        classes=list(frame.classes),
        halo_missing=halo.missing if halo is not None else 0,
        count=clusters.count,
        candidates=list(clusters.words),
        met_x=met_x,
        met_y=met_y,
    )


def with_status(record, status):
    """The record as read with the given part status bits."""
    result = TriggerRecord(**{k: (list(v) if isinstance(v, list) else v) for k, v in record.__dict__.items()})
    result.status = status
    if status & FLAG_BAD:
        result.flags = [FLAG_FORCED] * NUM_TOWERS
        result.classes = [0] * NUM_TOWERS
        result.tower_error = [0] * NUM_TOWERS
        result.halo_missing = 0
    if status & CAND_BAD:
        result.count = 0
        result.candidates = [0] * MAX_CANDIDATES
        result.met_x = result.met_y = 0
    return result


class LatencyBuffer:
    """Rows written by captures since the last reset, read by tag."""

    def __init__(self, frames):
        self.rows = {}
        for frame in sorted(frames, key=lambda f: f.capture):
            self.rows.setdefault(frame.xing % LB_DEPTH, []).append(frame)
        self.keys = {index: [f.capture for f in rows] for index, rows in self.rows.items()}

    def read(self, tag, cycle, since):
        """The record of tag, read in cycle, with rows written after cycle `since`; None if stale."""
        index = tag % LB_DEPTH
        rows = self.rows.get(index, [])
        position = bisect.bisect_left(self.keys.get(index, []), cycle) - 1
        if position < 0:
            return None
        frame = rows[position]
        if frame.capture <= since or frame.xing != tag:
            return None
        return frame


@dataclass
class Event:
    ordinal: int
    number: int
    kind: int
    cycle: int
    crossing: object
    epoch: int
    record: TriggerRecord = None
    stored: TriggerRecord = None
    slot: Slot = None
    beats: list = None
    decision: object = None
    resolved: str = None
    observed: object = None
    notes: list = field(default_factory=list)
    classified: bool = False
    queue_full: bool = False
    out_number: int = None
    renumbered: bool = False
    mark_either: bool = False
    alternative: list = None
    flushed_at: int = None
    double: bool = False
    # the firing whose pending record marks a calibration event
    calibration: object = None

    @property
    def name(self):
        return f"L1A {self.ordinal} (event {self.number}, crossing start {self.cycle})"


@dataclass
class Counters:
    l1b_single: int = 0
    l1b_double: int = 0
    l1b_stale: int = 0
    empty: int = 0
    lost: int = 0
    rejected: int = 0
    run_merges: int = 0
    # reject decisions so close before a resync that the design may have dropped them
    rejected_slack: int = 0


class ReadoutModel:
    """Events, readout links, filter and fragments of the readout path.

    Event types and the resync cut depend on timing inside the block. The model takes them from
    the observed stream where the specification leaves a choice, and checks each choice against
    the bounds that the specification sets (see `classify`).
    """

    def __init__(self, crossings, frames, registers, link_words, resets=(), observed=(), throttle=(),
                 status_overrides=None, ded=None, end=None, stale_overrides=None, halos=None):
        self.crossings = crossings
        self.halos = halos or {}
        self.buffer = LatencyBuffer(frames)
        self.registers = registers
        self.link_words = link_words
        self.resets = sorted(resets)
        self.throttle = sorted(throttle)
        self.throttle_cycles = [c for c, _ in self.throttle]
        self.status_overrides = status_overrides or {}
        self.stale_overrides = stale_overrides or {}
        self.ded = ded or set()
        self.end = end
        self.failures = []
        self.events = []
        self.uncertain = []
        self._observed_by_epoch(observed)

    # observed fragments, grouped by reset epoch

    def _observed_by_epoch(self, observed):
        self.observed = [[] for _ in range(len(self.resets) + 1)]
        for frag in observed:
            epoch = sum(1 for assert_cycle, _ in self.resets if assert_cycle <= frag.first_taken)
            self.observed[epoch].append(frag)

    def _epoch_fragment(self, event):
        frags = self.observed[event.epoch]
        return frags[event.index_in_epoch] if event.index_in_epoch < len(frags) else None

    def _throttle_range(self, first, last):
        position = bisect.bisect_right(self.throttle_cycles, first) - 1
        states = [self.throttle[position][1]] if position >= 0 else [0]
        for cycle, state in self.throttle[position + 1:]:
            if cycle > last:
                break
            states.append(state)
        return min(states), max(states)

    # main loop

    def run(self):
        self.counters = Counters()
        self.links = [ReadoutLink(link) for link in range(NUM_LINKS)]
        self.calibration = CalibrationModel(self.crossings, self.registers, self.resets).run()
        items = []
        for assert_cycle, release in self.resets:
            items.append((assert_cycle, 0, 0, "reset", (assert_cycle, release)))
        for crossing in self.crossings:
            items.append((crossing.start, 1, 0, "crossing", crossing))
            # the link inputs take a resync after the words of its last checked cycle
            if crossing.commands & RESYNC:
                items.append((crossing.start + RESYNC_LAST_CHECKED + 1, 2, 0, "inputs", crossing.start))
        for link, words in enumerate(self.link_words):
            for cycle, value in words.items():
                items.append((cycle, 3, link, "word", value))
        # the output handler takes a pending L1A from the run queue at the latest when its header is
        # presented, before the resync and the L1A of that cycle
        for epoch, frags in enumerate(self.observed):
            for index, frag in enumerate(frags):
                items.append((self._presented(frag), 0.7, index, "select", epoch))
        items.sort(key=lambda item: item[:3])
        later = []
        self.epoch = 0
        self.epoch_events = 0
        self.merges = []
        self.queue_full_intervals = []
        self.queue_full_since = None
        self.lost_intervals = []
        self._clear(0)
        self.ordinal = 0
        self.quiet_until = -1
        sequence = 0
        for item in items:
            # an L1A is classified before the next crossing, so that a loss defers an ECR and a resync
            # ends the FULL state that the loss set
            while later and later[0][:2] <= item[:2]:
                self._classify(heapq.heappop(later)[3])
            cycle, _, link, kind, payload = item
            if kind == "reset":
                self._reset(*payload)
            elif kind == "crossing":
                # a resync may cut the previous crossing short, and its L1As come before the resync
                while later:
                    self._classify(heapq.heappop(later)[3])
                for readout in self.links:
                    readout.expire(cycle)
                for event in self._crossing(payload):
                    sequence += 1
                    heapq.heappush(later, (cycle + CYCLES_PER_XING, 0.5, sequence, event))
            elif kind == "select":
                self._select(cycle, payload)
            elif kind == "inputs":
                for readout in self.links:
                    readout.resync_inputs(payload)
            elif cycle >= self.quiet_until:
                self.links[link].word(cycle, payload)
        while later:
            self._classify(heapq.heappop(later)[3])
        if self.queue_full_since is not None:
            self.queue_full_intervals.append((self.queue_full_since, None))
        end = self.end if self.end is not None else (items[-1][0] + 1 if items else 0)
        for readout in self.links:
            readout.expire(end)
            readout.leave(float("inf"))
            self.uncertain += [(readout.link,) + entry for entry in readout.uncertain]
        self._resolve_resync(end, final=True)
        for event in self.events:
            self._build(event)
        return self

    def _clear(self, cycle):
        self.next_number = 0
        self.full = False
        self.since_resync = []
        self.last_reset = cycle
        self.queue = RunQueue()

    @staticmethod
    def _presented(frag):
        return frag.first_valid if frag.first_valid is not None else frag.first_taken

    def _selection_near(self, event):
        """Whether a fragment header first presented just after this L1A may have been selected before it."""
        return any(event.cycle < self._presented(frag) <= event.cycle + MARK_WINDOW
                   for frag in self.observed[event.epoch])

    def _reset(self, assert_cycle, release):
        self._resolve_resync(assert_cycle, final=True, reset=True)
        self._end_loss(assert_cycle)
        if self.queue_full_since is not None:
            self.queue_full_intervals.append((self.queue_full_since, assert_cycle))
            self.queue_full_since = None
        self.epoch += 1
        self.counters = Counters()
        for readout in self.links:
            readout.reset()
        self._clear(release)
        self.quiet_until = release + RESET_QUIET
        self.epoch_events = 0

    def _crossing(self, crossing):
        commands = crossing.commands
        if commands & RESYNC:
            self._resync(crossing.start)
        # an ECR after a lost L1A is deferred to the resync, which zeroes the number anyway
        if commands & ECR and not self.full:
            self.next_number = 0
            self.queue.counter_reset()
        if not commands & L1A:
            return []
        events = []
        for position in range(1 + crossing.extra_l1as):
            event = Event(
                ordinal=self.ordinal,
                number=self.next_number,
                kind=NORMAL,
                cycle=crossing.start,
                crossing=crossing,
                epoch=self.epoch,
                calibration=self.calibration.mark(crossing) if position == 0 else None,
            )
            event.index_in_epoch = self.epoch_events
            self.epoch_events += 1
            self.ordinal += 1
            self.next_number = (self.next_number + 1) & EVENT_MASK
            self.events.append(event)
            self.since_resync.append(event)
            self._place(event)
            events.append(event)
        return events

    # run queue

    def _place(self, event):
        event.queue_full = self.queue.full
        action = self.queue.append(event)
        if action is not None:
            self.counters.run_merges += 1
            self.merges.append((event.cycle, action, event.ordinal))
            if self._selection_near(event):
                self.uncertain.append(("run queue", event.name, f"{action} with a fragment selected "
                                       "within a few cycles, so the merged runs depend on the cycle"))
        if self.queue.full and self.queue_full_since is None:
            self.queue_full_since = event.cycle

    def _has_entry(self, event, run):
        if not event.classified and run.renumbered:
            self.uncertain.append(("run queue", event.name, "selected from a renumbered run before its type "
                                   "was decided, taken as an L1A FIFO entry"))
        return event.kind in (NORMAL, EMPTY)

    def _select(self, cycle, epoch):
        if epoch != self.epoch or not self.queue.runs:
            return
        event, number, renumbered = self.queue.select(self._has_entry)
        event.out_number = number
        event.renumbered = renumbered
        if not renumbered and number != event.number:
            self.failures.append(f"model: {event.name} numbered {number} from a run that was never merged")
        event.mark_either = any(0 <= cycle - merge <= MARK_WINDOW for merge, _, _ in self.merges)
        if self.queue_full_since is not None and not self.queue.full:
            self.queue_full_intervals.append((self.queue_full_since, cycle))
            self.queue_full_since = None

    # event type at the L1A, checked against what the specification allows

    def _classify(self, event):
        t = event.cycle
        observed = self._epoch_fragment(event)
        event.observed = observed
        entries = [e for e in self.since_resync if e.ordinal < event.ordinal and e.kind in (NORMAL, EMPTY)
                   and not (e.observed is not None and e.observed.first_valid < t - DECISION_SLACK
                            and (e.slot is None or len(e.slot.result) == NUM_LINKS))]
        fifo_high = fifo_low = 0
        for e in entries:
            # an entry leaves the L1A FIFO when its header beat is first presented
            sent = e.observed.first_valid if e.observed is not None else None
            if sent is None or sent >= t - DECISION_SLACK:
                fifo_high += 1
            if sent is None or sent > t + DECISION_SLACK:
                fifo_low += 1
        must_lost = self.full or fifo_low >= L1A_FIFO_DEPTH
        may_lost = self.full or fifo_high >= L1A_FIFO_DEPTH

        normals = [e for e in entries if e.kind == NORMAL]
        slots_low = sum(1 for e in normals if len(e.slot.result) < NUM_LINKS)
        slots_high = sum(1 for e in normals if e.observed is None or e.observed.first_valid is None
                         or e.observed.first_valid >= t - DECISION_SLACK)
        low_state, high_state = self._throttle_range(t - DECISION_SLACK, t + DECISION_SLACK)
        must_empty = low_state >= THROTTLE_BUSY or slots_low >= NUM_SLOTS
        may_empty = high_state >= THROTTLE_BUSY or slots_high >= NUM_SLOTS

        # a run queue at its limit holds the throttle at FULL
        if event.queue_full and not self._selection_near(event):
            must_empty = may_empty = True
        elif event.queue_full:
            may_empty = True

        if event.crossing.commands & RESYNC:
            # the L1A of a resync crossing is classified as if the throttle were READY, slots free
            must_lost = may_lost = must_empty = may_empty = False
            if event.queue_full:
                # the run queue still at its limit keeps FULL, which the rule above does not settle
                may_empty = True
                self.uncertain.append(("run queue", event.name, "L1A in a resync crossing with the run "
                                       "queue at its limit, normal and empty both accepted"))
        allowed = set()
        if may_lost:
            allowed.add(LOST)
        if not must_lost and may_empty:
            allowed.add(EMPTY)
        if not must_lost and not must_empty:
            allowed.add(NORMAL)
        seen = None
        if observed is not None:
            seen = {NORMAL: NORMAL, REJECTED: NORMAL, EMPTY: EMPTY, LOST: LOST}.get(observed.kind)
        if seen is None:
            kind = LOST if must_lost else EMPTY if must_empty else NORMAL
            if kind not in allowed:
                kind = sorted(allowed)[0]
        else:
            kind = seen
            if seen not in allowed:
                self.failures.append(
                    f"{event.name}: {TYPE_NAMES[seen]} seen, the specification allows "
                    f"{', '.join(TYPE_NAMES[k] for k in sorted(allowed))} (L1A FIFO {fifo_low} to "
                    f"{fifo_high} entries, slots {slots_low} to {slots_high}, throttle {low_state} to "
                    f"{high_state}, full {self.full})")
        event.kind = kind
        event.allowed = allowed
        event.classified = True
        if event.calibration is not None:
            self.calibration.outcome(event, kind)
        if kind == LOST:
            if not self.full:
                self.lost_intervals.append([t, None])
            self.full = True
            self.counters.lost += 1
            return
        self._read_record(event)
        if kind == EMPTY:
            self.counters.empty += 1
            return
        # the slot opens in phase 3 of the next crossing, after the apply of a BC0 in it
        settings = self.registers.suppression(t + CYCLES_PER_XING + 3)
        if event.calibration is not None:
            zs_mode = self.registers.field("CAL_CFG", "ZS_MODE", t + CYCLES_PER_XING + 3, active=True)
            settings = dataclasses.replace(settings, mode=zs_mode, time_mode=TIME_OFF)
        timeout = max(self.registers.field("RIN_TIMEOUT", "VALUE", t), 2)
        event.slot = Slot(
            event=event.number,
            bunch=event.crossing.bunch,
            flags=event.record.flags,
            settings=settings,
            opened=t + CYCLES_PER_XING,
            timeout=t + CYCLES_PER_XING * timeout,
        )
        for readout in self.links:
            readout.open_slot(event.slot)

    def _read_record(self, event):
        latency = self.registers.field("L1B_LATENCY", "VALUE", event.cycle)
        tag = (event.crossing.xing - latency) & XING_MASK
        frame = self.buffer.read(tag, event.cycle, self.last_reset)
        status = 0
        if frame is None:
            record = TriggerRecord()
            status = PRIM_BAD | FLAG_BAD | CAND_BAD
            self.counters.l1b_stale += len(PARTS)
            event.notes.append(f"record of crossing {tag} stale")
        else:
            record = record_of(frame, self.halos.get(frame.capture))
        stale = self.stale_overrides.get(event.ordinal, 0) & ~status
        extra = self.status_overrides.get(event.ordinal, 0)
        for single, bad in PARTS:
            if stale & bad:
                self.counters.l1b_stale += 1
            if extra & single:
                self.counters.l1b_single += 1
            if extra & bad and not (status | stale) & bad:
                self.counters.l1b_double += 1
                event.double = True
        status |= stale
        event.stored = record
        event.record = with_status(record, status | extra)
        event.tag = tag

    # resync

    def _end_loss(self, cycle):
        if self.lost_intervals and self.lost_intervals[-1][1] is None:
            self.lost_intervals[-1][1] = cycle

    def _resync(self, cycle):
        self._resolve_resync(cycle)
        self._end_loss(cycle)
        self.queue.resync()
        for readout in self.links:
            readout.resync(cycle)
        self.since_resync = []
        self.next_number = 0
        self.full = False

    def _resolve_resync(self, cycle, final=False, reset=False):
        """Sort the events pending at a resync (or at the end) into sent, cut and flushed."""
        cut = False
        for event in self.since_resync:
            if event.resolved:
                continue
            observed = self._epoch_fragment(event)
            event.observed = observed
            if final:
                event.resolved = "cut by reset" if (reset and observed is None) else "sent"
                if event.resolved == "cut by reset":
                    event.flushed_at = cycle
                continue
            if observed is None:
                event.resolved = "flushed"
                event.flushed_at = cycle
                cut = True
            elif observed.is_truncated:
                event.resolved = "truncated"
                if cut:
                    self.failures.append(f"{event.name}: truncated fragment after a flushed one")
                if observed.first_valid is not None and observed.first_valid > cycle + RESYNC_SLACK:
                    self.failures.append(f"{event.name}: truncated by the resync in cycle {cycle} but its "
                                         f"header was first presented in cycle {observed.first_valid}")
                if observed.last_taken < cycle - RESYNC_SLACK:
                    self.failures.append(f"{event.name}: truncated fragment ended in cycle "
                                         f"{observed.last_taken}, before the resync in cycle {cycle}")
                cut = True
            elif observed.kind == FLUSHED:
                event.resolved = "flushed"
                event.flushed_at = cycle
                if observed.first_valid is not None and observed.first_valid < cycle - RESYNC_SLACK:
                    self.failures.append(f"{event.name}: flushed fragment presented in cycle "
                                         f"{observed.first_valid}, before the resync in cycle {cycle}")
                cut = True
            else:
                event.resolved = "sent"
                if cut:
                    self.failures.append(f"{event.name}: whole fragment after a cut or flushed one")
                if observed.last_taken > cycle + RESYNC_SLACK + 4 * CYCLES_PER_XING:
                    self.failures.append(f"{event.name}: pending at the resync in cycle {cycle} but sent "
                                         f"whole, ending in cycle {observed.last_taken}")

    # expected beats

    def _emit(self, event, kind, bunch=0, orbit=0, status=0, body=(), version=VERSION):
        """Expected beats, with the renumbered mark as the run queue gives it."""
        number = event.number if event.out_number is None else event.out_number
        mark = RENUMBERED if event.renumbered else 0
        event.beats = fragment(number, kind, bunch, orbit, status | mark, body, version)
        if event.mark_either:
            event.alternative = fragment(number, kind, bunch, orbit, status | (mark ^ RENUMBERED), body, version)

    def _build(self, event):
        if event.resolved == "flushed":
            self._flushed_decision(event)
            self._emit(event, FLUSHED)
            event.expected_kind = FLUSHED
            return
        event.expected_kind = event.kind
        if event.kind == LOST:
            self._emit(event, LOST)
            return
        crossing = event.crossing
        status = event.record.status & RECORD_STATUS | event.record.met_status
        calibration = event.calibration
        if calibration is not None:
            status |= CALIBRATION
        if event.kind == EMPTY:
            self._emit(event, EMPTY, crossing.bunch, crossing.orbit, status)
            return
        slot = event.slot
        if len(slot.result) < NUM_LINKS:
            event.beats = None
            event.notes.append(f"{NUM_LINKS - len(slot.result)} links never closed in the run")
            return
        results = []
        seen = self._block_status(event.observed)
        for link in range(NUM_LINKS):
            entry = slot.result[link]
            result = entry[0]
            if len(entry) > 2 and seen is not None and seen[link] == entry[2].status:
                result = entry[2]
                counters = self.links[link].counters
                counters.timeout += 1 if result.status != CLOSE_OK else -1
                counters.listed += len(result.late) if result.status == CLOSE_OK else -len(entry[0].late)
                event.notes.append(f"link {link} closed either way, the design chose {result.status}")
            if (event.ordinal, link) in self.ded and result.status == CLOSE_OK and result.kept:
                result.ded = True
            results.append(result)
        decided = max(entry[1] for entry in slot.result.values())
        decision = self._decide(results, decided)
        event.decision = decision
        event.decided = decided
        if decision.reject and calibration is None:
            self.counters.rejected += 1
            event.expected_kind = REJECTED
            self._emit(event, REJECTED, crossing.bunch, crossing.orbit, status | decision.status)
            return
        timing = slot.settings.time_mode != TIME_OFF
        word = calibration.word if calibration is not None else 0
        body = event.record.trigger_block() + flag_block(event.record, decision, word) + event.record.candidate_block()
        for builder in range(4):
            body += data_block(builder, results[8 * builder:8 * builder + 8], timing)
        self._emit(event, NORMAL, crossing.bunch, crossing.orbit, status | decision.status, body,
                   VERSION_TIMING if timing else VERSION)

    def _decide(self, results, decided):
        registers = self.registers
        return decide(
            results,
            registers.field("FILTER_PEDESTAL", "VALUE", decided + 1),
            registers.field("FILTER_THR_LOSS", "VALUE", decided + 1),
            registers.direct("FILTER_MIN", decided + 1),
            registers.direct("FILTER_MAX", decided + 1),
            registers.field("FILTER_CFG", "ENABLE", decided + 1),
        )

    def _flushed_decision(self, event):
        """Count the reject decision of a flushed event whose every link closed before its resync.

        A slot whose last close or trailer came within CLOSE_AFTER_TRAILER cycles of the resync, or whose
        link closed either way near its timeout, may have been decided or not, so such a reject counts in
        the slack."""
        slot = event.slot
        if event.kind != NORMAL or slot is None or len(slot.result) < NUM_LINKS or event.calibration is not None:
            return
        entries = [slot.result[link] for link in range(NUM_LINKS)]
        decided = max(entry[1] for entry in entries)
        outcomes = [self._decide([entry[0] for entry in entries], decided).reject]
        if any(len(entry) > 2 for entry in entries):
            other = [entry[2] if len(entry) > 2 else entry[0] for entry in entries]
            outcomes.append(self._decide(other, decided).reject)
        if event.flushed_at is not None and decided >= event.flushed_at - CLOSE_AFTER_TRAILER:
            outcomes.append(False)
        event.decision = self._decide([entry[0] for entry in entries], decided)
        event.decided = decided
        if any(outcomes):
            self.counters.rejected += 1
            if not all(outcomes):
                self.counters.rejected_slack += 1
                event.notes.append(f"reject decision in cycle {decided} may precede or follow the resync")

    @staticmethod
    def _block_status(observed):
        """Close status of every link as an observed normal fragment shows it, or None."""
        if observed is None or observed.kind != NORMAL or len(observed.beats) < FIRST_BLOCK + 2:
            return None
        status, position = [], FIRST_BLOCK
        for _ in range(4):
            if position >= len(observed.beats) - 1:
                return None
            header = observed.beats[position] & 0xFFFFFFFF
            status += [(header >> (2 * j)) & 3 for j in range(8)]
            position += max((header >> 16) & 0xFF, 1)
        return status

    # throttle inputs

    def fifo_changes(self):
        """L1A FIFO fill as (cycle, "L1A_FIFO", value) at every change: an entry counts from its L1A's
        strobe until its header beat is first presented, or until the resync or reset that drops it."""
        deltas = {}
        for event in self.events:
            if not event.classified or event.kind not in (NORMAL, EMPTY):
                continue
            deltas[event.cycle] = deltas.get(event.cycle, 0) + 1
            leave = event.flushed_at
            if leave is None and event.observed is not None:
                leave = self._presented(event.observed)
            if leave is not None:
                deltas[leave] = deltas.get(leave, 0) - 1
        value, changes = 0, []
        for cycle in sorted(deltas):
            value += deltas[cycle]
            changes.append((cycle, "L1A_FIFO", value))
        return changes

    # scoring

    def compare(self, limit=40):
        """Every expected fragment against the observed ones, in order."""
        failures = list(self.failures)
        checked = 0
        for epoch, frags in enumerate(self.observed):
            events = [e for e in self.events if e.epoch == epoch]
            for frag in frags:
                problems = structure_errors(frag)
                if problems:
                    failures.append(f"fragment of event {frag.event} taken in cycle {frag.first_taken}: "
                                    + "; ".join(problems))
            for event in events:
                frag = self._epoch_fragment(event)
                if frag is None:
                    if event.resolved != "cut by reset":
                        failures.append(f"{event.name}: no fragment")
                    continue
                checked += 1
                number = event.number if event.out_number is None else event.out_number
                if frag.event != number:
                    failures.append(f"{event.name}: fragment carries event {frag.event}, the run queue "
                                    f"gives {number}")
                    continue
                if event.beats is None:
                    continue
                expected = event.beats
                if event.alternative is not None and (frag.status ^ (words_of(expected[0])[3] >> 16)) & RENUMBERED:
                    expected = event.alternative
                if event.resolved == "truncated" and frag.is_truncated:
                    expected = truncated(expected, len(frag.beats) - 1)
                    if len(frag.beats) - 1 >= len(event.beats):
                        failures.append(f"{event.name}: truncated after {len(frag.beats) - 1} beats, "
                                        f"the whole fragment has {len(event.beats)}")
                if frag.beats != expected:
                    failures.append(f"{event.name}: {TYPE_NAMES[event.expected_kind]} fragment differs: "
                                    + describe(expected, frag.beats))
            extra = len(frags) - len(events)
            if extra > 0:
                failures.append(f"{extra} fragments beyond the L1As of reset epoch {epoch}, first event "
                                f"{frags[len(events)].event}")
        self.checked = checked
        return failures[:limit] + ([f"... {len(failures) - limit} more"] if len(failures) > limit else [])
