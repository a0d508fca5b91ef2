#!/usr/bin/env python3
"""Run the simulation tests listed in a manifest and report each one.

Tests of the event simulator that share a file list, top and start state are compiled once and run as the
rows of one poppy batch. Tests of a Verilator build run the executable that dv/top/verilator_build.sh made
for that build. Every group and run takes cores from one budget of --jobs.
"""

import argparse
import os
import re
import select
import signal
import subprocess
import sys
import threading
import time

PASS_MARK = "TEST PASSED"
FIELDS = 8
VERILATOR_BUILDS = {"vlt4": 4, "vlt16": 16}
TICKS = os.sysconf("SC_CLK_TCK")


class Test:
    def __init__(self, fields):
        (self.name, self.files, self.top, self.seed, self.args, self.random_init, own_timeout,
         self.build) = fields
        self.timeout = int(own_timeout) if own_timeout else None
        self.code = None
        self.elapsed = 0.0
        self.cpu = None
        self.log = None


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


def load_manifest(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line.strip():
                continue
            fields = [field.strip() for field in line.split("|")]
            if (len(fields) != FIELDS or not all(fields[:4]) or not (fields[6] == "" or fields[6].isdigit())
                    or not (fields[7] == "" or fields[7] in VERILATOR_BUILDS)):
                raise ValueError("unparsed line: %r" % line)
            test = Test(fields)
            if test.build and test.random_init:
                raise ValueError("%s: a random start state is not available in build %s" % (test.name, test.build))
            tests.append(test)
    return tests


def start_state_options(seed, random_init):
    # random two-state start of the named design modules
    modules = random_init.split()
    if not modules:
        return []
    options = ["--two-state=random:" + seed]
    for module in modules:
        options += ["--two-state-module", module]
    return options


def sim_command(files, top, seed, args, random_init):
    cmd = ["poppy", "sim", "-f", files, "--top", top, "--seed", seed] + args.split()
    return cmd + start_state_options(seed, random_init)


def source_size(files, seen=None):
    """Bytes of source behind a file list, a rough measure of what one of its runs costs."""
    seen = set() if seen is None else seen
    if files in seen or not os.path.exists(files):
        return 0
    seen.add(files)
    total = 0
    with open(files) as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            total += source_size(words[index + 1], seen)
            index += 1
        elif not word.startswith(("+", "-")) and os.path.isfile(word):
            total += os.path.getsize(word)
        index += 1
    return total


def jobserver():
    """The read and write ends of make's job server, when a make with -j started this process."""
    match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
    if not match:
        return None
    try:
        return (os.open(match.group(1), os.O_RDONLY | os.O_NONBLOCK), os.open(match.group(1), os.O_WRONLY))
    except OSError:
        return None


class Cores:
    """A budget of cores shared by every running group.

    Under make -j the budget is make's own: the process holds the one job make started it with and
    takes a token from the job server for every further core, so that tests, mutants and proofs
    started by one make share its cores. --jobs then only caps what this process takes.
    """

    def __init__(self, limit):
        self.limit = limit
        self.used = 0
        self.cond = threading.Condition()
        self.server = jobserver()
        self.own_free = True
        self.tokens = []

    def take(self, wanted, patience=0.0):
        with self.cond:
            while self.used >= self.limit:
                self.cond.wait()
            room = max(1, min(wanted, self.limit - self.used))
            self.used += room
        got = self.acquire(room, patience)
        with self.cond:
            self.used -= room - got
            self.cond.notify_all()
        return got

    def try_take(self, wanted):
        """As many cores as are free now, up to wanted, without waiting."""
        with self.cond:
            room = min(wanted, self.limit - self.used)
            if room <= 0:
                return 0
            self.used += room
        got = 0
        if self.server is None:
            got = room
        else:
            with self.cond:
                if self.own_free:
                    self.own_free = False
                    got = 1
            while got < room:
                try:
                    token = os.read(self.server[0], 1)
                except BlockingIOError:
                    break
                if not token:
                    break
                with self.cond:
                    self.tokens.append(token)
                got += 1
        with self.cond:
            self.used -= room - got
            self.cond.notify_all()
        return got

    def acquire(self, room, patience):
        if self.server is None:
            return room
        deadline = time.time() + patience
        got = 0
        with self.cond:
            if self.own_free:
                self.own_free = False
                got = 1
        while got < room:
            try:
                token = os.read(self.server[0], 1)
            except BlockingIOError:
                token = b""
            if token:
                with self.cond:
                    self.tokens.append(token)
                got += 1
            elif got > 0 and time.time() >= deadline:
                break
            else:
                select.select([self.server[0]], [], [], 1.0)
                with self.cond:
                    if self.own_free:
                        self.own_free = False
                        got += 1
        return got

    def give(self, count):
        with self.cond:
            self.used -= count
            if self.server is not None:
                for _ in range(count):
                    if self.tokens:
                        os.write(self.server[1], self.tokens.pop())
                    else:
                        self.own_free = True
            self.cond.notify_all()


def write_log(test, command, parts):
    with open(test.log, "w") as log:
        log.write(command + "\n")
        for title, text in parts:
            if text:
                log.write(text if text.endswith("\n") else text + "\n")


def read(path):
    if not os.path.exists(path):
        return ""
    with open(path, errors="replace") as handle:
        return handle.read()


def run_group(cmd, log, timeout, env=None, tick=None):
    """Exit status of a command, or "timeout" after its whole process group was killed."""
    proc = subprocess.Popen(cmd, stdout=log, stderr=subprocess.STDOUT, start_new_session=True, env=env)
    deadline = time.time() + timeout
    while True:
        try:
            return proc.wait(timeout=1.0)
        except subprocess.TimeoutExpired:
            pass
        if time.time() > deadline:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return "timeout"
        if tick:
            tick()


class Batch:
    """One compile of the event simulator and a row for each of its tests."""

    def __init__(self, key, tests, out_dir, timeout, compile_timeout):
        self.files, self.top, self.random_init, self.seed, self.timeout = key
        self.tests = tests
        self.dir = os.path.join(out_dir, "batch", "%s-%s" % (self.files.rsplit(".", 1)[0].replace("/", "_"), self.top))
        if self.random_init:
            self.dir += "-init%s" % self.seed
        if self.timeout != timeout:
            self.dir += "-t%d" % self.timeout
        self.compile_timeout = compile_timeout
        self.work = 0.0
        self.held = 1
        self.lanes = 1

    def run(self, budget):
        cores = self.lanes
        os.makedirs(os.path.dirname(self.dir), exist_ok=True)
        subprocess.run(["rm", "-rf", self.dir])
        lanes = self.dir + ".rows"
        with open(lanes, "w") as handle:
            for test in self.tests:
                handle.write("%s --seed %s\n" % (test.args, test.seed))
        cmd = (["poppy", "batch", "--plain", "-f", self.files, "--top", self.top]
               + start_state_options(self.seed, self.random_init)
               + ["--lanes", lanes, "--out", self.dir, "-j", str(cores), "--build-threads", str(cores),
                  "--timeout", str(self.timeout), "--compile-timeout", str(self.compile_timeout)])
        # a row's start is the moment its folder appears
        started = {}
        start = time.time()
        with open(self.dir + ".log", "w") as log:
            proc = subprocess.Popen(cmd, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
            limit = start + self.compile_timeout + self.timeout * (len(self.tests) // cores + 2)
            cpu = {}
            while proc.poll() is None:
                self.note_starts(started)
                live = self.note_cpu(proc.pid, cpu)
                # The batch runs all of its lanes from the start and takes the cores it still
                # lacks as they come free. Once every row has started, idle lanes go back.
                target = self.lanes
                if len(started) == len(self.tests):
                    target = max(1, len(live))
                if self.held < target:
                    self.held += budget.try_take(target - self.held)
                elif self.held > target:
                    budget.give(self.held - target)
                    self.held = target
                if time.time() > limit:
                    os.killpg(proc.pid, signal.SIGKILL)
                time.sleep(0.5)
        self.note_starts(started)

        records = {}
        for line in read(os.path.join(self.dir, "records.txt")).splitlines():
            index, _, record = line.partition(" ")
            if index.isdigit():
                records[int(index)] = record.strip()
        compiled = set()
        for line in read(os.path.join(self.dir, "run.txt")).splitlines():
            match = re.match(r"compiled \d+ for (\d+)", line)
            if match:
                compiled.add(int(match.group(1)))
        compile_failed = not compiled
        for index, test in enumerate(self.tests):
            row = os.path.join(self.dir, "rows", str(index))
            stdout = read(os.path.join(row, "stdout"))
            stderr = read(os.path.join(row, "stderr"))
            record = records.get(index, "")
            match = re.match(r"V EXIT status=(-?\d+)", record)
            if compile_failed:
                test.code = "compile"
            elif match:
                test.code = int(match.group(1))
            elif "timeout" in record:
                test.code = "timeout"
                test.elapsed = self.timeout
            else:
                test.code = record or "no record"
            ends = [os.path.getmtime(os.path.join(row, name)) for name in ("stdout", "stderr")
                    if os.path.exists(os.path.join(row, name))]
            test.cpu = cpu.get(index)
            if index in started and ends and test.code != "timeout":
                test.elapsed = max(0.0, max(ends) - started[index])
            command = " ".join(sim_command(test.files, test.top, test.seed, test.args, test.random_init))
            parts = [("stdout", stdout), ("stderr", stderr)]
            if compile_failed:
                parts.append(("compile", read(self.dir + ".log")))
            parts.append(("record", "row %d of %s: %s" % (index, self.dir, record or "no record")))
            write_log(test, command, parts)

    def note_cpu(self, root, cpu):
        """CPU seconds of each row so far, read from the processes whose output goes to the row's folder."""
        live = set()
        parents = {}
        for entry in os.listdir("/proc"):
            if entry.isdigit():
                try:
                    with open("/proc/%s/stat" % entry) as handle:
                        fields = handle.read().rsplit(")", 1)[1].split()
                    parents[int(entry)] = (int(fields[1]), (int(fields[11]) + int(fields[12])) / TICKS)
                except (OSError, IndexError, ValueError):
                    pass
        for pid, (parent, seconds) in parents.items():
            ancestor = parent
            while ancestor in parents and ancestor != root:
                ancestor = parents[ancestor][0]
            if ancestor != root:
                continue
            try:
                target = os.readlink("/proc/%d/fd/1" % pid)
            except OSError:
                continue
            match = re.search(r"/rows/(\d+)/stdout$", target)
            if match:
                index = int(match.group(1))
                cpu[index] = max(cpu.get(index, 0.0), seconds)
                live.add(index)
        return live

    def note_starts(self, started):
        rows = os.path.join(self.dir, "rows")
        if os.path.isdir(rows):
            now = time.time()
            for name in os.listdir(rows):
                if name.isdigit() and int(name) not in started:
                    started[int(name)] = now


class VerilatorBuild:
    """One Verilator executable of the top-level testbench and the tests that run in it."""

    def __init__(self, build, tests, out_dir, timeout, compile_timeout, script):
        self.build = build
        self.script = script
        self.ports = VERILATOR_BUILDS[build]
        self.tests = tests
        self.root = os.path.dirname(os.path.normpath(out_dir)) or "."
        self.dir = os.path.join(self.root, build)
        self.coverage = os.path.join(self.root, "coverage")
        self.timeout = timeout
        self.compile_timeout = compile_timeout
        self.built = None

    def make(self, jobs, tick):
        os.makedirs(self.dir, exist_ok=True)
        os.makedirs(self.coverage, exist_ok=True)
        log_path = os.path.join(self.dir, "build.log")
        cmd = ["bash", self.script, str(self.ports), self.dir]
        with open(log_path, "w") as log:
            code = run_group(cmd, log, self.compile_timeout, dict(os.environ, VERILATOR_JOBS=str(jobs)), tick)
        self.built = code == 0 and os.access(os.path.join(self.dir, "tb_top"), os.X_OK)
        self.build_log = log_path

    def run_one(self, test):
        data = os.path.join(self.coverage, test.name + ".dat")
        cmd = ([os.path.join(self.dir, "tb_top")] + test.args.split()
               + ["+verilator+seed+" + test.seed, "+verilator+coverage+file+" + data])
        # coverage counts a run only by the data it writes this time
        if os.path.exists(data):
            os.remove(data)
        if not self.built:
            test.code = "build"
            write_log(test, " ".join(cmd), [("build", "build %s failed, see %s" % (self.build, self.build_log))])
            return
        start = time.time()
        with open(test.log, "w") as log:
            log.write(" ".join(cmd) + "\n")
            log.flush()
            test.code = run_group(cmd, log, test.timeout or self.timeout)
        test.elapsed = time.time() - start


def cpu_note(test):
    return " (cpu %.0fs)" % test.cpu if test.cpu is not None else ""


def report(test, known, counts):
    text = read(test.log)
    ok = test.code == 0 and re.search(r"^" + PASS_MARK + r"\s*$", text, re.M) is not None
    if ok:
        counts["passed"] += 1
        note = " (listed as known failure, now passes)" if test.name in known else ""
        print("PASS test/%s %.0fs%s%s" % (test.name, test.elapsed, cpu_note(test), note), flush=True)
    elif test.name in known:
        counts["known"] += 1
        print("KNOWN test/%s exit=%s, listed: %s (%s)" % (test.name, test.code, known[test.name], test.log),
              flush=True)
    else:
        counts["failed"] += 1
        print("FAIL test/%s exit=%s %.0fs (%s)" % (test.name, test.code, test.elapsed, test.log), flush=True)


def load_times(path):
    times = {}
    for line in read(path).splitlines():
        words = line.split()
        if len(words) == 2:
            try:
                times[words[0]] = float(words[1])
            except ValueError:
                pass
    return times


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("manifest")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--compile-timeout", type=int, default=3600)
    parser.add_argument("--only", default="")
    parser.add_argument("--verilator-build", default="dv/top/verilator_build.sh")
    opts = parser.parse_args()

    try:
        tests = load_manifest(opts.manifest)
    except ValueError as error:
        print("FAIL manifest: %s" % error)
        sys.exit(1)
    if opts.only:
        wanted = set(opts.only.split(","))
        missing = wanted - set(test.name for test in tests)
        if missing:
            print("FAIL manifest: no test named %s" % ", ".join(sorted(missing)))
            sys.exit(1)
        tests = [test for test in tests if test.name in wanted]
    if not tests:
        print("FAIL manifest: no tests")
        sys.exit(1)

    os.makedirs(opts.out, exist_ok=True)
    for test in tests:
        test.log = os.path.join(opts.out, test.name + ".log")
    known = load_known(opts.known)
    times_path = os.path.join(opts.out, "times.txt")
    times = load_times(times_path)

    # groups: one compile each
    batches = {}
    builds = {}
    for test in tests:
        if test.build:
            builds.setdefault(test.build, []).append(test)
            continue
        seed = test.seed if test.random_init else ""
        key = (test.files, test.top, test.random_init, seed, test.timeout or opts.timeout)
        batches.setdefault(key, []).append(test)
    sizes = {}
    groups = []
    for key, members in batches.items():
        batch = Batch(key, members, opts.out, opts.timeout, opts.compile_timeout)
        if key[0] not in sizes:
            sizes[key[0]] = max(1, source_size(key[0]))
        # the last run's times where known, else the source size per row, longest first
        cost = {test.name: times.get(test.name, sizes[key[0]] / 1.0e4) for test in members}
        batch.tests.sort(key=lambda test: -cost[test.name])
        batch.work = sum(cost.values())
        groups.append(batch)
    groups.sort(key=lambda batch: -batch.work)
    verilator = [VerilatorBuild(name, members, opts.out, opts.timeout, opts.compile_timeout,
                                opts.verilator_build)
                 for name, members in sorted(builds.items())]

    cores = Cores(max(1, opts.jobs))
    lock = threading.Lock()
    counts = {"passed": 0, "failed": 0, "known": 0}
    remaining = {"work": sum(batch.work for batch in groups)}
    threads = []

    def finish(done):
        with lock:
            for test in done:
                report(test, known, counts)

    def run_batch(batch, count):
        batch.held = count
        batch.lanes = max(count, batch.lanes)
        try:
            batch.run(cores)
        finally:
            cores.give(batch.held)
        finish(batch.tests)

    def run_verilator(build):
        # A build is one long step, so it runs a quarter of the budget in parallel jobs and takes
        # the cores it lacks as they come free.
        jobs = max(1, opts.jobs // 4)
        held = [cores.take(jobs, patience=5.0)]

        def top_up():
            if held[0] < jobs:
                held[0] += cores.try_take(jobs - held[0])

        try:
            build.make(jobs, top_up)
        finally:
            cores.give(held[0])
        runners = []
        for test in build.tests:
            cores.take(1)

            def one(test=test):
                try:
                    build.run_one(test)
                finally:
                    cores.give(1)
                finish([test])

            runner = threading.Thread(target=one)
            runner.start()
            runners.append(runner)
        for runner in runners:
            runner.join()

    def start_batch(batch, limit):
        with lock:
            share = opts.jobs * batch.work / max(remaining["work"], 1e-9)
            remaining["work"] -= batch.work
        batch.lanes = min(len(batch.tests), limit, max(1, int(round(share))))
        count = cores.take(batch.lanes, patience=5.0 if batch.lanes > 1 else 0.0)
        thread = threading.Thread(target=run_batch, args=(batch, count))
        thread.start()
        threads.append(thread)

    # The largest batch starts first, as it keeps its lanes to its end, but leaves each Verilator
    # build its quarter of the budget, since a build and the runs behind it are the longest chain.
    reserve = sum(max(1, opts.jobs // 4) for _ in verilator) if opts.jobs >= 4 else 0
    if groups:
        start_batch(groups[0], max(1, opts.jobs - reserve))
    for build in verilator:
        thread = threading.Thread(target=run_verilator, args=(build,))
        thread.start()
        threads.append(thread)
        time.sleep(0.1)
    for batch in groups[1:]:
        start_batch(batch, opts.jobs)
    for thread in threads:
        thread.join()

    all_times = dict(times)
    for test in tests:
        if test.elapsed:
            all_times[test.name] = test.elapsed
    with open(times_path, "w") as handle:
        for name in sorted(all_times):
            handle.write("%s %.1f\n" % (name, all_times[name]))
    print("tests: %d passed, %d failed, %d known failures" % (counts["passed"], counts["failed"], counts["known"]))
    sys.exit(1 if counts["failed"] else 0)


if __name__ == "__main__":
    main()
