#!/usr/bin/env python3
"""Unit inputs against the outputs of other units that drive them, one row per connection.

For every input of a unit top that states a launching latency and that another unit drives, and
for the inputs that CHECKED_INPUTS names in units that state none, the driving output is found
in gt_top, and its arrival is timed in that unit's own routed layout. An input that the SDC
leaves at the chip figures is checked against those figures.
A path that reaches the output from an input of that unit adds to the arrival of the output
that drives the input, timed in its own layout in turn. The earliest arrival at BC must not be
before the minimum input delay that the receiving layout was timed with, and the latest at WC
not after its maximum input delay. The chip ports of the units in CHIP_PORT_UNITS are checked
against the block's port delays: an input must have been timed with them, and an output must
meet them in the unit's layout. Fails on a missing layout, report or section, a line it cannot
read, a driver it cannot find, a path through more than one unit, and a margin below zero.
"""

import argparse
import functools
import os
import re
import subprocess
import sys
from pathlib import Path

from check import ReportError, read, section, sections, stated_launch

PNR_SCRIPTS = Path(__file__).resolve().parent
RTL = PNR_SCRIPTS.parent / "rtl"
TOLERANCE = 0.05
END_LINE = re.compile(r"(\S+) \(output\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) "
                      r"\((?:MET|VIOLATED)\)")

# inputs followed in units that state no launching latency, all that another unit drives where
# no port is named
CHECKED_INPUTS = {
    "ldq": None,
    "csr": ("axis_csr_tdata", "axis_csr_tlast", "axis_csr_tvalid", "ldq_csr_fill", "ldq_csr_copied",
            "ldq_csr_dropped"),
}

# units whose chip ports are checked against the block's port delays
CHIP_PORT_UNITS = ("ldq",)


def strip_comments(text):
    return re.sub(r"//.*", "", text)


@functools.cache
def module_ports(module):
    """Direction of every port of a module, from its RTL header."""
    paths = sorted(RTL.glob(f"**/{module}.sv"))
    if len(paths) != 1:
        raise ReportError(f"{len(paths)} RTL files for {module}")
    path = paths[0]
    text = strip_comments(read(path))
    header = re.search(rf"\bmodule\s+{module}\b(.*?)\n\s*\);", text, re.DOTALL)
    if not header:
        raise ReportError(f"no port list of {module} in {path}")
    ports = {}
    for line in header.group(1).splitlines():
        match = re.match(r"\s*(input|output|inout)\b.*?(\w+)\s*,?\s*$", line)
        if match:
            ports[match.group(2)] = match.group(1)
    return ports


def top_instances():
    """Module and connections by port name of every unit instance in gt_top."""
    text = strip_comments(read(RTL / "top/gt_top.sv"))
    found = []
    pattern = r"^\s*(gt_\w+)\s*(?:#\s*\(.*?\)\s*)?(u_\w+)\s*\((.*?)\);"
    for match in re.finditer(pattern, text, re.MULTILINE | re.DOTALL):
        connections = {}
        for port, expression in re.findall(r"\.(\w+)\s*\(([^()]*)\)", match.group(3)):
            signal = re.match(r"\s*(\w+)", expression)
            connections[port] = signal.group(1) if signal else None
        found.append((match.group(1), connections))
    if not found:
        raise ReportError("no unit instance found in gt_top")
    return found


def driver(receiver, port, instances):
    """The unit output that drives an input of the receiving unit, or the chip input."""
    signals = {connections.get(port) for module, connections in instances if module == receiver}
    if len(signals) != 1 or None in signals:
        raise ReportError(f"cannot read the connection of {receiver}.{port} in gt_top")
    signal = signals.pop()
    if module_ports("gt_top").get(signal) == "input":
        return None
    sources = set()
    for module, connections in instances:
        if module == receiver:
            continue
        for name, connected in connections.items():
            if connected == signal and module_ports(module).get(name) == "output":
                sources.add((module, name))
    if len(sources) != 1:
        raise ReportError(f"{receiver}.{port} (net {signal}) has {len(sources)} unit drivers "
                          f"in gt_top")
    return sources.pop()


def layout_results(folder):
    return folder / "flow/results/asap7" / f"gt_{folder.name}" / "base"


def input_delays(folder):
    """Minimum and maximum delay and bit count of each input, as the layout was timed."""
    top = f"gt_{folder.name}"
    text = read(layout_results(folder) / "6_final.sdc").replace("\\\n", " ")
    delays = {}
    for line in text.splitlines():
        if not line.startswith("set_input_delay"):
            continue
        match = re.fullmatch(r"set_input_delay ([\d.]+) -clock \[get_clocks \{clk\}\] -(min|max)"
                             r"\s+-add_delay \[get_ports \{([^}]+)\}\]", line.strip())
        if not match:
            raise ReportError(f"cannot read '{line.strip()}' in the SDC of {top}")
        for bit in match.group(3).split():
            port = re.sub(r"\[\d+\]$", "", bit)
            delays.setdefault(port, {}).setdefault(match.group(2), []).append(float(match.group(1)))
    result = {}
    for port, by_check in delays.items():
        if len(by_check.get("min", [])) != len(by_check.get("max", [])):
            raise ReportError(f"{top}.{port} lacks a minimum or a maximum input delay")
        result[port] = (min(by_check["min"]), min(by_check["max"]), len(by_check["min"]))
    return result


def chip_max_delay(sdc):
    """Maximum port delay of the chip ports, as the SDC of the run states it."""
    text = read(sdc)
    period = re.search(r"^set clock_period ([\d.]+)$", text, re.MULTILINE)
    share = re.search(r"^set io_max \[expr \{([\d.]+) \* \$clock_period\}\]$", text, re.MULTILINE)
    if not period or not share:
        raise ReportError(f"no clock_period or io_max in {sdc}")
    return float(share.group(1)) * float(period.group(1))


def launched_inputs(folder):
    """Inputs of a unit that states a launching latency, with their delays: those that the SDC
    gives that latency, and those that it leaves at the chip figures. In a unit of
    CHECKED_INPUTS that states none, its inputs at the chip figures."""
    top = f"gt_{folder.name}"
    io_min, launch = stated_launch(layout_results(folder) / "1_2_yosys.sdc", top)
    if launch == 0 and folder.name not in CHECKED_INPUTS:
        return {}, {}
    delays = input_delays(folder)
    if launch == 0:
        named = CHECKED_INPUTS[folder.name]
        chip = {}
        for port in named or delays:
            if port not in delays:
                raise ReportError(f"{top} has no input {port}")
            earliest, latest, bits = delays[port]
            if abs(earliest - io_min) > TOLERANCE:
                raise ReportError(f"{top}.{port} has a minimum input delay of {earliest} ps, not "
                                  f"the chip figure")
            chip[port] = (earliest, latest, bits)
        chip.pop("rst_n", None)
        return {}, chip
    launched, chip = {}, {}
    for port, (earliest, latest, bits) in delays.items():
        if abs(earliest - (io_min + launch)) <= TOLERANCE:
            launched[port] = (earliest, latest, bits)
        elif abs(earliest - io_min) <= TOLERANCE:
            chip[port] = (earliest, latest, bits)
        else:
            raise ReportError(f"{top}.{port} has a minimum input delay of {earliest} ps, neither "
                              f"the chip figure nor the launching latency")
    if not launched:
        raise ReportError(f"{top} states a launching latency of {launch} ps and no input has it")
    # the reset comes from the synchronizer of gt_top, which no unit layout holds
    chip.pop("rst_n", None)
    return launched, chip


def macro_names():
    text = read(PNR_SCRIPTS / "config.mk").replace("\\\n", " ")
    match = re.search(r"^PNR_MACROS\s*=\s*(.+)$", text, re.MULTILINE)
    if not match:
        raise ReportError("no PNR_MACROS in pnr/config.mk")
    return match.group(1).split()


def end_arrivals(lines):
    return {match.group(1): float(match.group(3))
            for match in (END_LINE.fullmatch(line.strip()) for line in lines) if match}


def end_required(lines):
    return {match.group(1): float(match.group(2))
            for match in (END_LINE.fullmatch(line.strip()) for line in lines) if match}


def path_start(lines, what):
    """Startpoint and launching clock latency of a full path report."""
    start, clock = None, None
    for line in lines:
        text = line.strip()
        if text.startswith("Startpoint:") and start is None:
            start = text.split()[1]
        elif text.endswith("clock network delay (propagated)") and clock is None:
            clock = float(text.split()[1])
    if start is None or clock is None:
        raise ReportError(f"cannot read the path of {what}")
    return start, clock


def output_arrivals(timer, flow_home, folder, names, report):
    """Arrivals of each output in the unit's own layout: earliest at BC and latest at WC from a
    register or macro, and the delay through the unit from each input that reaches it."""
    results = layout_results(folder)
    for name in ("6_final.odb", "6_final.sdc", "6_final.spef"):
        if not (results / name).is_file():
            raise ReportError(f"missing {results / name}")
    environment = dict(os.environ, PORTS_RESULTS=str(results), PORTS_NAMES=" ".join(names),
                       PORTS_MACROS=" ".join(macro_names()), FLOW_HOME=flow_home)
    with open(report, "w") as out:
        run = subprocess.run([timer, "-no_init", "-exit", str(PNR_SCRIPTS / "ports.tcl")],
                             env=environment, stdout=out, stderr=subprocess.STDOUT, check=False)
    if run.returncode != 0:
        raise ReportError(f"static timing of gt_{folder.name} exited with {run.returncode}, "
                          f"see {report}")

    found = sections(report)
    section(found, "end", report)
    arrivals = {}
    for name in names:
        bits = int(section(found, f"{name} bits", report)[0])
        if bits == 0:
            raise ReportError(f"gt_{folder.name} has no output {name}")
        measured = {"bits": bits, "through": {}}
        through = " ".join(section(found, f"{name} through", report)).split()
        for bus in through:
            low = end_arrivals(section(found, f"{name} through {bus} BC min", report))
            high = end_arrivals(section(found, f"{name} through {bus} WC max", report))
            if not low or not high:
                raise ReportError(f"no timed path from {bus} to gt_{folder.name}.{name}")
            measured["through"][bus] = (min(low.values()), max(high.values()))
        for corner, delay in (("BC", "min"), ("WC", "max")):
            timed = end_arrivals(section(found, f"{name} {corner} {delay}", report))
            if not timed:
                raise ReportError(f"no timed path to gt_{folder.name}.{name} at {corner}")
            pick = min if delay == "min" else max
            measured[corner] = pick(timed.values())
            # the time an output must keep to at a chip port, from its output delays
            required = end_required(section(found, f"{name} {corner} {delay}", report))
            measured[f"{corner} required"] = (max if delay == "min" else min)(required.values())
            measured[f"{corner} start"] = path_start(
                section(found, f"{name} {corner} {delay} path", report), f"{name} at {corner}")
        arrivals[(folder.name, name)] = measured
    return arrivals


def measure(requests, units, timer, flow_home, measured, failures, report):
    for unit in sorted(requests):
        names = sorted(requests[unit])
        if unit not in units:
            failures.append(f"{unit}: not laid out in this run, so {', '.join(names)} are not "
                            f"timed")
            continue
        try:
            measured.update(output_arrivals(timer, flow_home, units[unit], names,
                                            units[unit] / report))
        except ReportError as error:
            failures.append(f"{unit}: {error}")


def combined(unit, output, measured, instances, units):
    """Earliest and latest arrival of an output, with the paths that reach it through the unit,
    each as (arrival, driving output or chip input, empty for the unit's own registers)."""
    arrival = measured[(unit, output)]
    early = (arrival["BC"], "")
    late = (arrival["WC"], "")
    for bus, (low, high) in arrival["through"].items():
        source = driver(f"gt_{unit}", bus, instances)
        if source is None:
            first, last, _ = input_delays(units[unit])[bus]
            name = f"chip input {bus}"
        else:
            upstream = measured.get((source[0][3:], source[1]))
            if upstream is None:
                raise ReportError(f"{source[0]}.{source[1]}, which reaches {output} through "
                                  f"gt_{unit}, is not timed")
            if upstream["through"]:
                raise ReportError(f"{output} of gt_{unit} is reached through two units, from "
                                  f"{', '.join(upstream['through'])} of {source[0]}")
            first, last = upstream["BC"], upstream["WC"]
            name = f"{source[0][3:]}.{source[1]}"
        early = min(early, (first + low, name))
        late = max(late, (last + high, name))
    return early, late


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sta", required=True, help="static timing program that reads the layout")
    parser.add_argument("--flow-home", required=True)
    parser.add_argument("--receivers", default="",
                        help="units whose inputs are checked, or unit.input for one input, every "
                             "layout given if empty; the other layouts only time the outputs "
                             "that drive them")
    parser.add_argument("folders", type=Path, nargs="+")
    args = parser.parse_args()
    if not args.sta:
        print("FAIL no static timing program")
        sys.exit(1)

    failures = []
    units = {folder.name: folder for folder in args.folders}
    receivers = {}
    for entry in args.receivers.replace(",", " ").split() or list(units):
        name, _, port = entry.partition(".")
        if port:
            receivers.setdefault(name, set()).add(port)
        else:
            receivers[name] = None
    for name in receivers:
        if name not in units:
            failures.append(f"{name}: not laid out in this run, so its inputs are not checked")
    try:
        instances = top_instances()
    except ReportError as error:
        print(f"FAIL {error}")
        sys.exit(1)

    # launched inputs and the unit outputs that drive them, and the chip ports
    connections, chip_inputs, chip_outputs = [], [], []
    for name in receivers:
        folder = units.get(name)
        if folder is None:
            continue
        receiver = f"gt_{name}"
        try:
            launched, chip = launched_inputs(folder)
            chosen = receivers[name]
            if chosen is not None:
                missing = chosen - set(launched) - set(chip)
                if missing:
                    raise ReportError(f"{', '.join(sorted(missing))} not among the checked inputs")
                launched = {port: delays for port, delays in launched.items() if port in chosen}
                chip = {port: delays for port, delays in chip.items() if port in chosen}
            if name in CHIP_PORT_UNITS and chosen is None:
                io_max = chip_max_delay(layout_results(folder) / "1_2_yosys.sdc")
                for port, (earliest, latest, bits) in sorted(input_delays(folder).items()):
                    if port != "rst_n" and driver(receiver, port, instances) is None:
                        chip_inputs.append((name, port, bits, earliest, latest, io_max))
                for module, wiring in instances:
                    if module != receiver:
                        continue
                    for port, signal in sorted(wiring.items()):
                        if (module_ports(receiver).get(port) == "output"
                                and module_ports("gt_top").get(signal) == "output"):
                            chip_outputs.append((name, port, signal))
            for port, (earliest, latest, bits) in sorted({**launched, **chip}.items()):
                source = driver(receiver, port, instances)
                if source is None:
                    if port in launched:
                        print(f"{name}.{port} comes from a chip input and keeps the chip "
                              f"figures")
                    continue
                connections.append((source[0][3:], source[1], name, port, bits, earliest,
                                    latest))
        except ReportError as error:
            failures.append(f"{name}: {error}")
    if not connections and not chip_outputs and not failures:
        print("no unit top with a launching latency among the layouts")
        sys.exit(0)

    # the driving outputs and the chip outputs, then the outputs that reach them through a unit
    requests = {}
    for sender, output, *_ in connections:
        requests.setdefault(sender, set()).add(output)
    for unit, port, _ in chip_outputs:
        requests.setdefault(unit, set()).add(port)
    measured = {}
    measure(requests, units, args.sta, args.flow_home, measured, failures, "ports.rpt")
    upstream = {}
    for (unit, output), arrival in list(measured.items()):
        for bus in arrival["through"]:
            try:
                source = driver(f"gt_{unit}", bus, instances)
            except ReportError as error:
                failures.append(f"{unit}: {error}")
                continue
            if source is not None and (source[0][3:], source[1]) not in measured:
                upstream.setdefault(source[0][3:], set()).add(source[1])
    measure(upstream, units, args.sta, args.flow_home, measured, failures, "ports_upstream.rpt")

    print(f"{'sender':7s} {'output':20s} {'receiver':8s} {'input':20s} {'bits':>5s} "
          f"{'min in':>7s} {'BC early':>8s} {'margin':>7s} {'max in':>7s} {'WC late':>7s} "
          f"{'margin':>7s}  through")
    for sender, output, receiver, port, bits, earliest, latest in connections:
        if (sender, output) not in measured:
            continue
        link = f"{sender}.{output} into {receiver}.{port}"
        try:
            (first, first_from), (last, last_from) = combined(sender, output, measured, instances,
                                                              units)
        except ReportError as error:
            failures.append(f"{link}: {error}")
            continue
        early_margin = first - earliest
        late_margin = latest - last
        through = ", ".join(f"{source} at {corner}"
                            for corner, source in (("BC", first_from), ("WC", last_from)) if source)
        print(f"{sender:7s} {output:20s} {receiver:8s} {port:20s} {bits:5d} "
              f"{earliest:7.1f} {first:8.1f} {early_margin:7.1f} {latest:7.1f} "
              f"{last:7.1f} {late_margin:7.1f}  {through}")
        for corner, what, value, margin, stated, source in (
                ("BC", "earliest", first, early_margin, earliest, first_from),
                ("WC", "latest", last, late_margin, latest, last_from)):
            if margin >= 0:
                continue
            start, clock = measured[(sender, output)][f"{corner} start"]
            detail = (f"from {source} through gt_{sender}" if source
                      else f"launched by {start} with its clock at {clock:.1f} ps")
            side = "before" if what == "earliest" else "after"
            failures.append(f"{link}: {what} arrival {value:.1f} ps at {corner}, {-margin:.1f} ps "
                            f"{side} the {stated:.1f} ps assumed, {detail}")

    # chip ports against the block's port delays
    if chip_inputs or chip_outputs:
        print()
        print(f"{'unit':7s} {'port':20s} {'chip port':20s} {'bits':>5s} {'min':>7s} "
              f"{'BC early':>8s} {'margin':>7s} {'max':>7s} {'WC late':>7s} {'margin':>7s}")
    for unit, port, bits, earliest, latest, io_max in chip_inputs:
        signal = next(wiring[port] for module, wiring in instances if module == f"gt_{unit}")
        print(f"{unit:7s} {port:20s} {signal:20s} {bits:5d} {earliest:7.1f} {'':8s} {'':7s} "
              f"{latest:7.1f}  chip input")
        if abs(latest - io_max) > TOLERANCE:
            failures.append(f"chip input {signal} into gt_{unit}.{port}: maximum delay "
                            f"{latest:.1f} ps, not the chip figure of {io_max:.1f} ps")
    for unit, port, signal in chip_outputs:
        if (unit, port) not in measured:
            continue
        link = f"gt_{unit}.{port} to chip output {signal}"
        try:
            (first, first_from), (last, last_from) = combined(unit, port, measured, instances,
                                                              units)
        except ReportError as error:
            failures.append(f"{link}: {error}")
            continue
        arrival = measured[(unit, port)]
        early_margin = first - arrival["BC required"]
        late_margin = arrival["WC required"] - last
        through = ", ".join(f"{source} at {corner}"
                            for corner, source in (("BC", first_from), ("WC", last_from)) if source)
        print(f"{unit:7s} {port:20s} {signal:20s} {arrival['bits']:5d} "
              f"{arrival['BC required']:7.1f} {first:8.1f} {early_margin:7.1f} "
              f"{arrival['WC required']:7.1f} {last:7.1f} {late_margin:7.1f}  {through}")
        if early_margin < 0 or late_margin < 0:
            failures.append(f"{link}: earliest {first:.1f} ps at BC, latest {last:.1f} ps at WC, "
                            f"outside {arrival['BC required']:.1f} to "
                            f"{arrival['WC required']:.1f} ps")
    for failure in failures:
        print(f"FAIL {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
