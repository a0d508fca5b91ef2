#!/usr/bin/env python3
"""Prove the equivalent rows of the mutant table equal to the product at the ports that read them.

Each row is applied to a copy of its file in the build folder, with the module renamed by a suffix, and
the proof of dv/mutants/equiv/<id>.sby runs the product and the copy side by side under SymbiYosys.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))


def make_copy(row, work):
    source = os.path.join(ROOT, row["file"])
    with open(source) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    text = "\n".join(lines)
    text, count = re.subn(r"^module\s+(\w+)", r"module \1_mutant", text, count=1, flags=re.M)
    if count != 1:
        return None
    name = os.path.basename(source).replace(".v", "_mutant.v")
    with open(os.path.join(work, name), "w") as handle:
        handle.write(text)
    return name


def prove(row, fault, build, timeout):
    work = os.path.join(build, row["id"] if fault is row else row["id"] + "-" + fault["id"])
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    copy = make_copy(fault, work)
    if copy is None:
        return "line gone", 0.0
    with open(os.path.join(HERE, "equiv", row["id"] + ".sby")) as handle:
        text = handle.read()
    text = text.replace("@ROOT@", ROOT).replace("@COPY@", os.path.join(work, copy))
    job = os.path.join(work, row["id"] + ".sby")
    with open(job, "w") as handle:
        handle.write(text)
    start = time.time()
    usage = os.times()
    try:
        with open(os.path.join(work, "sby.log"), "w") as log:
            subprocess.run(["sby", "-f", "-d", os.path.join(work, "proof"), job], stdout=log,
                           stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out", time.time() - start
    after = os.times()
    cpu = (after.children_user - usage.children_user) + (after.children_system - usage.children_system)
    try:
        with open(os.path.join(work, "proof", "status")) as handle:
            status = handle.read().split()[0]
    except (OSError, IndexError):
        status = "ERROR"
    return ("proved" if status == "PASS" else status.lower()), cpu


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(HERE, "table.csv"))
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants_equiv"))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--label", default="equiv/")
    parser.add_argument("--fault", help="apply this row of the same file instead, to see the proof fail")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)

    with open(args.table) as handle:
        table = {row["id"]: row for row in csv.DictReader(handle)}
    rows = [row for row in table.values() if row["status"] == "equivalent"]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
        if len(rows) != len(args.ids):
            print("FAIL %s%s (unknown or not an equivalent row)" % (args.label, " ".join(args.ids)))
            return 1
    failed = 0
    for row in rows:
        if not os.path.exists(os.path.join(HERE, "equiv", row["id"] + ".sby")):
            outcome, cpu = "no proof", 0.0
        else:
            fault = table.get(args.fault) if args.fault else row
            if fault is None or fault["file"] != row["file"]:
                outcome, cpu = "fault row of another file", 0.0
            else:
                outcome, cpu = prove(row, fault, args.build, args.timeout)
        if outcome == "proved":
            print("PASS %s%s (%.0f s of CPU)" % (args.label, row["id"], cpu))
        else:
            print("FAIL %s%s (%s)" % (args.label, row["id"], outcome))
            failed += 1
    return 1 if failed or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
