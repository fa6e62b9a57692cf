"""Word-level reference of one readout input, written from the interface specification."""

import binascii
from collections import Counter

SLOTS = 8
CHANNELS = 25
DATA_WORDS = 75
PACKET_WORDS = 78
HEADER = 0xA5
TRAILER = 0xDA
OK, MISSING, TIMEOUT, ERROR = range(4)
FLAG_LOW, FLAG_MEDIUM, FLAG_HIGH_NB, FLAG_FORCED = range(4)
TIME_OFF, TIME_FLAG, TIME_SUPPRESS = range(3)


def crc16(words):
    return binascii.crc_hqx(b"".join(w.to_bytes(4, "big") for w in words), 0xFFFF)


def packet(event, bunch, samples, length=DATA_WORDS, bad_crc=False):
    words = [(HEADER << 24) | event, (bunch << 12) | length]
    for channel in samples:
        for j in range(3):
            words.append((channel[2 * j + 1] << 16) | channel[2 * j])
    crc = crc16(words) ^ int(bad_crc)
    return words + [(TRAILER << 24) | crc]


def entry_value(channel, forced, samples):
    value = channel | (int(forced) << 7)
    for index, sample in enumerate(samples):
        value |= sample << (8 + 16 * index)
    return value


def channel_time(samples, pedestal):
    """Amplitude S and weighted sum W of one channel."""
    amplitudes = [max(sample - pedestal, 0) for sample in samples]
    return sum(amplitudes), sum(index * a for index, a in enumerate(amplitudes))


class TimeSettings:
    def __init__(self, mode=TIME_OFF, low=0, high=0, pedestal=0, amp_min=0):
        self.mode, self.low, self.high = mode, low, high
        self.pedestal, self.amp_min = pedestal, amp_min

    def late(self, samples):
        amplitude, weight = channel_time(samples, self.pedestal)
        timed = amplitude > self.amp_min
        in_time = self.low * amplitude <= 32 * weight <= self.high * amplitude
        return timed and not in_time


class Slot:
    def __init__(self, event, bunch, flag, mode, normal, minimal, force_mask, timing=None):
        self.tag = (event, bunch)
        self.flag = flag
        self.mode = mode
        self.keep_all = mode == 0
        self.threshold = normal if mode == 1 or flag == FLAG_LOW else minimal
        self.force_mask = force_mask
        self.timing = timing or TimeSettings()
        self.state = "open"
        self.status = OK
        self.kept_mask = 0
        self.late_mask = 0

    def droppable(self, forced):
        """A late channel may be dropped only where the normal threshold judged it."""
        if self.timing.mode < TIME_SUPPRESS or forced:
            return False
        if self.mode == 1:
            return self.flag != FLAG_FORCED
        return self.mode >= 2 and self.flag == FLAG_LOW


class RinRef:
    """Closes in the order the link makes them, with sums and derandomizer entries."""

    def __init__(self):
        self.slots = [None] * SLOTS
        self.head = 0
        self.closes = []
        self.counts = Counter()
        self.entries = {}
        self._idle()

    def _idle(self):
        self.in_packet = False
        self.live = False
        self.target = None
        self.index = 0
        self.words = []

    # slot control
    def broadcast(self, slot, event, bunch, flag, mode, normal, minimal, force_mask,
                  timing=None):
        self.slots[slot] = Slot(event, bunch, flag, mode, normal, minimal, force_mask, timing)
        self.entries = {k: v for k, v in self.entries.items() if k[0] != slot}

    def release(self):
        self.slots[self.head] = None
        self.head = (self.head + 1) % SLOTS

    def timeout(self, slot):
        s = self.slots[slot]
        if s is not None and s.state in ("open", "filling"):
            if self.target == slot:
                self.target = None
            self._close(slot, TIMEOUT)

    def resync(self):
        self.slots = [None] * SLOTS
        self.head = 0
        self.target = None
        self.live = False

    def ring(self):
        return [(self.head + k) % SLOTS for k in range(SLOTS)]

    def _close(self, slot, status, totals=(0, 0, 0, 0)):
        s = self.slots[slot]
        s.state = "closed"
        s.status = status
        self.closes.append((slot, status) + tuple(totals))
        if status == MISSING:
            self.counts["missing"] += 1
        if status == TIMEOUT:
            self.counts["timeout"] += 1

    # words
    def word(self, w):
        marker = w >> 24
        if marker == HEADER:
            if self.target is not None:
                self._close(self.target, ERROR)
                self.counts["length"] += 1
            self._idle()
            self.in_packet, self.live, self.index = True, True, 1
            self.words = [w]
            return
        if not self.in_packet:
            self.counts["stray_word"] += 1
            return
        self.words.append(w)
        if self.index == PACKET_WORDS - 1 or marker == TRAILER:
            self._end(w, marker)
            return
        if self.index == 1:
            self._match(w)
        self.index += 1

    def _match(self, w):
        if not self.live:
            return
        tag = (self.words[0] & 0xFFFFFF, (w >> 12) & 0xFFF)
        ring = [s for s in self.ring() if self.slots[s] is not None
                and self.slots[s].state == "open"]
        found = [s for s in ring if self.slots[s].tag == tag]
        if not found:
            self.counts["header_mismatch"] += 1
            return
        chosen = found[0]
        for s in ring[:ring.index(chosen)]:
            self._close(s, MISSING)
        if w & 0xFFF != DATA_WORDS:
            self._close(chosen, ERROR)
            self.counts["length"] += 1
            return
        self.slots[chosen].state = "filling"
        self.target = chosen

    def _end(self, w, marker):
        target, words = self.target, self.words
        self._idle()
        if target is None:
            return
        if len(words) != PACKET_WORDS or marker != TRAILER:
            self._close(target, ERROR)
            self.counts["length"] += 1
        elif crc16(words[:-1]) != w & 0xFFFF:
            self._close(target, ERROR)
            self.counts["crc"] += 1
        else:
            self._fill(target, words)

    def _fill(self, slot, words):
        s = self.slots[slot]
        kept_sum = forced = others = listed = 0
        n = 0
        for channel in range(CHANNELS):
            pairs = words[2 + 3 * channel:5 + 3 * channel]
            samples = []
            for p in pairs:
                samples += [p & 0xFFFF, p >> 16]
            peak = max(samples)
            is_forced = bool((s.force_mask >> channel) & 1)
            above = peak > s.threshold
            judged = s.timing.mode != TIME_OFF and s.mode != 0 and above
            late = judged and s.timing.late(samples)
            if late:
                s.late_mask |= 1 << channel
                listed += 1
            if late and s.droppable(is_forced):
                self.counts["dropped"] += 1
                continue
            if s.keep_all or is_forced or above:
                s.kept_mask |= 1 << channel
                kept_sum += peak
                forced += is_forced
                others += not is_forced
                self.entries[(slot, n)] = entry_value(channel, is_forced, samples)
                n += 1
        self._close(slot, OK, (kept_sum, forced, others, listed))

