#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test in the simulator.

A mutant is killed when its test fails after the design built. A mutant that does not build, or whose
line no longer holds the old text, is reported as such and is no kill. A wall-clock time-out is no kill.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

from run_sim_tests import Cores, sim_command, start_state_options

COPY = ["rtl", "dv", "tools", "syn", "Makefile"]


def manifest_entry(tree, test):
    out = subprocess.run(["make", "--no-print-directory", "-C", tree, "manifest"], capture_output=True, text=True)
    if out.returncode != 0:
        return None
    with open(os.path.join(tree, "build", "tests.txt")) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("|")
            if fields[0] == test:
                return fields
    return None


def run_mutant(row, root, work, timeout):
    tree = os.path.abspath(os.path.join(work, row["id"]))
    if os.path.exists(tree):
        shutil.rmtree(tree)
    os.makedirs(tree)
    for item in COPY:
        source = os.path.join(root, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(tree, item), ignore=shutil.ignore_patterns("build"))
        else:
            shutil.copy(source, tree)
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row["id"], "line gone", 0.0
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))

    entry = manifest_entry(tree, row["test"])
    if entry is None:
        return row["id"], "no such test", 0.0
    # one compile and one run in the simulator, wherever make test runs the test; a compile that fails
    # is no kill
    name, files, top, seed, args, random_init, _, _ = entry
    lanes = os.path.join(tree, "mutant.rows")
    with open(lanes, "w") as handle:
        handle.write("%s --seed %s\n" % (args, seed))
    out = os.path.join(tree, "mutant")
    cmd = (["poppy", "batch", "--plain", "-f", files, "--top", top] + start_state_options(seed, random_init)
           + ["--lanes", lanes, "--out", out, "-j", "1", "--build-threads", "1", "--timeout", str(timeout)])
    start = time.time()
    try:
        with open(os.path.join(tree, "mutant.log"), "w") as log:
            log.write(" ".join(sim_command(files, top, seed, args, random_init)) + "\n")
            log.flush()
            subprocess.run(cmd, cwd=tree, stdout=log, stderr=subprocess.STDOUT, timeout=2 * timeout + 600)
    except subprocess.TimeoutExpired:
        return row["id"], "time-out", time.time() - start
    elapsed = time.time() - start
    run = read(os.path.join(out, "run.txt"))
    if not re.search(r"^compiled 0 for \d+$", run, re.M):
        return row["id"], "does not build", elapsed
    record = read(os.path.join(out, "records.txt"))
    stdout = read(os.path.join(out, "rows", "0", "stdout"))
    if "timeout" in record:
        return row["id"], "time-out", elapsed
    if re.search(r"^0 V EXIT status=0$", record, re.M) and re.search(r"^TEST PASSED\s*$", stdout, re.M):
        return row["id"], "survived", elapsed
    return row["id"], "killed", elapsed


def read(path):
    if not os.path.exists(path):
        return ""
    with open(path, errors="replace") as handle:
        return handle.read()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", action="append", default=[])
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", default="")
    opts = parser.parse_args()

    root = os.getcwd()
    rows = []
    for table in opts.table or ["dv/mutants/table.csv"]:
        with open(table) as handle:
            rows += [row for row in csv.DictReader(handle)]
    if opts.only:
        wanted = set(opts.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    rows = [row for row in rows if row["status"] not in ("waived", "equivalent")]
    if not rows:
        print("FAIL mutants: no rows to run")
        sys.exit(1)

    os.makedirs(opts.work, exist_ok=True)
    times_path = os.path.join(opts.work, "times.txt")
    times = {}
    for line in read(times_path).splitlines():
        words = line.split()
        if len(words) == 2:
            times[words[0]] = float(words[1])
    # longest first by the last run, so that the slowest mutant does not start last
    rows.sort(key=lambda row: -times.get(row["id"], 0.0))
    cores = Cores(max(1, opts.jobs))

    def one(row):
        cores.take(1)
        try:
            return run_mutant(row, root, opts.work, opts.timeout)
        finally:
            cores.give(1)

    failed = 0
    with ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        for ident, outcome, elapsed in pool.map(one, rows):
            times[ident] = elapsed
            if outcome == "killed":
                print("PASS mutant/%s killed %.0fs" % (ident, elapsed), flush=True)
            else:
                failed += 1
                print("FAIL mutant/%s %s %.0fs" % (ident, outcome, elapsed), flush=True)
    with open(times_path, "w") as handle:
        for ident in sorted(times):
            handle.write("%s %.1f\n" % (ident, times[ident]))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
