#!/usr/bin/env python3
"""List the layout units whose synthesized sources differ between a revision and the tree."""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
FILE_LIST = "syn/hlsc_asap7.f"
PACKAGE = "hlsc_pkg"
DESIGN_NAME = re.compile(r"\bhlsc_\w+\b")
WORD = re.compile(r"\b[A-Za-z_]\w*\b")


def design_files():
    files = {}
    for raw in (ROOT / FILE_LIST).read_text().splitlines():
        line = raw.split("//", 1)[0].strip()
        if line and not line.startswith(("+", "-")):
            files[pathlib.Path(line).stem] = line
    return files


def read(path, revision):
    if revision is None:
        full = ROOT / path
        return full.read_text(errors="replace") if full.exists() else None
    result = subprocess.run(["git", "show", f"{revision}:{path}"], cwd=ROOT,
                            capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


# Comments and layout never reach the netlist
def code(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    return " ".join(text.split())


# PACKAGE ITEMS
# Each parameter, type and function of the package, keyed by every name it defines, so a
# unit depends only on the items it names, directly or through other items.
def package_items(text):
    body = code(text)
    body = re.sub(r"^package\s+\w+\s*;|endpackage$", "", body.strip()).strip()
    items = []
    for match in re.finditer(r"function\b.*?\bendfunction", body):
        items.append(match.group(0))
    body = re.sub(r"function\b.*?\bendfunction", " ", body)
    depth = 0
    start = 0
    for index, char in enumerate(body):
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
        elif char == ";" and depth == 0:
            items.append(body[start:index + 1].strip())
            start = index + 1

    named = {}
    for item in items:
        names = set()
        if item.startswith("function"):
            found = re.search(r"(\w+)\s*\(", item)
            names.add(found.group(1) if found else item)
        elif item.startswith("typedef"):
            names.add(WORD.findall(item)[-1])
            if re.match(r"typedef enum\b", item):
                members = item[item.index("{") + 1:item.rindex("}")]
                names.update(m.split("=")[0].strip() for m in members.split(","))
        else:
            names.update(re.findall(r"(\w+)\s*(?:\[[^\]]*\]\s*)*=", item))
        # An item whose name is not found counts for every unit
        if not names:
            names.add(f"item {len(named)}: {item}")
        for name in names:
            named[name] = item
    return named


def package_closure(words, items):
    used = set()
    todo = [w for w in words if w in items] + [n for n in items if n.startswith("item ")]
    while todo:
        name = todo.pop()
        if name in used:
            continue
        used.add(name)
        todo += [w for w in WORD.findall(items[name]) if w in items and w not in used]
    return used


# A unit reads its own file, the package items that it names, and every module and interface
# named in a file that it reads
def unit_files(unit, files):
    found = {files[unit]}
    todo = [files[unit]]
    while todo:
        text = code((ROOT / todo.pop()).read_text(errors="replace"))
        for name in DESIGN_NAME.findall(text):
            path = files.get(name)
            if path and path not in found and name != PACKAGE:
                found.add(path)
                todo.append(path)
    return sorted(found)


def unit_state(unit, files, revision):
    paths = unit_files(unit, files)
    differ = [p for p in paths if code(read(p, revision) or "") != code(read(p, None) or "")]

    words = set()
    for path in paths:
        words.update(WORD.findall(code(read(path, None))))
    new_items = package_items(read(files[PACKAGE], None))
    old_text = read(files[PACKAGE], revision)
    old_items = package_items(old_text) if old_text is not None else {}
    used = package_closure(words, new_items)
    differ += [f"{files[PACKAGE]}: {name}" for name in sorted(used)
               if new_items[name] != old_items.get(name)]
    return paths, differ


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("revision")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--files", action="store_true", help="also print what differs")
    args = parser.parse_args()

    subprocess.run(["git", "rev-parse", "--verify", "--quiet", f"{args.revision}^{{commit}}"],
                   cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    files = design_files()
    for unit in args.units:
        if unit not in files:
            sys.exit(f"{unit} is not in {FILE_LIST}")
        _, differ = unit_state(unit, files, args.revision)
        print(f"{unit} {'changed' if differ else 'same'}")
        if args.files:
            for entry in differ:
                print(f"  {entry}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
