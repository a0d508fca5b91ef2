#!/usr/bin/env python3
"""Clock-domain crossing check of the elaborated switch.

Runs dv/cdc/cdc.tcl in Yosys for one build and reads the sections it logs. Every flop of one clock
domain that reaches a flop or wrapper input of another domain through logic alone, and every bit
synchronizer of more than one bit, is a finding unless a line of the waiver file covers it.
"""

import argparse
import fnmatch
import os
import re
import subprocess
import sys

SECTION = re.compile(r"^CDC (DOMAIN|UNCLOCKED|CLOCKDATA|CROSSING|MULTIBIT|END)\b\s*(.*)$")
COUNT = re.compile(r"^(\d+) objects?\.$")
OBJECT = re.compile(r"^\S+/\S.*$")
BIT = re.compile(r"_\d+_$")


def load_waivers(path):
    waivers = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 2)
            if len(words) < 3:
                raise ValueError("%s:%d: a waiver needs a kind, a name pattern and a reason" % (path, number))
            waivers.append({"kind": words[0], "pattern": words[1], "reason": words[2], "used": 0})
    return waivers


def parse_log(text):
    """Findings, flop counts per domain and problems of one log."""
    findings = []
    counts = {}
    problems = []
    section = None
    detail = ""
    ended = False
    for line in text.splitlines():
        line = line.strip()
        match = SECTION.match(line)
        if match:
            section, detail = match.group(1), match.group(2)
            ended = ended or section == "END"
            continue
        if section is None or section == "END":
            continue
        if section == "DOMAIN":
            count = COUNT.match(line)
            if count:
                counts[detail.split()[0]] = int(count.group(1))
            continue
        if not OBJECT.match(line) or line.startswith(("Warning", "ERROR")):
            continue
        name = line.split("/", 1)[1]
        if section == "UNCLOCKED":
            problems.append("flop or box on no domain clock: %s" % name)
        elif section == "CLOCKDATA":
            problems.append("domain clock on a data port: %s" % name)
        elif section == "CROSSING":
            source, target = detail.split()
            # one finding per register, not per bit
            name = BIT.sub("", name) if target == "flop" else name
            finding = ("crossing", "%s %s %s" % (source, target, name))
            if finding not in findings:
                findings.append(finding)
        elif section == "MULTIBIT":
            findings.append(("multibit", name))
    if not ended:
        problems.append("the log ends before the check did")
    return findings, counts, problems


def run_build(ports, files, log_path, timeout):
    env = dict(os.environ, CDC_PORTS=str(ports), CDC_FILES=files)
    cmd = ["yosys", "-q", "-l", log_path, "-c", os.path.join(os.path.dirname(__file__), "cdc.tcl")]
    try:
        result = subprocess.run(cmd, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return None, "yosys did not finish within %d s" % timeout
    if result.returncode != 0:
        return None, "yosys exited with %d: %s" % (result.returncode, result.stdout.strip()[-2000:])
    with open(log_path, errors="replace") as handle:
        return handle.read(), None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ports", type=int, required=True)
    parser.add_argument("--files", default="rtl/alk_switch.f")
    parser.add_argument("--waivers", default="dv/cdc/waivers.txt")
    parser.add_argument("--log", required=True)
    parser.add_argument("--timeout", type=int, default=600)
    opts = parser.parse_args()

    try:
        waivers = load_waivers(opts.waivers)
    except (OSError, ValueError) as error:
        print("FAIL waivers: %s" % error)
        return 1
    os.makedirs(os.path.dirname(os.path.abspath(opts.log)), exist_ok=True)
    text, error = run_build(opts.ports, opts.files, opts.log, opts.timeout)
    if error:
        print("FAIL %s" % error)
        return 1
    findings, counts, problems = parse_log(text)

    # every domain must hold flops, or the clock names no longer match the netlist
    domains = ["clk_core"] + ["mac_clk_%d_" % p for p in range(opts.ports)]
    for domain in domains:
        if counts.get(domain, 0) == 0:
            problems.append("no flop found on %s" % domain)

    failed = len(problems)
    for problem in problems:
        print("ERROR %s" % problem)
    for kind, name in findings:
        waiver = next((w for w in waivers if w["kind"] == kind and fnmatch.fnmatchcase(name, w["pattern"])), None)
        if waiver:
            waiver["used"] += 1
            print("WAIVED %s %s (%s)" % (kind, name, waiver["reason"]))
        else:
            failed += 1
            print("ERROR %s %s" % (kind, name))
    for waiver in waivers:
        if not waiver["used"]:
            print("NOTE waiver %s %s matched nothing in this build" % (waiver["kind"], waiver["pattern"]))
    print("%d-port build: %s flops in %d domains, %d findings, %d waived, %d errors"
          % (opts.ports, sum(counts.values()), len(counts), len(findings),
             sum(w["used"] for w in waivers), failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
