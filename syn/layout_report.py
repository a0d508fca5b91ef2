#!/usr/bin/env python3
"""Summarize the flow's reports of one or more layouts; fail on a missing report or an unread line."""

import re
import sys
from pathlib import Path

SIGNOFF_LINES = {
    "design": re.compile(r"^design (\S+)$"),
    "cells": re.compile(r"^cells (\d+)$"),
    "area": re.compile(r"^area ([0-9.]+)$"),
    "macro": re.compile(r"^macro (\S+) (\d+)$"),
    "unrouted": re.compile(r"^unrouted (\d+)$"),
    "timing": re.compile(r"^timing (\S+) (\S+) setup (none|-?[0-9.]+) hold (none|-?[0-9.]+)$"),
    "crossing": re.compile(r"^crossing (\S+) (\S+) paths (\d+) setup (none|-?[0-9.]+) hold (none|-?[0-9.]+)$"),
}
CROSSING_KINDS = ("synchronizer", "bundle", "fifo", "mark", "other", "unbounded")
# kinds that no path may have: a bound that no rule of the constraints names, or none at all
STRAY_KINDS = ("other", "unbounded")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\.")
VIOLATION = re.compile(r"^\s*violation type:")
STEP_LOGS = ("2_1_floorplan.log", "3_3_place_gp.log", "4_1_cts.log", "5_2_route.log", "6_report.log")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    result = {"macros": {}, "timing": [], "crossings": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for key, pattern in SIGNOFF_LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: unread line: {line}")
        if key == "design":
            result["design"] = match.group(1)
        elif key == "macro":
            result["macros"][match.group(1)] = int(match.group(2))
        elif key == "timing":
            slacks = [None if text == "none" else float(text) for text in match.group(3, 4)]
            result["timing"].append((match.group(1), match.group(2), *slacks))
        elif key == "crossing":
            slacks = [None if text == "none" else float(text) for text in match.group(4, 5)]
            result["crossings"][match.group(1, 2)] = (int(match.group(3)), *slacks)
        elif key == "area":
            result["area"] = float(match.group(1))
        else:
            result[key] = int(match.group(1))
    for key in ("design", "cells", "area", "unrouted"):
        if key not in result:
            raise ReportError(f"{path}: no {key} line")
    corners = {corner for corner, _, _, _ in result["timing"]}
    if corners != {"WC", "BC"}:
        raise ReportError(f"{path}: corners {sorted(corners)}, not WC and BC")
    for corner in sorted(corners):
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


def slack_text(value):
    return "none" if value is None else f"{value:.0f}"


def report(folder):
    folder = Path(folder)
    top = folder.name
    base = Path("asap7") / top / "base"
    flow = folder / "flow"
    violations = count_violations(flow / "reports" / base / "5_route_drc.rpt")
    print(f"== {top} ({folder})")
    print(f"DRC violations {violations}")
    signoff = read_signoff(flow / "reports" / base / "signoff.txt")
    seconds = wall_seconds(flow / "logs" / base)

    if signoff["design"] != top:
        raise ReportError(f"{folder}: report of {signoff['design']}")
    print(f"cells {signoff['cells']}, area {signoff['area']:.0f} um2, "
          f"unrouted nets {signoff['unrouted']}, flow {seconds / 60:.1f} min")
    for name, count in sorted(signoff["macros"].items()):
        print(f"macro {name} x {count}")
    print("corner clock                setup     hold   (worst slack, ps)")
    failing = violations > 0 or signoff["unrouted"] > 0
    for corner, clock, setup, hold in signoff["timing"]:
        print(f"{corner:<6} {clock:<18} {slack_text(setup):>8} {slack_text(hold):>8}")
        failing |= any(value is not None and value < 0 for value in (setup, hold))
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
    clocks = {clock for _, clock, _, _ in signoff["timing"]}
    if len(clocks) > 1 and not any(signoff["crossings"][(corner, "synchronizer")][0]
                                   for corner in ("WC", "BC")):
        print(f"no path between the {len(clocks)} clocks reaches a synchronizer")
        failing = True
    print(f"sign-off {'FAIL' if failing else 'PASS'}")
    return not failing


def main():
    if len(sys.argv) < 2:
        print("usage: layout_report.py LAYOUT_FOLDER...", file=sys.stderr)
        return 2
    passed = True
    for folder in sys.argv[1:]:
        try:
            passed &= report(folder)
        except ReportError as error:
            print(f"FAIL {error}")
            passed = False
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
