#!/usr/bin/env python3
"""List the layout units whose synthesized sources differ between a revision and the tree."""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
FILE_LIST = "syn/hlsc_asap7.f"
NAME = re.compile(r"\bhlsc_\w+\b")


def design_files():
    files = {}
    for raw in (ROOT / FILE_LIST).read_text().splitlines():
        line = raw.split("//", 1)[0].strip()
        if line and not line.startswith(("+", "-")):
            files[pathlib.Path(line).stem] = line
    return files


# A unit reads its own file, the package, and every module, interface and package named
# in a file that it reads
def unit_files(unit, files):
    found = {files["hlsc_pkg"], files[unit]}
    todo = [files[unit]]
    while todo:
        text = (ROOT / todo.pop()).read_text(errors="replace")
        text = re.sub(r"//.*", "", text)
        for name in NAME.findall(text):
            path = files.get(name)
            if path and path not in found:
                found.add(path)
                todo.append(path)
    return sorted(found)


def changed(revision, paths):
    cmd = ["git", "diff", "--quiet", revision, "--"] + paths
    rc = subprocess.call(cmd, cwd=ROOT)
    if rc not in (0, 1):
        sys.exit(f"git diff failed on {revision}")
    return rc == 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("revision")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--files", action="store_true", help="also print the files of each unit")
    args = parser.parse_args()

    files = design_files()
    for unit in args.units:
        if unit not in files:
            sys.exit(f"{unit} is not in {FILE_LIST}")
        paths = unit_files(unit, files)
        state = "changed" if changed(args.revision, paths) else "same"
        print(f"{unit} {state}")
        if args.files:
            for path in paths:
                print(f"  {path}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
