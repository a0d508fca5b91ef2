#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test in the simulator.

A mutant is killed when its test fails after the design built. A mutant that does not build, or whose
line no longer holds the old text, is reported as such and is no kill. A wall-clock time-out is no kill.
"""

import argparse
import csv
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

from run_sim_tests import sim_command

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
    tree = os.path.join(work, row["id"])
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
        return row["id"], "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))

    entry = manifest_entry(tree, row["test"])
    if entry is None:
        return row["id"], "no such test"
    name, files, top, seed, args, random_init, _ = entry
    log_path = os.path.join(tree, "mutant.log")
    with open(log_path, "w") as log:
        built = subprocess.run(["poppy", "sim", "--lint-only", "-f", files, "--top", top], cwd=tree, stdout=log, stderr=subprocess.STDOUT)
    if built.returncode != 0:
        return row["id"], "does not build"
    cmd = sim_command(files, top, seed, args, random_init)
    try:
        with open(log_path, "a") as log:
            result = subprocess.run(cmd, cwd=tree, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row["id"], "time-out"
    with open(log_path, errors="replace") as handle:
        text = handle.read()
    if result.returncode == 0 and "TEST PASSED" in text:
        return row["id"], "survived"
    return row["id"], "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", default="")
    opts = parser.parse_args()

    root = os.getcwd()
    with open(opts.table) as handle:
        rows = [row for row in csv.DictReader(handle)]
    if opts.only:
        wanted = set(opts.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    rows = [row for row in rows if row["status"] not in ("waived", "equivalent")]
    if not rows:
        print("FAIL mutants: no rows to run")
        sys.exit(1)

    os.makedirs(opts.work, exist_ok=True)
    failed = 0
    with ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        for ident, outcome in pool.map(lambda r: run_mutant(r, root, opts.work, opts.timeout), rows):
            if outcome == "killed":
                print("PASS mutant/%s killed" % ident, flush=True)
            else:
                failed += 1
                print("FAIL mutant/%s %s" % (ident, outcome), flush=True)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
