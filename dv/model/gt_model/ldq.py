from dataclasses import dataclass, field

from .fragments import CALIBRATION, EMPTY, FLUSHED, LOST, NORMAL, REJECTED, TYPE_NAMES, words_of
from .regs import REGS

BUFFER_BEATS = 1024
WORDS_PER_BEAT = 4
BEATS_PER_PAIR = 2
COUNTER_MAX = 0xFFFFFFFF
# the spare reservation of a truncated fragment leaves the fill at most this many cycles after its trailer
TRAILER_FREE_DELAY = 4
# a counter clear or an interrupt clear this close to a decision may come before or after it
CLEAR_WINDOW = 4

CALIBRATION_KIND = "calibration"
SELECT_BITS = {
    CALIBRATION_KIND: "SEL_CAL",
    NORMAL: "SEL_NORMAL",
    EMPTY: "SEL_EMPTY",
    REJECTED: "SEL_REJECTED",
    LOST: "SEL_LOST",
    FLUSHED: "SEL_FLUSHED",
}
EVERY_KIND = dict(ENABLE=1, SEL_NORMAL=1, SEL_CAL=1, SEL_EMPTY=1, SEL_REJECTED=1, SEL_LOST=1, SEL_FLUSHED=1)


def reservation(length):
    """Beats of the buffer that a fragment of `length` beats needs, from an even position."""
    return BEATS_PER_PAIR * ((length + 1) // BEATS_PER_PAIR)


def beat_words(beats):
    """The local stream of a beat list: word 0 of each beat first."""
    return [word for value in beats for word in words_of(value)]


@dataclass
class MainFragment:
    """A fragment as transferred on the main port, with the cycle of every beat."""

    beats: list
    cycles: list
    # False for the beats of a fragment that a reset cut before its tlast
    complete: bool = True

    @property
    def header(self):
        return words_of(self.beats[0])

    @property
    def event(self):
        return self.header[0] & 0xFFFFFF

    @property
    def type(self):
        return self.header[1] >> 29

    @property
    def status(self):
        return self.header[3] >> 16

    @property
    def length(self):
        return self.header[3] & 0xFFFF

    @property
    def header_cycle(self):
        return self.cycles[0]

    @property
    def trailer_cycle(self):
        return self.cycles[-1]

    @property
    def truncated(self):
        return self.complete and len(self.beats) >= 2 and words_of(self.beats[-1])[2] & 1 == 1

    @property
    def kind(self):
        """Selection kind: calibration for status bit 12 whatever the type, else the type."""
        if self.status & CALIBRATION:
            return CALIBRATION_KIND
        return self.type

    @property
    def words(self):
        return beat_words(self.beats)

    def name(self):
        kind = "calibration" if self.kind == CALIBRATION_KIND else TYPE_NAMES[self.type] if self.type < 5 else \
            f"type {self.type}"
        return f"{kind} fragment of event {self.event} (header in cycle {self.header_cycle}, {len(self.beats)} beats)"


def main_fragments(beats):
    """Split (cycle, data, last, ...) beats at tlast; a tail without tlast is kept as incomplete."""
    result, data, cycles = [], [], []
    for entry in beats:
        data.append(entry[1])
        cycles.append(entry[0])
        if entry[2]:
            result.append(MainFragment(data, cycles))
            data, cycles = [], []
    if data:
        result.append(MainFragment(data, cycles, complete=False))
    return result


class LdqConfig:
    """LDQ_CFG in force for a header by its transfer cycle, and the cycle from which the prescale counts.

    A write is in force for headers transferred in the cycle in which its access completes and later,
    and merges the bytes of its strobes. A reset returns the word to its reset value.
    """

    def __init__(self, writes, resets=()):
        address = REGS.address("LDQ_CFG")
        self.reset_value = REGS["LDQ_CFG"].reset_value()
        events = [(asserted, 0, None, None) for asserted, _ in resets]
        events += [(a.cycle, 1, a.data, a.strobe) for a in writes
                   if a.write and not a.error and a.address == address]
        self.changes = []
        value = self.reset_value
        for cycle, order, data, strobe in sorted(events, key=lambda e: (e[0], e[1])):
            if order == 0:
                value = self.reset_value
            else:
                mask = sum(0xFF << (8 * b) for b in range(4) if (strobe >> b) & 1)
                value = (value & ~mask) | (data & mask)
            self.changes.append((cycle, value))

    def at(self, cycle):
        """(value, restart cycle) for a header transferred in `cycle`."""
        value, restart = self.reset_value, None
        for when, changed in self.changes:
            if when > cycle:
                break
            value, restart = changed, when
        return value, restart

    def fields(self, cycle):
        return REGS["LDQ_CFG"].decode(self.at(cycle)[0])


@dataclass
class Choice:
    fragment: MainFragment
    index: int
    settings: dict
    count: int = None
    selected: bool = False
    admitted: bool = None
    # the decision depends on timing that the specification leaves open, and was taken from the port
    open: bool = False
    fill: tuple = None

    @property
    def size(self):
        return reservation(self.fragment.length)


def select(fragments, config):
    """The selection of every fragment in transfer order. `count` is n of a physics normal fragment."""
    choices, count, restart = [], 0, object()
    for index, frag in enumerate(fragments):
        value, since = config.at(frag.header_cycle)
        settings = REGS["LDQ_CFG"].decode(value)
        if since != restart:
            count, restart = 0, since
        choice = Choice(frag, index, settings)
        kind = frag.kind
        if kind == NORMAL:
            choice.count = count
            prescale = settings["PRESCALE"] or 1
            choice.selected = bool(settings["ENABLE"] and settings["SEL_NORMAL"] and count % prescale == 0)
            count += 1
        elif kind in SELECT_BITS:
            choice.selected = bool(settings["ENABLE"] and settings[SELECT_BITS[kind]])
        choices.append(choice)
    return choices


@dataclass
class Release:
    cycle: int
    beats: int


class Admission:
    """Admission of the selected fragments to the local buffer.

    `releases` are the pairs that left the fill, each in the cycle in which its last word was taken
    on the local port (none while the port is stopped). `observed(index)` says whether a fragment whose
    decision the specification leaves open was copied.
    """

    def __init__(self, choices, releases=(), capacity=BUFFER_BEATS, observed=None):
        self.choices = choices
        self.releases = sorted(releases, key=lambda r: r.cycle)
        self.capacity = capacity
        self.observed = observed
        self.failures = []
        self.frees = []
        self.reserved = 0
        self.high_water = (0, 0)

    def fill(self, cycle):
        """(least, most) fill that the decision for a header transferred in `cycle` may see."""
        released = sum(r.beats for r in self.releases if r.cycle <= cycle)
        certain = sum(beats for trailer, beats in self.frees if trailer + TRAILER_FREE_DELAY <= cycle)
        maybe = sum(beats for trailer, beats in self.frees if trailer <= cycle < trailer + TRAILER_FREE_DELAY)
        most = self.reserved - released - certain
        return most - maybe, most

    def run(self):
        for choice in self.choices:
            if not choice.selected:
                continue
            frag = choice.fragment
            least, most = self.fill(frag.header_cycle)
            choice.fill = (least, most)
            size = choice.size
            if most + size <= self.capacity:
                choice.admitted = True
            elif least + size > self.capacity:
                choice.admitted = False
            else:
                choice.open = True
                choice.admitted = bool(self.observed(choice.index)) if self.observed else True
            if not choice.admitted:
                continue
            # the reservation enters the fill by the cycle after the decision, when more pairs may have left
            settled = self.fill(frag.header_cycle + 2)[0]
            self.high_water = (max(self.high_water[0], settled + size), max(self.high_water[1], most + size))
            self.reserved += size
            sent = reservation(len(frag.beats))
            if sent > size:
                self.failures.append(f"{frag.name()}: {len(frag.beats)} beats sent, its header gives "
                                     f"{frag.length}")
            elif frag.truncated and sent < size:
                self.frees.append((frag.trailer_cycle, size - sent))
        return self

    @property
    def admitted(self):
        return [c for c in self.choices if c.selected and c.admitted]

    @property
    def dropped(self):
        return [c for c in self.choices if c.selected and not c.admitted]

    def fill_after(self, cycle):
        """(least, most) fill at `cycle` once every earlier change has settled."""
        released = sum(r.beats for r in self.releases if r.cycle < cycle)
        freed = sum(beats for trailer, beats in self.frees if trailer + TRAILER_FREE_DELAY < cycle)
        maybe = sum(beats for trailer, beats in self.frees if trailer < cycle <= trailer + TRAILER_FREE_DELAY)
        reserved = sum(c.size for c in self.admitted if c.fragment.header_cycle + 2 < cycle)
        return reserved - released - freed - maybe, reserved - released - freed

    def counters(self, clears=()):
        """(least, most) LDQ_COPIED and LDQ_DROPPED after the counter clears given by cycle."""
        return counted(self.admitted, clears), counted(self.dropped, clears)

    def drop_irq(self, clears=()):
        """(least, most) of IRQ_STATUS.LDQ_DROP after the W1C clears of the bit given by cycle."""
        least, most = counted(self.dropped, clears)
        return int(least > 0), int(most > 0)


def counted(choices, clears=()):
    """(least, most) saturating count of the decisions for these choices after the last clear."""
    last = max(clears, default=None)
    if last is None:
        return min(len(choices), COUNTER_MAX), min(len(choices), COUNTER_MAX)
    surely = [c for c in choices if c.fragment.header_cycle > last + CLEAR_WINDOW]
    maybe = [c for c in choices if abs(c.fragment.header_cycle - last) <= CLEAR_WINDOW]
    return min(len(surely), COUNTER_MAX), min(len(surely) + len(maybe), COUNTER_MAX)


def pair_releases(fragments, tail=()):
    """Pairs released by the local words taken: `fragments` are whole local fragments and `tail` the
    words of one not yet ended, each word as (cycle taken, ...)."""
    result = []
    for entries in list(fragments) + [tail]:
        whole = entries is not tail
        beats = len(entries) // WORDS_PER_BEAT
        for start in range(0, beats, BEATS_PER_PAIR):
            end = start + BEATS_PER_PAIR
            if end > beats and not whole:
                break
            last = WORDS_PER_BEAT * min(end, beats) - 1
            result.append(Release(entries[last][0], BEATS_PER_PAIR))
    return result


def local_fragments(words):
    """Split (cycle, data, last, first valid) local words at tlast; the tail without tlast is returned too."""
    result, current = [], []
    for entry in words:
        current.append(entry)
        if entry[2]:
            result.append(current)
            current = []
    return result, current


def match(local, choices):
    """Each local fragment word for word against the selected main fragments, in order.

    Returns the indices of the main fragments matched and a failure text for every local fragment that
    matches none after the one before it.
    """
    matched, failures = [], []
    position = 0
    selected = [c for c in choices if c.selected]
    for entry in local:
        words = [w[1] for w in entry]
        hit = None
        for k in range(position, len(selected)):
            if selected[k].fragment.complete and selected[k].fragment.words == words:
                hit = k
                break
        if hit is None:
            event = words[0] & 0xFFFFFF if words else None
            failures.append(f"local fragment of {len(words)} words taken from cycle {entry[0][0]} (word 0 "
                            f"{words[0]:08x}, event {event}) is no selected main fragment in order")
            continue
        matched.append(selected[hit].index)
        position = hit + 1
    return matched, failures
