#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the Verilator runs, and the test plan's cover points."""

import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


def read_manifest(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line.strip():
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 8:
                raise ValueError("unparsed manifest line: %r" % line)
            tests.append({"name": fields[0], "files": fields[1], "top": fields[2], "build": fields[7]})
    return tests


def read_exclusions(path):
    """PATH or PATH:FIRST-LAST, then the reason; a line without a reason is refused."""
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 1)
            if len(parts) < 2:
                raise ValueError("%s:%d: exclusion without a reason" % (path, number))
            target = parts[0]
            first, last = 0, 1 << 30
            if ":" in target:
                target, span = target.split(":", 1)
                bounds = span.split("-")
                first = int(bounds[0])
                last = int(bounds[-1])
            rules.append((target, first, last, parts[1]))
    return rules


def excluded(rules, path, line):
    for target, first, last, _ in rules:
        if (path == target or path.startswith(target.rstrip("/") + "/")) and first <= line <= last:
            return True
    return False


def parse_dat(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            quote = line.rfind("'")
            body = line[3:quote]
            count = int(line[quote + 1:].strip())
            fields = {}
            for item in body.split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            points.append((fields, count))
    return points


def line_list(span):
    lines = []
    for part in span.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.extend(range(int(first), int(last) + 1))
        elif part:
            lines.append(int(part))
    return lines


def build_folder(build_dir, test):
    """vlt4 and vlt16 are the top-level testbench; vlt is a unit testbench's own build."""
    if test["build"] == "vlt":
        name = "%s-%s" % (test["files"].rsplit(".", 1)[0].replace("/", "_"), test["top"])
        return os.path.join(build_dir, "vlt", name)
    return os.path.join(build_dir, test["build"])


def plan_cover_points(path):
    """Labels of the cover properties of the test plan."""
    with open(path) as handle:
        return sorted(set(re.findall(r"^\s*(c_\w+)\s*:\s*$", handle.read(), re.M)))


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--manifest", required=True)
    parser.add_argument("--build", default="build")
    parser.add_argument("--exclusions", default=os.path.join(HERE, "exclusions.txt"))
    parser.add_argument("--plan", default=os.path.join(HERE, "alk_cover.sv"))
    parser.add_argument("--report", default="")
    opts = parser.parse_args()

    failures = []
    cov_dir = os.path.join(opts.build, "coverage")
    rules = read_exclusions(opts.exclusions)
    plan = plan_cover_points(opts.plan)
    if not plan:
        failures.append("no cover points read from %s" % opts.plan)

    # every run of a Verilator build must have written its data after its build
    runs = [test for test in read_manifest(opts.manifest) if test["build"]]
    if not runs:
        failures.append("no test of the manifest runs in a Verilator build")
    names = []
    for test in runs:
        dat = os.path.join(cov_dir, test["name"] + ".dat")
        binary = os.path.join(build_folder(opts.build, test), "tb_top")
        if not os.path.exists(dat) or not os.path.exists(binary) or os.path.getmtime(dat) < os.path.getmtime(binary):
            failures.append("%s wrote no coverage data after its build" % test["name"])
        else:
            names.append(test["name"])

    # merge over runs, instances and builds
    line_hits = {}
    branch_hits = {}
    covers = {}
    for name in names:
        dat = os.path.join(cov_dir, name + ".dat")
        for fields, count in parse_dat(dat):
            path = os.path.normpath(fields.get("f", ""))
            kind = fields.get("page", "").split("/")[0]
            if kind == "v_user":
                label = fields.get("o", "")
                where = "%s:%s" % (path, fields.get("l", ""))
                entry = covers.setdefault((label, where), set())
                if count > 0:
                    entry.add(name)
                continue
            if not path.startswith("rtl/"):
                continue
            if kind == "v_line":
                for line in line_list(fields.get("S", fields.get("l", ""))):
                    if not excluded(rules, path, line):
                        key = (path, line)
                        line_hits[key] = line_hits.get(key, 0) + count
            elif kind == "v_branch" and not excluded(rules, path, int(fields.get("l", "0"))):
                key = (path, fields.get("l"), fields.get("n"), fields.get("o"))
                branch_hits[key] = branch_hits.get(key, 0) + count

    if not line_hits or not branch_hits:
        failures.append("no RTL coverage points were read")
    # figures per unit and in total
    units = {}
    for (path, _), count in line_hits.items():
        entry = units.setdefault(unit_of(path), [0, 0, 0, 0])
        entry[0] += 1
        entry[1] += count > 0
    for (path, _, _, _), count in branch_hits.items():
        entry = units.setdefault(unit_of(path), [0, 0, 0, 0])
        entry[2] += 1
        entry[3] += count > 0

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    out = []
    out.append("%-10s %8s %8s %8s %8s" % ("unit", "lines", "line %", "branches", "branch %"))
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        lines, lines_hit, branches, branches_hit = units[unit]
        total = [a + b for a, b in zip(total, units[unit])]
        out.append("%-10s %8d %8.1f %8d %8.1f" % (unit, lines, percent(lines_hit, lines), branches,
                                                  percent(branches_hit, branches)))
    line_total = percent(total[1], total[0])
    branch_total = percent(total[3], total[2])
    out.append("%-10s %8d %8.1f %8d %8.1f" % ("total", total[0], line_total, total[2], branch_total))

    # largest runs of missed lines
    out.append("")
    out.append("largest uncovered regions (file, lines, missed lines)")
    regions = []
    by_file = {}
    for (path, line), count in line_hits.items():
        by_file.setdefault(path, []).append((line, count))
    for path, entries in by_file.items():
        entries.sort()
        start = None
        missed = 0
        last = None
        for line, count in entries + [(1 << 30, 1)]:
            if count == 0:
                if start is None:
                    start, missed = line, 0
                missed += 1
                last = line
            elif start is not None:
                regions.append((missed, path, start, last))
                start = None
    for missed, path, start, last in sorted(regions, reverse=True)[:25]:
        out.append("  %s:%d-%d %d" % (path, start, last, missed))

    # cover points of the test plan, then those of the checkers and testbenches
    out.append("")
    out.append("test plan cover points (label, runs that hit it)")
    for label in plan:
        hits = set()
        found = False
        for (name, _), runs_hit in covers.items():
            if name == label:
                found = True
                hits |= runs_hit
        if not found:
            out.append("  %s NOT BUILT" % label)
            failures.append("cover point %s is in no measured build" % label)
        elif not hits:
            out.append("  %s MISSED" % label)
            failures.append("cover point %s missed" % label)
        else:
            out.append("  %s %s" % (label, ", ".join(sorted(hits))))
    out.append("")
    out.append("other cover points (label, source, runs that hit it)")
    for (label, where), hits in sorted(covers.items()):
        if label not in plan:
            out.append("  %s %s %s" % (label, where, ", ".join(sorted(hits)) if hits else "MISSED"))

    text = "\n".join(out)
    report = opts.report or os.path.join(cov_dir, "report.txt")
    with open(report, "w") as handle:
        handle.write(text + "\n")
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(cov_dir, "merged.info")]
                   + [os.path.join(cov_dir, name + ".dat") for name in names
                      if os.path.exists(os.path.join(cov_dir, name + ".dat"))],
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    print(text)

    if line_total < LINE_TARGET:
        failures.append("line coverage %.1f%% is below %.0f%%" % (line_total, LINE_TARGET))
    if branch_total < BRANCH_TARGET:
        failures.append("branch coverage %.1f%% is below %.0f%%" % (branch_total, BRANCH_TARGET))
    for failure in failures:
        print("FAIL coverage: %s" % failure)
    if not failures:
        print("PASS coverage")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
