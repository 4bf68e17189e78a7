#!/usr/bin/env python3
"""Run the regression list on the simulators and print one summary line."""

import argparse
import heapq
import itertools
import os
import pathlib
import shlex
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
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


def verilator_build(build, filelist, top, jobs):
    key = (filelist, top)
    with _lock_guard:
        lock = _build_locks.setdefault(key, threading.Lock())
    with lock:
        if key in _build_done:
            return _build_done[key]
        tag = build_tag(filelist, top)
        mdir = build / "verilator" / tag
        cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "--x-assign", "unique", "--x-initial", "unique"] + SPLIT + [
               "-j", str(jobs), "--top-module", top, "-f", filelist, "-Mdir", str(mdir),
               "-o", "sim"]
        log = build / "verilator" / (tag + ".build.log")
        log.parent.mkdir(parents=True, exist_ok=True)
        with open(log, "w") as out:
            rc = subprocess.call(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
        result = (rc == 0, mdir / "sim", log)
        _build_done[key] = result
        return result


def run_one(test, sim, build, timeout, jobs):
    work = build / "runs" / f"{test.name}.{sim}"
    work.mkdir(parents=True, exist_ok=True)
    log = work / "run.log"
    start = time.time()
    env = None
    if sim == "verilator":
        ok, binary, build_log = verilator_build(build, test.filelist, test.top, jobs)
        if not ok:
            return test, sim, False, f"build failed, see {build_log}", time.time() - start
        cmd = [str(binary), f"+verilator+seed+{test.seed}", "+verilator+rand+reset+2"]
        cmd += test.plusargs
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
# The Verilator builds go first, the largest first, each with a share of the cores in
# proportion to its sources. The top's build, which most Verilator runs wait for, thus
# starts at once and never waits behind a run. A build's cores count against --jobs like
# the one core of a run, and the simulator runs fill the cores that the builds leave.
# Verilator runs are queued as their build ends, ahead of the simulator runs still waiting.
BUILD, VERILATOR_RUN, SIM_RUN = range(3)


class Schedule:
    def __init__(self, cores):
        self.free = cores
        self.cond = threading.Condition()
        self.waiting = []
        self.order = itertools.count()
        self.open = 0

    def add(self, priority, cores, work):
        with self.cond:
            heapq.heappush(self.waiting, (priority, next(self.order), cores, work))
            self.open += 1
            self.cond.notify_all()

    def _start(self, cores, work):
        def body():
            try:
                work(cores)
            finally:
                with self.cond:
                    self.free += cores
                    self.open -= 1
                    self.cond.notify_all()
        threading.Thread(target=body, daemon=True).start()

    def run(self):
        with self.cond:
            while self.open:
                while self.waiting and self.free > 0:
                    _, _, cores, work = heapq.heappop(self.waiting)
                    cores = min(cores, self.free)
                    self.free -= cores
                    self._start(cores, work)
                self.cond.wait()


# Builds in the order to start them, largest first, each with its share of the cores. A
# quarter of the cores stays free of the largest build, so the other builds and the simulator
# runs never wait for all of it.
def build_plan(keys, cores):
    sizes = {key: source_size(key[0]) for key in keys}
    total = sum(sizes.values()) or 1
    ordered = sorted(keys, key=lambda key: -sizes[key])
    most = max(1, cores - max(1, cores // 4))
    return [(key, min(most, max(1, round(cores * sizes[key] / total)))) for key in ordered]


def schedule(jobs, build, args, report):
    plan = Schedule(args.jobs)
    tests_of = {}
    for test, sim in jobs:
        if sim == "verilator":
            tests_of.setdefault((test.filelist, test.top), []).append(test)

    def run_work(test, sim):
        def work(cores):
            try:
                result = run_one(test, sim, build, args.timeout, cores)
            except Exception as error:  # a runner fault fails the test, never the summary
                result = (test, sim, False, f"runner error: {error!r}", 0.0)
            report(*result)
        return work

    def build_work(key):
        def work(cores):
            try:
                ok, _, log = verilator_build(build, key[0], key[1], cores)
                reason = f"build failed, see {log}"
            except Exception as error:
                ok, reason = False, f"build failed: {error!r}"
            for test in tests_of[key]:
                if ok:
                    plan.add(VERILATOR_RUN, 1, run_work(test, "verilator"))
                else:
                    report(test, "verilator", False, reason, 0.0)
        return work

    for key, share in build_plan(list(tests_of), args.jobs):
        plan.add(BUILD, share, build_work(key))
    for test, sim in jobs:
        if sim != "verilator":
            plan.add(SIM_RUN, 1, run_work(test, sim))
    plan.run()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=str(ROOT / "dv" / "tests.list"))
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--sim", default="")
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

    def report(test, sim, ok, reason, seconds):
        label = f"{test.name} [{sim}] {seconds:.0f} s"
        with print_lock:
            if ok:
                counts["passed"] += 1
                print(f"PASS  {label}", flush=True)
            elif test.known_failing:
                counts["known"] += 1
                print(f"KNOWN {label}: {reason}", flush=True)
            else:
                counts["failed"] += 1
                print(f"FAIL  {label}: {reason}", flush=True)

    schedule(jobs, build, args, report)

    # Every job must have reported, or the run is not a pass
    missing = len(jobs) - sum(counts.values())
    if missing:
        print(f"FAIL  {missing} jobs ended without a result", flush=True)
        counts["failed"] += missing
    if counts["known"]:
        print(f"{counts['known']} known failing, listed in the README's known issues")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 0 if counts["failed"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
