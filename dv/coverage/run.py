#!/usr/bin/env python3
import argparse
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import time
from collections import defaultdict

sys.dont_write_bytecode = True
ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from jobslots import Slots  # noqa: E402
from run_tests import COVERAGE_FILE, RESULTS, read_list, verilator_build  # noqa: E402

HERE = ROOT / "dv" / "coverage"
ARM_KINDS = {"if", "elsif", "else", "case"}
MIN_PERCENT = 90.0


# BLOCKS
# Each block has its own RTL, test plan and exclusions. Its shipped top is built once more and
# run without stimulus. Its points enter the merge with their counts cleared, so units that no
# test reaches yet still count against the totals. A block that names testbench file lists
# takes only the tests built from them. The subsystem takes every Verilator test, so its
# figures and verdict stay as they were.
class Block:
    def __init__(self, census, rtl_file, folder, filelists=None):
        self.census = census
        self.rtl_file = re.compile(rtl_file)
        self.exclusions = folder / "exclusions.txt"
        self.cover_points = folder / "cover_points.txt"
        self.filelists = filelists


BLOCKS = {
    "hlsc": Block(("rtl/hlsc.f", "hlsc_top"), r"rtl/hlsc_\w+\.sv", HERE),
    "lbist": Block(("rtl/lbist/hlsc_lbist.f", "hlsc_lbist_top"),
                   r"rtl/lbist/(hlsc_lbist_\w+|hlsc_clk_gate)\.sv",
                   ROOT / "dv" / "lbist" / "coverage", {"dv/lbist/tb.f"}),
}
BLOCK = BLOCKS["hlsc"]


# COVERAGE DATABASE
def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as source:
        for line in source:
            if not line.startswith("C '"):
                continue
            key, _, count = line[3:].rstrip("\n").rpartition("' ")
            fields = dict(part.split("\x02", 1) for part in key.split("\x01")[1:])
            points.append((fields, int(count)))
    return points


def write_points(path, points):
    with open(path, "w", encoding="utf-8") as out:
        out.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            out.write(f"C '{key}' {count}\n")


# Instances of a module are summed, so a figure counts source lines and arms, not hierarchy.
def by_source(points):
    merged = {}
    for fields, count in points:
        if not BLOCK.rtl_file.fullmatch(fields.get("f", "")):
            continue
        fields = dict(fields)
        fields["page"] = fields.get("page", "").split("__")[0]
        fields["h"] = fields["page"].split("/")[-1]
        key = tuple(fields.items())
        merged[key] = merged.get(key, 0) + count
    return [(dict(key), count) for key, count in merged.items()]


def line_set(text, fallback):
    lines = set()
    for part in (text or "").split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {fallback}


# EXCLUSIONS AND COVER POINTS
class Exclusion:
    def __init__(self, file, first, last, reason, where):
        self.file, self.first, self.last, self.reason, self.where = file, first, last, reason, where
        self.points = 0
        self.hits = 0

    def covers(self, file, lines):
        return file == self.file and all(self.first <= n <= self.last for n in lines)


# A range whose first line moved is followed when that line's text occurs exactly once.
def read_exclusions(path, errors):
    exclusions = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        where = f"{path.name}:{number}"
        match = re.fullmatch(r'(\S+)\s+(\d+)(?:-(\d+))?\s+"([^"]+)"\s+(\S.*)', line)
        if (not match or not BLOCK.rtl_file.fullmatch(match[1])
                or not (ROOT / match[1]).is_file()):
            errors.append(f"{where}: an exclusion needs an RTL file, a line range, "
                          "the text of its first line and a reason")
            continue
        file, first, last, anchor, reason = match.groups()
        first = int(first)
        last = int(last or first)
        source = [text.strip() for text in (ROOT / file).read_text(errors="replace").splitlines()]
        if first > len(source) or source[first - 1] != anchor:
            found = [i + 1 for i, text in enumerate(source) if text == anchor]
            if len(found) != 1:
                errors.append(f"{where}: the first line of the range is not found once in {file}")
                continue
            print(f"note: {where}: range moved from line {first} to line {found[0]}")
            last += found[0] - first
            first = found[0]
        exclusions.append(Exclusion(file, first, last, reason, where))
    return exclusions


def read_names(path):
    """Cover points, each with the reason it is known to be unhit, or None."""
    names = []
    for raw in path.read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        if line.startswith("known-unhit "):
            name, _, reason = line[len("known-unhit "):].strip().partition(" ")
            if not reason.strip():
                sys.exit(f"{path}: known-unhit {name} needs a reason")
            names.append((name, reason.strip()))
        else:
            names.append((line, None))
    return names


# RUNS
# The runs are those of the regression's Verilator leg built with coverage, either a run of
# the regression made here or one that the caller made before (--from).
def regress(build_root, tests, args):
    cmd = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--build", str(build_root),
           "--jobs", str(args.jobs), "--timeout", str(args.timeout), "--list", args.list,
           "--sim", "verilator", "--coverage", "--build-also", ":".join(BLOCK.census)]
    if BLOCK.filelists is not None:
        cmd += ["--only"] + [t.name for t in tests]
    subprocess.call(cmd, cwd=ROOT)


def read_results(runs_root, errors):
    path = runs_root / RESULTS
    if not path.is_file():
        errors.append(f"no results of a regression run in {runs_root}")
        return {}
    lines = path.read_text().splitlines()
    if not lines or lines[0] != "# coverage on":
        errors.append(f"the regression run in {runs_root} was not built with coverage")
        return {}
    results = {}
    for line in lines[1:]:
        fields = line.split("\t")
        if len(fields) >= 3:
            results[(fields[0], fields[1])] = fields[2]
    return results


def collect(tests, runs_root, errors):
    results = read_results(runs_root, errors)
    files = []
    for test in tests:
        verdict = results.get((test.name, "verilator"))
        dat = runs_root / "runs" / f"{test.name}.verilator" / COVERAGE_FILE
        if verdict == "PASS" and dat.is_file():
            files.append(dat)
        elif verdict == "PASS":
            errors.append(f"{test.name} passed without a coverage file")
        elif verdict == "KNOWN":
            print(f"KNOWN {test.name}: left out of the merge", flush=True)
        elif verdict is None:
            errors.append(f"{test.name} has no result in {runs_root / RESULTS}")
        else:
            errors.append(f"{test.name} failed, so its coverage is left out of the merge")
    return files


def run(name, binary, arguments, work, timeout):
    work.mkdir(parents=True, exist_ok=True)
    dat = work / COVERAGE_FILE
    if dat.exists():
        dat.unlink()
    log = work / "run.log"
    cmd = [str(binary)] + arguments + [f"+verilator+coverage+file+{dat}"]
    try:
        with open(log, "w") as out:
            out.write(" ".join(shlex.quote(c) for c in cmd) + "\n")
            out.flush()
            rc = subprocess.call(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                 timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, dat
    return rc == 0, dat


# A census built by the regression (--build-also) is found up to date and not built again
def census(runs_root, build_root, args, errors):
    slots = Slots(args.jobs)
    try:
        ok, binary, log = verilator_build(runs_root, *BLOCK.census, args.jobs, True, slots)
    finally:
        slots.close()
    if not ok:
        errors.append(f"build of {BLOCK.census[1]} ({BLOCK.census[0]}) failed, see {log}")
        return None
    _, dat = run("census", binary, [], build_root / "census", args.timeout)
    if not dat.exists():
        errors.append("the census of the shipped top gave no coverage file")
        return None
    census_dat = build_root / "census.dat"
    write_points(census_dat, [(fields, 0) for fields, _ in read_points(dat)])
    return census_dat


# FIGURES
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def measure(rtl_points, points, exclusions):
    cover_counts = defaultdict(int)
    for fields, count in points:
        if fields.get("t") == "user":
            name = pathlib.Path(fields.get("f", "")).stem + "." + fields.get("o", "")
            cover_counts[name] += count
        elif fields.get("t") == "covergroup":
            cover_counts[fields.get("h", "")] += count

    # A line runs when any point listing it counts. An empty else lists no line.
    line_hit = defaultdict(dict)
    arms = defaultdict(lambda: [set(), 0])
    for fields, count in rtl_points:
        file = fields["f"]
        kind = fields.get("t")
        if fields.get("S"):
            for number in line_set(fields["S"], 0):
                line_hit[file][number] = line_hit[file].get(number, False) or count > 0
        if kind == "branch" or (kind == "line" and fields.get("o") in ARM_KINDS):
            arm = arms[(file, fields.get("l"), fields.get("n"), kind, fields.get("o"))]
            arm[0] |= line_set(fields.get("S"), int(fields.get("l", 0)))
            arm[1] += count

    figures = defaultdict(lambda: [0, 0, 0, 0])
    excluded = [0, 0]
    for file, lines in line_hit.items():
        for number, hit in lines.items():
            rule = next((e for e in exclusions if e.covers(file, [number])), None)
            if rule:
                rule.points += 1
                rule.hits += hit
                excluded[0] += 1
                continue
            figures[file][0] += hit
            figures[file][1] += 1
    for (file, *_), (lines, count) in arms.items():
        rule = next((e for e in exclusions if e.covers(file, lines)), None)
        if rule:
            rule.points += 1
            rule.hits += count > 0
            excluded[1] += 1
            continue
        figures[file][2] += count > 0
        figures[file][3] += 1
    return figures, cover_counts, excluded


def report(figures, cover_counts, names, exclusions, excluded, errors):
    rows = []
    width = max([len(f) for f in figures] + [10])
    rows.append(f"{'file':<{width}}  {'lines':<18}  {'branches':<18}")
    totals = [0, 0, 0, 0]
    def row(label, line_hit, line_total, arm_hit, arm_total):
        return (f"{label:<{width}}  {line_hit:>5}/{line_total:<5} "
                f"{percent(line_hit, line_total):5.1f}%  {arm_hit:>5}/{arm_total:<5} "
                f"{percent(arm_hit, arm_total):5.1f}%")

    for file in sorted(figures):
        totals = [a + b for a, b in zip(totals, figures[file])]
        rows.append(row(file, *figures[file]))
    rows.append(row("total", *totals))
    line_percent = percent(totals[0], totals[1])
    arm_percent = percent(totals[2], totals[3])

    rows.append("")
    rows.append(f"excluded: {excluded[0]} lines and {excluded[1]} branches "
                f"in {len(exclusions)} ranges")
    for rule in exclusions:
        rows.append(f"  {rule.file} {rule.first}-{rule.last}: {rule.reason}")

    for rule in exclusions:
        if rule.points == 0:
            errors.append(f"{rule.where}: the range {rule.file} {rule.first}-{rule.last} "
                          "holds no coverage point")
        elif rule.hits:
            errors.append(f"{rule.where}: the range {rule.file} {rule.first}-{rule.last} "
                          "is excluded, yet it was hit")

    rows.append("")
    missed = []
    known = []
    for name, reason in names:
        hit = cover_counts.get(name, 0) > 0
        if reason is not None:
            if hit:
                errors.append(f"{name} is listed as known unhit, yet it was hit")
            else:
                known.append(f"  {name} (known unhit: {reason})")
        elif name not in cover_counts:
            missed.append(f"  {name} (not in the database)")
        elif not hit:
            missed.append(f"  {name}")
    hit_count = len(names) - len(missed) - len(known)
    rows.append(f"cover points: {hit_count} of {len(names)} hit")
    rows.extend(missed)
    rows.extend(known)
    if missed:
        errors.append(f"{len(missed)} cover points of the test plan were not hit")
    if line_percent < MIN_PERCENT:
        errors.append(f"line coverage {line_percent:.1f}% is below {MIN_PERCENT:.0f}%")
    if arm_percent < MIN_PERCENT:
        errors.append(f"branch coverage {arm_percent:.1f}% is below {MIN_PERCENT:.0f}%")
    return rows, line_percent, arm_percent


def main():
    global BLOCK
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="hlsc",
                        help="the RTL, test plan and exclusions to measure")
    parser.add_argument("--list", default=str(ROOT / "dv" / "tests.list"))
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--exclusions", default="")
    parser.add_argument("--cover-points", default="")
    parser.add_argument("--from", dest="runs", default="",
                        help="the build folder of a regression run with --coverage, whose runs "
                             "are merged instead of running the regression here")
    args = parser.parse_args()
    BLOCK = BLOCKS[args.block]

    start = time.time()
    build_root = pathlib.Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    errors = []
    exclusions = read_exclusions(pathlib.Path(args.exclusions or BLOCK.exclusions), errors)
    names = read_names(pathlib.Path(args.cover_points or BLOCK.cover_points))

    tests = read_list(pathlib.Path(args.list))
    if BLOCK.filelists is not None:
        tests = [t for t in tests if t.filelist in BLOCK.filelists]
    skipped = [t.name for t in tests if "verilator" not in t.sims]
    tests = [t for t in tests if "verilator" in t.sims]
    if skipped:
        print("not run under Verilator, so not counted: " + ", ".join(skipped))
    if not tests:
        print("no test runs under Verilator")
        return 1

    # Run, collect and merge
    if args.runs:
        runs_root = pathlib.Path(args.runs).resolve()
    else:
        runs_root = build_root
        regress(build_root, tests, args)
    results = collect(tests, runs_root, errors)
    census_dat = census(runs_root, build_root, args, errors)
    merged = build_root / "merged.dat"
    inputs = [str(p) for p in results] + ([str(census_dat)] if census_dat else [])
    if not inputs or subprocess.call(["verilator_coverage", "--write", str(merged)] + inputs,
                                     cwd=ROOT, stdout=subprocess.DEVNULL) != 0:
        print("FAIL  the coverage files could not be merged")
        return 1

    # Annotate the RTL alone
    points = read_points(merged)
    rtl_points = by_source(points)
    rtl_dat = build_root / "rtl.dat"
    write_points(rtl_dat, rtl_points)
    annotated = build_root / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    with open(build_root / "annotate.log", "w") as out:
        if subprocess.call(["verilator_coverage", "--annotate", str(annotated),
                            "--annotate-points", "--annotate-min", "1", str(rtl_dat)],
                           cwd=ROOT, stdout=out, stderr=subprocess.STDOUT) != 0:
            errors.append(f"annotation failed, see {build_root / 'annotate.log'}")

    figures, cover_counts, excluded = measure(rtl_points, points, exclusions)
    rows, line_percent, arm_percent = report(figures, cover_counts, names, exclusions,
                                             excluded, errors)
    text = "\n".join(rows) + "\n"
    (build_root / "report.txt").write_text(text)
    print()
    print(text, end="")
    print(f"annotated sources in {annotated}")
    print(f"{len(results)} runs merged in {time.time() - start:.0f} s")
    for error in errors:
        print(f"FAIL  {error}")
    verdict = "FAIL" if errors else "PASS"
    print(f"coverage {verdict}: lines {line_percent:.1f}%, branches {arm_percent:.1f}%")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
