#!/usr/bin/env python3
# ============================================================================
# plant.py
# Copies the design and plants one mutant
# ============================================================================

import argparse
import os
import shutil
import sys

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "old", "new", "waiver"]


def read_row(table, wanted):
    with open(table) as handle:
        for entry in handle:
            fields = entry.rstrip("\n").split("\t")
            if fields[0] == wanted:
                return dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields))))
    return None


def find_line(lines, row):
    """Index of the drawn line, which may have moved since the draw."""
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def main():
    parser = argparse.ArgumentParser(description="Copy rtl/ and plant one mutant in the copy")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--dir", required=True, help="folder of the copy")
    parser.add_argument("--id", help="mutant to plant; the copy stays clean without it")
    arguments = parser.parse_args()

    root = os.getcwd()
    os.makedirs(arguments.dir, exist_ok=True)
    for name in ("rtl", "gold", "dv", "eqy", "result", "build.log", "test.log", "eqy.log", "planted.txt"):
        path = os.path.join(arguments.dir, name)
        if os.path.islink(path) or os.path.isfile(path):
            os.remove(path)
        elif os.path.isdir(path):
            shutil.rmtree(path)

    # The copy holds its own rtl/, and dv/ points back to the testbenches
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(arguments.dir, "rtl"))
    os.symlink(os.path.join(root, "dv"), os.path.join(arguments.dir, "dv"))
    if not arguments.id:
        return 0

    # An equivalence proof compares against a clean copy of the same moment
    shutil.copytree(os.path.join(arguments.dir, "rtl"), os.path.join(arguments.dir, "gold"))

    row = read_row(arguments.table, arguments.id)
    if row is None:
        sys.exit(f"{arguments.id} is not in {arguments.table}")
    target = os.path.join(arguments.dir, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = find_line(lines, row)
    if index is None:
        with open(os.path.join(arguments.dir, "result"), "w") as handle:
            handle.write("line-gone 0\n")
        print(f"{arguments.id}: line gone from {row['file']}")
        return 3

    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    with open(os.path.join(arguments.dir, "planted.txt"), "w") as handle:
        handle.write(f"{row['file']}:{index + 1}\n-{row['old']}\n+{row['new']}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
