#!/usr/bin/env python3
"""Run the simulation tests listed in a manifest, in parallel, and report each one."""

import argparse
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

PASS_MARK = "TEST PASSED"


def load_known(path):
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def sim_command(files, top, seed, args, random_init):
    cmd = ["poppy", "sim", "-f", files, "--top", top, "--seed", seed] + args.split()
    # random two-state start of the named design modules
    modules = random_init.split()
    if modules:
        cmd += ["--two-state=random:" + seed]
        for module in modules:
            cmd += ["--two-state-module", module]
    return cmd


def run_one(test, out_dir, timeout):
    name, files, top, seed, args, random_init, own_timeout = test
    if own_timeout:
        timeout = int(own_timeout)
    log_path = os.path.join(out_dir, name + ".log")
    cmd = sim_command(files, top, seed, args, random_init)
    start = time.time()
    try:
        with open(log_path, "w") as log:
            log.write(" ".join(cmd) + "\n")
            log.flush()
            result = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    elapsed = time.time() - start
    with open(log_path, errors="replace") as log:
        text = log.read()
    passed = code == 0 and PASS_MARK in text
    return name, passed, code, elapsed, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("manifest")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", default="")
    opts = parser.parse_args()

    tests = []
    with open(opts.manifest) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line.strip():
                continue
            fields = line.split("|")
            if len(fields) != 7 or not all(fields[:4]) or not (fields[6].strip() == "" or fields[6].strip().isdigit()):
                print("FAIL manifest: unparsed line: %r" % line)
                sys.exit(1)
            tests.append(tuple(field.strip() for field in fields))
    if opts.only:
        wanted = set(opts.only.split(","))
        tests = [test for test in tests if test[0] in wanted]
    if not tests:
        print("FAIL manifest: no tests")
        sys.exit(1)

    os.makedirs(opts.out, exist_ok=True)
    known = load_known(opts.known)
    passed = failed = expected = 0
    with ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        for name, ok, code, elapsed, log_path in pool.map(lambda t: run_one(t, opts.out, opts.timeout), tests):
            if ok:
                passed += 1
                note = " (listed as known failure, now passes)" if name in known else ""
                print("PASS test/%s %.0fs%s" % (name, elapsed, note), flush=True)
            elif name in known:
                expected += 1
                print("KNOWN test/%s exit=%s, listed: %s (%s)" % (name, code, known[name], log_path), flush=True)
            else:
                failed += 1
                print("FAIL test/%s exit=%s %.0fs (%s)" % (name, code, elapsed, log_path), flush=True)
    print("tests: %d passed, %d failed, %d known failures" % (passed, failed, expected))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
