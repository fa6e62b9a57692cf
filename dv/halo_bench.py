from dataclasses import dataclass, replace
from pathlib import Path

from gt_model.halo import EDGE_BITS, PORTS, HaloWord
from gt_model.regs import REGS

STAMP_MASK = 0xFFF
LATENESS_MAX = 0xFFFF
LOG = "halo.txt"
# register reads are compared with the model in the cycles just before them
READ_WINDOW = 24


@dataclass(frozen=True)
class Action:
    """What one neighbour sends in answer to one word of the tile."""

    send: bool = False
    lateness: int = 1
    stamp_offset: int = 0
    edge: int = 0

    def encode(self):
        if not 1 <= self.lateness <= LATENESS_MAX:
            raise ValueError(f"lateness {self.lateness} out of range")
        return (int(self.send) << 39) | ((self.stamp_offset & STAMP_MASK) << 24) | (self.lateness << 8) | self.edge


class HaloScript:
    """One line of actions per word that the tile sends on its out ports, in order.

    Every port answers on time by default, `lateness` cycles after the tile's own word, with
    random edge bits.
    """

    def __init__(self, count, rng, lateness=(1, 6), edge_rate=0.15):
        self.lines = []
        for _ in range(count):
            line = []
            for port in PORTS:
                edge = sum(1 << k for k in range(EDGE_BITS[port]) if rng.random() < edge_rate)
                line.append(Action(True, rng.randint(*lateness), 0, edge))
            self.lines.append(line)
        self.notes = {}

    def port_index(self, port):
        return PORTS.index(port) if isinstance(port, str) else port

    def set(self, entry, port, note=None, **changes):
        index = self.port_index(port)
        self.lines[entry][index] = replace(self.lines[entry][index], **changes)
        if note:
            self.notes[(entry, PORTS[index])] = note

    def get(self, entry, port):
        return self.lines[entry][self.port_index(port)]

    def drop(self, entry, port, note="dropped"):
        self.set(entry, port, note, send=False)

    def stop(self, port, first, note="stopped"):
        for entry in range(first, len(self.lines)):
            self.set(entry, port, send=False)
        self.notes[(first, PORTS[self.port_index(port)])] = note

    def silence(self):
        for line in self.lines:
            line[:] = [Action() for _ in PORTS]

    def hex_lines(self):
        return ["".join(f"{action.encode():010x}" for action in line) for line in self.lines]


def write_script(folder, script):
    path = Path(folder)
    path.mkdir(exist_ok=True)
    lines = script.hex_lines() if script is not None else []
    (path / "halo.hex").write_text("\n".join(lines) + ("\n" if lines else ""))


@dataclass
class SentWord(HaloWord):
    entry: int = 0
    reference: int = 0


def read_log(path=LOG):
    """The tile's out words (cycle, valid bits, {port: (stamp, edge)}), the words sent to it, and
    (cycle, text) for every line that is not a known word, with cycle None where it has none."""
    out_words, sent, unknown = [], [], []
    if not Path(path).exists():
        return out_words, sent, [(None, f"no {path}")]
    for line in Path(path).read_text().splitlines():
        parts = line.split()
        if not parts:
            continue
        if parts[0] == "O":
            ports = {}
            for name, text in zip(PORTS, parts[3:]):
                stamp, edge = text.split(":")
                ports[name] = (int(stamp, 16), int(edge, 16))
            out_words.append((int(parts[1]), parts[2], ports))
        elif parts[0] == "I":
            cycle, port, stamp, edge, entry, reference = parts[1:7]
            sent.append(SentWord(int(cycle), int(port), int(stamp, 16), int(edge, 16), int(entry), int(reference)))
        elif parts[0] == "X":
            unknown.append((int(parts[1]), f"out valid unknown in cycle {parts[1]}: {parts[2]}"))
        else:
            unknown.append((None, f"{path}: unparsed line {line!r}"))
    return out_words, sent, unknown


def register_writes(accesses):
    """Writes that clear halo counts or status bits: (cycle, kind, port mask)."""
    writes = []
    for access in accesses:
        if not access.write or access.error:
            continue
        entry = REGS.lookup(access.address)
        name = entry[0].name if entry else None
        if name == "CMD" and REGS["CMD"].decode(access.data)["COUNTER_CLEAR"]:
            writes.append((access.cycle, "counter_clear", 0))
        elif name == "HALO_MISSING":
            writes.append((access.cycle, "missing_clear", access.data & 0xFF))
        elif name == "IRQ_STATUS" and REGS["IRQ_STATUS"].decode(access.data)["HALO_MISSING"]:
            writes.append((access.cycle, "irq_clear", 0))
    return writes


async def read_halo_registers(env):
    """HALO_COUNT of every port, HALO_MISSING and IRQ_STATUS, with the cycles of the reads."""
    reads = [("HALO_COUNT", port) for port in range(len(PORTS))] + [("HALO_MISSING", 0), ("IRQ_STATUS", 0)]
    records = []
    for name, index in reads:
        record = await env.access(False, REGS.address(name, index))
        # scored here, not by the trigger model's register reads
        record.check = False
        records.append((name, index, record))
    return records


def compare_halo_registers(halo, reads):
    """Each value against the halo model in the cycles before its read."""
    failures = []
    for name, index, record in reads:
        window = range(record.cycle - READ_WINDOW, record.cycle + 3)
        if name == "HALO_COUNT":
            seen = REGS[name].decode(record.read_data)["COUNT"]
            allowed = {halo.count(index, c) for c in window}
            label = f"HALO_COUNT {PORTS[index]}"
        elif name == "HALO_MISSING":
            seen = REGS[name].decode(record.read_data)["VALUE"]
            allowed = {halo.sticky(c) for c in window}
            label = name
        else:
            seen = REGS[name].decode(record.read_data)["HALO_MISSING"]
            allowed = {int(halo.irq(c)) for c in window}
            label = "IRQ_STATUS.HALO_MISSING"
        if seen not in allowed:
            failures.append(f"{label} {seen:#x} in cycle {record.cycle}, model {[hex(v) for v in sorted(allowed)]}")
    return failures


def write_lookups(halo, path="halo_lookups.txt"):
    """Every lookup of the halo model, kept beside the logs for a failing run."""
    with open(path, "w") as handle:
        for result in halo.lookups:
            on_time = " ".join(f"{port}:{bits:x}" for port, bits in result.on_time.items())
            handle.write(f"{result.capture} {result.xing} {result.bunch} {result.cycle} {result.missing:02x} {on_time}\n")
