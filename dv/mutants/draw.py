#!/usr/bin/env python3
import argparse
import hashlib
import importlib.util
import pathlib
import random
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "file", "line", "class", "old", "new", "test", "status"]
PENDING = "pending"

TABLE_NOTE = [
    "# Deliberate test bugs. Each row is a one-line RTL fault that is applied only to a copy",
    "# of the tree, never to rtl/, and must be caught by the test named in its row.",
]

# SOURCE SELECTION
EXCLUDED = {"hlsc_pkg.sv", "hlsc_top.sv"}


def unit_files(root, block):
    files = []
    for path in sorted((root / block.folder).glob(f"{block.prefix}*.sv")):
        if path.name in block.excluded:
            continue
        text = path.read_text()
        if re.search(r"^\s*(interface|package)\b", text, re.M):
            continue
        files.append(path)
    return files


# LINE POOLS
LABEL = r"(?:(?:[A-Z_][\w']*|default)\s*:\s+)?"
LVALUE = r"[A-Za-z_]\w*(?:\s*\[[^\]]*\])*(?:\.[A-Za-z_]\w*(?:\s*\[[^\]]*\])*)*"
ASSIGN_RE = re.compile(
    r"^\s*" + LABEL + r"(?:end\s+)?(?:else\s+)?(?:assign\s+)?(?P<lhs>" + LVALUE +
    r")\s*(?:<=|=)(?!=)\s*(?P<rhs>.*\S)\s*;\s*$")
IF_RE = re.compile(r"^\s*" + LABEL + r"(?:end\s+)?(?:else\s+)?if\s*\(")
CASE_RE = re.compile(r"^\s*(?:unique\s+|priority\s+)?case[zx]?\s*\(")
SKIP_RE = re.compile(r"\$(display|error|fatal|warning|info)|\"|\bfor\s*\(|\t")
RESET_RE = re.compile(r"^\s*!?\s*\w*rst\w*\s*$")
CONTINUED_RE = re.compile(r"[=&|^+\-?:(,~!*<>]\s*$")

CONTROL_WORDS = {
    "accept", "ack", "active", "advance", "avail", "busy", "credit", "done", "drop", "empty",
    "en", "enable", "fence", "fire", "flush", "full", "go", "grant", "halt", "halting", "head",
    "hit", "hold", "kill", "last", "live", "load", "lockstep", "match", "miss", "mode", "ok",
    "pending", "pop", "push", "re", "ready", "replay", "req", "room", "sel", "stall", "start",
    "tail", "take", "we", "wrap",
}
CONTROL_PARTS = ("state", "step", "ptr", "valid", "count", "cnt", "pend")
DATA_WORDS = {
    "addr", "byte", "bytes", "cause", "code", "csr", "data", "diff", "field", "id", "insn",
    "lane", "lanes", "len", "mask", "npc", "offset", "pc", "raddr", "rdata", "rec",
    "seq", "size", "strb", "sum", "val", "value", "waddr", "wdata",
}
POINTER_RE = re.compile(r"ptr|\bhead_|\btail_")
BOOLEAN_RE = re.compile(r"&&|\|\||[!=<>]=|<(?!<)|(?<![-=>])>(?!>)|^\s*!|^\s*1'b[01]\s*$")


def balanced_end(text, start):
    depth = 0
    for pos in range(start, len(text)):
        if text[pos] == "(":
            depth += 1
        elif text[pos] == ")":
            depth -= 1
            if depth == 0:
                return pos
    return -1


def name_tokens(lhs):
    parts = (lhs, lhs.rsplit(".", 1)[-1])
    names = [re.match(r"[A-Za-z_]\w*", part).group(0).lower() for part in parts]
    return names, {t for name in names for t in name.split("_")}


def assignment_class(lhs, rhs):
    names, tokens = name_tokens(lhs)
    if tokens & CONTROL_WORDS or any(p in name for name in names for p in CONTROL_PARTS):
        return "control"
    if tokens & DATA_WORDS:
        return "data"
    if POINTER_RE.search(rhs) or BOOLEAN_RE.search(rhs):
        return "control"
    return "data"


# Returns the pool of a one-line statement and the spans that its fault may touch
def parse_line(code):
    match = IF_RE.match(code)
    if match:
        open_pos = match.end() - 1
        close_pos = balanced_end(code, open_pos)
        if close_pos < 0:
            return None
        spans = [("cond", open_pos + 1, close_pos)]
        if RESET_RE.match(code[open_pos + 1:close_pos]):
            spans = []
        rest = code[close_pos + 1:].strip()
        if rest not in ("", "begin"):
            body = ASSIGN_RE.match(" " + rest)
            if not body:
                return None
            offset = close_pos + 1 + code[close_pos + 1:].index(rest) - 1
            spans.append(("expr", offset + body.start("rhs"), offset + body.end("rhs")))
        return ("control", spans) if spans else None
    match = CASE_RE.match(code)
    if match:
        open_pos = match.end() - 1
        close_pos = balanced_end(code, open_pos)
        if close_pos < 0 or code[close_pos + 1:].strip():
            return None
        return "control", [("expr", open_pos + 1, close_pos)]
    match = ASSIGN_RE.match(code)
    if match:
        kind = assignment_class(match.group("lhs"), match.group("rhs"))
        return kind, [("expr", match.start("rhs"), match.end("rhs"))]
    return None


def candidate_lines(root, block):
    pools = {"control": [], "data": []}
    for path in unit_files(root, block):
        depth = 0
        previous = ";"
        for number, raw in enumerate(path.read_text().splitlines(), start=1):
            code = raw.split("//", 1)[0].rstrip()
            if not code.strip():
                continue
            continued = depth > 0 or CONTINUED_RE.search(previous)
            depth += code.count("(") - code.count(")")
            previous = code
            if continued or SKIP_RE.search(raw):
                continue
            parsed = parse_line(code)
            if parsed:
                pools[parsed[0]].append(f"{path.relative_to(root)}:{number}")
    return pools


# FAULT OPERATORS
def binary_site(code, pos):
    before = code[:pos].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


def outside_brackets(code, pos):
    return code[:pos].count("[") == code[:pos].count("]")


def simple(pattern, replacement, check=None):
    regex = re.compile(pattern)

    def find(code, start, end, kind):
        sites = []
        for match in regex.finditer(code, start, end):
            if check and not check(code, match.start()):
                continue
            sites.append((match.start(), match.end(), replacement(match)))
        return sites

    return find


def invert_condition(code, start, end, kind):
    if kind != "cond":
        return []
    inner = code[start:end]
    return [(start, end, f"!({inner})")]


def plus_site(code, pos):
    return binary_site(code, pos) and outside_brackets(code, pos)


OPERATORS = [
    ("eq_to_ne", simple(r"(?<![=!<>])==(?!=)", lambda m: "!=")),
    ("ne_to_eq", simple(r"!=(?!=)", lambda m: "==")),
    ("and_to_or", simple(r"&&", lambda m: "||")),
    ("or_to_and", simple(r"\|\|", lambda m: "&&")),
    ("lt_to_le", simple(r"(?<![<])<(?![<=])", lambda m: "<=")),
    ("le_to_lt", simple(r"(?<![<])<=", lambda m: "<")),
    ("gt_to_ge", simple(r"(?<![>\-=])>(?![>=])", lambda m: ">=")),
    ("ge_to_gt", simple(r"(?<![>])>=", lambda m: ">")),
    ("plus_to_minus", simple(r"(?<!\+)\+(?![+:=])", lambda m: "-", plus_site)),
    ("plus_one_to_zero", simple(r"\+\s*(?:\d*'[bdh])?1(?![\w'])", lambda m: m.group(0)[:-1] + "0")),
    ("invert_condition", invert_condition),
    ("swap_bit", simple(r"(?<!\+)(?<!\+ )1'b[01]",
                        lambda m: "1'b0" if m.group(0).endswith("1") else "1'b1")),
    ("drop_bit_not", simple(r"~(?=[\w({])", lambda m: "")),
    ("drop_logic_not", simple(r"!(?=[\w(])", lambda m: "")),
    ("index_0_to_1", simple(r"\[0\]", lambda m: "[1]")),
    ("and_to_bit_or", simple(r"(?<=\s)&(?=\s)", lambda m: "|")),
    ("or_to_bit_and", simple(r"(?<=\s)\|(?=\s)", lambda m: "&")),
]

# Datapath units built of XOR trees and fills, which the list above rarely fits
DATAPATH_OPERATORS = [
    ("xor_to_or", simple(r"(?<=\s)\^(?=\s)", lambda m: "|")),
    ("fill_flip", simple(r"(?<![\w'])'[01](?![\w'])",
                         lambda m: "'1" if m.group(0).endswith("0") else "'0")),
]


# BLOCKS
class Block:
    def __init__(self, name, folder, prefix, excluded, table, unit_tests=None, operators=None,
                 filelist="", top="", proof_models=None):
        self.name = name
        self.folder = folder
        self.prefix = prefix
        self.excluded = excluded
        self.table = table
        self.unit_tests = unit_tests  # unit file to test, for a block without unit benches
        self.operators = operators or OPERATORS
        self.filelist = filelist  # design of the equivalence proofs
        self.top = top
        self.clock = "clk"
        self.reset = "rst_n"
        self.proof_models = proof_models or {}  # module replaced by a cycle model in proofs


# The logic BIST has no unit testbenches, so each unit names the top-level test that drives
# it hardest.
BLOCKS = {
    "hlsc": Block("hlsc", "rtl", "hlsc_", EXCLUDED, TABLE, filelist="rtl/hlsc.f", top="hlsc_top"),
    "lbist": Block("lbist", "rtl/lbist", "hlsc_lbist_",
                   {"hlsc_lbist_pkg.sv", "hlsc_lbist_phase_pkg.sv", "hlsc_lbist_top.sv"},
                   ROOT / "dv" / "lbist" / "mutants.tsv",
                   {"hlsc_lbist_ctrl.sv": "test_short_run",
                    "hlsc_lbist_occ.sv": "test_profile_div2",
                    "hlsc_lbist_decomp.sv": "test_ate_compressed",
                    "hlsc_lbist_compact.sv": "test_fault_random",
                    "hlsc_lbist_misr.sv": "test_short_run",
                    "hlsc_lbist_regs.sv": "test_apb_errors"},
                   OPERATORS + DATAPATH_OPERATORS, "rtl/lbist/hlsc_lbist.f", "hlsc_lbist_top",
                   {"hlsc_clk_gate": "dv/mutants/models/hlsc_clk_gate.sv"}),
}
DEFAULT_BLOCK = "hlsc"


def fault_sites(code, spans, operators=OPERATORS):
    sites = []
    for name, find in operators:
        for kind, start, end in spans:
            for site in find(code, start, end, kind):
                sites.append((name,) + site)
    return sites


def mutate(raw, seed, key, operators=OPERATORS):
    code = raw.split("//", 1)[0].rstrip()
    parsed = parse_line(code)
    if not parsed:
        return None
    sites = fault_sites(code, parsed[1], operators)
    if not sites:
        return None
    name, start, end, replacement = random.Random(f"{seed}/{key}").choice(sites)
    return name, (code[:start] + replacement + code[end:] + raw[len(code):]).strip()


# RANDOM DRAW
def shuffled(entries, seed, pool):
    with tempfile.TemporaryDirectory() as work:
        source = pathlib.Path(work) / "random"
        with open(source, "wb") as out:
            for block in range(1 << 15):
                out.write(hashlib.sha256(f"{seed}/{pool}/{block}".encode()).digest())
        result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(entries),
                                capture_output=True, text=True, check=True)
    return result.stdout.split()


# TEST ASSIGNMENT
def load_runner(root):
    sys.dont_write_bytecode = True
    spec = importlib.util.spec_from_file_location(f"run_tests_{abs(hash(root))}",
                                                  root / "dv" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def filelist_sources(root, filelist, seen=None):
    seen = seen if seen is not None else set()
    path = (root / filelist).resolve()
    if path in seen or not path.exists():
        return set()
    seen.add(path)
    sources = set()
    words = iter(path.read_text().split())
    for word in words:
        if word in ("-f", "-F"):
            nested = next(words, "")
            base = path.parent if word == "-F" else root
            sources |= filelist_sources(root, base / nested, seen)
        elif not word.startswith(("-", "+", "//", "#")):
            source = (root / word).resolve()
            if source.is_relative_to(root):
                sources.add(str(source.relative_to(root)))
    return sources


def test_for_files(root, block):
    if block.unit_tests is not None:
        return lambda file: block.unit_tests.get(pathlib.Path(file).name, PENDING)
    runner = load_runner(root)
    tests = [t for t in runner.read_list(root / "dv" / "tests.list") if not t.known_failing]
    ranked = []
    for order, test in enumerate(tests):
        if not test.name.startswith(("unit_", "test_")):
            continue
        sources = filelist_sources(root, test.filelist)
        design = sum(1 for s in sources if s.startswith("rtl/hlsc_"))
        ranked.append(((not test.name.startswith("unit_"), design, order), test.name, sources))
    ranked.sort()

    def pick(file):
        for _, name, sources in ranked:
            if file in sources:
                return name
        return PENDING

    return pick


# TABLE
def read_table(path):
    rows = []
    seeds = []
    for raw in path.read_text().splitlines():
        if raw.startswith("#"):
            match = re.match(r"# draw \d+: seed (\S+),", raw)
            if match:
                seeds.append(match.group(1))
            continue
        fields = raw.split("\t")
        if fields == COLUMNS or not raw.strip():
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"{path}: malformed row: {raw}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows, seeds


def draw(args):
    block = BLOCKS[args.block]
    table = block.table
    pools = candidate_lines(ROOT, block)
    rows, seeds = read_table(table) if table.exists() else ([], [])
    if args.seed in seeds:
        sys.exit(f"seed {args.seed} was drawn before; a new draw needs a new seed")
    taken = {(r["file"], r["line"]) for r in rows}
    pick_test = test_for_files(ROOT, block)
    wanted = {"control": args.control, "data": args.data}

    new_rows = []
    for pool in ("control", "data"):
        count = 0
        for entry in shuffled(pools[pool], args.seed, pool):
            if count == wanted[pool]:
                break
            file, number = entry.rsplit(":", 1)
            if (file, number) in taken:
                continue
            raw = (ROOT / file).read_text().splitlines()[int(number) - 1]
            fault = mutate(raw, args.seed, entry, block.operators)
            if not fault:
                continue
            new_rows.append({"file": file, "line": number, "class": pool, "old": raw.strip(),
                             "new": fault[1], "test": pick_test(file), "status": "open",
                             "operator": fault[0]})
            taken.add((file, number))
            count += 1
        if count < wanted[pool]:
            sys.exit(f"only {count} {pool} lines could be drawn")

    new_rows.sort(key=lambda r: (r["class"], r["file"], int(r["line"])))
    first = max((int(r["id"][1:]) for r in rows), default=0) + 1
    for offset, row in enumerate(new_rows):
        row["id"] = f"M{first + offset:02d}"

    if args.dry_run:
        for row in new_rows:
            print(f"{row['id']}  {row['file']}:{row['line']}  {row['class']}  {row['operator']}"
                  f"  {row['test']}\n    - {row['old']}\n    + {row['new']}")
        return 0

    shuf_version = subprocess.run(["shuf", "--version"], capture_output=True,
                                  text=True).stdout.splitlines()[0]
    with open(table, "a") as out:
        if not rows:
            out.write("\n".join(TABLE_NOTE) + "\n")
        out.write(f"# draw {len(seeds) + 1}: seed {args.seed}, {args.control} control and "
                  f"{args.data} data lines, {shuf_version}\n")
        if not rows:
            out.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            out.write("\t".join(row[c] for c in COLUMNS) + "\n")
    print(f"{len(new_rows)} rows added to {table.relative_to(ROOT)}")
    return 0


def assign(block):
    table = block.table
    read_table(table)
    pick_test = test_for_files(ROOT, block)
    lines = table.read_text().splitlines()
    changed = 0
    for index, raw in enumerate(lines):
        fields = raw.split("\t")
        if raw.startswith("#") or fields == COLUMNS or len(fields) != len(COLUMNS):
            continue
        row = dict(zip(COLUMNS, fields))
        if row["test"] != PENDING:
            continue
        test = pick_test(row["file"])
        if test != PENDING:
            row["test"] = test
            lines[index] = "\t".join(row[c] for c in COLUMNS)
            changed += 1
            print(f"{row['id']}  {row['file']}:{row['line']}  {test}")
    table.write_text("\n".join(lines) + "\n")
    print(f"{changed} pending rows given a test")
    return 0


def main():
    parser = argparse.ArgumentParser(
        description="Draw one-line RTL faults into the mutant table, or give pending rows "
                    "the test that now covers their file.")
    parser.add_argument("--block", choices=sorted(BLOCKS), default=DEFAULT_BLOCK,
                        help="units and table of this block")
    parser.add_argument("--seed", help="seed of the random source given to shuf")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--dry-run", action="store_true", help="print the draw, write nothing")
    parser.add_argument("--assign", action="store_true",
                        help="only replace 'pending' tests of existing rows")
    parser.add_argument("--pools", action="store_true", help="print the candidate lines")
    args = parser.parse_args()

    if args.pools:
        for pool, entries in candidate_lines(ROOT, BLOCKS[args.block]).items():
            for entry in entries:
                print(pool, entry)
        return 0
    if args.assign:
        return assign(BLOCKS[args.block])
    if not args.seed:
        parser.error("a draw needs --seed")
    return draw(args)


if __name__ == "__main__":
    sys.exit(main())
