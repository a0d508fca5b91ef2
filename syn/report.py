#!/usr/bin/env python3
"""Summarize the synthesis reports of one or more builds; fail on a missing report or an unread line."""

import re
import sys
from collections import defaultdict
from fnmatch import fnmatch
from pathlib import Path

SUMMARY_LINES = {
    "build": re.compile(r"^build (\S+) ports (\d+)$"),
    "seconds": re.compile(r"^seconds (\d+)$"),
    "cells": re.compile(r"^cells (\d+)$"),
    "registers": re.compile(r"^registers (\d+)$"),
    "area": re.compile(r"^area ([0-9.]+)$"),
    "macro": re.compile(r"^macro (\S+) (\d+)$"),
    "clock": re.compile(r"^clock (\S+) period ([0-9.]+) worst (-?[0-9.e+]+) failing (\d+)$"),
}

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
PATH = re.compile(r"^Path from (\S+) to (\S+): starts at -?[0-9.]+, arrives at -?[0-9.]+, "
                  r"is needed at -?[0-9.]+, slack (-?[0-9.]+)$")
MODULE = re.compile(r"^Module (\S+): ")
CROSSING = re.compile(r"^crossing (\S+) (\S+)$")
CROSSING_KINDS = ("synchronizer", "bundle", "fifo", "mark", "other")
# lines of the estimate that carry no figure this reader reports
ESTIMATE_TEXT = (
    re.compile(r"^Figures \("),
    re.compile(r"^Times count from "),
    re.compile(r"^Cells have no names here"),
    re.compile(r"^\s+arrival\s+load\s+slew\s+pins\s+cell$"),
    re.compile(r"^\s+-?[0-9.]+\s+[0-9.]+\s+[0-9.]+\s+\d+\s+\S+ \(.*\)$"),
    re.compile(r"^Operators that were built whole"),
    re.compile(r"^\s+[0-9.]+\s+-?[0-9.]+\s+-?[0-9.]+\s+\d+ bits, .*$"),
)


class ReportError(Exception):
    pass


def unit_of(name):
    """Unit of a flat instance name: the last u_ instance that names a unit, else the top."""
    units = re.findall(r"(?:^|\.)u_([a-z]+(?:_[a-z]+)?)", name)
    for unit in units:
        if unit in ("port_rx", "port_tx", "fdb", "psfp", "ibuf", "sched", "xbar", "obuf",
                    "tsel", "time", "csr"):
            return unit
    return "top" if not units else units[0]


def crossing_kind(start, end):
    """Kind of a path between two clocks, by the register names of the library's wrappers."""
    if fnmatch(end, "*.u_sync_mark.meta_reg*"):
        return "mark"
    if fnmatch(end, "*.meta_reg*"):
        return "synchronizer"
    if fnmatch(start, "*.hold_reg*") and fnmatch(end, "*.dst_data_reg*"):
        return "bundle"
    if fnmatch(start, "*.mem*"):
        return "fifo"
    return "other"


def read_summary(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    result = {"macros": {}, "clocks": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for key, pattern in SUMMARY_LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: unread line: {line}")
        if key == "build":
            result["top"], result["ports"] = match.group(1), int(match.group(2))
        elif key == "macro":
            result["macros"][match.group(1)] = int(match.group(2))
        elif key == "clock":
            result["clocks"][match.group(1)] = (float(match.group(2)), float(match.group(3)),
                                                int(match.group(4)))
        else:
            result[key] = float(match.group(1))
    for key in ("top", "seconds", "cells", "registers", "area"):
        if key not in result:
            raise ReportError(f"{path}: no {key} line")
    if not result["clocks"]:
        raise ReportError(f"{path}: no clock")
    return result


def read_paths(path, clocks):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    endpoints = defaultdict(list)
    crossings = {kind: [] for kind in CROSSING_KINDS}
    crossing_sections = 0
    estimate = []
    clock = None
    crossing = False
    module = None
    in_estimate = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if line == "estimate":
            in_estimate = True
            continue
        if not in_estimate:
            if line.startswith("clock "):
                clock = line.split()[1]
                crossing = False
                if clock not in clocks:
                    raise ReportError(f"{path}:{number}: clock {clock} not in the summary")
                continue
            match = CROSSING.match(line)
            if match:
                if not all(name in clocks for name in match.groups()):
                    raise ReportError(f"{path}:{number}: clocks not in the summary: {line}")
                crossing = True
                crossing_sections += 1
                continue
            if crossing and line == "no path is found":
                continue
            match = ENDPOINT.match(line)
            if match and crossing:
                kind = crossing_kind(match.group(3), match.group(1))
                crossings[kind].append(float(match.group(2)))
                continue
            if match and clock:
                endpoints[clock].append((float(match.group(2)), match.group(3), match.group(1)))
                continue
            raise ReportError(f"{path}:{number}: unread line: {line}")
        match = MODULE.match(line)
        if match:
            module = match.group(1)
            continue
        match = PATH.match(line)
        if match and module:
            estimate.append((float(match.group(3)), module, match.group(1), match.group(2)))
            continue
        if any(pattern.match(line) for pattern in ESTIMATE_TEXT):
            continue
        raise ReportError(f"{path}:{number}: unread line: {line}")
    if not estimate:
        raise ReportError(f"{path}: no estimated path")
    pairs = len(clocks) * (len(clocks) - 1)
    if crossing_sections != pairs:
        raise ReportError(f"{path}: {crossing_sections} crossing sections for {pairs} pairs of clocks")
    return endpoints, crossings, estimate


def report(folder):
    folder = Path(folder)
    summary = read_summary(folder / "summary.txt")
    endpoints, crossings, estimate = read_paths(folder / "paths.txt", summary["clocks"])
    print(f"== {summary['top']}, {summary['ports']} ports ({folder})")
    print(f"cells {int(summary['cells'])}, registers {int(summary['registers'])}, "
          f"area {summary['area']:.0f} um2, synthesis {int(summary['seconds'])} s")
    for name, count in sorted(summary["macros"].items()):
        print(f"macro {name} x {count}")

    print("clock                period    worst  failing   (static timing of the netlist)")
    for name, (period, worst, failing) in summary["clocks"].items():
        print(f"{name:<20} {period:7.0f} {worst:8.0f} {failing:8d}")

    print("failing endpoints by start and end unit (static timing, worst slack, count)")
    for name in summary["clocks"]:
        groups = {}
        for slack, start, end in endpoints[name]:
            if slack >= 0:
                continue
            key = (unit_of(start), unit_of(end))
            worst, count, example = groups.get(key, (0.0, 0, (start, end)))
            if slack < worst:
                example = (start, end)
            groups[key] = (min(worst, slack), count + 1, example)
        for (start_unit, end_unit), (worst, count, example) in sorted(
                groups.items(), key=lambda item: item[1][0]):
            print(f"  {name}: {start_unit} -> {end_unit} {worst:8.0f} ps x {count}, "
                  f"{example[0]} -> {example[1]}")

    print("paths between clocks by kind (static timing, endpoints, worst slack)")
    for kind in CROSSING_KINDS:
        slacks = crossings[kind]
        worst = f"{min(slacks):8.0f}" if slacks else "    none"
        print(f"  {kind:<14} {len(slacks):8d} {worst}")
    if len(summary["clocks"]) > 1 and not crossings["synchronizer"]:
        raise ReportError(f"{folder}: no path between clocks reaches a synchronizer")
    if crossings["other"]:
        raise ReportError(f"{folder}: {len(crossings['other'])} paths between clocks under no crossing bound")

    print("latest paths by the layout estimate (slack in ps, module, start -> end)")
    for slack, module, start, end in sorted(estimate)[:12]:
        print(f"  {slack:8.1f} {module}: {start} -> {end}")


def main():
    if len(sys.argv) < 2:
        print("usage: report.py BUILD_FOLDER...", file=sys.stderr)
        return 2
    try:
        for folder in sys.argv[1:]:
            report(folder)
    except ReportError as error:
        print(f"FAIL {error}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
