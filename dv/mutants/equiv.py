#!/usr/bin/env python3
import argparse
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import draw  # noqa: E402
from run import apply_fault, waiver  # noqa: E402

ROOT = draw.ROOT
MUTANT_SUFFIX = "_mutant"
MITER = "hlsc_mutant_miter"


# SOURCES
def filelist(block):
    return [ROOT / word for word in (ROOT / block.filelist).read_text().split()
            if not word.startswith(("-", "+", "//", "#"))]


# The mutated unit and the top are renamed in the copy, so both designs elaborate side by
# side and share the packages and interfaces.
def mutant_sources(block, row, work):
    gate = work / "gate"
    if gate.exists():
        shutil.rmtree(gate)
    unit = ROOT / row["file"]
    top = next(path for path in filelist(block) if path.stem == block.top)
    for path in (unit, top):
        target = gate / path.relative_to(ROOT)
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy(path, target)
    number, note = apply_fault(gate, row)
    if number is None:
        sys.exit(f"{row['id']}: {note}")
    for path in (unit, top):
        target = gate / path.relative_to(ROOT)
        text = target.read_text()
        for name in (unit.stem, block.top):
            text = re.sub(rf"\b{name}\b", name + MUTANT_SUFFIX, text)
        target.write_text(text)
    gold = [path for path in filelist(block) if path.stem not in block.proof_models]
    gold += [ROOT / model for model in block.proof_models.values()]
    return gold, [gate / unit.relative_to(ROOT), gate / top.relative_to(ROOT)]


# MITER
def top_ports(block, sources, work):
    script = (f"read_slang {' '.join(str(s) for s in sources)} --top {block.top}\n"
              f"prep -top {block.top}\nwrite_json {work / 'ports.json'}\n")
    (work / "ports.ys").write_text(script)
    with open(work / "ports.log", "w") as log:
        if subprocess.call(["yosys", "-q", "-s", str(work / "ports.ys")], stdout=log,
                           stderr=subprocess.STDOUT) != 0:
            sys.exit(f"elaboration of {block.top} failed, see {work / 'ports.log'}")
    module = json.loads((work / "ports.json").read_text())["modules"][block.top]
    return [(name, port["direction"], len(port["bits"]))
            for name, port in module["ports"].items()]


# Every flop of the block has a synchronous reset, so the designs agree from the cycle after
# the first reset edge, and only the outputs of later cycles are compared.
def write_miter(block, ports, path):
    inputs = [(n, w) for n, d, w in ports if d == "input"]
    outputs = [(n, w) for n, d, w in ports if d == "output"]
    lines = [f"module {MITER} ("]
    lines += [f"    input logic [{w - 1}:0] {n}," for n, w in inputs]
    lines[-1] = lines[-1].rstrip(",")
    lines += [");", ""]
    for n, w in outputs:
        lines.append(f"  logic [{w - 1}:0] gold_{n};")
        lines.append(f"  logic [{w - 1}:0] gate_{n};")
    for design, module in (("gold", block.top), ("gate", block.top + MUTANT_SUFFIX)):
        lines += ["", f"  {module} u_{design} ("]
        lines += [f"      .{n}({n})," for n, _ in inputs]
        lines += [f"      .{n}({design}_{n})," for n, _ in outputs]
        lines[-1] = lines[-1].rstrip(",")
        lines.append("  );")
    same = " &&\n        ".join(f"gold_{n} == gate_{n}" for n, _ in outputs)
    lines += ["", "  logic first = 1'b1;", "",
              f"  always_ff @(posedge {block.clock}) begin", "    first <= 1'b0;", "  end", "",
              "  always_comb begin", "    if (first) begin", f"      assume (!{block.reset});",
              "    end else begin", f"      assert ({same});", "    end", "  end", "",
              "endmodule", ""]
    path.write_text("\n".join(lines))


# The reset of the first cycle sets every flop, so a zero start loses no generality. With a
# common start the signal correspondence pass merges the flops that the fault cannot reach,
# which leaves the property-directed search a small problem.
def prove(block, row, build, timeout):
    work = build / row["id"]
    work.mkdir(parents=True, exist_ok=True)
    gold, gate = mutant_sources(block, row, work)
    ports = top_ports(block, gold, work)
    write_miter(block, ports, work / "miter.sv")
    sources = " ".join(str(s) for s in gold + gate + [work / "miter.sv"])
    (work / "equiv.sby").write_text(
        "[options]\nmode prove\n"
        f"timeout {timeout}\n\n"
        "[engines]\nabc scorr; pdr\n\n"
        f"[script]\nread_slang {sources} --top {MITER}\n"
        f"prep -flatten -top {MITER}\nzinit -all\n")
    with open(work / "sby.log", "w") as log:
        subprocess.call(["sby", "-f", "-d", str(work / "sby"), str(work / "equiv.sby")],
                        stdout=log, stderr=subprocess.STDOUT, env=dict(os.environ, TMPDIR="/tmp"))
    status = work / "sby" / "status"
    verdict = status.read_text().split()[0] if status.exists() else "ERROR"
    return verdict, work / "sby.log"


def main():
    parser = argparse.ArgumentParser(
        description="Prove rows of the mutant table marked equivalent: the block with the "
                    "fault against the block without it, from a reset, on every output.")
    parser.add_argument("--build", required=True)
    parser.add_argument("--block", choices=sorted(draw.BLOCKS), default=draw.DEFAULT_BLOCK)
    parser.add_argument("--id", action="append", default=[],
                        help="these rows, whatever their status")
    parser.add_argument("--timeout", type=int, default=1200, help="limit of one proof, s")
    args = parser.parse_args()

    block = draw.BLOCKS[args.block]
    rows, _ = draw.read_table(block.table)
    if args.id:
        rows = [r for r in rows if r["id"] in args.id]
    else:
        rows = [r for r in rows if waiver(r)[0] == "equivalent"]
    if not rows:
        print("no row to prove")
        return 0

    build = pathlib.Path(args.build).resolve()
    failed = 0
    # A proof that fails, times out or ends undecided fails the run.
    for row in rows:
        verdict, log = prove(block, row, build, args.timeout)
        if verdict != "PASS":
            failed += 1
        print(f"{row['id']}  {row['file']}:{row['line']}  {verdict}  {log}", flush=True)
    print(f"{len(rows) - failed} proved, {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
