from dataclasses import dataclass, field

from .crc import crc16_words
from .fragments import CLOSE_ERROR, CLOSE_MISSING, CLOSE_OK, CLOSE_TIMEOUT, LinkResult

NUM_LINKS = 32
CHANNELS = 25
SAMPLES = 6
DATA_WORDS = 75
PACKET_WORDS = 78
HEADER_MARKER = 0xA5
TRAILER_MARKER = 0xDA
SAMPLE_MAX = 0x7FFF

FLAG_LOW, FLAG_MEDIUM, FLAG_HIGH_NB, FLAG_FORCED = range(4)
ZS_OFF, ZS_GLOBAL = 0, 1
TIME_OFF, TIME_FLAG, TIME_SUPPRESS = 0, 1, 2
# window bounds are in 1/32 of a sample
TIME_SCALE = 32

# a trailer this close to its slot's timeout may close either way
TIMEOUT_MARGIN = 4
RESYNC_SLACK = 8

# cycles at the link input, counted from the strobe cycle of a resync at the ports
RESYNC_LAST_CHECKED = -2
RESYNC_FIRST_NEW = 2
RESYNC_LAST_LEAVE = 1
# a close is made this many cycles after the word 1 that passes its slot or the strobe of its timeout
# crossing, and leaves the link no earlier than CLOSE_LEAVE cycles after it is made
CLOSE_MADE = 3
CLOSE_LEAVE = 2


def packet(event, bunch, samples, length=DATA_WORDS):
    """The 78 words of a readout packet; samples holds 25 channels of six samples."""
    words = [(HEADER_MARKER << 24) | (event & 0xFFFFFF), ((bunch & 0xFFF) << 12) | (length & 0xFFF)]
    for channel in samples:
        for j in range(3):
            words.append(((channel[2 * j + 1] & 0xFFFF) << 16) | (channel[2 * j] & 0xFFFF))
    words.append((TRAILER_MARKER << 24) | crc16_words(words))
    return words


def is_header(word):
    return word >> 24 == HEADER_MARKER


def is_trailer(word):
    return word >> 24 == TRAILER_MARKER


@dataclass(frozen=True)
class Suppression:
    mode: int = ZS_OFF
    normal: int = 0
    minimal: int = 0
    force_mask: tuple = (0,) * NUM_LINKS
    time_mode: int = TIME_OFF
    time_low: int = 0
    time_high: int = 255
    time_pedestal: int = 0
    time_amplitude: int = 0


def timing_sums(samples, pedestal):
    """Amplitude S and weighted sum W of one channel's six samples."""
    above = [max(sample - pedestal, 0) for sample in samples]
    return sum(above), sum(index * value for index, value in enumerate(above))


def out_of_time(samples, settings):
    """A timed channel whose mean sample index W / S lies outside the window, compared without a quotient."""
    amplitude, weighted = timing_sums(samples, settings.time_pedestal)
    if amplitude <= settings.time_amplitude:
        return False
    scaled = TIME_SCALE * weighted
    return not settings.time_low * amplitude <= scaled <= settings.time_high * amplitude


def drop_allowed(flag, is_forced, settings):
    """Timing may drop a channel judged at the normal threshold that nothing else holds."""
    if settings.time_mode < TIME_SUPPRESS or is_forced:
        return False
    if settings.mode == ZS_GLOBAL:
        return flag != FLAG_FORCED
    return flag == FLAG_LOW


def suppress(samples, flag, force_mask, settings):
    """Kept channels of one link: (kept list, kept peak sum, forced count, other count, late list)."""
    kept, total, forced, others, late = [], 0, 0, 0, []
    threshold = settings.normal if settings.mode == ZS_GLOBAL or flag == FLAG_LOW else settings.minimal
    for channel in range(CHANNELS):
        peak = max(samples[channel])
        is_forced = bool((force_mask >> channel) & 1)
        judged = settings.time_mode != TIME_OFF and settings.mode != ZS_OFF and peak > threshold
        if judged and out_of_time(samples[channel], settings):
            late.append(channel)
            if drop_allowed(flag, is_forced, settings):
                continue
        if settings.mode == ZS_OFF or is_forced or peak > threshold:
            kept.append(channel)
            total += peak
            if is_forced:
                forced += 1
            else:
                others += 1
    return kept, total, forced, others, late


@dataclass
class Slot:
    event: int
    bunch: int
    flags: list
    settings: Suppression
    opened: int
    timeout: int
    result: dict = field(default_factory=dict)


@dataclass
class LinkCounters:
    crc: int = 0
    length: int = 0
    missing: int = 0
    timeout: int = 0
    header_mismatch: int = 0
    stray_words: int = 0
    derand_single: int = 0
    derand_double: int = 0
    listed: int = 0
    # late channels of slots whose trailer came so close before a resync that their decisions may be cut
    listed_slack: int = 0


class ReadoutLink:
    """Packet checks of one readout link against the open slots."""

    def __init__(self, link):
        self.link = link
        self.reset()

    def reset(self):
        self.open = []
        self.words = None
        self.target = None
        self.discard = False
        self.counters = LinkCounters()
        self.uncertain = []
        self.late = None
        self.dropping = False
        self.drop_until = None
        self.discarded = []
        self.closed = []
        self.listed_at = []
        self.ages = {}
        self.opened = 0
        self.leaving = []
        self.next_leave = None
        self.inputs_resync = None

    def resync_inputs(self, strobe):
        """The resync as the link inputs take it, applied ahead of the words of cycle strobe - 1.

        A packet whose word 1 came by strobe - 2 has been checked and one whose header comes from
        strobe + 2 on is checked against the new slots. Every other packet, and the end of a checked
        packet that comes from strobe - 1 on, is dropped without a count. Closes still waiting to
        leave after strobe + 1 are dropped too, and their slots stay without a result."""
        if self.inputs_resync == strobe:
            return
        self.inputs_resync = strobe
        self.leave(strobe + RESYNC_LAST_LEAVE)
        for _, _, _, slot in self.leaving:
            slot.result.pop(self.link, None)
        self.leaving = []
        self.open = []
        self.dropping = self.dropping or self.words is not None
        self.drop_until = strobe + RESYNC_FIRST_NEW - 1
        self.words = None
        self.target = None

    def resync(self, cycle):
        # slots opened since the inputs took the resync belong to events that it flushes
        self.resync_inputs(cycle)
        self.counters.listed_slack += sum(count for c, count in self.listed_at if cycle - RESYNC_SLACK <= c <= cycle)
        self.open = []

    def open_slot(self, slot):
        self.ages[id(slot)] = self.opened
        self.opened += 1
        self.open.append(slot)

    def leave(self, cycle):
        """Closes as missing or timed out leave one per cycle, oldest slot first, and count as they leave."""
        while self.leaving:
            ready = min(entry[0] for entry in self.leaving)
            when = ready if self.next_leave is None else max(ready, self.next_leave)
            if when > cycle:
                return
            entry = min((e for e in self.leaving if e[0] <= when), key=lambda e: e[1])
            self.leaving.remove(entry)
            self.next_leave = when + 1
            if entry[2] == CLOSE_MISSING:
                self.counters.missing += 1
            else:
                self.counters.timeout += 1

    def _queue_close(self, slot, status, made):
        self.leaving.append((made + CLOSE_LEAVE, self.ages.get(id(slot), 0), status, slot))

    def _result(self, slot, status, kept=None):
        result = LinkResult(status=status, flag=slot.flags[self.link])
        if status == CLOSE_OK:
            result.kept, result.kept_sum, result.forced, result.others, result.late = kept[:5]
            result.samples = kept[5]
        return result

    def _close(self, slot, status, cycle, kept=None):
        result = self._result(slot, status, kept)
        slot.result[self.link] = (result, cycle)
        if status == CLOSE_OK:
            self.counters.listed += len(result.late)
            self.listed_at.append((cycle, len(result.late)))
        self.open.remove(slot)
        self.closed.append((cycle, slot.event, status))

    def expire(self, cycle):
        """Close slots whose timeout crossing starts at or before cycle."""
        self.leave(cycle)
        made = {}
        for slot in [s for s in self.open if s.timeout <= cycle]:
            if slot is self.target:
                self.target = None
                self.late = slot
            self._close(slot, CLOSE_TIMEOUT, slot.timeout)
            # the slots of one crossing are closed one per cycle
            made[slot.timeout] = made.get(slot.timeout, slot.timeout + CLOSE_MADE - 1) + 1
            self._queue_close(slot, CLOSE_TIMEOUT, made[slot.timeout])

    def word(self, cycle, value):
        self.expire(cycle)
        if self.dropping:
            # the rest of a packet dropped by a resync, up to its trailer, and headers that the resync drops
            if is_header(value) and not self._dropped_header(cycle):
                self.dropping = False
                self._start(value)
            elif is_trailer(value):
                self.dropping = False
            return
        if self.words is None:
            if is_header(value) and self._dropped_header(cycle):
                self.dropping = True
            elif is_header(value):
                self._start(value)
            else:
                self.counters.stray_words += 1
            return
        if is_header(value):
            self._end_error(cycle, length=True)
            self._start(value)
            return
        self.words.append(value)
        count = len(self.words)
        if is_trailer(value) and count < PACKET_WORDS:
            self._end_error(cycle, length=True)
            return
        if count == 2:
            self._match(cycle)
        elif count == PACKET_WORDS:
            self._finish(cycle)

    def _start(self, value):
        self.words = [value]
        self.target = None
        self.late = None
        self.discard = False
        self.length_error = False

    def _match(self, cycle):
        event = self.words[0] & 0xFFFFFF
        bunch = (self.words[1] >> 12) & 0xFFF
        if (self.words[1] & 0xFFF) != DATA_WORDS:
            self.length_error = True
        for index, slot in enumerate(self.open):
            if slot.opened <= cycle and slot.event == event and slot.bunch == bunch:
                for older in self.open[:index]:
                    self._close(older, CLOSE_MISSING, cycle)
                    self._queue_close(older, CLOSE_MISSING, cycle + CLOSE_MADE)
                self.target = slot
                return
        self.discard = True
        self.counters.header_mismatch += 1
        self.discarded.append((cycle, event, bunch))

    def _dropped_header(self, cycle):
        return self.drop_until is not None and cycle <= self.drop_until

    def _end_error(self, cycle, length):
        if self.target is not None and self.target in self.open:
            self._close(self.target, CLOSE_ERROR, cycle)
            if length:
                self.counters.length += 1
            else:
                self.counters.crc += 1
        self.words = None
        self.target = None

    def _finish(self, cycle):
        words = self.words
        trailer = words[-1]
        good = not self.length_error and trailer >> 24 == TRAILER_MARKER and crc16_words(words[:-1]) == trailer & 0xFFFF
        late = self.late
        if late is not None and good and cycle <= late.timeout + TIMEOUT_MARGIN:
            # timed out just before its trailer: the design may have closed it normally
            result, closed = late.result[self.link]
            late.result[self.link] = (result, closed, self._result(late, CLOSE_OK, self._kept(late, words)))
            self.uncertain.append((late.event, cycle, "trailer close to its timeout"))
        if self.target is None or self.target not in self.open:
            self.words = None
            self.target = None
            return
        if self.length_error or trailer >> 24 != TRAILER_MARKER:
            self._end_error(cycle, length=True)
            return
        if not good:
            self._end_error(cycle, length=False)
            return
        slot = self.target
        kept = self._kept(slot, words)
        self._close(slot, CLOSE_OK, cycle, kept)
        if slot.timeout - TIMEOUT_MARGIN <= cycle:
            result, closed = slot.result[self.link]
            slot.result[self.link] = (result, closed, self._result(slot, CLOSE_TIMEOUT))
            self.uncertain.append((slot.event, cycle, "trailer close to its timeout"))
        self.words = None
        self.target = None

    def _kept(self, slot, words):
        samples = []
        for channel in range(CHANNELS):
            data = words[2 + 3 * channel:5 + 3 * channel]
            samples.append([(data[j // 2] >> (16 * (j % 2))) & 0xFFFF for j in range(SAMPLES)])
        flag = slot.flags[self.link]
        mask = slot.settings.force_mask[self.link]
        kept, total, forced, others, late = suppress(samples, flag, mask, slot.settings)
        return kept, total, forced, others, late, {c: samples[c] for c in kept}
