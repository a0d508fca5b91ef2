#!/usr/bin/env python3
"""Run the simulation tests of a manifest on one budget of cores and report each one."""

import argparse
import math
import os
import re
import select
import signal
import subprocess
import sys
import threading
import time

PASS_MARK = "TEST PASSED"
MISS_MARK = "KNOWN-MISS:"
FIELDS = 8
TOP_BUILDS = {"vlt4": "4", "vlt16": "16"}
UNIT_BUILD = "vlt"
TICKS = os.sysconf("SC_CLK_TCK")

# A chain of simulator rows shares one compile and runs on one core. Rows are packed into chains of
# about this many seconds, so that a compile costs little beside its rows and no chain runs far longer
# than its longest row.
CHAIN_SECONDS = 300.0

# seconds between two readings of the CPU time of a chain's rows
CPU_READ_SECONDS = 5.0

# estimates where the table of expected seconds has no entry
DEFAULT_RUN = 60.0
DEFAULT_COMPILE = 10.0
DEFAULT_BUILD = 60.0
BUILD_CORES = {"vlt4": 2, "vlt16": 4}


class Test:
    def __init__(self, fields):
        (self.name, self.files, self.top, self.seed, self.args, self.random_init, own_timeout,
         self.build) = fields
        self.timeout = int(own_timeout) if own_timeout else None
        self.code = None
        self.elapsed = 0.0
        self.cpu = None
        self.log = None
        self.cost = 0.0


# an error or fatal report of either simulator with the rest of its line, and one of a program's own
ERROR_LINE = re.compile(r"^(?:\[[^\]]*\]\s*)?(?:%Error|%Fatal|ERROR|FATAL)[^:\s]*:\s*(.*)$")
PROGRAM_ERROR = re.compile(r"^\S+: (?:error|fatal): ")
ERROR_SOURCE = re.compile(r"^([^\s:]+):\d+:")
ERROR_COUNT = re.compile(r"(?:^|\s)errors=(\d+)(?:\s|$)")


def load_known(path):
    """Each listed test with the signature line of its known miss and the reason it is kept failing."""
    known = {}
    if not path:
        return known
    if not os.path.exists(path):
        raise ValueError("%s not found" % path)
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|", 2)]
            name = fields[0]
            if not name or " " in name or len(fields) != 3 or not fields[2]:
                raise ValueError("unparsed line, or a test without the signature of its miss: %r" % line)
            if not ERROR_COUNT.search(fields[1]):
                raise ValueError("%s: the signature %r has no error count" % (name, fields[1]))
            if name in known:
                raise ValueError("%s is listed twice" % name)
            known[name] = (fields[1], fields[2])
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
                    or not (fields[7] in ("", UNIT_BUILD) or fields[7] in TOP_BUILDS)):
                raise ValueError("unparsed line: %r" % line)
            test = Test(fields)
            if test.build and test.random_init:
                raise ValueError("%s: a random start state is not available in build %s" % (test.name, test.build))
            if test.build and any(word.startswith("-") for word in test.args.split()):
                raise ValueError("%s: elaboration options are not available in build %s" % (test.name, test.build))
            tests.append(test)
    names = [test.name for test in tests]
    if len(set(names)) != len(names):
        raise ValueError("a test is listed twice")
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


def build_key(test):
    """The Verilator build a test runs in: vlt4, vlt16, or a unit testbench's own."""
    if test.build == UNIT_BUILD:
        return "%s-%s" % (test.files.rsplit(".", 1)[0].replace("/", "_"), test.top)
    return test.build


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
    """A budget of cores shared by every running job.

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
        for text in parts:
            if text:
                log.write(text if text.endswith("\n") else text + "\n")


def read(path):
    if not os.path.exists(path):
        return ""
    with open(path, errors="replace") as handle:
        return handle.read()


def run_group(cmd, log, timeout, env=None, poll=None):
    """Exit status and CPU seconds of a command and its children, or "timeout" once its whole process
    group was killed."""
    proc = subprocess.Popen(cmd, stdout=log, stderr=subprocess.STDOUT, start_new_session=True, env=env)
    deadline = time.time() + timeout
    status = None
    while True:
        pid, raw, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid == proc.pid:
            status = os.waitstatus_to_exitcode(raw)
            break
        if time.time() > deadline:
            os.killpg(proc.pid, signal.SIGKILL)
            pid, raw, usage = os.wait4(proc.pid, 0)
            status = "timeout"
            break
        if poll:
            poll(proc.pid)
        time.sleep(0.5)
    proc.returncode = 0
    return status, usage.ru_utime + usage.ru_stime


class Job:
    cores = 1
    priority = 0.0
    after = None

    def start_note(self):
        return ""


class Chain(Job):
    """Rows of one testbench compiled once by the event simulator and run one after another."""

    def __init__(self, key, tests, out_dir, number, timeout, compile_timeout, compile_cost):
        self.files, self.top, self.random_init, self.seed, self.timeout = key
        self.tests = tests
        name = "%s-%s" % (self.files.rsplit(".", 1)[0].replace("/", "_"), self.top)
        if self.random_init:
            name += "-init%s" % self.seed
        if self.timeout != timeout:
            name += "-t%d" % self.timeout
        self.compile_name = "compile:" + name
        self.dir = os.path.join(out_dir, "batch", "%s-%d" % (name, number))
        self.compile_timeout = compile_timeout
        self.compile_cost = compile_cost
        self.compile_seconds = None
        self.priority = compile_cost + sum(test.cost for test in tests)

    def describe(self):
        return "%s (%d rows)" % (os.path.basename(self.dir), len(self.tests))

    def run(self, cores):
        os.makedirs(os.path.dirname(self.dir), exist_ok=True)
        subprocess.run(["rm", "-rf", self.dir])
        lanes = self.dir + ".rows"
        with open(lanes, "w") as handle:
            for test in self.tests:
                handle.write("%s --seed %s\n" % (test.args, test.seed))
        cmd = (["poppy", "batch", "--plain", "-f", self.files, "--top", self.top]
               + start_state_options(self.seed, self.random_init)
               + ["--lanes", lanes, "--out", self.dir, "-j", "1", "--build-threads", str(cores),
                  "--timeout", str(self.timeout), "--compile-timeout", str(self.compile_timeout)])
        # a row's start is the moment its folder appears
        started = {}
        cpu = {}
        start = time.time()
        limit = self.compile_timeout + self.timeout * len(self.tests) + 60

        # Reading the CPU time of the rows scans every process of the machine. Done at every poll it cost the
        # runner about 3% of the CPU time of make test, so it is done every few seconds, and a row's figure
        # may miss its last seconds.
        cpu_read = [0.0]

        def poll(root):
            self.note_starts(started)
            if time.time() - cpu_read[0] >= CPU_READ_SECONDS:
                cpu_read[0] = time.time()
                self.note_cpu(root, cpu)

        with open(self.dir + ".log", "w") as log:
            run_group(cmd, log, limit, poll=poll)
        self.note_starts(started)
        if 0 in started:
            self.compile_seconds = started[0] - start

        records = {}
        for line in read(os.path.join(self.dir, "records.txt")).splitlines():
            index, _, record = line.partition(" ")
            if index.isdigit():
                records[int(index)] = record.strip()
        compiled = re.search(r"^compiled \d+ for \d+", read(os.path.join(self.dir, "run.txt")), re.M)
        ordered = sorted(started, key=lambda index: started[index])
        for index, test in enumerate(self.tests):
            row = os.path.join(self.dir, "rows", str(index))
            record = records.get(index, "")
            match = re.match(r"V EXIT status=(-?\d+)", record)
            if not compiled:
                test.code = "compile"
            elif match:
                test.code = int(match.group(1))
            elif "timeout" in record:
                test.code = "timeout"
            else:
                test.code = record or "no record"
            ends = [os.path.getmtime(os.path.join(row, name)) for name in ("stdout", "stderr")
                    if os.path.exists(os.path.join(row, name))]
            test.cpu = cpu.get(index)
            if index in started and ends:
                test.elapsed = max(0.0, max(ends) - started[index])
            if test.code == "timeout":
                test.elapsed = self.timeout
            command = " ".join(sim_command(test.files, test.top, test.seed, test.args, test.random_init))
            parts = [read(os.path.join(row, "stdout")), read(os.path.join(row, "stderr"))]
            if not compiled:
                parts.append(read(self.dir + ".log"))
            parts.append("row %d of %s: %s" % (index, self.dir, record or "no record"))
            write_log(test, command, parts)
        return self.tests

    def note_cpu(self, root, cpu):
        """CPU seconds of each row so far, read from the processes whose output goes to the row's folder."""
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

    def note_starts(self, started):
        rows = os.path.join(self.dir, "rows")
        if os.path.isdir(rows):
            now = time.time()
            for name in os.listdir(rows):
                if name.isdigit() and int(name) not in started:
                    started[int(name)] = now


class VerilatorBuild(Job):
    """One Verilator executable, of the top-level testbench or of a unit testbench."""

    def __init__(self, key, test, root, compile_timeout, script, cost, runs):
        self.key = key
        self.files = test.files
        self.top = test.top
        self.script = script
        self.dir = os.path.join(root, key if key in TOP_BUILDS else os.path.join(UNIT_BUILD, key))
        self.compile_timeout = compile_timeout
        self.built = None
        self.cost = cost
        self.cpu = None
        self.runs = runs
        self.cores = BUILD_CORES.get(key, 1)
        self.build_log = os.path.join(self.dir, "build.log")

    def describe(self):
        return "build %s" % self.key

    def set_priority(self, jobs):
        # the build, then its longest run, with its share of the work behind it
        behind = sum(run.test.cost for run in self.runs)
        longest = max([run.test.cost for run in self.runs] + [0.0])
        self.priority = self.cost / self.cores + longest + behind / max(1, jobs)

    def run(self, cores):
        os.makedirs(self.dir, exist_ok=True)
        if self.key in TOP_BUILDS:
            cmd = ["bash", self.script, TOP_BUILDS[self.key], self.dir]
        else:
            cmd = ["bash", self.script, "unit", self.dir, self.files, self.top]
        env = dict(os.environ, VERILATOR_JOBS=str(cores))
        with open(self.build_log, "w") as log:
            code, self.cpu = run_group(cmd, log, self.compile_timeout, env)
        self.built = code == 0 and os.access(os.path.join(self.dir, "tb_top"), os.X_OK)
        return []


class VerilatorRun(Job):
    def __init__(self, test, build, coverage, timeout):
        self.test = test
        self.build = build
        self.after = build
        self.coverage = coverage
        self.timeout = timeout
        self.priority = test.cost

    def describe(self):
        return self.test.name

    def run(self, cores):
        test = self.test
        data = os.path.join(self.coverage, test.name + ".dat")
        cmd = ([os.path.join(self.build.dir, "tb_top")] + test.args.split()
               + ["+verilator+seed+" + test.seed, "+verilator+coverage+file+" + data])
        # coverage counts a run only by the data it writes this time
        if os.path.exists(data):
            os.remove(data)
        if not self.build.built:
            test.code = "build"
            write_log(test, " ".join(cmd), ["build %s failed, see %s" % (self.build.key, self.build.build_log)])
            return [test]
        start = time.time()
        with open(test.log, "w") as log:
            log.write(" ".join(cmd) + "\n")
            log.flush()
            test.code, test.cpu = run_group(cmd, log, test.timeout or self.timeout)
        test.elapsed = time.time() - start
        return [test]


def cpu_note(test):
    return " (cpu %.0fs)" % test.cpu if test.cpu is not None else ""


def testbench_sources(test):
    """Names of the source files beside the test's file list, the testbench's own."""
    folder = os.path.dirname(test.files) or "."
    if not os.path.isdir(folder):
        return set()
    return set(name for name in os.listdir(folder) if name.endswith((".sv", ".svh", ".v")))


def miss_differences(test, text, signature):
    """What a failing run shows beyond the known miss of its signature, empty where it is exactly that miss.

    The signature counts every error the testbench raised. An error reported from any other file, such as
    a bound checker's assertion, or by the simulator itself, is counted by none, so it fails the run.
    """
    differences = []
    if test.code != 1:
        differences.append("exit %s where a failing test ends with 1" % test.code)
    if re.search(r"watchdog: test still running", text):
        differences.append("the watchdog ended it")
    printed = [line.strip()[len(MISS_MARK):].strip() for line in text.splitlines()
               if line.strip().startswith(MISS_MARK)]
    if not printed:
        differences.append("no %s line" % MISS_MARK)
    elif len(printed) > 1:
        differences.append("%d %s lines" % (len(printed), MISS_MARK))
    elif printed[0] != signature:
        differences.append("printed %r where %r is listed" % (printed[0], signature))
    listed_errors = ERROR_COUNT.search(signature).group(1)
    ended = re.findall(r"TEST FAILED with (\d+) errors", text)
    if not ended:
        differences.append("no TEST FAILED line")
    elif ended != [listed_errors]:
        differences.append("TEST FAILED with %s errors where the signature counts %s" %
                           (" and ".join(ended), listed_errors))
    own = testbench_sources(test)
    outside = []
    for line in text.splitlines():
        line = line.strip()
        match = ERROR_LINE.match(line)
        source = ERROR_SOURCE.match(match.group(1)) if match else None
        if PROGRAM_ERROR.match(line) or (match and (not source or os.path.basename(source.group(1)) not in own)):
            outside.append(line)
    if outside:
        differences.append("%d errors that the signature does not count, the first %r" % (len(outside), outside[0]))
    return differences


def report(test, known, counts):
    text = read(test.log)
    ok = test.code == 0 and re.search(r"^" + PASS_MARK + r"\s*$", text, re.M) is not None
    where = test.build or "sim"
    if ok:
        counts["passed"] += 1
        note = " (listed as known failure, now passes)" if test.name in known else ""
        print("PASS test/%s %s %.0fs%s%s" % (test.name, where, test.elapsed, cpu_note(test), note), flush=True)
        return
    if test.name in known:
        signature, reason = known[test.name]
        differences = miss_differences(test, text, signature)
        if not differences:
            counts["known"] += 1
            print("KNOWN test/%s %s, listed: %s (%s)" % (test.name, signature, reason, test.log), flush=True)
            return
        counts["failed"] += 1
        print("FAIL test/%s %s exit=%s %.0fs, not its known miss: %s (%s)" %
              (test.name, where, test.code, test.elapsed, "; ".join(differences), test.log), flush=True)
        return
    counts["failed"] += 1
    print("FAIL test/%s %s exit=%s %.0fs (%s)" % (test.name, where, test.code, test.elapsed, test.log), flush=True)


def load_times(*paths):
    times = {}
    for path in paths:
        for line in read(path).splitlines():
            words = line.split("#", 1)[0].split()
            if len(words) == 2:
                try:
                    times[words[0]] = float(words[1])
                except ValueError:
                    pass
    return times


def pack_chains(key, members, out_dir, opts, compile_cost):
    """Rows of one compile key, longest first, packed into chains of about CHAIN_SECONDS each. A row longer
    than that gets a chain of its own."""
    members.sort(key=lambda test: -test.cost)
    total = sum(test.cost for test in members)
    count = max(1, min(len(members), int(math.ceil(total / CHAIN_SECONDS))))
    loads = [[0.0, []] for _ in range(count)]
    for test in members:
        lightest = min(loads, key=lambda entry: entry[0])
        lightest[0] += test.cost
        lightest[1].append(test)
    return [Chain(key, rows, out_dir, number, opts.timeout, opts.compile_timeout, compile_cost)
            for number, (_, rows) in enumerate(loads)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("manifest")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--compile-timeout", type=int, default=3600)
    parser.add_argument("--only", default="")
    parser.add_argument("--verilator-only", action="store_true", help="only the tests of Verilator builds")
    parser.add_argument("--times", default="dv/test_times.txt", help="expected CPU seconds of each test and build")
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
    if opts.verilator_only:
        tests = [test for test in tests if test.build]
    if not tests:
        print("FAIL manifest: no tests")
        sys.exit(1)

    os.makedirs(opts.out, exist_ok=True)
    root = os.path.dirname(os.path.normpath(opts.out)) or "."
    coverage = os.path.join(root, "coverage")
    os.makedirs(coverage, exist_ok=True)
    try:
        known = load_known(opts.known)
    except ValueError as error:
        print("FAIL known failures: %s" % error)
        sys.exit(1)
    for test in tests:
        test.log = os.path.join(opts.out, test.name + ".log")
    times_path = os.path.join(opts.out, "times.txt")
    times = load_times(opts.times, times_path)
    for test in tests:
        test.cost = times.get(test.name, DEFAULT_RUN)

    # jobs: chains of simulator rows, Verilator builds and the runs behind them
    jobs = []
    groups = {}
    builds = {}
    for test in tests:
        if test.build:
            builds.setdefault(build_key(test), []).append(test)
            continue
        seed = test.seed if test.random_init else ""
        key = (test.files, test.top, test.random_init, seed, test.timeout or opts.timeout)
        groups.setdefault(key, []).append(test)
    for key, members in groups.items():
        probe = Chain(key, [], opts.out, 0, opts.timeout, opts.compile_timeout, 0.0)
        jobs += pack_chains(key, members, opts.out, opts, times.get(probe.compile_name, DEFAULT_COMPILE))
    for key, members in sorted(builds.items()):
        build = VerilatorBuild(key, members[0], root, opts.compile_timeout, opts.verilator_build,
                               times.get("build:" + key, DEFAULT_BUILD), [])
        build.runs = [VerilatorRun(test, build, coverage, opts.timeout) for test in members]
        build.set_priority(opts.jobs)
        jobs.append(build)

    cores = Cores(max(1, opts.jobs))
    cond = threading.Condition()
    ready = list(jobs)
    running = [0]
    counts = {"passed": 0, "failed": 0, "known": 0}
    measured = {}
    threads = []

    def finish(job, held):
        try:
            done = job.run(held)
        finally:
            cores.give(held)
        with cond:
            for test in done:
                report(test, known, counts)
                if test.cpu is not None:
                    measured[test.name] = test.cpu
            if isinstance(job, VerilatorBuild):
                if job.cpu is not None and job.built:
                    measured["build:" + job.key] = job.cpu
                ready.extend(job.runs)
            if isinstance(job, Chain) and job.compile_seconds is not None:
                measured[job.compile_name] = job.compile_seconds
            running[0] -= 1
            cond.notify_all()

    # Longest first: each free core goes to the waiting job with the most work on its path to the end.
    while True:
        with cond:
            while not ready and running[0]:
                cond.wait()
            if not ready:
                break
            ready.sort(key=lambda job: -job.priority)
            job = ready.pop(0)
            running[0] += 1
        held = cores.take(job.cores, patience=30.0 if job.cores > 1 else 0.0)
        thread = threading.Thread(target=finish, args=(job, held))
        thread.start()
        threads.append(thread)
    for thread in threads:
        thread.join()

    all_times = load_times(times_path)
    all_times.update(measured)
    with open(times_path, "w") as handle:
        for name in sorted(all_times):
            handle.write("%s %.1f\n" % (name, all_times[name]))
    print("tests: %d passed, %d failed, %d known failures" % (counts["passed"], counts["failed"], counts["known"]))
    sys.exit(1 if counts["failed"] else 0)


if __name__ == "__main__":
    main()
