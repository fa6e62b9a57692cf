from dataclasses import dataclass, field

CYCLES_PER_XING = 8
XING_MASK = 0xFFFF

L1A, BC0, RESYNC, ECR = 1, 2, 4, 8

BC0_EARLY, BC0_MISSING, STROBE_PHASE, STROBE_MISSING = "BC0_EARLY", "BC0_MISSING", "STROBE_PHASE", "STROBE_MISSING"


@dataclass
class Crossing:
    start: int
    xing: int
    bunch: int
    orbit: int
    commands: int
    # L1As of misplaced strobes in a crossing that already has one, each an event of its own
    extra_l1as: int = 0
    # phase of the strobe of every L1A executed in the crossing
    l1a_phases: list = field(default_factory=list)


class Timing:
    """Fast-command decoding, phase, bunch, orbit and crossing counts, and the BC0 checks."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.running = False
        self.synced = False
        self.phase = 0
        self.crossing = None
        self.out_of_sync = False
        self.causes = set()
        self.oos_log = []

    def _raise(self, cycle, cause):
        self.causes.add(cause)
        self.oos_log.append((cycle, cause))
        self.out_of_sync = True

    def _begin(self, cycle, commands, orbit_length):
        crossing = self._new(cycle, commands, orbit_length)
        if commands & L1A:
            crossing.l1a_phases.append(0)
        return crossing

    def _new(self, cycle, commands, orbit_length):
        if self.crossing is None:
            self.crossing = Crossing(cycle, 0, 0, 0, commands)
            if commands & BC0:
                self.synced = True
            return self.crossing
        previous = self.crossing
        bunch = previous.bunch
        if commands & BC0:
            if self.synced and bunch != orbit_length - 1:
                self._raise(cycle, BC0_EARLY)
            self.synced = True
            bunch = 0
        elif bunch >= orbit_length - 1:
            if self.synced:
                self._raise(cycle, BC0_MISSING)
            bunch = 0
        else:
            bunch += 1
        orbit = (previous.orbit + 1) & 0xFFFFFFFF if bunch == 0 else previous.orbit
        self.crossing = Crossing(cycle, (previous.xing + 1) & XING_MASK, bunch, orbit, commands)
        return self.crossing

    def step(self, cycle, strobe, commands, orbit_length):
        """Advance one cycle. Returns the crossing begun in this cycle, or None."""
        if not self.running:
            if not strobe:
                return None
            self.running = True
            self.phase = 0
            return self._begin(cycle, commands, orbit_length)
        phase = (self.phase + 1) % CYCLES_PER_XING
        if strobe and commands & RESYNC:
            self.phase = 0
            self.out_of_sync = False
            return self._begin(cycle, commands, orbit_length)
        self.phase = phase
        if phase == 0:
            if not strobe:
                self._raise(cycle, STROBE_MISSING)
                commands = 0
            return self._begin(cycle, commands, orbit_length)
        if strobe:
            self._raise(cycle, STROBE_PHASE)
            if commands & self.crossing.commands & L1A:
                self.crossing.extra_l1as += 1
            if commands & L1A:
                self.crossing.l1a_phases.append(phase)
            self.crossing.commands |= commands
        return None
