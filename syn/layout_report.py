#!/usr/bin/env python3
"""Summarize the flow's reports of the layouts of a build; fail on a missing report or an unread line."""

import argparse
import re
import sys
from pathlib import Path

NUMBER = r"(none|-?[0-9.]+)"
SIGNOFF_LINES = {
    "design": re.compile(r"^design (\S+)$"),
    "cells": re.compile(r"^cells (\d+)$"),
    "area": re.compile(r"^area ([0-9.]+)$"),
    "macro": re.compile(r"^macro (\S+) (\d+)$"),
    "unrouted": re.compile(r"^unrouted (\d+)$"),
    "clock": re.compile(r"^clock (\S+) period ([0-9.]+) source (\S+)$"),
    "timing": re.compile(rf"^timing (\S+) (\S+) setup {NUMBER} hold {NUMBER}$"),
    "async_pins": re.compile(r"^async_pins (\d+)$"),
    "async": re.compile(rf"^async (\S+) recovery {NUMBER} removal {NUMBER}$"),
    "crossing": re.compile(rf"^crossing (\S+) (\S+) paths (\d+) setup {NUMBER} hold {NUMBER}$"),
    "drc": re.compile(r"^drc (\d+) blockages (\d+) removed (\d+) wiring (\d+) seconds ([0-9.]+)$"),
}
CORNERS = ("WC", "BC")
CROSSING_KINDS = ("synchronizer", "bundle", "fifo", "mark", "other", "unbounded")
# kinds that no path may have: a bound that no rule of the constraints names, or none at all
STRAY_KINDS = ("other", "unbounded")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\.")
VIOLATION = re.compile(r"^\s*violation type:")
STEP_LOGS = ("2_1_floorplan.log", "3_3_place_gp.log", "4_1_cts.log", "5_2_route.log", "6_report.log")
MAC_CLOCK_BIT = re.compile(r"^mac_clk\[(\d+)\]$")


class ReportError(Exception):
    pass


def slack(text):
    return None if text == "none" else float(text)


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    result = {"macros": {}, "clocks": {}, "timing": {}, "async": {}, "crossings": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for key, pattern in SIGNOFF_LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: unread line: {line}")
        if key == "macro":
            result["macros"][match.group(1)] = int(match.group(2))
            continue
        if key == "clock":
            table, index, value = "clocks", match.group(1), (float(match.group(2)), match.group(3))
        elif key == "timing":
            table, index, value = "timing", match.group(1, 2), (slack(match.group(3)), slack(match.group(4)))
        elif key == "async":
            table, index, value = "async", match.group(1), (slack(match.group(2)), slack(match.group(3)))
        elif key == "crossing":
            table, index = "crossings", match.group(1, 2)
            value = (int(match.group(3)), slack(match.group(4)), slack(match.group(5)))
        else:
            if key in result:
                raise ReportError(f"{path}:{number}: second {key} line")
            if key == "design":
                result[key] = match.group(1)
            elif key == "area":
                result[key] = float(match.group(1))
            elif key == "drc":
                result[key] = (*(int(text) for text in match.group(1, 2, 3, 4)), float(match.group(5)))
            else:
                result[key] = int(match.group(1))
            continue
        if index in result[table]:
            raise ReportError(f"{path}:{number}: second line for {index}")
        result[table][index] = value

    for key in ("design", "cells", "area", "unrouted", "async_pins", "drc"):
        if key not in result:
            raise ReportError(f"{path}: no {key} line")
    corners = {corner for corner, _ in result["timing"]}
    if corners != set(CORNERS):
        raise ReportError(f"{path}: corners {sorted(corners)}, not WC and BC")
    for corner in CORNERS:
        if corner not in result["async"]:
            raise ReportError(f"{path}: no async line for {corner}")
        for kind in CROSSING_KINDS:
            if (corner, kind) not in result["crossings"]:
                raise ReportError(f"{path}: no crossing line for {kind} at {corner}")
    return result


def count_violations(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return sum(1 for line in path.read_text(errors="replace").splitlines() if VIOLATION.match(line))


def wall_seconds(log_dir):
    logs = sorted(log_dir.glob("*.log"))
    names = {log.name for log in logs}
    for name in STEP_LOGS:
        if name not in names:
            raise ReportError(f"{log_dir / name}: missing")
    total = 0.0
    for log in logs:
        found = False
        for line in log.read_text(errors="replace").splitlines():
            if line.startswith("Elapsed time:"):
                match = ELAPSED.match(line)
                if not match:
                    raise ReportError(f"{log}: unread line: {line}")
                hours, minutes, seconds = match.groups()
                total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
                found = True
        if not found and log.name in STEP_LOGS:
            raise ReportError(f"{log}: no elapsed time")
    return total


def expected_clocks(ports, core_period, mac_period):
    """Name, source port and period of the clock that the constraints create on each clock port."""
    clocks = {}
    for port in ports:
        bit = MAC_CLOCK_BIT.match(port)
        if port in ("clk", "clk_core"):
            name, period = "clk_core", core_period
        elif port == "mac_clk":
            name, period = "mac_clk", mac_period
        elif bit:
            name, period = f"mac_clk_{bit.group(1)}", mac_period
        else:
            raise ReportError(f"clock port {port}: no clock of the constraints is made on it")
        if name in clocks:
            raise ReportError(f"clock ports {clocks[name][0]} and {port}: both carry {name}")
        clocks[name] = (port, period)
    return clocks


def slack_text(value):
    return "none" if value is None else f"{value:.0f}"


def clock_problems(signoff, expected):
    problems = []
    found = signoff["clocks"]
    for name, (port, period) in sorted(expected.items()):
        if name not in found:
            problems.append(f"clock {name} on {port}: missing")
            continue
        found_period, source = found[name]
        if abs(found_period - period) > 0.05:
            problems.append(f"clock {name}: period {found_period:.1f} ps, not {period:.1f} ps")
        if source != port:
            problems.append(f"clock {name}: source {source}, not {port}")
    for name in sorted(set(found) - set(expected)):
        problems.append(f"clock {name} on {found[name][1]}: not a clock of the unit")
    for corner in CORNERS:
        for name in sorted(found):
            if (corner, name) not in signoff["timing"]:
                problems.append(f"clock {name}: no timing line at {corner}")
                continue
            for check, value in zip(("setup", "hold"), signoff["timing"][(corner, name)]):
                if value is None:
                    problems.append(f"clock {name}: no {check} path at {corner}")
    for corner, name in sorted(signoff["timing"]):
        if name not in found:
            problems.append(f"timing of {name} at {corner}: no such clock")
    return problems


def report(folder, expected):
    folder = Path(folder)
    top = folder.name
    base = Path("asap7") / top / "base"
    flow = folder / "flow"
    routed = count_violations(flow / "reports" / base / "5_route_drc.rpt")
    final = count_violations(flow / "reports" / base / "6_final_drc.rpt")
    signoff = read_signoff(flow / "reports" / base / "signoff.txt")
    seconds = wall_seconds(flow / "logs" / base)
    if signoff["design"] != top:
        raise ReportError(f"{folder}: report of {signoff['design']}")
    drc, blockages, removed, wiring, drc_seconds = signoff["drc"]
    if drc != final:
        raise ReportError(f"{folder}: {drc} violations in signoff.txt, {final} in 6_final_drc.rpt")

    print(f"== {top} ({folder})")
    print(f"DRC violations {routed} after routing, {final} in the final layout "
          f"({removed} of {blockages} pin edge blockages removed), {wiring} wiring faults, "
          f"check {drc_seconds:.1f} s")
    print(f"cells {signoff['cells']}, area {signoff['area']:.0f} um2, "
          f"unrouted nets {signoff['unrouted']}, flow {seconds / 60:.1f} min")
    for name, count in sorted(signoff["macros"].items()):
        print(f"macro {name} x {count}")
    problems = clock_problems(signoff, expected)
    if removed != blockages:
        problems.append(f"{removed} of {blockages} pin edge blockages found and removed for the DRC check")
    failing = routed > 0 or final > 0 or wiring > 0 or signoff["unrouted"] > 0

    print("clock                 period   source")
    for name, (period, source) in sorted(signoff["clocks"].items()):
        print(f"{name:<18} {period:>9.0f}   {source}")
    print("corner clock                setup     hold   (worst slack, ps)")
    for (corner, clock), (setup, hold) in signoff["timing"].items():
        print(f"{corner:<6} {clock:<18} {slack_text(setup):>8} {slack_text(hold):>8}")
        failing |= any(value is not None and value < 0 for value in (setup, hold))

    pins = signoff["async_pins"]
    print(f"corner asynchronous     recovery  removal   (worst slack, ps; {pins} set or clear pins)")
    for corner in CORNERS:
        recovery, removal = signoff["async"][corner]
        print(f"{corner:<6} {'':<18} {slack_text(recovery):>8} {slack_text(removal):>8}")
        failing |= any(value is not None and value < 0 for value in (recovery, removal))
        for check, value in (("recovery", recovery), ("removal", removal)):
            if value is None and pins > 0:
                problems.append(f"no {check} check at {corner}, with {pins} asynchronous set or clear pins")

    crossings = [(corner, kind, *result) for (corner, kind), result in sorted(signoff["crossings"].items())
                 if result[0] > 0 or result[2] is not None]
    if crossings:
        print("corner crossing            paths    setup     hold   (worst slack, ps)")
    else:
        print("no path between two clocks")
    for corner, kind, count, setup, hold in crossings:
        print(f"{corner:<6} {kind:<18} {count:>8} {slack_text(setup):>8} {slack_text(hold):>8}")
        failing |= any(value is not None and value < 0 for value in (setup, hold))
        failing |= kind in STRAY_KINDS
    if len(signoff["clocks"]) > 1 and not any(signoff["crossings"][(corner, "synchronizer")][0]
                                              for corner in CORNERS):
        problems.append(f"no path between the {len(signoff['clocks'])} clocks reaches a synchronizer")

    for problem in problems:
        print(problem)
    failing |= bool(problems)
    print(f"sign-off {'FAIL' if failing else 'PASS'}")
    return not failing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True, help="every unit of the build, laid out or not")
    parser.add_argument("--clocks", action="append", default=[], metavar="UNIT=PORTS",
                        help="clock ports of a unit")
    parser.add_argument("--core-period", type=float, required=True, help="period of clk_core in ps")
    parser.add_argument("--mac-period", type=float, required=True, help="period of every MAC clock in ps")
    parser.add_argument("folders", nargs="*", help="layout folders of the units of this run")
    args = parser.parse_args()

    units = args.units.split()
    clock_ports = {}
    for text in args.clocks:
        unit, _, ports = text.partition("=")
        clock_ports[unit] = ports.split()

    passed = True
    laid_out = set()
    for folder in args.folders:
        unit = Path(folder).name
        laid_out.add(unit)
        try:
            if unit not in units:
                raise ReportError(f"{folder}: {unit} is not a unit of the build")
            if not clock_ports.get(unit):
                raise ReportError(f"{folder}: no clock ports listed for {unit}")
            passed &= report(folder, expected_clocks(clock_ports[unit], args.core_period, args.mac_period))
        except ReportError as error:
            print(f"FAIL {error}")
            passed = False
    missing = [unit for unit in units if unit not in laid_out]
    if missing:
        print(f"FAIL not laid out in this run: {' '.join(missing)}")
        passed = False
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
