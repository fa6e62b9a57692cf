from dataclasses import dataclass
from pathlib import Path

import yaml

REGS_YAML = Path(__file__).resolve().parents[3] / "sw" / "gt_regs.yaml"
ACTIVE_OFFSET = 0x8000


@dataclass
class Field:
    name: str
    lsb: int
    width: int
    reset: object

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


@dataclass
class Register:
    name: str
    offset: int
    access: str
    shadow: bool
    count: int
    stride: int
    fields: dict
    apply: str = "bc0"

    def address(self, index=0):
        if not 0 <= index < self.count:
            raise IndexError(f"{self.name}[{index}]")
        return self.offset + index * self.stride

    def reset_value(self, index=0):
        value = 0
        for fld in self.fields.values():
            value |= (_field_reset(fld.reset, index) << fld.lsb) & fld.mask
        return value

    def encode(self, **values):
        word = 0
        for name, value in values.items():
            fld = self.fields[name]
            word |= (int(value) << fld.lsb) & fld.mask
        return word

    def decode(self, word):
        return {name: (word & fld.mask) >> fld.lsb for name, fld in self.fields.items()}


def _field_reset(reset, index):
    if isinstance(reset, list):
        return reset[index]
    if isinstance(reset, int):
        return reset
    if reset == "identity4":
        return sum((4 * index + j) << (8 * j) for j in range(4))
    if isinstance(reset, str) and reset.endswith("*i"):
        return int(reset[:-2], 0) * index
    raise ValueError(f"reset {reset!r}")


def _bits(text):
    text = str(text)
    if ":" in text:
        high, low = (int(part) for part in text.split(":"))
    else:
        high = low = int(text)
    return low, high - low + 1


class RegisterMap:
    def __init__(self, path=REGS_YAML):
        description = yaml.safe_load(Path(path).read_text())
        self.registers = {}
        for entry in description["registers"]:
            fields = {}
            for fld in entry["fields"]:
                lsb, width = _bits(fld["bits"])
                fields[fld["name"]] = Field(fld["name"], lsb, width, fld.get("reset", 0))
            self.registers[entry["name"]] = Register(
                name=entry["name"],
                offset=entry["offset"],
                access=entry["access"],
                shadow=bool(entry.get("shadow", False)),
                count=entry.get("count", 1),
                stride=entry.get("stride", 4),
                fields=fields,
                apply=entry.get("apply", "bc0"),
            )
        self.by_address = {}
        for reg in self.registers.values():
            for index in range(reg.count):
                self.by_address[reg.address(index)] = (reg, index)

    def __getitem__(self, name):
        return self.registers[name]

    def address(self, name, index=0):
        return self.registers[name].address(index)

    def lookup(self, address):
        return self.by_address.get(address)


REGS = RegisterMap()
