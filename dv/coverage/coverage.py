#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the Verilator runs, and the test plan's cover points."""

import argparse
import os
import re
import subprocess
import threading
import sys
import time
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
PASS_MARK = "TEST PASSED"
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
            if len(fields) not in (7, 8):
                raise ValueError("unparsed manifest line: %r" % line)
            build = fields[7] if len(fields) == 8 else ""
            tests.append({"name": fields[0], "seed": fields[3], "args": fields[4], "build": build,
                          "timeout": int(fields[6]) if fields[6] else 1800})
    return tests


def read_runs(path):
    """Coverage-only runs: NAME BUILD SEED TIMEOUT ARGS..."""
    runs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 4 or not words[2].isdigit() or not words[3].isdigit():
                raise ValueError("%s:%d: unparsed line" % (path, number))
            runs.append({"name": words[0], "build": words[1], "seed": words[2],
                         "timeout": int(words[3]), "args": " ".join(words[4:])})
    return runs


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


def build_folder(build_dir, name):
    """vltN is the top-level testbench; FILES@TOP is a unit testbench."""
    if "@" in name:
        return os.path.join(build_dir, "vltunit", name.split("@")[1])
    return os.path.join(build_dir, name)


def build(name, folder):
    binary = os.path.join(folder, "tb_top")
    if os.path.exists(binary):
        return True
    os.makedirs(folder, exist_ok=True)
    if "@" in name:
        files, top = name.split("@")
        cmd = ["bash", "dv/top/verilator_build.sh", "unit", folder, files, top]
    elif name.startswith("vlt") and name[3:].isdigit():
        cmd = ["bash", "dv/top/verilator_build.sh", name[3:], folder]
    else:
        return False
    with open(os.path.join(folder, "build.log"), "w") as log:
        result = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT)
    return result.returncode == 0 and os.path.exists(binary)


def wait_for_build(folder, since, after):
    """Under make ci the builds of make test are shared: wait until the one in folder is newer than
    since, or until make test has ended (the file after exists)."""
    binary = os.path.join(folder, "tb_top")
    while True:
        if os.path.exists(binary) and os.path.getmtime(binary) > since:
            return
        if os.path.exists(after):
            return
        time.sleep(5)


class Slots:
    """Cores for the runs: the one make started this process with, and a token of make's job server
    for every further run, so that make ci keeps to its budget."""

    def __init__(self):
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.fifo = None
        if match:
            try:
                self.fifo = (os.open(match.group(1), os.O_RDONLY), os.open(match.group(1), os.O_WRONLY))
            except OSError:
                self.fifo = None
        self.own = threading.Lock()

    def take(self):
        if self.fifo is None or self.own.acquire(blocking=False):
            return None
        return os.read(self.fifo[0], 1)

    def give(self, token):
        if self.fifo is None:
            return
        if token is None:
            self.own.release()
        else:
            os.write(self.fifo[1], token)


def run_test(test, build_dir, cov_dir, log_dir):
    binary = os.path.join(build_folder(build_dir, test["build"]), "tb_top")
    dat = os.path.join(cov_dir, test["name"] + ".dat")
    log_path = os.path.join(log_dir, test["name"] + ".log")
    if os.path.exists(dat):
        os.remove(dat)
    cmd = [binary] + test["args"].split() + ["+verilator+seed+" + test["seed"],
                                             "+verilator+coverage+file+" + dat]
    start = time.time()
    try:
        with open(log_path, "w") as log:
            log.write(" ".join(cmd) + "\n")
            log.flush()
            code = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=test["timeout"]).returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    with open(log_path, errors="replace") as log:
        passed = code == 0 and PASS_MARK in log.read()
    return test["name"], passed, code, time.time() - start, os.path.exists(dat)


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--manifest", required=True)
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--after", default="",
                        help="file that appears when make test ends; its builds and data are then waited for")
    parser.add_argument("--runs", default=os.path.join(HERE, "runs.txt"))
    parser.add_argument("--exclusions", default=os.path.join(HERE, "exclusions.txt"))
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--report", default="")
    parser.add_argument("--only", default="", help="comma-separated runs to run, the rest merged as found")
    parser.add_argument("--merge-only", action="store_true",
                        help="merge the data files already in the coverage folder, run nothing")
    opts = parser.parse_args()

    started = time.time()
    failures = []
    cov_dir = os.path.join(opts.build, "coverage")
    log_dir = os.path.join(cov_dir, "logs")
    os.makedirs(log_dir, exist_ok=True)

    # runs of make test in a Verilator build, then the coverage-only runs
    manifest = [test for test in read_manifest(opts.manifest) if test["build"]]
    extra = read_runs(opts.runs)
    rules = read_exclusions(opts.exclusions)
    known = set()
    if os.path.exists(opts.known):
        with open(opts.known) as handle:
            known = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    names = [test["name"] for test in manifest + extra]
    if len(set(names)) != len(names):
        print("FAIL coverage: a run name is given twice")
        return 1

    if opts.merge_only:
        names = sorted(name[:-4] for name in os.listdir(cov_dir) if name.endswith(".dat"))
        manifest, extra = [], []

    selected = [test for test in manifest + extra
                if not opts.only or test["name"] in opts.only.split(",")]
    builds = sorted({test["build"] for test in selected})
    shared = {test["build"] for test in manifest}
    for name in builds:
        folder = build_folder(opts.build, name)
        if opts.after and name in shared:
            wait_for_build(folder, started, opts.after)
        if not build(name, folder):
            print("FAIL coverage: build %s (%s)" % (name, os.path.join(folder, "build.log")))
            return 1

    # the runs of make test in a Verilator build are never run again under make ci
    reused = []
    pending = []
    for test in manifest:
        if opts.after:
            reused.append(test)
        else:
            dat = os.path.join(cov_dir, test["name"] + ".dat")
            binary = os.path.join(build_folder(opts.build, test["build"]), "tb_top")
            if os.path.exists(dat) and os.path.getmtime(dat) > os.path.getmtime(binary):
                reused.append(test)
            else:
                pending.append(test)
    pending += extra
    if opts.only:
        wanted = set(opts.only.split(","))
        pending = [test for test in pending if test["name"] in wanted]
        reused = [test for test in reused if test["name"] in wanted]

    slots = Slots()

    def one(test):
        token = slots.take()
        try:
            return run_test(test, opts.build, cov_dir, log_dir)
        finally:
            slots.give(token)

    extra_names = {test["name"] for test in extra}
    with ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        for name, passed, code, elapsed, has_data in pool.map(one, pending):
            state = "passed" if passed else "failed (exit %s)" % code
            print("run %s %s %.0fs" % (name, state, elapsed), flush=True)
            if not has_data:
                failures.append("%s wrote no coverage data" % name)
            elif not passed and name in extra_names and name not in known:
                failures.append("%s failed" % name)

    # data of make test, written after its build
    if opts.after:
        while not os.path.exists(opts.after):
            time.sleep(5)
    for test in reused:
        dat = os.path.join(cov_dir, test["name"] + ".dat")
        binary = os.path.join(build_folder(opts.build, test["build"]), "tb_top")
        if os.path.exists(dat) and os.path.exists(binary) and os.path.getmtime(dat) > os.path.getmtime(binary):
            print("reuse %s" % dat)
        else:
            failures.append("%s of make test wrote no coverage data" % test["name"])

    # merge over runs, instances and builds
    line_hits = {}
    branch_hits = {}
    covers = {}
    for name in names:
        dat = os.path.join(cov_dir, name + ".dat")
        if not os.path.exists(dat):
            continue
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

    # cover points of the test plan and of the checkers
    out.append("")
    out.append("cover points (label, source, runs that hit it)")
    for (label, where), hits in sorted(covers.items()):
        runs = ", ".join(sorted(hits)) if hits else "MISSED"
        out.append("  %s %s %s" % (label, where, runs))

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
