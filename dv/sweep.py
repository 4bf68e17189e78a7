#!/usr/bin/env python3
"""Rerun top-level tests of the regression list on the simulator at other seeds."""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

sys.dont_write_bytecode = True
from run_tests import read_list  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parent.parent
PASS_MARK = "TEST PASSED"
SIM = "sim"
SEED_ARG = "+SEED="
RUNNING = set()
STOPPING = []
ERROR_LINE = re.compile(r"\b(ERROR|FATAL|Error|Fatal)\b|assertion|failed", re.IGNORECASE)


class Test:
    def __init__(self, fields, known_failing):
        self.name, sims, self.filelist, self.top, _ = fields[:5]
        self.sims = sims.split(",")
        self.plusargs = fields[5:]
        self.known_failing = known_failing

    def seeded(self):
        return any(arg.startswith(SEED_ARG) for arg in self.plusargs)

    def plusargs_at(self, seed):
        return [SEED_ARG + str(seed) if arg.startswith(SEED_ARG) else arg
                for arg in self.plusargs]


def parse_seeds(text):
    seeds = []
    for part in text.replace(",", " ").split():
        if "-" in part:
            first, last = part.split("-", 1)
            seeds.extend(range(int(first), int(last) + 1))
        else:
            seeds.append(int(part))
    if not seeds:
        sys.exit(f"no seed in '{text}'")
    return list(dict.fromkeys(seeds))


# SOURCE SNAPSHOT
# Every run simulates a copy of the tree taken at the start, so that edits and merges made
# during a sweep never mix into it. A stored result is reused only for the same simulated
# files and the same command, so a restarted sweep never reports a pass of an older design.
# Documents, the list, this script and Python's byte code are not simulated and leave stored
# results valid.
UNSIMULATED = ("doc/*", "*.md", "*.rst", "Makefile", "dv/sweep.py", "dv/tests.list",
               "*__pycache__/*")


def snapshot(build):
    names = subprocess.run(["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"],
                           cwd=ROOT, check=True, capture_output=True).stdout.split(b"\0")
    files = {}
    whole = hashlib.sha1()
    simulated = hashlib.sha1()
    for name in sorted(n.decode() for n in names if n):
        path = ROOT / name
        if path.is_file():
            files[name] = path.read_bytes()
            entry = name.encode() + b"\0" + files[name]
            whole.update(entry)
            if not any(fnmatch.fnmatchcase(name, pattern) for pattern in UNSIMULATED):
                simulated.update(entry)
    source = build / "src" / whole.hexdigest()[:12]
    if not (source / ".complete").is_file():
        shutil.rmtree(source, ignore_errors=True)
        for name, data in files.items():
            (source / name).parent.mkdir(parents=True, exist_ok=True)
            (source / name).write_bytes(data)
        (source / ".complete").write_text(whole.hexdigest() + "\n")
    return simulated.hexdigest(), source


def first_error(text):
    lines = text.splitlines()[1:]
    for line in lines:
        if ERROR_LINE.search(line):
            return line.strip()
    tail = [line.strip() for line in lines if line.strip()]
    return tail[-1] if tail else "empty log"


def read_result(path):
    fields = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            key, _, value = line.partition(" ")
            fields[key] = value
    return fields


def stop_group(process):
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass
    process.wait()


# ONE RUN
def run_one(test, seed, build, source, timeout, stamp, fresh):
    work = build / "runs" / test.name / f"seed{seed}"
    log = work / "run.log"
    result_file = work / "result"
    cache = build / SIM / (test.top + "_" + re.sub(r"[/.]", "_", test.filelist))
    cmd = ["bash", "tools/sim.sh", str(work / "sim"), test.filelist, test.top, str(seed)]
    cmd += test.plusargs_at(seed)
    command = " ".join(shlex.quote(c) for c in cmd)

    stored = read_result(result_file)
    if not fresh and stored.get("stamp") == stamp and stored.get("command") == command \
            and stored.get("verdict") in ("PASS", "FAIL"):
        return test, seed, stored["verdict"], stored.get("error", ""), log, True

    work.mkdir(parents=True, exist_ok=True)
    result_file.unlink(missing_ok=True)
    env = dict(os.environ, SIM_CACHE=str(cache))
    start = time.time()
    timed_out = False
    with open(log, "w") as out:
        out.write(command + "\n")
        out.flush()
        process = subprocess.Popen(cmd, cwd=source, stdout=out, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        RUNNING.add(process)
        if STOPPING:
            stop_group(process)
        try:
            rc = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            stop_group(process)
            rc = None
            timed_out = True
        finally:
            RUNNING.discard(process)
    if STOPPING:
        return test, seed, "STOPPED", "", log, False
    text = log.read_text(errors="replace")
    if timed_out:
        verdict, error = "TIMEOUT", f"wall-clock limit of {timeout} s"
    elif rc == 0 and PASS_MARK in text:
        verdict, error = "PASS", ""
    else:
        verdict = "FAIL"
        error = first_error(text)
        if rc == 0:
            error = f"exit 0 without '{PASS_MARK}': {error}"
        elif rc < 0:
            error = f"killed by signal {-rc}: {error}"
    result_file.write_text(f"stamp {stamp}\ncommand {command}\nverdict {verdict}\n"
                           f"error {error}\nseconds {time.time() - start:.0f}\n")
    return test, seed, verdict, error, log, False


# FAILURE GROUPS
# Numbers, addresses and names of the test are masked so that one fault at many seeds
# shows as one group.
def signature(error, test_name):
    text = error.replace(test_name, "TEST")
    text = re.sub(r"\b[0-9a-fA-F]{4,}\b", "H", text)
    return re.sub(r"\d+", "N", text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="", help="the copy's dv/tests.list by default")
    parser.add_argument("--build", default=str(ROOT / "build" / "sweep"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per run")
    parser.add_argument("--seeds", default="1-3", help="for example 1-20 or 3,7,100-110")
    parser.add_argument("--only", nargs="*", default=[], help="test names or patterns")
    parser.add_argument("--exclude", nargs="*", default=[], help="test names or patterns")
    parser.add_argument("--report", default="", help="result table, sweep.txt in the build")
    parser.add_argument("--fresh", action="store_true", help="rerun every stored result")
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    seeds = parse_seeds(args.seeds)
    build.mkdir(parents=True, exist_ok=True)
    stamp, source = snapshot(build)
    commit = subprocess.run(["git", "describe", "--always", "--dirty"], cwd=ROOT, check=True,
                            capture_output=True, text=True).stdout.strip()
    test_list = pathlib.Path(args.list) if args.list else source / "dv" / "tests.list"
    tests = [t for t in read_list(test_list, Test) if SIM in t.sims]
    tests = [t for t in tests if t.seeded()]
    for pattern in args.only:
        if not any(fnmatch.fnmatchcase(t.name, pattern) for t in tests):
            sys.exit(f"no test of the simulator with a {SEED_ARG} plusarg matches {pattern}")
    if args.only:
        tests = [t for t in tests if any(fnmatch.fnmatchcase(t.name, p) for p in args.only)]
    tests = [t for t in tests if not any(fnmatch.fnmatchcase(t.name, p) for p in args.exclude)]
    if not tests:
        print("no test selected")
        return 1

    # Lines that differ only in name and seed run once
    unique = {}
    for test in tests:
        key = (test.filelist, test.top, tuple(test.plusargs_at(0)))
        if key in unique:
            print(f"{test.name} runs as {unique[key].name} at these seeds")
        else:
            unique[key] = test
    tests = list(unique.values())

    runs = [(t, s) for s in seeds for t in tests]
    print(f"commit {commit}, copy {source}")
    print(f"{len(runs)} runs of {len(tests)} tests at {len(seeds)} seeds, {args.jobs} at a time",
          flush=True)

    rows = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, s, build, source, args.timeout, stamp, args.fresh)
                   for t, s in runs]
        signal.signal(signal.SIGTERM, signal.default_int_handler)
        try:
            for future in concurrent.futures.as_completed(futures):
                test, seed, verdict, error, log, reused = future.result()
                if verdict != "PASS" and test.known_failing:
                    verdict = "KNOWN-" + verdict
                rows.append((test.name, seed, verdict, error, log))
                note = " (stored)" if reused else ""
                print(f"{verdict:8} {test.name} seed {seed}{note}  {error}  {log}", flush=True)
        except KeyboardInterrupt:
            # Runs are in sessions of their own, so they are stopped here
            STOPPING.append(True)
            for future in futures:
                future.cancel()
            for process in list(RUNNING):
                stop_group(process)
            print("stopped, the finished runs are kept")
            return 130

    # REPORT
    rows.sort(key=lambda row: (row[0], row[1]))
    failed = [r for r in rows if r[2] in ("FAIL", "TIMEOUT")]
    known = [r for r in rows if r[2].startswith("KNOWN-")]
    groups = {}
    for row in failed + known:
        groups.setdefault(signature(row[3], row[0]), []).append(row)
    report = pathlib.Path(args.report).resolve() if args.report else build / "sweep.txt"
    with open(report, "w") as out:
        out.write(f"# commit {commit}, copy {source}, seeds {args.seeds}\n")
        out.write("# test seed result first-error log\n")
        for name, seed, verdict, error, log in rows:
            out.write(f"{name}\t{seed}\t{verdict}\t{error or '-'}\t{log}\n")
        out.write("\n# failure groups\n")
        for key, members in sorted(groups.items(), key=lambda item: -len(item[1])):
            tried = ", ".join(f"{r[0]}:{r[1]}" for r in members[:8])
            more = f" and {len(members) - 8} more" if len(members) > 8 else ""
            out.write(f"{len(members)}\t{key}\t{tried}{more}\n")
        summary = (f"Seed sweep: {len(rows)} runs of {len(tests)} tests, {len(failed)} failures"
                   f" ({len(known)} more in known-failing tests, {len(groups)} groups)")
        out.write(f"\n{summary}\n")
    print(f"{summary}, see {report}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
