#!/usr/bin/env python3
import argparse
import concurrent.futures
import importlib.util
import os
import pathlib
import shutil
import subprocess
import sys
import threading
import time
from contextlib import contextmanager

sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
sys.path.insert(1, str(pathlib.Path(__file__).resolve().parent.parent))
import draw  # noqa: E402
from jobslots import Slots  # noqa: E402
from run_tests import read_list, source_size  # noqa: E402

ROOT = draw.ROOT
MAX_WAIVED = 2
LINT = ["verilator", "--lint-only", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
        "-Wno-style"]

PASSED = "passed"
KILLED = "killed"
SURVIVED = "survived"
NOT_BUILT = "not built"
TIMED_OUT = "timed out"
LINE_GONE = "line gone"
BASELINE_FAILS = "test fails unmutated"
NO_TEST = "no such test"
PENDING = "pending"


# TREE COPIES
def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)

    def ignore(folder, names):
        if pathlib.Path(folder).resolve() == ROOT:
            return [n for n in names if n in (".git", "build")]
        return []

    # Scratch files of tools running in the tree can vanish while it is copied
    try:
        shutil.copytree(ROOT, dest, ignore=ignore, symlinks=True)
    except shutil.Error as error:
        if any(os.path.lexists(source) for source, _, _ in error.args[0]):
            raise


# A line that moved is still taken when its old text occurs exactly once in the file.
def apply_fault(tree, row):
    path = tree / row["file"]
    if not path.exists():
        return None, "file gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    stripped = [line.strip() for line in lines]
    note = ""
    if number > len(lines) or stripped[number - 1] != row["old"]:
        hits = [i + 1 for i, text in enumerate(stripped) if text == row["old"]]
        if len(hits) != 1:
            return None, "old text not found" if not hits else "old text not unique"
        number = hits[0]
        note = f"moved to line {number}"
    line = lines[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    ending = line[len(line.rstrip("\r\n")):]
    lines[number - 1] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return number, note


# TEST RUNS
def load_runner(tree, tag):
    spec = importlib.util.spec_from_file_location(f"run_tests_{tag}", tree / "dv" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def lint(tree, test, log):
    cmd = LINT + ["--top-module", test.top, "-f", test.filelist]
    with open(log, "w") as out:
        return subprocess.call(cmd, cwd=tree, stdout=out, stderr=subprocess.STDOUT) == 0


@contextmanager
def core(slots):
    slots.take(1)
    try:
        yield
    finally:
        slots.give(1)


# Unmodified copies hold the same sources, so their lint runs once for each file list and
# top, and the other baselines of that testbench wait for it.
_baseline_lints = {}
_baseline_guard = threading.Lock()


def baseline_lint(tree, test, log, slots):
    with _baseline_guard:
        entry = _baseline_lints.setdefault((test.filelist, test.top), [threading.Lock(), None])
    with entry[0]:
        if entry[1] is None:
            with core(slots):
                entry[1] = (lint(tree, test, log), log)
        elif entry[1][1] != log:
            log.write_text(f"an unmodified copy of the same sources, see {entry[1][1]}\n")
    return entry[1][0]


# Returns the verdict and a note. Every leg of the test runs, so a kill by any simulator
# counts, and a build or wall-clock failure of any leg makes the row not run. The lint and
# the legs hold one core of the slots, which a baseline takes only after its lint.
def run_test(tree, work, tag, test_name, use_verilator, timeout, slots, unmodified=False):
    runner = load_runner(tree, tag)
    tests = {t.name: t for t in runner.read_list(tree / "dv" / "tests.list")}
    test = tests.get(test_name)
    if test is None:
        return NO_TEST, ""
    work.mkdir(parents=True, exist_ok=True)
    log = work / "lint.log"
    if unmodified and not baseline_lint(tree, test, log, slots):
        return NOT_BUILT, f"see {log}"
    with core(slots):
        if not unmodified and not lint(tree, test, log):
            return NOT_BUILT, f"see {log}"
        return run_legs(runner, test, work, use_verilator, timeout)


def run_legs(runner, test, work, use_verilator, timeout):
    failed = []
    for sim in test.sims:
        if sim == "verilator" and not use_verilator:
            continue
        _, _, passed, reason, _ = runner.run_one(test, sim, work / "build", timeout, 1)
        if passed:
            continue
        if "wall-clock" in reason:
            return TIMED_OUT, f"{sim}: {reason}"
        if "build failed" in reason:
            return NOT_BUILT, f"{sim}: {reason}"
        failed.append(f"{sim}: {reason}")
    if failed:
        return KILLED, "; ".join(failed)
    return PASSED, ""


def baseline(build, test_name, args, slots):
    tree = build / "baseline" / test_name / "tree"
    copy_tree(tree)
    verdict, note = run_test(tree, tree.parent / "work", f"base_{test_name}", test_name,
                             args.verilator, args.timeout, slots, unmodified=True)
    return test_name, verdict, note


def mutant(build, row, args, slots):
    start = time.time()
    tree = build / row["id"] / "tree"
    copy_tree(tree)
    number, note = apply_fault(tree, row)
    if number is None:
        return row, LINE_GONE, note, time.time() - start
    verdict, detail = run_test(tree, tree.parent / "work", row["id"], row["test"],
                               args.verilator, args.timeout, slots)
    if verdict == PASSED:
        verdict = SURVIVED
    note = "; ".join(n for n in (note, detail) if n)
    return row, verdict, note, time.time() - start


# REPORT
def waiver(row):
    status = row["status"]
    for word in ("waived", "equivalent"):
        if status.startswith(word):
            return word, status[len(word):].lstrip(" :")
    return None, ""


def main():
    parser = argparse.ArgumentParser(
        description="Apply each one-line fault of the mutant table to a copy of the tree and "
                    "run the test named in its row.")
    parser.add_argument("--build", required=True, help="folder for the copies, outside the tree or in its build folder")
    parser.add_argument("--block", choices=sorted(draw.BLOCKS), default=draw.DEFAULT_BLOCK,
                        help="block whose table is run")
    parser.add_argument("--table", help="table to run, by default the block's own")
    parser.add_argument("--jobs", "-j", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock limit of one run, s")
    parser.add_argument("--unit", action="append", default=[],
                        help="only rows whose unit file starts with the block's prefix and UNIT")
    parser.add_argument("--id", action="append", default=[], help="only these rows")
    parser.add_argument("--verilator", action="store_true",
                        help="also run the Verilator leg of each test")
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    # The copies leave out the tree's own build folder, so only that part of the tree is safe
    inside = build == ROOT or ROOT in build.parents
    if inside and not (build == ROOT / "build" or (ROOT / "build") in build.parents):
        parser.error("the build folder must lie outside the tree or in its build folder")
    build.mkdir(parents=True, exist_ok=True)

    block = draw.BLOCKS[args.block]
    table, _ = draw.read_table(pathlib.Path(args.table) if args.table else block.table)
    rows = table
    if args.unit:
        rows = [r for r in rows if any(pathlib.Path(r["file"]).name.startswith(block.prefix + u)
                                       for u in args.unit)]
    if args.id:
        rows = [r for r in rows if r["id"] in args.id]
    if not rows:
        print("no row selected")
        return 1

    problems = []
    waived = [r for r in table if waiver(r)[0] == "waived"]
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} rows waived, at most {MAX_WAIVED} allowed")
    for row in waived:
        if not waiver(row)[1]:
            problems.append(f"{row['id']} is waived without a reason")

    runnable = [r for r in rows if r["test"] != PENDING]
    results = {}
    started = time.time()
    rows_of = {}
    for row in runnable:
        rows_of.setdefault(row["test"], []).append(row)
    # Mutants run beside their test's baseline, the largest testbench first, because its
    # lint takes longest. A baseline that fails turns its rows into that verdict. Baselines
    # that wait for another's lint get threads of their own.
    listed = {t.name: t for t in read_list(ROOT / "dv" / "tests.list")}
    keys = {name: (listed[name].filelist, listed[name].top) if name in listed else (name, "")
            for name in rows_of}
    names = sorted(rows_of, key=lambda name: (-source_size(keys[name][0]), name))
    waiting = len(keys) - len(set(keys.values()))
    slots = Slots(args.jobs)
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs + waiting) as pool:
            bases = {}
            jobs = []
            for name in names:
                bases[name] = pool.submit(baseline, build, name, args, slots)
                jobs += [pool.submit(mutant, build, r, args, slots) for r in rows_of[name]]

            failed_bases = set()
            for name in names:
                _, verdict, note = bases[name].result()
                if verdict != PASSED:
                    failed_bases.add(name)
                    problems.append(f"{name} does not pass on an unmodified copy ({verdict}) "
                                    f"{note}")

            for future in concurrent.futures.as_completed(jobs):
                row, verdict, note, seconds = future.result()
                if row["test"] in failed_bases:
                    verdict, note, seconds = BASELINE_FAILS, "", 0.0
                results[row["id"]] = (row, verdict, note, seconds)
                print(f"{row['id']}  {verdict}  {seconds:.0f} s", flush=True)
    finally:
        slots.close()

    print()
    print(f"{'id':<5} {'file:line':<32} {'class':<8} {'test':<20} {'result':<22} note")
    killed = survived = not_run = 0
    for row in rows:
        if row["test"] == PENDING:
            verdict, note = PENDING, ""
        else:
            _, verdict, note, _ = results[row["id"]]
        kind, reason = waiver(row)
        shown = verdict
        if verdict == KILLED:
            killed += 1
        elif verdict == SURVIVED:
            survived += 1
            if kind:
                shown = f"survived, {kind}"
                note = reason
            else:
                problems.append(f"{row['id']} survived {row['test']}")
        else:
            not_run += 1
            if verdict not in (PENDING, BASELINE_FAILS):
                problems.append(f"{row['id']} {verdict}")
        where = f"{pathlib.Path(row['file']).name}:{row['line']}"
        print(f"{row['id']:<5} {where:<32} {row['class']:<8} {row['test']:<20} {shown:<22} {note}")

    print()
    for problem in problems:
        print(f"error: {problem}")
    print(f"run time {time.time() - started:.0f} s")
    print(f"{killed} killed, {survived} survived, {not_run} not run")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
