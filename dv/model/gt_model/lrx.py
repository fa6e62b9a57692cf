from collections import deque

from .crc import crc16_words
from .frames import FRAME_WORDS, SYNC_MARKER, LinkRecord

LOCK_COUNT = 3
RECORD_DELAY = 2


def frame_good(words):
    return (words[0] >> 24) == SYNC_MARKER and crc16_words(words[:7]) == (words[7] & 0xFFFF)


class LinkReceiver:
    """Framing, hunter, lock and records of one trigger link."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.window = deque(maxlen=FRAME_WORDS)
        self.word_count = 0
        self.good_count = [0] * FRAME_WORDS
        self.locked = False
        self.position = None
        self.bad_count = 0
        self.bad_frames = 0
        self.lock_losses = 0
        self.log = []

    def word(self, cycle, value, unlock_count):
        """Take one valid word. Returns a LinkRecord completing RECORD_DELAY cycles later, or None."""
        self.window.append(value)
        self.word_count += 1
        if len(self.window) < FRAME_WORDS:
            return None
        position = (self.word_count - 1) % FRAME_WORDS
        words = list(self.window)
        good = frame_good(words)
        before = self.good_count[position]
        self.good_count[position] = min(before + 1, LOCK_COUNT) if good else 0
        reaches_lock = good and before == LOCK_COUNT - 1
        limit = max(unlock_count, 1)
        if self.locked and position == self.position:
            if good:
                self.bad_count = 0
                return self._record(cycle, words)
            self.bad_count += 1
            self.bad_frames += 1
            if self.bad_count >= limit:
                self.locked = False
                self.position = None
                self.lock_losses += 1
                self.log.append((cycle, "unlock"))
                return LinkRecord(error=True, unlocked=True)
            self.log.append((cycle, "bad"))
            return LinkRecord(error=True)
        if reaches_lock:
            self.log.append((cycle, "relock" if self.locked else "lock", position))
            self.locked = True
            self.position = position
            self.bad_count = 0
            return self._record(cycle, words)
        return None

    @staticmethod
    def _record(cycle, words):
        return LinkRecord(
            strips=tuple(w & 0x3FFF for w in words[1:6]),
            bunch=words[0] & 0xFFF,
            bc0=bool((words[0] >> 12) & 1),
        )
