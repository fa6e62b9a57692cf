#!/usr/bin/env python3
"""Summary of a synthesis run: cells, area, macros, setup, hold, recovery and removal slack,
worst endpoints.

Fails on a missing log or section, on a line it cannot read, on negative setup or recovery
slack, on a reset with no timed recovery or removal path, and on
a memory over the flop limit that did not become a macro through the RAM wrapper.
"""

import re
import sys
from collections import Counter
from pathlib import Path

FLOP_MAX_BITS = 4096
MACRO_PATH = re.compile(r"\.g_macros\.g_row\[\d+\]\.g_col\[\d+\]\.g_\w+\.u_macro$")
MACRO_BITS = re.compile(r"fakeram7?_(\d+)x(\d+)$")


def sections(path):
    """Lines of a log by '== name' section; a missing file fails."""
    if not path.is_file():
        sys.exit(f"report: missing {path}")
    found, name = {}, None
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            found[name] = []
        elif name is not None and not line.startswith(("Note: [BASE-", "Warning")):
            found[name].append(line)
    return found


def section(found, name, path):
    if name not in found:
        sys.exit(f"report: no section '{name}' in {path}")
    return found[name]


def number(lines, pattern, what):
    for line in lines:
        match = re.fullmatch(pattern, line.strip())
        if match:
            return float(match.group(1))
    sys.exit(f"report: cannot read {what} from {lines[:3]}")


def cell_usage(lines):
    total, macros = None, Counter()
    for line in lines:
        fields = line.split()
        if len(fields) == 3 and fields[2] == "cells":
            total = int(fields[0])
        elif len(fields) == 3 and MACRO_BITS.match(fields[2]):
            macros[fields[2]] = int(fields[0])
    if total is None:
        sys.exit("report: no cell count in the cell usage")
    return total, macros


def memories(lines):
    """Arrays that synthesis kept as flops, with their bits."""
    arrays = []
    for line in lines:
        if not line.strip():
            continue
        match = re.search(r" (\S+): (\d+) x (\d+) = (\d+) bits", line)
        if not match:
            sys.exit(f"report: cannot read memory line '{line}'")
        arrays.append((match.group(1), int(match.group(4))))
    return arrays


def endpoints(lines):
    rows = []
    for line in lines:
        if not line.strip():
            continue
        match = re.fullmatch(r"Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?", line.strip())
        if not match:
            sys.exit(f"report: cannot read endpoint line '{line}'")
        rows.append((float(match.group(2)), match.group(1), match.group(3) or ""))
    if not rows:
        sys.exit("report: no endpoints")
    return rows


def macro_instances(netlist):
    """Macro instances of the netlist by cell, each checked to sit in a RAM wrapper."""
    if not netlist.is_file():
        sys.exit(f"report: missing {netlist}")
    cells, stray = Counter(), []
    pattern = re.compile(r"^\s*(fakeram7?_\d+x\d+)\s+\\?(\S+)\s+\(")
    with netlist.open() as text:
        for line in text:
            match = pattern.match(line)
            if match:
                cells[match.group(1)] += 1
                if not MACRO_PATH.search(match.group(2)):
                    stray.append(match.group(2))
    return cells, stray


def sta_slack(path, corner, kind):
    lines = section(sections(path), f"{corner} {kind}", path)
    slack = number(lines, r"worst slack (?:max|min) (-?[\d.]+)", f"{corner} {kind} worst slack")
    total = number(lines, r"tns (?:max|min) (-?[\d.]+)", f"{corner} {kind} total negative slack")
    return slack, total


def worst_path(path, corner, check):
    """Worst slack of the printed paths of one check; no timed path fails."""
    lines = section(sections(path), f"{corner} {check}", path)
    slacks = [float(line.split()[0]) for line in lines
              if line.strip().endswith(("slack (MET)", "slack (VIOLATED)"))]
    if not slacks:
        sys.exit(f"report: no timed path for {corner} {check} in {path}")
    return min(slacks)


def main():
    out = Path(sys.argv[1])
    log = out / "synth.log"
    found = sections(log)
    cells, macros = cell_usage(section(found, "cell usage", log))
    area = number(section(found, "area", log), r"area ([\d.]+)", "area")
    flop_arrays = memories(section(found, "memories", log))
    wns = number(section(found, "setup wns", log), r"wns (-?[\d.]+)", "wns")
    tns = number(section(found, "setup tns", log), r"tns (-?[\d.]+)", "tns")
    worst = endpoints(section(found, "endpoints", log))
    section(found, "end", log)
    instances, stray = macro_instances(out / "gt_top.v")
    setup_slack, setup_total = sta_slack(out / "sta_slow.log", "slow", "setup")
    hold_slack, hold_total = sta_slack(out / "sta_fast.log", "fast", "hold")
    reset = {(corner, check): worst_path(out / f"sta_{corner}.log", corner, check)
             for corner in ("slow", "fast") for check in ("recovery", "removal")}

    failures = []
    print(f"cells            {cells}")
    print(f"area             {area:.0f} um2")
    print("macros")
    macro_bits = 0
    for cell in sorted(set(macros) | set(instances)):
        depth, width = map(int, MACRO_BITS.match(cell).groups())
        count = instances[cell]
        macro_bits += count * depth * width
        print(f"  {cell:20s} {count:3d} x {depth * width:6d} bits")
        if macros[cell] != count:
            failures.append(f"{cell}: {macros[cell]} in the cell usage, {count} in the netlist")
    print(f"  total            {sum(instances.values()):3d}, {macro_bits} bits")
    for name in stray:
        failures.append(f"macro outside the RAM wrapper: {name}")
    largest = max(flop_arrays, key=lambda array: array[1], default=("none", 0))
    print(f"largest flop array {largest[1]} bits ({largest[0]})")
    for name, bits in flop_arrays:
        if bits > FLOP_MAX_BITS:
            failures.append(f"array of {bits} bits kept in flops: {name}")
    print(f"setup, slow corner, synthesis estimate: worst {worst[0][0]:.1f} ps, wns {wns:.1f} ps, "
          f"tns {tns:.1f} ps")
    print(f"setup, slow corner, static timing:      worst {setup_slack:.1f} ps, tns {setup_total:.1f} ps")
    print(f"hold, fast corner, static timing:       worst {hold_slack:.1f} ps, tns {hold_total:.1f} ps")
    for (corner, check), slack in reset.items():
        print(f"{check}, {corner} corner, ideal reset net: worst {slack:.1f} ps")
    print("20 worst setup endpoints (synthesis estimate)")
    for slack, endpoint, start in worst:
        print(f"  {slack:8.1f}  {endpoint}  from {start}")
    if wns < 0 or setup_slack < 0:
        failures.append("negative setup slack at the slow corner")
    if min(reset[corner, "recovery"] for corner in ("slow", "fast")) < 0:
        failures.append("negative recovery slack")
    if min(reset[corner, "removal"] for corner in ("slow", "fast")) < 0:
        print("note: removal before the reset tree is repaired by the layout, where make pnr fails "
              "on any negative removal slack")
    if hold_slack < 0:
        print("note: hold before the clock tree, with ideal clocks and no hold buffers, is repaired "
              "by the layout, where make pnr fails on any negative hold slack")
    for failure in failures:
        print(f"FAIL {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
