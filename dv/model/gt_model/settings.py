import bisect

from .readout import NUM_LINKS, Suppression
from .regs import REGS


class RegisterTimeline:
    """Register values by cycle, from completed writes, BC0 applies, latches and resets.

    A write is taken in the cycle in which it completes and is seen from the next cycle on. The
    active copies load in the cycle after a BC0 strobe from writes completed before that cycle.
    """

    def __init__(self, writes, bc0_strobes, resets):
        self.writes = sorted((a.cycle, a.address, a.data, a.strobe) for a in writes)
        self.applies = sorted(cycle + 1 for cycle in bc0_strobes)
        self.resets = sorted(resets)
        self._cache = {}
        self._marks = sorted({w[0] for w in self.writes} | set(self.applies) | {r[0] for r in self.resets})

    def _replay(self, cycle):
        """Staging, active and latched filter values at the start of cycle."""
        staging, active = self._reset_values(), {}
        for reg in REGS.registers.values():
            if reg.shadow:
                for index in range(reg.count):
                    active[reg.address(index)] = staging[reg.address(index)]
        latched = {
            "FILTER_MIN": REGS["FILTER_MIN"].reset_value(),
            "FILTER_MAX": REGS["FILTER_MAX"].reset_value(),
        }
        events = [(c, 0, "reset", None) for c, _ in self.resets if c < cycle]
        events += [(c, 1, "apply", None) for c in self.applies if c < cycle]
        events += [(c, 2, "write", w) for w in self.writes for c in [w[0]] if c < cycle]
        released = {a: r for a, r in self.resets}
        for c, _, kind, payload in sorted(events, key=lambda e: (e[0], e[1])):
            if kind == "reset":
                staging = self._reset_values()
                active = {a: staging[a] for a in active}
                latched = {"FILTER_MIN": REGS["FILTER_MIN"].reset_value(),
                           "FILTER_MAX": REGS["FILTER_MAX"].reset_value()}
            elif kind == "apply":
                if any(a <= c <= r + 2 for a, r in released.items()):
                    continue
                if REGS["CTRL"].decode(staging[REGS.address("CTRL")])["SHADOW_HOLD"]:
                    continue
                for address in active:
                    active[address] = staging[address]
            else:
                _, address, data, strobe = payload
                entry = REGS.lookup(address)
                if entry is None:
                    continue
                reg = entry[0]
                if reg.name == "CMD":
                    if REGS["CMD"].decode(data)["FILTER_LATCH"]:
                        latched["FILTER_MIN"] = staging[REGS.address("FILTER_MIN_STAGE")]
                        latched["FILTER_MAX"] = staging[REGS.address("FILTER_MAX_STAGE")]
                    continue
                if reg.access != "rw":
                    continue
                mask = sum(0xFF << (8 * b) for b in range(4) if (strobe >> b) & 1)
                staging[address] = (staging[address] & ~mask) | (data & mask)
        return staging, active, latched

    @staticmethod
    def _reset_values():
        values = {}
        for reg in REGS.registers.values():
            if reg.name == "SPY_DATA":
                continue
            for index in range(reg.count):
                values[reg.address(index)] = reg.reset_value(index)
        return values

    def _key(self, cycle):
        return bisect.bisect_left(self._marks, cycle)

    def at(self, cycle):
        key = self._key(cycle)
        if key not in self._cache:
            self._cache[key] = self._replay(cycle)
        return self._cache[key]

    def direct(self, name, cycle, index=0):
        staging, _, latched = self.at(cycle)
        if name in latched:
            return latched[name]
        return staging[REGS.address(name, index)]

    def field(self, name, field, cycle, index=0, active=False):
        value = self.active(name, cycle, index) if active else self.direct(name, cycle, index)
        return REGS[name].decode(value)[field]

    def active(self, name, cycle, index=0):
        _, active, _ = self.at(cycle)
        return active[REGS.address(name, index)]

    def suppression(self, cycle):
        zs = REGS["ZS_THR"].decode(self.active("ZS_THR", cycle))
        timing = REGS["TIME_CFG"].decode(self.active("TIME_CFG", cycle))
        return Suppression(
            mode=REGS["ZS_CFG"].decode(self.active("ZS_CFG", cycle))["MODE"],
            normal=zs["NORMAL"],
            minimal=zs["MINIMAL"],
            force_mask=tuple(self.active("FORCE_MASK", cycle, i) & 0x1FFFFFF for i in range(NUM_LINKS)),
            time_mode=timing["MODE"],
            time_low=timing["TLO"],
            time_high=timing["THI"],
            time_pedestal=self.field("TIME_PED", "PEDESTAL", cycle, active=True),
            time_amplitude=self.field("TIME_AMP", "MIN", cycle, active=True),
        )
