#!/usr/bin/env python3
import argparse
import concurrent.futures
import importlib.util
import os
import pathlib
import shutil
import subprocess
import sys
import time

sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import draw  # noqa: E402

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


# Returns the verdict and a note. Every leg of the test runs, so a kill by any simulator
# counts, and a build or wall-clock failure of any leg makes the row not run.
def run_test(tree, work, tag, test_name, use_verilator, timeout):
    runner = load_runner(tree, tag)
    tests = {t.name: t for t in runner.read_list(tree / "dv" / "tests.list")}
    test = tests.get(test_name)
    if test is None:
        return NO_TEST, ""
    work.mkdir(parents=True, exist_ok=True)
    if not lint(tree, test, work / "lint.log"):
        return NOT_BUILT, f"see {work / 'lint.log'}"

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


def baseline(build, test_name, args):
    tree = build / "baseline" / test_name / "tree"
    copy_tree(tree)
    verdict, note = run_test(tree, tree.parent / "work", f"base_{test_name}", test_name,
                             args.verilator, args.timeout)
    return test_name, verdict, note


def mutant(build, row, args):
    start = time.time()
    tree = build / row["id"] / "tree"
    copy_tree(tree)
    number, note = apply_fault(tree, row)
    if number is None:
        return row, LINE_GONE, note, time.time() - start
    verdict, detail = run_test(tree, tree.parent / "work", row["id"], row["test"],
                               args.verilator, args.timeout)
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
    parser.add_argument("--table", default=str(draw.TABLE))
    parser.add_argument("--jobs", "-j", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock limit of one run, s")
    parser.add_argument("--unit", action="append", default=[],
                        help="only rows whose file is rtl/hlsc_UNIT*.sv")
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

    table, _ = draw.read_table(pathlib.Path(args.table))
    rows = table
    if args.unit:
        rows = [r for r in rows
                if any(pathlib.Path(r["file"]).name.startswith(f"hlsc_{u}") for u in args.unit)]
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
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # A test's mutants are queued as soon as its own baseline passes
        bases = [pool.submit(baseline, build, name, args) for name in sorted(rows_of)]
        jobs = []
        for future in concurrent.futures.as_completed(bases):
            name, verdict, note = future.result()
            if verdict == PASSED:
                jobs += [pool.submit(mutant, build, r, args) for r in rows_of[name]]
                continue
            problems.append(f"{name} does not pass on an unmodified copy ({verdict}) {note}")
            for row in rows_of[name]:
                results[row["id"]] = (row, BASELINE_FAILS, "", 0.0)

        for future in concurrent.futures.as_completed(jobs):
            row, verdict, note, seconds = future.result()
            results[row["id"]] = (row, verdict, note, seconds)
            print(f"{row['id']}  {verdict}  {seconds:.0f} s", flush=True)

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
