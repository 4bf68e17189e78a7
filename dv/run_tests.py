#!/usr/bin/env python3
"""Run the regression list on the simulators and print one summary line."""

import argparse
import heapq
import itertools
import os
import pathlib
import re
import shlex
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT / "dv"))
from jobslots import Slots  # noqa: E402
PASS_MARK = "TEST PASSED"

# Small C++ files, so that the compile of a large testbench spreads over the jobs
SPLIT = ["--output-split", "10000", "--output-split-cfuncs", "1000"]


class Test:
    def __init__(self, fields, known_failing):
        self.name, sims, self.filelist, self.top, seed = fields[:5]
        self.sims = sims.split(",")
        self.seed = int(seed)
        self.plusargs = fields[5:]
        self.known_failing = known_failing


def read_list(path, test_type=Test):
    tests = []
    for raw in path.read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        known_failing = fields[0] == "known-failing"
        if known_failing:
            fields = fields[1:]
        if len(fields) < 5:
            sys.exit(f"{path}: malformed line: {raw}")
        tests.append(test_type(fields, known_failing))
    return tests


def build_tag(filelist, top):
    return top + "_" + filelist.replace("/", "_").replace(".", "_")


# Bytes of source behind a file list, a rough measure of its build time
def source_size(filelist):
    listing = ROOT / filelist
    if not listing.is_file():
        return 0
    total = 0
    for raw in listing.read_text().splitlines():
        words = raw.split("//", 1)[0].split()
        if len(words) == 2 and words[0] == "-f":
            total += source_size(words[1])
        elif len(words) == 1 and not words[0].startswith(("+", "-")):
            path = ROOT / words[0]
            total += path.stat().st_size if path.exists() else 0
    return total


_build_locks = {}
_build_done = {}
_lock_guard = threading.Lock()

VERILATE = ["verilator", "--main", "--exe", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
            "-Wno-style", "--x-assign", "unique", "--x-initial", "unique"] + SPLIT
COVERAGE = ["--coverage-line", "--coverage-user"]


# Verilation runs on one core. The make that compiles its C++ joins the jobserver of the
# slots and takes a token for each further core as they come free. Without slots it runs
# jobs compiles at a time.
def verilator_build(build, filelist, top, jobs, coverage=False, slots=None):
    key = (filelist, top, coverage)
    with _lock_guard:
        lock = _build_locks.setdefault(key, threading.Lock())
    with lock:
        if key in _build_done:
            return _build_done[key]
        tag = build_tag(filelist, top) + ("_cov" if coverage else "")
        mdir = build / "verilator" / tag
        log = build / "verilator" / (tag + ".build.log")
        log.parent.mkdir(parents=True, exist_ok=True)
        verilate = VERILATE + (COVERAGE if coverage else []) + [
            "--top-module", top, "-f", filelist, "-Mdir", str(mdir), "-o", "sim"]
        compile_cmd = ["make", "-C", str(mdir), "-f", f"V{top}.mk"]
        env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS")}
        if slots is not None and slots.makeflags():
            env["MAKEFLAGS"] = slots.makeflags()
        else:
            compile_cmd += ["-j", str(jobs)]
        with open(log, "w") as out:
            rc = subprocess.call(verilate, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
            if rc == 0:
                out.write(" ".join(compile_cmd) + "\n")
                out.flush()
                rc = subprocess.call(compile_cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                     env=env)
        result = (rc == 0, mdir / "sim", log)
        _build_done[key] = result
        return result


def run_one(test, sim, build, timeout, jobs, coverage=False, slots=None):
    work = build / "runs" / f"{test.name}.{sim}"
    work.mkdir(parents=True, exist_ok=True)
    log = work / "run.log"
    start = time.time()
    env = None
    if sim == "verilator":
        ok, binary, build_log = verilator_build(build, test.filelist, test.top, jobs, coverage,
                                                slots)
        if not ok:
            return test, sim, False, f"build failed, see {build_log}", time.time() - start
        cmd = [str(binary), f"+verilator+seed+{test.seed}", "+verilator+rand+reset+2"]
        cmd += test.plusargs
        dat = work / COVERAGE_FILE
        dat.unlink(missing_ok=True)
        if coverage:
            cmd.append(f"+verilator+coverage+file+{dat}")
    else:
        # Any other simulator name is bound to a script of the same name in tools/
        script = ROOT / "tools" / f"{sim}.sh"
        if not script.is_file():
            return test, sim, False, f"no script {script} for simulator {sim}", 0.0
        cmd = ["bash", str(script.relative_to(ROOT)), str(work), test.filelist, test.top,
               str(test.seed)] + test.plusargs
        env = dict(os.environ, SIM_CACHE=str(build / sim / build_tag(test.filelist, test.top)))
    try:
        with open(log, "w") as out:
            out.write(" ".join(shlex.quote(c) for c in cmd) + "\n")
            out.flush()
            rc = subprocess.call(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                 timeout=timeout, env=env)
    except subprocess.TimeoutExpired:
        return test, sim, False, f"wall-clock limit of {timeout} s, see {log}", time.time() - start
    text = log.read_text(errors="replace")
    passed = rc == 0 and PASS_MARK in text
    reason = "" if passed else f"exit {rc}, see {log}"
    return test, sim, passed, reason, time.time() - start


# SCHEDULE
# The Verilator builds go first, the largest first, because most Verilator runs wait for the
# top's build. Each run needs one core, and the runs go longest first by the times of the
# last run in the same build folder. A run with no time goes ahead of those with one: the
# Verilator leg first, then the larger testbench and the longer watchdog.
DURATIONS = "durations.tsv"
RESULTS = "results.tsv"
SUMMARY = "summary.txt"
COVERAGE_FILE = "coverage.dat"
WATCHDOG = re.compile(r"\+(?:CYCLES|cycles)=(\d+)")


class Schedule:
    def __init__(self, slots):
        self.slots = slots
        self.cond = threading.Condition()
        self.waiting = []
        self.order = itertools.count()
        self.open = 0

    def add(self, priority, work):
        with self.cond:
            heapq.heappush(self.waiting, (priority, next(self.order), work))
            self.open += 1
            self.cond.notify_all()

    def _start(self, work):
        def body():
            try:
                work()
            finally:
                self.slots.give(1)
                with self.cond:
                    self.open -= 1
                    self.cond.notify_all()
        threading.Thread(target=body, daemon=True).start()

    # A core is taken before the job is chosen, so that a job queued while the core was
    # awaited can still go first.
    def run(self):
        while True:
            with self.cond:
                while self.open and not self.waiting:
                    self.cond.wait()
                if not self.open:
                    return
            self.slots.take(1)
            with self.cond:
                if not self.waiting:
                    self.slots.give(1)
                    continue
                _, _, work = heapq.heappop(self.waiting)
            self._start(work)


def read_durations(path):
    known = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            fields = line.split("\t")
            if len(fields) == 3:
                known[(fields[0], fields[1])] = float(fields[2])
    return known


def run_priority(test, sim, order, known):
    seconds = known.get((test.name, sim))
    if seconds is not None:
        return (1, -seconds, order)
    watchdog = max([int(m[1]) for m in map(WATCHDOG.fullmatch, test.plusargs) if m] or [0])
    return (0, sim != "verilator", -source_size(test.filelist), -watchdog, order)


def schedule(jobs, build, args, report, report_build, slots):
    plan = Schedule(slots)
    known = read_durations(build / DURATIONS)
    order = {job: index for index, job in enumerate(jobs)}
    tests_of = {}
    for test, sim in jobs:
        if sim == "verilator":
            tests_of.setdefault((test.filelist, test.top), []).append(test)
    for extra in args.build_also:
        filelist, _, top = extra.partition(":")
        tests_of.setdefault((filelist, top), [])

    def run_work(test, sim):
        def work():
            try:
                result = run_one(test, sim, build, args.timeout, args.jobs, args.coverage, slots)
            except Exception as error:  # a runner fault fails the test, never the summary
                result = (test, sim, False, f"runner error: {error!r}", 0.0)
            report(*result)
        return work

    def build_work(key):
        def work():
            try:
                ok, _, log = verilator_build(build, key[0], key[1], args.jobs, args.coverage,
                                             slots)
                reason = f"build failed, see {log}"
            except Exception as error:
                ok, reason = False, f"build failed: {error!r}"
            if not ok and not tests_of[key]:
                report_build(key, reason)
            for test in tests_of[key]:
                if ok:
                    plan.add((1,) + run_priority(test, "verilator", order[(test, "verilator")],
                                                 known), run_work(test, "verilator"))
                else:
                    report(test, "verilator", False, reason, 0.0)
        return work

    for key in sorted(tests_of, key=lambda key: -source_size(key[0])):
        plan.add((0,), build_work(key))
    for test, sim in jobs:
        if sim != "verilator":
            plan.add((1,) + run_priority(test, sim, order[(test, sim)], known),
                     run_work(test, sim))
    plan.run()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=str(ROOT / "dv" / "tests.list"))
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--sim", default="")
    parser.add_argument("--build-also", nargs="*", default=[], metavar="FILELIST:TOP",
                        help="Verilator builds that no test of this run needs")
    parser.add_argument("--coverage", action="store_true",
                        help="build the Verilator leg with line and user coverage and keep "
                             "each run's coverage file")
    args = parser.parse_args()
    if args.jobs < 1:
        parser.error("--jobs must be 1 or more")

    build = pathlib.Path(args.build).resolve()
    tests = read_list(pathlib.Path(args.list))
    if args.only:
        tests = [t for t in tests if t.name in args.only]
    jobs = []
    for test in tests:
        for sim in test.sims:
            if args.sim and sim != args.sim:
                continue
            jobs.append((test, sim))
    if not jobs:
        print("no test selected")
        return 1

    counts = {"passed": 0, "failed": 0, "known": 0}
    print_lock = threading.Lock()
    build.mkdir(parents=True, exist_ok=True)
    (build / RESULTS).unlink(missing_ok=True)
    (build / SUMMARY).unlink(missing_ok=True)
    durations = read_durations(build / DURATIONS)
    results = []

    def report(test, sim, ok, reason, seconds):
        label = f"{test.name} [{sim}] {seconds:.0f} s"
        with print_lock:
            verdict = "PASS" if ok else "KNOWN" if test.known_failing else "FAIL"
            results.append(f"{test.name}\t{sim}\t{verdict}\t{seconds:.0f}")
            if seconds > 0:
                durations[(test.name, sim)] = seconds
            if ok:
                counts["passed"] += 1
                print(f"PASS  {label}", flush=True)
            elif test.known_failing:
                counts["known"] += 1
                print(f"KNOWN {label}: {reason}", flush=True)
            else:
                counts["failed"] += 1
                print(f"FAIL  {label}: {reason}", flush=True)

    # A build of --build-also that fails counts as a failed job
    build_failures = []

    def report_build(key, reason):
        with print_lock:
            build_failures.append(key)
            print(f"FAIL  build of {key[1]} ({key[0]}): {reason}", flush=True)

    slots = Slots(args.jobs)
    try:
        schedule(jobs, build, args, report, report_build, slots)
    finally:
        slots.close()
    (build / DURATIONS).write_text("".join(f"{name}\t{sim}\t{seconds:.1f}\n"
                                           for (name, sim), seconds in sorted(durations.items())))
    coverage = "on" if args.coverage else "off"
    (build / RESULTS).write_text(f"# coverage {coverage}\n" + "\n".join(sorted(results)) + "\n")

    # Every job must have reported, or the run is not a pass
    missing = len(jobs) - sum(counts.values())
    if missing:
        print(f"FAIL  {missing} jobs ended without a result", flush=True)
        counts["failed"] += missing
    counts["failed"] += len(build_failures)
    if counts["known"]:
        print(f"{counts['known']} known failing, listed in the README's known issues")
    summary = f"{counts['passed']} passed, {counts['failed']} failed"
    (build / SUMMARY).write_text(summary + "\n")
    print(summary)
    return 0 if counts["failed"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
