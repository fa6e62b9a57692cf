#!/usr/bin/env python3
"""Results of unit layouts, one row per unit folder of make pnr.

Fails on a missing report or section, a line it cannot read, an unrouted net, a router DRC
violation, negative setup, hold, recovery or removal slack at either corner, a reset whose
recovery or removal has no timed path, a launching latency in the SDC that
did not take effect or exceeds the unit's earliest register clock at either corner and, with
--equiv, a routed netlist not proved equal to its RTL.
"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def sections(path):
    found, name = {}, None
    for line in read(path).splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            found[name] = []
        elif name is not None:
            found[name].append(line)
    return found


def section(found, name, path):
    if name not in found:
        raise ReportError(f"no section '{name}' in {path}")
    return found[name]


def match_line(lines, pattern, what):
    for line in lines:
        match = re.fullmatch(pattern, line.strip())
        if match:
            return match
    raise ReportError(f"cannot read {what}")


def worst_path(lines, what):
    """Worst slack of the printed paths, with its start and end points."""
    paths, start, end = [], None, None
    for line in lines:
        text = line.strip()
        if text.startswith("Startpoint:"):
            start = text.split()[1]
        elif text.startswith("Endpoint:"):
            end = text.split()[1]
        elif text.endswith(("slack (MET)", "slack (VIOLATED)")):
            if start is None or end is None:
                raise ReportError(f"slack without start or end point in {what}")
            paths.append((float(text.split()[0]), start, end))
            start, end = None, None
    if not paths:
        raise ReportError(f"no timed path in {what}")
    return min(paths)


def earliest_clock(lines, what):
    """Earliest register clock of the rising edge, from report_clock_latency."""
    rising = False
    for line in lines:
        text = line.strip()
        if text == "rise -> rise":
            rising = True
        elif rising and text.endswith(" latency") and "network" not in text and "source" not in text:
            return float(text.split()[0])
    raise ReportError(f"cannot read {what}")


def stated_launch(sdc, top):
    """Chip ports' hold delay and the unit's launching latency as the SDC of the run states them."""
    text = read(sdc)
    io_min = re.search(r"^set io_min ([\d.]+)$", text, re.MULTILINE)
    if not io_min:
        raise ReportError(f"no io_min in {sdc}")
    block = re.search(rf"^\s*{top} \{{\n(?:\s*#.*\n)*\s*set launch_latency ([\d.]+)$", text,
                      re.MULTILINE)
    return float(io_min.group(1)), float(block.group(1)) if block else 0.0


def route_violations(flow_logs, flow_reports):
    log = read(flow_logs / "5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)\.", log)
    if not counts:
        raise ReportError("no violation count in the route log")
    listed = sum(1 for line in read(flow_reports / "5_route_drc.rpt").splitlines()
                 if line.strip().startswith("violation type"))
    if listed != int(counts[-1]):
        raise ReportError(f"route log counts {counts[-1]} violations, its DRC report {listed}")
    return listed


def unit_results(folder, with_equiv):
    top = f"gt_{folder.name}"
    flow_reports = folder / "flow/reports/asap7" / top / "base"
    flow_logs = folder / "flow/logs/asap7" / top / "base"
    signoff = flow_reports / "6_signoff.rpt"
    found = sections(signoff)
    section(found, "end", signoff)

    row = {"unit": folder.name, "failures": []}
    cells = match_line(section(found, "cells", signoff), r"cells (\d+) macros (\d+) physical (\d+)",
                       "cell counts")
    row["cells"], row["macros"] = int(cells.group(1)), int(cells.group(2))
    area = match_line(section(found, "area", signoff),
                      r"Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.", "area")
    row["area"], row["util"] = float(area.group(1)), float(area.group(2))
    routed = match_line(section(found, "routed", signoff), r"routed ([01])", "routed state")
    row["routed"] = routed.group(1) == "1"
    if not row["routed"]:
        row["failures"].append("unrouted nets")

    for corner in CORNERS:
        for check in CHECKS:
            name = f"{corner} {check}"
            slack, start, end = worst_path(section(found, name, signoff), name)
            row[name] = slack
            if slack < 0:
                row["failures"].append(f"{name} slack {slack:.1f} ps from {start} to {end}")

    io_min, row["launch"] = stated_launch(folder / "flow/results/asap7" / top / "base/1_2_yosys.sdc",
                                          top)
    latest = match_line(section(found, "input hold delay", signoff), r"latest ([\d.]+)",
                        "input hold delay")
    if abs(float(latest.group(1)) - (io_min + row["launch"])) > 0.05:
        row["failures"].append(f"latest input hold delay {latest.group(1)} ps, not the "
                               f"{io_min + row['launch']:.1f} ps that the SDC states")
    for corner in CORNERS:
        name = f"{corner} clock latency"
        row[name] = earliest_clock(section(found, name, signoff), name)
        if row["launch"] > row[name]:
            row["failures"].append(f"launching latency {row['launch']:.1f} ps over the earliest "
                                   f"register clock at {corner}, {row[name]:.1f} ps")

    row["drc"] = route_violations(flow_logs, flow_reports)
    if row["drc"]:
        row["failures"].append(f"{row['drc']} router DRC violations")

    started = int(read(folder / "flow.start").strip())
    ended = int(read(folder / "flow.end").strip())
    row["minutes"] = (ended - started) / 60

    row["equiv"] = "not run"
    if with_equiv:
        verdict = re.search(rf"^equiv {top}: (.+)$", read(folder / "equiv.log"), re.MULTILINE)
        if not verdict:
            raise ReportError("no equivalence verdict")
        row["equiv"] = verdict.group(1)
        if row["equiv"] != "equivalent":
            row["failures"].append(f"routed netlist {row['equiv']}")
    return row


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--equiv", action="store_true", help="require the equivalence verdict")
    parser.add_argument("folders", type=Path, nargs="+")
    args = parser.parse_args()

    print(f"{'unit':6s} {'cells':>7s} {'macros':>6s} {'area um2':>9s} {'util':>5s} "
          f"{'WC setup':>8s} {'WC hold':>7s} {'BC setup':>8s} {'BC hold':>7s} "
          f"{'WC rec':>7s} {'WC rem':>7s} {'BC rec':>7s} {'BC rem':>7s} "
          f"{'launch':>6s} {'WC clk':>6s} {'BC clk':>6s} "
          f"{'DRC':>4s} {'routed':>6s} {'min':>5s}  equivalence")
    failed = False
    for folder in args.folders:
        try:
            row = unit_results(folder, args.equiv)
        except ReportError as error:
            print(f"{folder.name:6s} FAIL {error}")
            failed = True
            continue
        print(f"{row['unit']:6s} {row['cells']:7d} {row['macros']:6d} {row['area']:9.0f} "
              f"{row['util']:4.0f}% {row['WC setup']:8.1f} {row['WC hold']:7.1f} "
              f"{row['BC setup']:8.1f} {row['BC hold']:7.1f} "
              f"{row['WC recovery']:7.1f} {row['WC removal']:7.1f} "
              f"{row['BC recovery']:7.1f} {row['BC removal']:7.1f} {row['launch']:6.1f} "
              f"{row['WC clock latency']:6.1f} {row['BC clock latency']:6.1f} {row['drc']:4d} "
              f"{'yes' if row['routed'] else 'no':>6s} {row['minutes']:5.1f}  {row['equiv']}")
        for failure in row["failures"]:
            print(f"{row['unit']:6s} FAIL {failure}")
            failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
