from collections import defaultdict
from dataclasses import dataclass, field

from gt_model.regs import REGS
from gt_model.timing import CYCLES_PER_XING, L1A

ROWS, COLS = 4, 8
TOWERS = ROWS * COLS
CHANNELS = 25
WORD_MASK = 0xFFFFFFFF

FRAGMENT_MARKER = 0xF0
BLOCK_MARKER = 0xB0
PACKET_MARKER = 0xA5
PACKET_WORDS = 78
TYPE_NORMAL = 0
STATUS_FLAG_BAD = 0x8
CLASS_MEDIUM, CLASS_HIGH = 1, 2
MODES_SELECTIVE = (2, 3)
FLAG_BLOCK = 5
# first data-block beat by header format version: version 1 adds the 2-beat candidate block, and
# version 2 keeps it and adds eight timing words to every block
FIRST_BLOCK = {0: 7, 1: 9, 2: 9}
TIMING_VERSION = 2

PORT_NAMES = ("n", "ne", "e", "se", "s", "sw", "w", "nw")
PORT_POSITIONS = (
    [(-1, k) for k in range(8)],
    [(-1, 8)],
    [(k, 8) for k in range(4)],
    [(4, 8)],
    [(4, k) for k in range(8)],
    [(4, -1)],
    [(k, -1) for k in range(4)],
    [(-1, -1)],
)

# the tile's out words follow their capture by a few cycles, and the capture is early in the crossing
OUT_WINDOW = 8 * CYCLES_PER_XING


@dataclass
class InvariantResult:
    failures: list = field(default_factory=list)
    fragments: int = 0
    towers: int = 0
    channels: int = 0
    halo_towers: int = 0
    late_kept: int = 0
    skipped: dict = field(default_factory=lambda: defaultdict(int))
    protected: dict = field(default_factory=dict)

    def summary(self):
        skipped = ", ".join(f"{count} {why}" for why, count in sorted(self.skipped.items()))
        return (f"{self.fragments} normal fragments, {self.towers} protected towers with data "
                f"({self.halo_towers} through a halo), {self.channels} channels above the minimal "
                f"threshold kept, {self.late_kept} late channels kept in them"
                + (f"; skipped: {skipped}" if skipped else ""))


def words_of(beats):
    return [(beat >> (32 * k)) & WORD_MASK for beat in beats for k in range(4)]


def around(row, col):
    """Towers of the tile within one row and one column of a position."""
    return [r * COLS + c for r in range(row - 1, row + 2) for c in range(col - 1, col + 2)
            if 0 <= r < ROWS and 0 <= c < COLS]


def packets_of(words):
    """Packets on one readout link: (first cycle, event, bunch, 78 words), from the valid words."""
    packets = []
    current = None
    for cycle in sorted(words):
        word = words[cycle]
        if word >> 24 == PACKET_MARKER:
            current = [cycle, [word]]
            packets.append(current)
        elif current is not None and len(current[1]) < PACKET_WORDS:
            current[1].append(word)
    result = []
    for start, body in packets:
        if len(body) == PACKET_WORDS:
            result.append((start, body[0] & 0xFFFFFF, (body[1] >> 12) & 0xFFF, body))
    return result


def peaks_of(body):
    peaks = []
    for channel in range(CHANNELS):
        data = body[2 + 3 * channel:5 + 3 * channel]
        samples = [(w >> shift) & 0xFFFF for w in data for shift in (0, 16)]
        peaks.append(max(samples))
    return peaks


def parse_blocks(words, first_block, timing=False):
    """Per tower (link status, kept mask, flag, late mask), or a text when the blocks do not parse."""
    towers = {}
    position = 4 * first_block
    for builder in range(4):
        if position + (17 if timing else 9) > len(words):
            return f"block {builder} missing"
        header = words[position]
        if header >> 24 != BLOCK_MARKER + builder:
            return f"block {builder} header {header:#010x}"
        beats = (header >> 16) & 0xFF
        status = header & 0xFFFF
        kept = 0
        for j in range(8):
            tower_word = words[position + 1 + j]
            mask = tower_word & 0x1FFFFFF
            late = words[position + 9 + j] if timing else 0
            if late >> 25:
                return f"block {builder} timing word {j} {late:#010x}"
            towers[8 * builder + j] = ((status >> (2 * j)) & 3, mask, tower_word >> 30, late)
            kept += bin(mask).count("1")
        if 4 * beats < 1 + 8 * (2 if timing else 1) + 3 * kept:
            return f"block {builder} holds {beats} beats, too few for {kept} kept channels"
        position += 4 * beats
    return towers


class MinimalReadoutCheck:
    """No crystal of a medium tower or of a high-interest 3 x 3 is suppressed past the minimal threshold.

    Written apart from the readout model: fragments and packets are parsed here, interest comes from
    the fragment's trigger and flag blocks and the halo words that the neighbour model sent, and only
    register values are taken from the run.
    """

    def __init__(self, run):
        self.fragments = run.fragments
        self.registers = run.registers
        self.crossings = [c for c in run.plan.crossing_list if c.commands & L1A]
        self.resets = run.resets()
        self.links = [packets_of(words) for words in run.plan.link_words()]
        out_words, sent, _ = run.halo_words
        self.out_words = [w for w in out_words if w[0] > run.since]
        self.answers = defaultdict(list)
        for word in sent:
            if word.cycle > run.since:
                self.answers[word.reference].append(word)
        self.result = InvariantResult()

    def _epoch(self, cycle):
        return sum(1 for asserted, _ in self.resets if asserted <= cycle)

    def _l1a(self, bunch, orbit, before):
        epoch = self._epoch(before)
        chosen = None
        for crossing in self.crossings:
            if crossing.start >= before:
                break
            if crossing.bunch == bunch and crossing.orbit == orbit and self._epoch(crossing.start) == epoch:
                chosen = crossing
        return chosen

    def _field(self, name, field_name, cycle, active=False):
        value = self.registers.active(name, cycle) if active else self.registers.direct(name, cycle)
        return REGS[name].decode(value)[field_name]

    def _halo_bits(self, l1a, record_bunch):
        """Positions set in the words that the neighbours sent for the record's crossing."""
        if not self.answers:
            return []
        latency = self._field("L1B_LATENCY", "VALUE", l1a.start)
        near = l1a.start - CYCLES_PER_XING * latency
        candidates = [w for w in self.out_words if w[2]["n"][0] == record_bunch and abs(w[0] - near) <= OUT_WINDOW]
        if not candidates:
            raise LookupError(f"no tile out word stamped {record_bunch} near cycle {near}")
        reference = min(candidates, key=lambda w: abs(w[0] - near))[0]
        deadline = max(self._field("SRP_CFG", "HALO_DEADLINE", reference), 1)
        enable = self._field("SRP_CFG", "HALO_ENABLE", reference + CYCLES_PER_XING * deadline)
        positions = []
        for word in self.answers.get(reference, ()):
            if not (enable >> word.port) & 1:
                continue
            for bit, position in enumerate(PORT_POSITIONS[word.port]):
                if (word.edge >> bit) & 1:
                    positions.append((PORT_NAMES[word.port], bit, position))
        return positions

    def fragment(self, frag):
        result = self.result
        words = words_of(frag.beats)
        if len(words) < 8 or words[0] >> 24 != FRAGMENT_MARKER or words[1] >> 29 != TYPE_NORMAL:
            return
        if words[-2] & 1:
            result.skipped["truncated"] += 1
            return
        event, bunch, orbit, status = words[0] & 0xFFFFFF, words[1] & 0xFFF, words[2], words[3] >> 16
        name = f"fragment of event {event} (bunch {bunch}, orbit {orbit}, taken in cycle {frag.first_taken})"
        l1a = self._l1a(bunch, orbit, frag.first_valid if frag.first_valid is not None else frag.first_taken)
        if l1a is None:
            result.failures.append(f"invariant: {name}: no L1A in that bunch and orbit")
            return
        # settings in force from phase 3 of the next crossing, after the apply of a BC0 in it
        opened = l1a.start + CYCLES_PER_XING + 3
        # a calibration event (status bit 12) is suppressed in its own mode
        if (status >> 12) & 1:
            mode = self._field("CAL_CFG", "ZS_MODE", opened, active=True)
        else:
            mode = self._field("ZS_CFG", "MODE", opened, active=True)
        if mode not in MODES_SELECTIVE:
            result.skipped["not selective"] += 1
            return
        minimal = self._field("ZS_THR", "MINIMAL", opened, active=True)
        result.fragments += 1

        # interest from the trigger and flag blocks and the halo words sent
        errors = words[4 * 3 + 1]
        record_bunch = words[4 * 3 + 2] & 0xFFF
        flags = words[4 * FLAG_BLOCK] | (words[4 * FLAG_BLOCK + 1] << 32)
        classes = words[4 * FLAG_BLOCK + 2] | (words[4 * FLAG_BLOCK + 3] << 32)
        reasons = defaultdict(list)
        if status & STATUS_FLAG_BAD:
            for tower in range(TOWERS):
                reasons[tower].append("flag part bad")
        for tower in range(TOWERS):
            kind = (classes >> (2 * tower)) & 3
            if kind == CLASS_MEDIUM:
                reasons[tower].append("medium")
            if kind == CLASS_HIGH or (errors >> tower) & 1:
                for other in around(*divmod(tower, COLS)):
                    reasons[other].append(f"3 x 3 of tower {tower}")
        try:
            halo = self._halo_bits(l1a, record_bunch)
        except LookupError as error:
            result.failures.append(f"invariant: {name}: {error}")
            halo = []
        halo_towers = set()
        for port, bit, position in halo:
            for other in around(*position):
                reasons[other].append(f"halo {port} bit {bit}")
                halo_towers.add(other)

        version = (words[1] >> 25) & 0xF
        if version not in FIRST_BLOCK:
            result.failures.append(f"invariant: {name}: unknown format version {version}")
            return
        towers = parse_blocks(words, FIRST_BLOCK[version], version == TIMING_VERSION)
        if isinstance(towers, str):
            result.failures.append(f"invariant: {name}: {towers}")
            return
        for tower in sorted(reasons):
            link_status, mask, flag, late = towers[tower]
            if link_status != 0:
                result.skipped["link not closed normally"] += 1
                continue
            # a late channel of a protected tower is listed and kept, never dropped
            dropped = [c for c in range(CHANNELS) if (late >> c) & 1 and not (mask >> c) & 1]
            result.late_kept += bin(late & mask).count("1")
            if dropped:
                result.failures.append(
                    f"invariant: {name}, L1A in cycle {l1a.start}: tower {tower} ({', '.join(reasons[tower])}; "
                    f"flag {flag}) dropped late channels {dropped} by timing")
            candidates = [p for p in self.links[tower] if l1a.start < p[0] < frag.first_taken and p[1] == event
                          and p[2] == l1a.bunch]
            if not candidates:
                result.failures.append(f"invariant: {name}: tower {tower} closed normally but its front end "
                                       f"sent no packet for it")
                continue
            lost = None
            for _, _, _, body in candidates:
                above = [c for c, peak in enumerate(peaks_of(body)) if peak > minimal]
                missing = [c for c in above if not (mask >> c) & 1]
                if not missing:
                    lost = None
                    result.channels += len(above)
                    break
                lost = lost or (missing, peaks_of(body))
            result.towers += 1
            result.halo_towers += tower in halo_towers
            result.protected.setdefault(l1a.start, {})[tower] = (reasons[tower], flag, mask)
            if lost is not None:
                missing, peaks = lost
                result.failures.append(
                    f"invariant: {name}, L1A in cycle {l1a.start}: tower {tower} ({', '.join(reasons[tower])}; "
                    f"flag {flag}) lost channels {missing} with peaks {[peaks[c] for c in missing]} above the "
                    f"minimal threshold {minimal}")

    def check(self):
        for frag in self.fragments:
            self.fragment(frag)
        return self.result


def check_minimal_readout(run):
    return MinimalReadoutCheck(run).check()
