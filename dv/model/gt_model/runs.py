from collections import deque
from dataclasses import dataclass, field

RUN_DEPTH = 16
EVENT_MASK = 0xFFFFFF

JOIN, MERGE = "join", "merge"


@dataclass
class Run:
    """Pending L1As of one run, oldest first, and the number of the run's next lost or flushed fragment."""

    next_number: int
    events: deque = field(default_factory=deque)
    flushed: bool = False
    renumbered: bool = False


class RunQueue:
    """Every pending L1A in runs, in L1A order, with merges and joins at the queue's limit."""

    def __init__(self, depth=RUN_DEPTH):
        self.depth = depth
        self.runs = []
        self.open = False

    def __len__(self):
        return len(self.runs)

    @property
    def full(self):
        return len(self.runs) >= self.depth

    @property
    def pending(self):
        return sum(len(run.events) for run in self.runs)

    def resync(self):
        for run in self.runs:
            run.flushed = True
        self.open = False

    def counter_reset(self):
        """An ECR that was not deferred: the next L1A starts a run."""
        self.open = False

    def append(self, event):
        """Place one L1A. Returns JOIN or MERGE when the queue was at its limit, else None."""
        if self.open and self.runs:
            self.runs[-1].events.append(event)
            return None
        action = None
        if self.full:
            if self.runs[1].flushed:
                younger = self.runs.pop(1)
                self.runs[0].events.extend(younger.events)
                self.runs[0].renumbered = True
                action = MERGE
            else:
                newest = self.runs[-1]
                newest.events.append(event)
                newest.renumbered = True
                self.open = True
                return JOIN
        self.runs.append(Run(next_number=event.number, events=deque([event])))
        self.open = True
        return action

    def select(self, has_entry):
        """Take the oldest pending L1A for the output. Returns (event, number, renumbered).

        has_entry(event, run) tells whether the L1A holds an L1A FIFO entry. Such a fragment carries
        its own number, and a lost or flushed one the number after the previous fragment of its run.
        """
        run = self.runs[0]
        event = run.events.popleft()
        if not run.flushed and has_entry(event, run):
            number = event.number
        else:
            number = run.next_number
        run.next_number = (number + 1) & EVENT_MASK
        renumbered = run.renumbered
        if not run.events:
            self.runs.pop(0)
            if not self.runs:
                self.open = False
        return event, number, renumbered
