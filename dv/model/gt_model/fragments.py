import zlib
from dataclasses import dataclass, field

NUM_TOWERS = 32
NUM_BUILDERS = 4
LINKS_PER_BUILDER = 8
EVENT_MASK = 0xFFFFFF
HEADER_MARKER = 0xF0
TRAILER_MARKER = 0xF1
BLOCK_MARKER = 0xB0
CANDIDATE_MARKER = 0xC0
TRIGGER_BEATS = 4
FLAG_BEATS = 2
CANDIDATE_BEATS = 2
MAX_CANDIDATES = 8
CANDIDATE_BLOCK = 1 + TRIGGER_BEATS + FLAG_BEATS
FIRST_BLOCK = CANDIDATE_BLOCK + CANDIDATE_BEATS
# format version of the layout with the candidate block, and of a normal fragment with timing words
VERSION = 1
VERSION_TIMING = 2
ENERGY_MAX = (1 << 28) - 1

NORMAL, EMPTY, REJECTED, LOST, FLUSHED = range(5)
TYPE_NAMES = ("normal", "empty", "rejected", "lost", "flushed")

CLOSE_OK, CLOSE_MISSING, CLOSE_TIMEOUT, CLOSE_ERROR = range(4)

# header status bits
PRIM_SINGLE, PRIM_BAD, FLAG_SINGLE, FLAG_BAD = 0x1, 0x2, 0x4, 0x8
FILTER_ENABLED, ABOVE_MIN, ABOVE_MAX, IN_WINDOW, INCOMPLETE = 0x10, 0x20, 0x40, 0x80, 0x100
RENUMBERED = 0x200
CAND_SINGLE, CAND_BAD = 0x400, 0x800
CALIBRATION = 0x1000
MET_ENABLED = 0x2000
RECORD_STATUS = PRIM_SINGLE | PRIM_BAD | FLAG_SINGLE | FLAG_BAD | CAND_SINGLE | CAND_BAD

# sum words of the transverse-energy sums: {enable, error, saturated, 5'b0, E[23:0]}
SUM_ENABLE = 1 << 31
SUM_RESERVED = 0x1F << 24

# latency-buffer codewords and the INJECT targets of the three parts
CODEWORD_BITS = 72
INJECT_PARTS = {1: (PRIM_SINGLE, PRIM_BAD), 2: (FLAG_SINGLE, FLAG_BAD), 5: (CAND_SINGLE, CAND_BAD)}
INJECT_CANDIDATE = 5
CANDIDATE_CODEWORDS = 3


def beat(words):
    return sum((w & 0xFFFFFFFF) << (32 * k) for k, w in enumerate(words))


def words_of(value):
    return [(value >> (32 * k)) & 0xFFFFFFFF for k in range(4)]


def pack_words(words):
    """32-bit words four to a beat, the last beat padded with zero words."""
    padded = list(words) + [0] * (-len(words) % 4)
    return [beat(padded[i:i + 4]) for i in range(0, len(padded), 4)]


def crc32_beats(beats):
    return zlib.crc32(b"".join(b.to_bytes(16, "little") for b in beats))


def pack_fields(values, width):
    return sum((v & ((1 << width) - 1)) << (width * i) for i, v in enumerate(values))


@dataclass
class TriggerRecord:
    """The latency-buffer record of one crossing as the fragment shows it."""

    cet: list = field(default_factory=lambda: [0] * NUM_TOWERS)
    fine_grain: list = field(default_factory=lambda: [0] * NUM_TOWERS)
    tower_error: list = field(default_factory=lambda: [0] * NUM_TOWERS)
    quadrant: list = field(default_factory=lambda: [0] * 4)
    total: int = 0
    above_min: int = 0
    above_max: int = 0
    in_window: int = 0
    bunch: int = 0
    bc0_tag: int = 0
    flags: list = field(default_factory=lambda: [3] * NUM_TOWERS)
    classes: list = field(default_factory=lambda: [0] * NUM_TOWERS)
    halo_missing: int = 0
    count: int = 0
    candidates: list = field(default_factory=lambda: [0] * MAX_CANDIDATES)
    # sum words of EX and EY, kept in codeword 2 of the candidate part
    met_x: int = 0
    met_y: int = 0
    status: int = 0

    @property
    def met_words(self):
        if self.status & CAND_BAD:
            return 0, 0
        return self.met_x & 0xFFFFFFFF, self.met_y & 0xFFFFFFFF

    @property
    def met_status(self):
        """Header status bit 13, from the enable bit of the sums as read."""
        return MET_ENABLED if self.met_words[0] & SUM_ENABLE else 0

    def trigger_block(self):
        if self.status & PRIM_BAD:
            primitive = TriggerRecord(flags=self.flags, classes=self.classes, tower_error=self.tower_error)
        else:
            primitive = self
        cet = [c & 0xFF for c in primitive.cet]
        # the tower-error word comes from the flag part
        errors = 0 if self.status & FLAG_BAD else pack_fields(self.tower_error, 1)
        window = (primitive.in_window << 31) | (primitive.above_max << 30) | (primitive.above_min << 29)
        return [
            int.from_bytes(bytes(cet[:16]), "little"),
            int.from_bytes(bytes(cet[16:]), "little"),
            beat([
                pack_fields(primitive.fine_grain, 1),
                errors,
                window | (primitive.bc0_tag << 12) | (primitive.bunch & 0xFFF),
                primitive.total & 0x1FFFFF,
            ]),
            beat([q & 0x7FFFF for q in primitive.quadrant]),
        ]

    def candidate_block(self):
        if self.status & CAND_BAD:
            count, candidates = 0, [0] * MAX_CANDIDATES
        else:
            count, candidates = self.count, list(self.candidates) + [0] * (MAX_CANDIDATES - len(self.candidates))
        met_x, met_y = self.met_words
        return [
            beat([(CANDIDATE_MARKER << 24) | (count & 0xF), met_x, met_y, 0]),
            beat([pack_fields(candidates[2 * k:2 * k + 2], 16) for k in range(4)]),
        ]


@dataclass
class LinkResult:
    """What one readout link gave one normal event."""

    status: int = CLOSE_OK
    flag: int = 0
    kept: list = field(default_factory=list)
    samples: dict = field(default_factory=dict)
    kept_sum: int = 0
    forced: int = 0
    others: int = 0
    ded: bool = False
    late: list = field(default_factory=list)

    @property
    def kept_mask(self):
        if self.status != CLOSE_OK:
            return 0
        return sum(1 << c for c in self.kept)

    @property
    def late_mask(self):
        if self.status != CLOSE_OK:
            return 0
        return sum(1 << c for c in self.late)


@dataclass
class Decision:
    energy: int = 0
    forced: int = 0
    others: int = 0
    above_min: bool = False
    above_max: bool = False
    in_window: bool = False
    incomplete: bool = False
    enabled: bool = False

    @property
    def reject(self):
        return self.enabled and not self.incomplete and not self.in_window

    @property
    def status(self):
        return (
            FILTER_ENABLED * self.enabled
            | ABOVE_MIN * self.above_min
            | ABOVE_MAX * self.above_max
            | IN_WINDOW * self.in_window
            | INCOMPLETE * self.incomplete
        )


def decide(links, pedestal, threshold_loss, low, high, enabled):
    complete = [r for r in links if r.status == CLOSE_OK]
    kept_sum = sum(r.kept_sum for r in complete)
    forced = sum(r.forced for r in complete)
    others = sum(r.others for r in complete)
    energy = min(max(kept_sum - forced * pedestal + others * threshold_loss, 0), ENERGY_MAX)
    above_min = energy > low
    above_max = energy > high
    return Decision(
        energy=energy,
        forced=forced,
        others=others,
        above_min=above_min,
        above_max=above_max,
        in_window=above_min and not above_max,
        incomplete=len(complete) != len(links),
        enabled=bool(enabled),
    )


def data_block(builder, links, timing=False):
    """links: the 8 LinkResults of the row; timing adds the late masks of a version 2 fragment."""
    status = pack_fields([r.status for r in links], 2)
    towers = [((r.flag & 3) << 30) | (int(r.ded) << 29) | r.kept_mask for r in links]
    if timing:
        towers += [r.late_mask for r in links]
    channels = []
    for r in links:
        if r.status != CLOSE_OK:
            continue
        for channel in r.kept:
            s = r.samples[channel]
            channels += [(s[1] << 16) | s[0], (s[3] << 16) | s[2], (s[5] << 16) | s[4]]
    count = 1 + len(towers) + len(channels)
    beats = (count + 3) // 4
    header = ((BLOCK_MARKER + builder) << 24) | ((beats & 0xFF) << 16) | status
    return pack_words([header] + towers + channels)


def injected_status(target, word, bit_a, bit_b):
    """Status bits that an INJECT write gives the part it lands on: one bit flipped is corrected,
    two make the part bad. WORD picks the codeword of the candidate part, and 3 flips nothing."""
    if target not in INJECT_PARTS:
        return 0
    if target == INJECT_CANDIDATE and word >= CANDIDATE_CODEWORDS:
        return 0
    flipped = {bit for bit in (bit_a, bit_b) if bit < CODEWORD_BITS}
    single, bad = INJECT_PARTS[target]
    return (0, single, bad)[len(flipped)]


def flag_block(record, decision, calibration=0):
    """calibration: the calibration word of a calibration event, in word 3 of beat 1."""
    forced = decision.forced & 0xFFFF
    others = decision.others & 0xFFFF
    return [
        beat([
            pack_fields(record.flags[:16], 2),
            pack_fields(record.flags[16:], 2),
            pack_fields(record.classes[:16], 2),
            pack_fields(record.classes[16:], 2),
        ]),
        beat([decision.energy & ENERGY_MAX, (forced << 16) | others, record.halo_missing & 0xFF, calibration]),
    ]


def header_beat(event, kind, bunch, orbit, status, length, version=VERSION):
    return beat([
        (HEADER_MARKER << 24) | (event & EVENT_MASK),
        (kind << 29) | ((version & 0xF) << 25) | (bunch & 0xFFF),
        orbit & 0xFFFFFFFF,
        ((status & 0xFFFF) << 16) | (length & 0xFFFF),
    ])


def trailer_beat(beats_before, truncated=False):
    length = len(beats_before) + 1
    return beat([crc32_beats(beats_before), (TRAILER_MARKER << 24) | length, int(bool(truncated)), 0])


def fragment(event, kind, bunch=0, orbit=0, status=0, body=(), version=VERSION):
    length = 2 + len(body)
    beats = [header_beat(event, kind, bunch, orbit, status, length, version)] + list(body)
    return beats + [trailer_beat(beats)]


def truncated(beats, sent):
    """The fragment cut after its first `sent` beats."""
    head = beats[:sent]
    return head + [trailer_beat(head, truncated=True)]


@dataclass
class Fragment:
    """A fragment seen on the stream."""

    beats: list
    first_valid: int = None
    first_taken: int = None
    last_taken: int = None

    @property
    def header(self):
        return words_of(self.beats[0])

    @property
    def trailer(self):
        return words_of(self.beats[-1])

    @property
    def event(self):
        return self.header[0] & EVENT_MASK

    @property
    def kind(self):
        return self.header[1] >> 29

    @property
    def version(self):
        return (self.header[1] >> 25) & 0xF

    @property
    def bunch(self):
        return self.header[1] & 0xFFF

    @property
    def orbit(self):
        return self.header[2]

    @property
    def status(self):
        return self.header[3] >> 16

    @property
    def length(self):
        return self.header[3] & 0xFFFF

    @property
    def is_truncated(self):
        return len(self.beats) >= 2 and self.trailer[2] & 1 == 1


def split_fragments(beats):
    """beats: (cycle taken, data, last) in order, plus optional first-valid cycles."""
    fragments = []
    current = []
    for entry in beats:
        current.append(entry)
        if entry[2]:
            fragments.append(Fragment(
                beats=[e[1] for e in current],
                first_valid=current[0][3] if len(current[0]) > 3 else None,
                first_taken=current[0][0],
                last_taken=current[-1][0],
            ))
            current = []
    return fragments, current


def structure_errors(frag):
    """Checks that need no model: markers, lengths, trailer CRC, padding."""
    errors = []
    head, tail = frag.header, frag.trailer
    if len(frag.beats) < 2:
        return ["fragment shorter than two beats"]
    if head[0] >> 24 != HEADER_MARKER:
        errors.append(f"header marker {head[0] >> 24:#x}")
    if tail[1] >> 24 != TRAILER_MARKER or (tail[1] >> 16) & 0xFF:
        errors.append(f"trailer word 1 {tail[1]:#010x}")
    if tail[1] & 0xFFFF != len(frag.beats):
        errors.append(f"trailer length {tail[1] & 0xFFFF}, {len(frag.beats)} beats sent")
    if not frag.is_truncated and frag.length != len(frag.beats):
        errors.append(f"header length {frag.length}, {len(frag.beats)} beats sent")
    if tail[0] != crc32_beats(frag.beats[:-1]):
        errors.append(f"trailer CRC {tail[0]:#010x}, zlib.crc32 gives {crc32_beats(frag.beats[:-1]):#010x}")
    if tail[2] & ~1 or tail[3]:
        errors.append("trailer words 2 and 3 carry other bits")
    version = (head[1] >> 25) & 0xF
    if version != VERSION and not (version == VERSION_TIMING and head[1] >> 29 == NORMAL):
        errors.append(f"header version {version}")
    if (head[1] >> 12) & 0x1FFF or head[3] >> 30:
        errors.append("header reserved bits set")
    errors += _candidate_errors(frag)
    return errors


def _candidate_errors(frag):
    """Sum words of a normal fragment's candidate block against its header: zero while the record's
    sums are disabled or its candidate part is bad, enable bit set in both otherwise."""
    kind, version = frag.kind, frag.version
    if frag.status & MET_ENABLED and kind in (LOST, FLUSHED):
        return [f"status bit 13 in a {TYPE_NAMES[kind]} fragment"]
    if frag.status & MET_ENABLED and frag.status & CAND_BAD:
        return ["status bit 13 with a bad candidate part"]
    if kind != NORMAL or version not in (VERSION, VERSION_TIMING) or len(frag.beats) <= CANDIDATE_BLOCK + 1:
        return []
    words = words_of(frag.beats[CANDIDATE_BLOCK])
    sums = words[1:3]
    errors = []
    if words[0] >> 24 != CANDIDATE_MARKER or words[0] & ~0xFF00000F or words[3]:
        errors.append(f"candidate block beat 0 {' '.join(f'{w:08x}' for w in words)}")
    if not frag.status & MET_ENABLED and any(sums):
        errors.append(f"sum words {sums[0]:08x} {sums[1]:08x} without status bit 13")
    if frag.status & MET_ENABLED and not all(w & SUM_ENABLE for w in sums):
        errors.append(f"sum words {sums[0]:08x} {sums[1]:08x} without their enable bit under status bit 13")
    if any(w & SUM_RESERVED for w in sums) or (sums[0] ^ sums[1]) & (SUM_ENABLE | SUM_ENABLE >> 1):
        errors.append(f"sum words {sums[0]:08x} {sums[1]:08x} differ in reserved, enable or error bits")
    return errors


def describe(expected, observed):
    """Where two beat lists differ, for a failure message."""
    notes = []
    if len(expected) != len(observed):
        notes.append(f"{len(observed)} beats, expected {len(expected)}")
    names = _beat_names(expected)
    for index, (a, b) in enumerate(zip(expected, observed)):
        if a != b:
            diff = [k for k in range(4) if words_of(a)[k] != words_of(b)[k]]
            name = names[index] if index < len(names) else f"beat {index}"
            notes.append(f"{name} words {diff}: expected "
                         + " ".join(f"{words_of(a)[k]:08x}" for k in diff)
                         + " got " + " ".join(f"{words_of(b)[k]:08x}" for k in diff))
            if len(notes) > 4:
                break
    return "; ".join(notes)


def _beat_names(beats):
    if len(beats) <= 2:
        return ["header", "trailer"]
    names = ["header"] + [f"trigger beat {i}" for i in range(TRIGGER_BEATS)]
    names += [f"flag beat {i}" for i in range(FLAG_BEATS)]
    names += [f"candidate beat {i}" for i in range(CANDIDATE_BEATS)]
    rest = len(beats) - len(names) - 1
    position = len(names)
    builder = 0
    while rest > 0 and builder < NUM_BUILDERS:
        count = (words_of(beats[position])[0] >> 16) & 0xFF or 1
        names += [f"block {builder} beat {i}" for i in range(count)]
        position += count
        rest -= count
        builder += 1
    names += [f"beat {i}" for i in range(len(names), len(beats) - 1)]
    return names + ["trailer"]
