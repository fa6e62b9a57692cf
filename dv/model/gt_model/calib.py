"""Calibration sequencer: schedule, test-pulse port, calibration marks, counters and status.

``CalibrationModel(crossings, registers, resets).run()`` replays the sequencer from the crossings of
the timing model, the register timeline (its writes include ``CMD``) and the resets. Its schedule
depends on nothing else, so it runs before the readout model classifies any event. Results:

``firings``           every pulse, a ``Firing`` with the port cycle (strobe + 4), the firing crossing,
                      step, pulse, amplitude, mask and the calibration crossing count
``skips``             (crossing, reason) of every skipped firing
``decisions``         (crossing, firing, with_l1a) of every decided calibration crossing
``mark(crossing)``    the firing whose record marks the first L1A of this crossing, or None
``outcome(event, k)`` counts READ_OUT or REFUSED once the readout model has classified the
                      calibration event (``k`` is the fragment type at the L1A)
``status(cycle)``     the ``CAL_STATUS`` fields, ``counters(cycle)`` the five counters by field
                      name, ``irq_done(cycle)`` the ``IRQ_STATUS.CAL_DONE`` bit, all as a read that
                      completes in that cycle returns them
``port(cycle)``       (valid, amplitude, mask) at the ports in a cycle
``check_port(log, first, last)``
                      compares the logged port with the model in every crossing that begins in
                      [first, last], and returns failures
"""
import bisect
from dataclasses import dataclass, field

from .fragments import EMPTY, LOST, NORMAL
from .regs import REGS
from .timing import CYCLES_PER_XING, ECR, L1A, RESYNC

DECIDE_PHASE = 3
# an L1A of a strobe up to this phase of the calibration crossing is the calibration event
MARK_PHASE = 1
PORT_PHASE = 4
RESET_SETTLE = 3
MAX_STEPS = 8
COUNTER_MAX = 0xFFFF
PASS_MASK = 0xFFFF
XING_MASK = 0xFFFF
ORBIT_LEN_MIN, ORBIT_LEN_MAX = 64, 4096
COUNTERS = ("FIRED", "READ_OUT", "REFUSED", "MISSED", "SKIPPED")
CMD_ADDRESS = REGS.address("CMD")
IRQ_ADDRESS = REGS.address("IRQ_STATUS")
CAL_DONE_BIT = REGS["IRQ_STATUS"].fields["CAL_DONE"].lsb


@dataclass
class Firing:
    cycle: int
    crossing: object
    step: int
    pulse: int
    amplitude: int
    mask: int
    target: int

    @property
    def word(self):
        return calibration_word(self.step, self.pulse, self.amplitude)


def calibration_word(step, pulse, amplitude):
    return ((step & 7) << 24) | ((pulse & 0xFF) << 16) | (amplitude & 0xFFF)


@dataclass
class Settings:
    steps: int
    loop: bool
    zs_mode: int
    period: int
    fire_bunch: int
    delay: int
    amplitude: list
    count: list
    mask: list
    orbit_length: int


def settings_at(registers, cycle):
    """Active calibration settings in a cycle, with the out-of-range values as they act."""
    cfg = REGS["CAL_CFG"].decode(registers.active("CAL_CFG", cycle))
    fire = REGS["CAL_FIRE"].decode(registers.active("CAL_FIRE", cycle))
    steps = [REGS["CAL_STEP"].decode(registers.active("CAL_STEP", cycle, j)) for j in range(MAX_STEPS)]
    orbit = registers.field("ORBIT_LEN", "VALUE", cycle, active=True)
    return Settings(
        steps=min(max(cfg["STEPS"], 1), MAX_STEPS),
        loop=bool(cfg["LOOP"]),
        zs_mode=cfg["ZS_MODE"],
        period=max(cfg["PERIOD"], 1),
        fire_bunch=fire["FIRE_BUNCH"],
        delay=max(fire["DELAY"], 1),
        amplitude=[s["AMPLITUDE"] for s in steps],
        count=[max(s["COUNT"], 1) for s in steps],
        mask=[registers.active("CAL_MASK", cycle, j) for j in range(MAX_STEPS)],
        orbit_length=min(max(orbit, ORBIT_LEN_MIN), ORBIT_LEN_MAX),
    )


@dataclass
class State:
    armed: bool = False
    armed_at: int = None
    trigger: int = None
    running: bool = False
    last_fired: bool = False
    done: bool = False
    step: int = 0
    pulse: int = 0
    passes: int = 0
    orbits_left: int = 0
    firing_orbit: bool = False
    due_done: bool = False
    pending: Firing = None
    amplitude: int = 0
    mask: int = 0
    counters: dict = field(default_factory=lambda: dict.fromkeys(COUNTERS, 0))

    def status(self):
        return dict(
            ARMED=int(self.armed),
            RUNNING=int(self.running),
            DONE=int(self.done),
            PENDING=int(self.pending is not None),
            STEP=self.step & 7,
            PULSE=self.pulse & 0xFF,
            PASS=self.passes,
        )


class CalibrationModel:
    def __init__(self, crossings, registers, resets=()):
        self.crossings = list(crossings)
        self.registers = registers
        self.resets = sorted(resets)
        self.firings = []
        self.skips = []
        self.decisions = []
        self.marks = {}
        self.done_cycles = []
        self.outcomes = []
        self._history = []
        self._counts = []
        self._clears = []

    # replay

    def run(self):
        items = [(a, 0, "reset", None) for a, _ in self.resets]
        for index, crossing in enumerate(self.crossings):
            decide = crossing.start + DECIDE_PHASE
            following = self.crossings[index + 1].start if index + 1 < len(self.crossings) else None
            # a crossing cut short by a resync before its phase 3 only decides a pending crossing, and a
            # resync strobe in phase 3 itself leaves the crossing whole
            if following is None or following >= decide:
                items.append((decide, 1, "crossing", index))
            else:
                items.append((following, 1, "cut", index))
        # a start or stop acts at the next decision after its write, the counter clear at once
        decisions = sorted(item[0] for item in items if item[2] == "crossing")
        for cycle, address, data, strobe in self.registers.writes:
            if address == CMD_ADDRESS:
                mask = sum(0xFF << (8 * b) for b in range(4) if (strobe >> b) & 1)
                fields = REGS["CMD"].decode(data & mask)
                if fields["COUNTER_CLEAR"]:
                    items.append((cycle, 2, "command", dict(fields, CAL_START=0, CAL_STOP=0)))
                if fields["CAL_START"] or fields["CAL_STOP"]:
                    position = bisect.bisect_right(decisions, cycle)
                    acts = decisions[position] if position < len(decisions) else cycle + CYCLES_PER_XING
                    items.append((acts, 0, "command", dict(fields, COUNTER_CLEAR=0, written=cycle)))
        items.sort(key=lambda item: item[:2])
        self.state = State()
        self.checked = -1
        self._record(self.resets[0][0] if self.resets else 0)
        for cycle, _, kind, payload in items:
            if kind == "reset":
                self.state = State()
                self._clears.append(cycle)
                self.checked = max(self.checked, self._last_before(cycle))
            elif kind == "command":
                self._command(cycle, payload)
            elif kind == "cut":
                self._decide(cycle, self.crossings[payload])
            else:
                self._crossing(cycle, payload)
            self._record(cycle)
        return self

    def _last_before(self, cycle):
        return bisect.bisect_left([c.start for c in self.crossings], cycle) - 1

    def _record(self, cycle):
        state = self.state
        self._history.append((cycle, state.status(), state.amplitude, state.mask))

    def _count(self, cycle, name):
        self._counts.append((cycle, name))

    def _command(self, cycle, fields):
        state = self.state
        if fields["COUNTER_CLEAR"]:
            self._clears.append(cycle)
        if fields["CAL_STOP"]:
            state.armed = state.running = state.last_fired = False
            state.trigger = None
        elif fields["CAL_START"]:
            state.armed, state.armed_at, state.trigger = True, fields.get("written", cycle), None
            state.running = state.last_fired = state.done = False
            state.step = state.pulse = state.passes = 0

    def _crossing(self, cycle, index):
        state = self.state
        crossing = self.crossings[index]
        settings = settings_at(self.registers, cycle)

        # the first ECR or resync after the start command, then the next bunch 0
        if state.armed and state.trigger is None:
            for position in range(self.checked + 1, index + 1):
                earlier = self.crossings[position]
                # a strobe from the cycle before the write completes on counts
                if earlier.commands & (ECR | RESYNC) and earlier.start >= state.armed_at - 1:
                    state.trigger = position
                    break
        self.checked = index
        starting = state.armed and state.trigger is not None and index > state.trigger and crossing.bunch == 0
        if starting:
            state.armed, state.running = False, True

        # orbits
        if state.running and crossing.bunch == 0:
            state.orbits_left = 0 if starting else state.orbits_left - 1
            state.firing_orbit = state.orbits_left <= 0
            if state.firing_orbit:
                state.orbits_left = settings.period
                state.due_done = False
        due = False
        if state.running and not state.last_fired and state.firing_orbit and not state.due_done:
            beyond = settings.fire_bunch >= settings.orbit_length
            due = crossing.bunch == 0 if beyond else crossing.bunch == settings.fire_bunch
            state.due_done = due

        # the pending calibration crossing is decided before a firing
        self._decide(cycle, crossing)
        if not due:
            return
        if state.pending is not None or settings.fire_bunch >= settings.orbit_length:
            reason = "pending" if state.pending is not None else "fire bunch beyond the orbit"
            self.skips.append((crossing, reason))
            self._count(cycle, "SKIPPED")
            return
        step, pulse = state.step, state.pulse
        firing = Firing(
            cycle=crossing.start + PORT_PHASE,
            crossing=crossing,
            step=step,
            pulse=pulse,
            amplitude=settings.amplitude[step],
            mask=settings.mask[step],
            target=(crossing.xing + settings.delay) & XING_MASK,
        )
        self.firings.append(firing)
        self._count(cycle, "FIRED")
        state.pending = firing
        state.amplitude, state.mask = firing.amplitude, firing.mask

        # advance, both compares "at least"
        state.pulse += 1
        if state.pulse >= settings.count[step]:
            state.pulse = 0
            state.step += 1
            if state.step >= settings.steps:
                if settings.loop:
                    state.step = 0
                    state.passes = (state.passes + 1) & PASS_MASK
                else:
                    state.last_fired = True

    def _decide(self, cycle, crossing):
        state = self.state
        pending = state.pending
        if pending is None or crossing.xing != pending.target:
            return
        phases = crossing.l1a_phases or ([0] if crossing.commands & L1A else [])
        with_l1a = bool(phases) and phases[0] <= MARK_PHASE
        self.decisions.append((crossing, pending, with_l1a))
        if with_l1a:
            self.marks[crossing.start] = pending
        else:
            self._count(cycle, "MISSED")
        state.pending = None
        if state.last_fired and state.running:
            state.running = state.last_fired = False
            state.done = True
            state.step = state.pulse = 0
            self.done_cycles.append(cycle)

    # outcomes from the readout model

    def mark(self, crossing):
        return self.marks.get(crossing.start)

    def outcome(self, event, kind):
        name = "READ_OUT" if kind == NORMAL else "REFUSED" if kind in (EMPTY, LOST) else None
        if name is not None:
            self.outcomes.append((event, name))
            self._count(event.cycle + CYCLES_PER_XING, name)

    # reads

    def _snapshot(self, cycle):
        position = bisect.bisect_left([entry[0] for entry in self._history], cycle) - 1
        return self._history[max(position, 0)]

    def status(self, cycle):
        return dict(self._snapshot(cycle)[1])

    def counters(self, cycle):
        since = max([c for c in self._clears if c < cycle], default=None)
        values = dict.fromkeys(COUNTERS, 0)
        for counted, name in self._counts:
            if counted < cycle and (since is None or counted > since):
                values[name] += 1
        return {name: min(value, COUNTER_MAX) for name, value in values.items()}

    def irq_done(self, cycle):
        clears = [a for a, _ in self.resets if a < cycle]
        clears += [c for c, address, data, strobe in self.registers.writes
                   if address == IRQ_ADDRESS and c < cycle and strobe & 2 and (data >> CAL_DONE_BIT) & 1]
        since = max(clears, default=None)
        return any(c < cycle and (since is None or c >= since) for c in self.done_cycles)

    def port(self, cycle):
        valid = any(f.cycle == cycle for f in self.firings)
        _, _, amplitude, mask = self._snapshot(cycle)
        return valid, amplitude, mask

    def check_port(self, log, first, last, limit=20):
        """log: (cycle, kind, phase, amplitude, mask) lines of the test-pulse monitor, kind V for a
        pulse, H for a change of the held values, X for an unknown value and R for a reset."""
        failures = []
        pulses = {}
        changes = []
        for cycle, kind, phase, amplitude, mask in log:
            if not first <= cycle <= last or kind == "R":
                continue
            if kind == "X":
                failures.append(f"cycle {cycle}: test-pulse port unknown")
            elif kind == "V":
                pulses[cycle] = (phase, amplitude, mask)
            elif not any(a <= cycle <= r + RESET_SETTLE for a, r in self.resets):
                held = self._snapshot(cycle)[2:]
                if (amplitude, mask) != held:
                    failures.append(f"cycle {cycle}: held values changed to {amplitude:#x} {mask:#010x} "
                                    f"without a pulse, model {held[0]:#x} {held[1]:#010x}")
            changes.append((cycle, amplitude, mask))
        changes.sort()
        cycles = [c for c, _, _ in changes]
        starts = [c.start for c in self.crossings]
        expected = {f.cycle for f in self.firings if first <= f.cycle <= last}
        for cycle in sorted(set(pulses) - expected):
            failures.append(f"cycle {cycle}: tp_valid_o at phase {pulses[cycle][0]} in no firing crossing")
        for crossing in self.crossings:
            if not first <= crossing.start <= last:
                continue
            cycle = crossing.start + PORT_PHASE
            valid, amplitude, mask = self.port(cycle)
            position = bisect.bisect_right(cycles, cycle) - 1
            seen = changes[position][1:] if position >= 0 else (0, 0)
            seen_valid = cycle in pulses
            # the monitor counts from the latest strobe, which is a resync strobe where one cut the crossing
            # in its phase 3
            phase = cycle - starts[bisect.bisect_right(starts, cycle) - 1]
            if seen_valid and pulses[cycle][0] != phase:
                failures.append(f"cycle {cycle}: tp_valid_o at phase {pulses[cycle][0]} of the strobe, model "
                                f"{phase}")
            if (seen_valid, seen[0], seen[1]) != (valid, amplitude, mask):
                failures.append(f"crossing {crossing.xing} (bunch {crossing.bunch}, cycle {cycle}): port valid "
                                f"{int(seen_valid)} amplitude {seen[0]:#x} mask {seen[1]:#010x}, model valid "
                                f"{int(valid)} amplitude {amplitude:#x} mask {mask:#010x}")
            if len(failures) >= limit:
                break
        return failures
