#!/usr/bin/env python3
"""Run the tests of a test list in the simulator and in Verilator, in parallel."""

import argparse
import hashlib
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

SIMULATORS = ("sim", "verilator")
VERDICT = re.compile(r"^\s*(\d+) passed, (\d+) failed\s*$")
RUN_TIMEOUT = 600
# The top-level model took over 30 minutes to build at a load average near 90.
BUILD_TIMEOUT = 3600

# The C++ is compiled at -O1, which builds large models faster than the
# compiler's default -Os.
VERILATOR_BUILD = [
    "verilator", "--binary", "--timing", "--assert", "-O3",
    "--x-assign", "unique", "--x-initial", "unique",
    "-MAKEFLAGS", "OPT_FAST=-O1",
]
VERILATOR_RUN = ["+verilator+rand+reset+2"]

# COVERAGE
# With --coverage, Verilator builds carry line, branch and covergroup points
# and every Verilator run writes its own data file beside its log.
# The slow code (constructors, initial values and the tables of coverage
# points, 63 MB of the 159 MB of C++ at the top level) is compiled at -O0,
# and the rest keeps the plain build's -O1. Verilator groups the C++ into one
# file per build job, so a change of BUILD_JOBS rebuilds the whole model.
VERILATOR_COVERAGE = [
    "--coverage-line", "--coverage-user",
    "--output-split", "20000", "--output-split-cfuncs", "2000",
    "-MAKEFLAGS", "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_GLOBAL=-O0",
]
# A coverage build compiled about 2.5 times as long as a plain one.
COVERAGE_BUILD_TIMEOUT = 3 * BUILD_TIMEOUT

# BUILD FOLDERS
# Once its model starts, a build folder keeps only the model and its build
# log, where the coverage report reads the build time. The objects, C++ and
# precompiled headers are deleted, because they take 150 MB to 450 MB a build
# and the test list has over thirty builds. A later run then builds even an
# unchanged model again in full, which --keep-builds avoids.
BUILD_KEPT = ("sim", "build.log")
MODEL_STARTS = re.compile(r"Version: Verilator")


def coverage_file(log):
    return log[:-len(".log")] + ".dat"

# Outcomes of one run. Only FAIL means the testbench itself saw the fault.
PASS, FAIL, BUILD, TIMEOUT, CRASH, NO_VERDICT, NO_START = (
    "PASS", "FAIL", "BUILD ERROR", "TIMEOUT", "CRASH", "NO VERDICT", "CANNOT START")
NOT_STARTED = "not started"


class Test:
    def __init__(self, fields, where, root):
        if len(fields) < 5:
            raise ValueError(f"{where}: expected name, files, top, seeds and simulators")
        self.name, files, self.top, seeds, sims = fields[:5]
        folder = os.path.isdir(os.path.join(root, files)) or files.endswith("/")
        self.files = os.path.join(files, "files.f") if folder else files
        try:
            self.seeds = [int(seed) for seed in seeds.split(",")]
        except ValueError:
            raise ValueError(f"{where}: bad seed list '{seeds}'") from None
        self.sims = list(SIMULATORS) if sims == "both" else sims.split(",")
        for sim in self.sims:
            if sim not in SIMULATORS:
                raise ValueError(f"{where}: unknown simulator '{sim}'")
        self.timeout = RUN_TIMEOUT
        self.compile = {sim: [] for sim in SIMULATORS}
        self.plusargs = {sim: [] for sim in SIMULATORS}
        for option in fields[5:]:
            targets = SIMULATORS
            prefix, colon, rest = option.partition(":")
            if colon and prefix in SIMULATORS:
                targets, option = (prefix,), rest
            if option.startswith("timeout="):
                self.timeout = int(option.split("=", 1)[1])
                continue
            if option.startswith("threads="):
                self.compile["verilator"] += ["--threads", option.split("=", 1)[1]]
                continue
            runtime = option.startswith("+") and not option.startswith(("+define+", "+incdir+"))
            for sim in targets:
                (self.plusargs if runtime else self.compile)[sim].append(option)


def read_list(path, root):
    tests = []
    top_options = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#", 1)[0].split()
            if fields and fields[0] == "options":
                if len(fields) < 3:
                    raise ValueError(f"{path}:{number}: expected options, top and options")
                top_options.setdefault(fields[1], []).extend(fields[2:])
            elif fields:
                if len(fields) >= 5:
                    fields = fields[:5] + top_options.get(fields[2], []) + fields[5:]
                tests.append(Test(fields, f"{path}:{number}", root))
    names = [test.name for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        raise ValueError(f"{path}: tests listed twice: {', '.join(duplicates)}")
    return tests


# KNOWN ISSUES
KNOWN_OUTCOMES = {outcome.lower().replace(" ", "-"): outcome
                  for outcome in (FAIL, BUILD, TIMEOUT, CRASH, NO_VERDICT, NO_START)}


class Known:
    def __init__(self, fields, where):
        self.name, self.sim, seed, outcome, self.reason = fields
        self.where = where
        if self.sim not in SIMULATORS + ("*", "formal"):
            raise ValueError(f"{where}: unknown simulator '{self.sim}'")
        if seed == "*":
            self.seed = None
        elif seed.isdigit():
            self.seed = int(seed)
        else:
            raise ValueError(f"{where}: bad seed '{seed}'")
        if outcome != "*" and outcome not in KNOWN_OUTCOMES:
            raise ValueError(f"{where}: unknown outcome '{outcome}'")
        self.outcome = KNOWN_OUTCOMES.get(outcome)
        if (self.sim == "formal") != self.name.startswith("formal-"):
            raise ValueError(f"{where}: a proof is named formal-FILE-TASK and has simulator formal")
        if self.sim == "formal" and (seed != "*" or outcome != "*"):
            raise ValueError(f"{where}: a proof has '*' for seed and outcome")

    def matches(self, name, sim, seed, outcome=None):
        """Whether the line names this run. Without an outcome, whatever the
        outcome."""
        return (self.name == name and self.sim in ("*", sim) and self.seed in (None, seed)
                and (outcome is None or self.outcome in (None, outcome)))

    def key(self):
        return " ".join([self.name, self.sim, "*" if self.seed is None else str(self.seed),
                         "*" if self.outcome is None else self.outcome.lower().replace(" ", "-")])


def read_known(path):
    known = []
    if path and os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                fields = line.split("#", 1)[0].strip().split(None, 4)
                where = f"{os.path.normpath(path)}:{number}"
                if not fields:
                    continue
                if len(fields) < 5:
                    raise ValueError(f"{where}: expected name, simulator, seed, outcome and reason")
                known.append(Known(fields, where))
    return known


def proof_exists(name, root):
    """Whether formal-FILE-TASK names a task of formal/FILE.sby."""
    file, _, task = name[len("formal-"):].partition("-")
    path = os.path.join(root, "formal", file + ".sby")
    if not task or not os.path.exists(path):
        return False
    tasks, section = set(), None
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line.startswith("["):
                section = line
            elif line and section == "[tasks]":
                tasks.update(line.split())
    return task in tasks


def run_logged(command, log, timeout, cwd):
    """Run a command with its output in log. Returns the exit code, or None on a
    time-out, and the processor seconds that the command and its children used."""
    with open(log, "w") as out:
        out.write("$ " + shlex.join(command) + "\n")
        out.flush()
        try:
            process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, cwd=cwd, start_new_session=True)
        except OSError as error:
            out.write(f"cannot start: {error}\n")
            return NOT_STARTED, 0.0
        # The run is reaped here rather than by Popen, so that its own
        # processor time is known on a shared machine.
        deadline = time.monotonic() + timeout
        pause = 0.05
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                return process.returncode, usage.ru_utime + usage.ru_stime
            if time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                _, _, usage = os.wait4(process.pid, 0)
                process.returncode = -signal.SIGKILL
                out.write(f"\nwall-clock limit of {timeout} s reached\n")
                return None, usage.ru_utime + usage.ru_stime
            time.sleep(pause)
            pause = min(1.0, pause * 2)


def folder_bytes(path):
    total = 0
    for base, _, names in os.walk(path):
        for name in names:
            try:
                total += os.lstat(os.path.join(base, name)).st_size
            except OSError:
                pass
    return total


def model_starts(binary, folder):
    """Whether the model loads and reads its command line. It prints its version
    and stops with exit code 1."""
    try:
        probe = subprocess.run([binary, "+verilator+version"], cwd=folder, timeout=60,
                               stdin=subprocess.DEVNULL, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, errors="replace")
    except (OSError, subprocess.TimeoutExpired):
        return False
    return bool(MODEL_STARTS.search(probe.stdout))


def trim_build(folder):
    """Delete all but BUILD_KEPT from a build folder. Returns the bytes before
    and after."""
    before = folder_bytes(folder)
    for name in os.listdir(folder):
        if name in BUILD_KEPT:
            continue
        path = os.path.join(folder, name)
        if os.path.isdir(path) and not os.path.islink(path):
            shutil.rmtree(path)
        else:
            os.remove(path)
    return before, folder_bytes(folder)


def verdict(log):
    found = None
    with open(log, errors="replace") as handle:
        for line in handle:
            match = VERDICT.match(line)
            if match:
                found = (int(match.group(1)), int(match.group(2)))
    return found


class Runner:
    def __init__(self, args):
        self.root = os.path.abspath(args.root)
        self.out = os.path.abspath(args.out)
        self.jobs = args.jobs
        self.sim_command = shlex.split(os.environ.get("HEM_SIM_CMD", ""))
        self.sim_started = os.environ.get("HEM_SIM_STARTED", "")
        # Options that let the simulator keep its compiled design in a folder
        # between runs, with {cache} for the folder. Used only when the run
        # names a folder, so that copies of the tree do not each fill one.
        self.sim_cache = shlex.split(os.environ.get("HEM_SIM_CACHE", "")) if args.sim_cache else []
        self.sim_cache_dir = os.path.abspath(args.sim_cache) if args.sim_cache else ""
        self.builds = {}
        self.lock = threading.Lock()
        self.build_jobs = str(args.build_jobs or max(1, min(4, self.jobs)))
        self.sim_threads = str(args.sim_threads)
        self.coverage = args.coverage
        self.keep_builds = args.keep_builds

    def tool_missing(self, sim):
        if sim == "sim":
            if not self.sim_command:
                return "HEM_SIM_CMD is not set (the make include gives it)"
            program = self.sim_command[0]
        else:
            program = "verilator"
        return None if shutil.which(program) else f"{program} not found"

    def verilator_build(self, test):
        """Build once per sources, top and options, so that tests which differ only
        in their run options share one build. Verilator's own make keeps what has
        not changed."""
        key = (test.files, test.top, tuple(test.compile["verilator"]), self.coverage)
        with self.lock:
            entry = self.builds.setdefault(key, [threading.Lock(), None])
            name = hashlib.sha1(repr(key).encode()).hexdigest()[:12]
        with entry[0]:
            if entry[1] is None:
                folder = os.path.join(self.out, "verilator-builds", name)
                os.makedirs(folder, exist_ok=True)
                log = os.path.join(folder, "build.log")
                command = VERILATOR_BUILD + [
                    "--build-jobs", self.build_jobs, "-Mdir", folder,
                    "--top-module", test.top, "-o", "sim", "-f", test.files,
                ] + test.compile["verilator"]
                if self.coverage:
                    command += VERILATOR_COVERAGE
                limit = COVERAGE_BUILD_TIMEOUT if self.coverage else BUILD_TIMEOUT
                started = time.monotonic()
                code, used = run_logged(command, log, limit, self.root)
                with open(log, "a") as out:
                    out.write(f"build took {time.monotonic() - started:.0f} s, "
                              f"processor {used:.0f} s\n")
                binary = os.path.join(folder, "sim")
                if code == 0 and not self.keep_builds:
                    self.trim(folder, binary, log)
                entry[1] = (code == 0, binary if code == 0 else log)
            return entry[1]

    def trim(self, folder, binary, log):
        """Trim a build folder whose model starts. The folder of a model that
        does not start is kept whole, and its runs report the fault."""
        if not model_starts(binary, folder):
            with open(log, "a") as out:
                out.write("the model did not print its version, so the build folder is kept\n")
            return
        try:
            before, after = trim_build(folder)
        except OSError as error:
            with open(log, "a") as out:
                out.write(f"the build folder was not trimmed: {error}\n")
            return
        with open(log, "a") as out:
            out.write(f"build folder trimmed from {before / 2**20:.0f} MB to {after / 2**20:.0f} MB\n")

    def run(self, test, sim, seed):
        start = time.monotonic()
        folder = os.path.join(self.out, test.name)
        os.makedirs(folder, exist_ok=True)
        log = os.path.join(folder, f"{sim}-seed{seed}.log")
        missing = self.tool_missing(sim)
        if missing:
            with open(log, "w") as handle:
                handle.write(missing + "\n")
            return NO_START, missing, log, time.monotonic() - start

        if not os.path.exists(os.path.join(self.root, test.files)):
            with open(log, "w") as handle:
                handle.write(f"file list {test.files} not found\n")
            return NO_START, f"file list {test.files} not found", log, time.monotonic() - start

        status = os.path.join(folder, f"{sim}-seed{seed}.status")
        if sim == "verilator":
            built, binary = self.verilator_build(test)
            if not built:
                return BUILD, "see " + os.path.relpath(binary), log, time.monotonic() - start
            command = [binary, f"+verilator+seed+{seed}"] + VERILATOR_RUN + test.plusargs[sim]
            # A Verilator model buffers what it prints to a file until it
            # ends, so its output is taken line by line to be readable while
            # a long run goes on.
            if shutil.which("stdbuf"):
                command = ["stdbuf", "-oL"] + command
            if self.coverage:
                if os.path.exists(coverage_file(log)):
                    os.remove(coverage_file(log))
                command.append("+verilator+coverage+file+" + coverage_file(log))
        else:
            fill = {"files": test.files, "top": test.top, "seed": str(seed), "status": status,
                    "threads": self.sim_threads}
            command = [word.format(**fill) for word in self.sim_command]
            if self.sim_cache:
                os.makedirs(self.sim_cache_dir, exist_ok=True)
                command += [word.format(cache=self.sim_cache_dir) for word in self.sim_cache]
            command += test.compile[sim] + test.plusargs[sim]
            if os.path.exists(status):
                os.remove(status)

        code, used = run_logged(command, log, test.timeout, self.root)
        elapsed = time.monotonic() - start
        with open(log, "a") as out:
            out.write(f"run took {elapsed:.1f} s, processor {used:.1f} s\n")
        if code is None:
            return TIMEOUT, f"after {test.timeout} s", log, elapsed
        if code == NOT_STARTED:
            return NO_START, "see log", log, elapsed
        if code < 0:
            return CRASH, f"signal {-code}", log, elapsed
        if sim == "sim" and self.sim_started and "{status}" in " ".join(self.sim_command):
            text = open(status).read() if os.path.exists(status) else ""
            if not re.search(self.sim_started, text, re.MULTILINE):
                return BUILD, "the simulator did not start the run", log, elapsed
        counts = verdict(log)
        if code != 0:
            return FAIL, f"exit code {code}", log, elapsed
        if counts is None:
            return NO_VERDICT, "no 'N passed, N failed' line", log, elapsed
        if counts[1] != 0 or counts[0] == 0:
            return FAIL, f"{counts[0]} passed, {counts[1]} failed", log, elapsed
        return PASS, f"{counts[0]} checks", log, elapsed


def read_lengths(path):
    """Seconds each run took, from a results file of an earlier run."""
    lengths = {}
    if not path or not os.path.exists(path):
        return lengths
    with open(path) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if len(fields) >= 5 and fields[3] == PASS:
                try:
                    lengths[(fields[0], fields[1], int(fields[2]))] = float(fields[4])
                except ValueError:
                    continue
    return lengths


class Queue:
    """Runs in order of length, each handed out once it can start."""

    def __init__(self, runs, runner):
        self.pending = list(runs)
        self.runner = runner
        self.built = set()
        self.ready = threading.Condition()

    @staticmethod
    def key(test):
        return (test.files, test.top, tuple(test.compile["verilator"]))

    def build(self, test):
        try:
            self.runner.verilator_build(test)
        finally:
            with self.ready:
                self.built.add(self.key(test))
                self.ready.notify_all()

    def run_next(self):
        with self.ready:
            while True:
                for index, (test, sim, seed) in enumerate(self.pending):
                    if sim != "verilator" or self.key(test) in self.built:
                        run = self.pending.pop(index)
                        break
                else:
                    self.ready.wait()
                    continue
                break
        try:
            return run, self.runner.run(*run)
        except Exception as error:
            raise RuntimeError(str(error), run) from error


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--other-list", action="append", default=[],
                        help="another test list whose runs the known issues may name")
    parser.add_argument("--dry-run", action="store_true",
                        help="print every run and the known issue that names it, and run nothing")
    parser.add_argument("--root", default=".", help="tree to run in; paths in the lists count from it")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--only", action="append", help="run only these tests")
    parser.add_argument("--build-jobs", type=int,
                        help="compile jobs of each Verilator build (the lesser of 4 and --jobs)")
    parser.add_argument("--results", help="write one line per run: test, simulator, seed, outcome")
    parser.add_argument("--simulator", action="append", choices=SIMULATORS,
                        help="run only in these simulators")
    parser.add_argument("--sim-threads", type=int, default=1,
                        help="threads of each simulator run (1); the runs at once share the processors")
    parser.add_argument("--sim-cache", metavar="DIR",
                        help="let the simulator keep its compiled designs in DIR between runs")
    parser.add_argument("--coverage", action="store_true",
                        help="build Verilator with coverage and write a data file per run")
    parser.add_argument("--keep-builds", action="store_true",
                        help="keep the objects and generated C++ of each Verilator build")
    parser.add_argument("--coverage-seeds", choices=("all", "first"), default="all",
                        help="with --coverage, run each test at all its seeds or at its first only")
    args = parser.parse_args()

    try:
        tests = read_list(os.path.join(args.root, args.list), args.root)
        known = read_known(os.path.join(args.root, args.known))
        others = [test for path in args.other_list
                  for test in read_list(os.path.join(args.root, path), args.root)]
    except (OSError, ValueError) as error:
        print(f"error: {error}")
        print("0 passed, 1 failed")
        return 1
    # A known issue that names no run of any list, or no proof, fails the target.
    every_run = [(test.name, sim, seed) for test in tests + others
                 for sim in test.sims for seed in test.seeds]
    stale = [item for item in known
             if not (proof_exists(item.name, args.root) if item.sim == "formal"
                     else any(item.matches(*run) for run in every_run))]
    for item in stale:
        missing = "no task of its .sby file" if item.sim == "formal" else "no run of the test lists"
        print(f"error: {item.where}: '{item.key()}' names {missing}")

    if args.only:
        unknown = set(args.only) - {test.name for test in tests}
        if unknown:
            print(f"error: not in the test list: {', '.join(sorted(unknown))}")
            print("0 passed, 1 failed")
            return 1
        tests = [test for test in tests if test.name in args.only]

    runner = Runner(args)
    runs = [(test, sim, seed) for test in tests for sim in test.sims for seed in test.seeds
            if not args.simulator or sim in args.simulator]
    if args.coverage and args.coverage_seeds == "first":
        runs = [run for run in runs if run[2] == run[0].seeds[0]]
    lengths = read_lengths(args.results)

    if args.dry_run:
        for test, sim, seed in runs:
            lines = [item for item in known if item.matches(test.name, sim, seed)]
            excuse = "; ".join(f"{item.key()} ({item.where})" for item in lines) or "-"
            print(f"{test.name} {sim} seed {seed}: {excuse}")
        print(f"{len(runs)} runs, {len(stale)} known issues naming no run")
        return 1 if stale else 0

    # Verilator builds start at once on their own threads, the largest first.
    # A worker takes the longest run that can start now: a simulator run, or
    # a Verilator run whose build has ended. Lengths come from the last
    # results file where it has the run, else from the run's time limit.
    builds = {}
    for test, sim, _ in runs:
        if sim == "verilator":
            key = (test.files, test.top, tuple(test.compile["verilator"]), runner.coverage)
            builds.setdefault(key, [test, 0])[1] += 1
    order = sorted(builds.values(), key=lambda entry: -entry[1])
    # At equal lengths the first seed of every test comes before any second
    # seed, so that a run cut short has still run each test once.
    runs.sort(key=lambda run: (-lengths.get((run[0].name, run[1], run[2]), run[0].timeout),
                               run[0].seeds.index(run[2])))
    queue = Queue(runs, runner)

    counts = {"passed": 0, "failed": len(stale), "known": 0}
    results = []
    # Half the jobs build at once. A unit build spends most of its time in
    # Verilator itself and one or two compiles, so two at a time left the
    # last of some thirty builds waiting long after the top-level one.
    build_workers = max(2, args.jobs // 2)
    with concurrent.futures.ThreadPoolExecutor(max_workers=build_workers) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, _ in order:
            build_pool.submit(queue.build, test)
        futures = {pool.submit(queue.run_next): None for _ in runs}
        for future in concurrent.futures.as_completed(futures):
            try:
                (test, sim, seed), (outcome, detail, log, elapsed) = future.result()
            except Exception as error:  # a crash of the runner itself still counts
                (test, sim, seed), (outcome, detail, log, elapsed) = \
                    error.args[1], (NO_START, f"runner error: {error.args[0]}", "-", 0.0)
            listed = [item for item in known if item.matches(test.name, sim, seed)]
            excused = [item for item in listed if item.matches(test.name, sim, seed, outcome)]
            if outcome == PASS:
                counts["passed"] += 1
                label = "PASS (listed as a known issue)" if listed else "PASS"
                if listed:
                    detail = f"{detail}; listed at {listed[0].where}"
            elif excused:
                counts["known"] += 1
                label = f"KNOWN {outcome}"
                detail = f"{detail}; known issue {excused[0].where}: {excused[0].reason}"
            else:
                counts["failed"] += 1
                label = outcome
                if listed:
                    detail = f"{detail}; {listed[0].where} names another outcome"
            results.append((test.name, sim, seed, outcome, elapsed))
            log_name = os.path.relpath(log) if log != "-" else log
            print(f"{label:<14} {test.name} {sim} seed {seed} ({elapsed:.1f} s) {detail} [{log_name}]",
                  flush=True)

    if args.results:
        with open(args.results, "w") as handle:
            for name, sim, seed, outcome, elapsed in sorted(results):
                handle.write(f"{name}\t{sim}\t{seed}\t{outcome}\t{elapsed:.0f}\n")

    if not runs:
        print("error: the test list holds no test run")
    print(f"{counts['known']} known failing")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 0 if runs and counts["failed"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
