from dataclasses import dataclass, field

from .crc import crc16_update, crc16_words, CRC16_INIT
from .met import unpack_sum_word

NUM_TOWERS = 32
NUM_LINKS = 32
STRIPS_PER_LINK = 5
FRAME_WORDS = 8
SYNC_MARKER = 0xBC
STRIP_MASK = (1 << 14) - 1
BUNCH_MASK = 0xFFF


def link_header(bunch, bc0=False):
    return (SYNC_MARKER << 24) | (int(bool(bc0)) << 12) | (bunch & BUNCH_MASK)


def link_frame(bunch, strips, bc0=False):
    if len(strips) != STRIPS_PER_LINK:
        raise ValueError("a frame carries five strips")
    words = [link_header(bunch, bc0)] + [s & STRIP_MASK for s in strips] + [0]
    words.append(crc16_words(words))
    return words


def frame_is_good(words):
    return (words[0] >> 24) == SYNC_MARKER and crc16_words(words[:7]) == (words[7] & 0xFFFF)


def parse_link_frame(words):
    return dict(
        bunch=words[0] & BUNCH_MASK,
        bc0=bool((words[0] >> 12) & 1),
        strips=[w & STRIP_MASK for w in words[1:6]],
    )


@dataclass
class LinkRecord:
    strips: tuple = (0,) * STRIPS_PER_LINK
    bunch: int = 0
    bc0: bool = False
    error: bool = False
    unlocked: bool = False


UNLOCKED_RECORD = LinkRecord(unlocked=True)


@dataclass
class OutputFrame:
    bunch: int
    bc0_tag: bool
    cet: list
    fine_grain: list
    tower_error: list
    quadrant: list
    total: int
    above_min: bool
    above_max: bool
    in_window: bool
    xing: int = 0
    extra: dict = field(default_factory=dict)


def _bits(flags):
    value = 0
    for index, flag in enumerate(flags):
        value |= int(bool(flag)) << index
    return value


def lane_crc(words):
    crc = crc16_words(words[:7], CRC16_INIT)
    return crc16_update(crc, ((words[7] >> 16) & 0xFFFF).to_bytes(2, "big"))


def pack_output_frame(frame):
    lanes = [[0] * 8, [0] * 8]
    for word in range(4):
        for lane in range(2):
            value = 0
            for j in range(4):
                value |= (frame.cet[16 * lane + 4 * word + j] & 0xFF) << (8 * j)
            lanes[lane][word] = value
    q = frame.quadrant
    lanes[0][4] = _bits(frame.fine_grain)
    lanes[1][4] = frame.total & 0x1FFFFF
    lanes[0][5] = (int(frame.bc0_tag) << 31) | ((frame.bunch & BUNCH_MASK) << 19) | (q[0] & 0x7FFFF)
    lanes[1][5] = q[2] & 0x7FFFF
    lanes[0][6] = (
        (int(frame.in_window) << 31)
        | (int(frame.above_max) << 30)
        | (int(frame.above_min) << 29)
        | (q[1] & 0x7FFFF)
    )
    lanes[1][6] = q[3] & 0x7FFFF
    errors = _bits(frame.tower_error)
    lanes[0][7] = (errors & 0xFFFF) << 16
    lanes[1][7] = (errors >> 16) << 16
    for lane in lanes:
        lane[7] |= lane_crc(lane)
    return lanes


def unpack_output_frame(lanes):
    cet = [0] * NUM_TOWERS
    for word in range(4):
        for lane in range(2):
            for j in range(4):
                cet[16 * lane + 4 * word + j] = (lanes[lane][word] >> (8 * j)) & 0xFF
    errors = (lanes[0][7] >> 16) | ((lanes[1][7] >> 16) << 16)
    return dict(
        cet=cet,
        fine_grain=[(lanes[0][4] >> t) & 1 for t in range(NUM_TOWERS)],
        total=lanes[1][4] & 0x1FFFFF,
        bc0_tag=(lanes[0][5] >> 31) & 1,
        bunch=(lanes[0][5] >> 19) & BUNCH_MASK,
        quadrant=[lanes[0][5] & 0x7FFFF, lanes[0][6] & 0x7FFFF, lanes[1][5] & 0x7FFFF, lanes[1][6] & 0x7FFFF],
        in_window=(lanes[0][6] >> 31) & 1,
        above_max=(lanes[0][6] >> 30) & 1,
        above_min=(lanes[0][6] >> 29) & 1,
        tower_error=[(errors >> t) & 1 for t in range(NUM_TOWERS)],
        crc_ok=[lane_crc(lane) == (lane[7] & 0xFFFF) for lane in lanes],
        reserved=[(lanes[0][6] >> 19) & 0x3FF, lanes[1][4] >> 21, lanes[1][5] >> 19, lanes[1][6] >> 19],
    )


def pack_cluster_lane(bunch, bc0_tag, count, positions, sum_words=(0, 0)):
    """Lane 2 words from the candidate count, the eight 16-bit positions and the two sum words."""
    lane = [0] * 8
    lane[0] = (int(bool(bc0_tag)) << 31) | ((bunch & BUNCH_MASK) << 19) | (count & 0xF)
    for word in range(4):
        lane[1 + word] = (positions[2 * word] & 0xFFFF) | ((positions[2 * word + 1] & 0xFFFF) << 16)
    lane[5], lane[6] = (w & 0xFFFFFFFF for w in sum_words)
    lane[7] = lane_crc(lane)
    return lane


def unpack_cluster_lane(lane):
    positions = []
    for word in range(1, 5):
        positions += [lane[word] & 0xFFFF, lane[word] >> 16]
    return dict(
        bc0_tag=(lane[0] >> 31) & 1,
        bunch=(lane[0] >> 19) & BUNCH_MASK,
        count=lane[0] & 0xF,
        candidates=[
            dict(tower=p >> 11, fine_grain=(p >> 10) & 1, isolation=(p >> 9) & 1, error=(p >> 8) & 1, energy=p & 0xFF)
            for p in positions
        ],
        met_x=unpack_sum_word(lane[5]),
        met_y=unpack_sum_word(lane[6]),
        crc_ok=lane_crc(lane) == (lane[7] & 0xFFFF),
        reserved=[(lane[0] >> 4) & 0x7FFF, (lane[5] >> 24) & 0x1F, (lane[6] >> 24) & 0x1F, lane[7] >> 16],
    )
