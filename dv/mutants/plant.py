#!/usr/bin/env python3
# ============================================================================
# plant.py
# Copies the design and plants one mutant
# ============================================================================

import argparse
import os
import re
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


def code_of(text):
    """Code of a line without its comment or any white space."""
    return re.sub(r"\s+", "", text.split("//")[0])


def find_line(lines, row):
    """Index of the drawn line by its old text, nearest the recorded number.

    Lines move as the design changes and formatting may realign them, so the
    text is compared without white space or a trailing comment. Returns the
    index and None, or None and the reason the line was not found.
    """
    wanted = code_of(row["old"])
    recorded = int(row["line"]) - 1
    matches = [number for number, text in enumerate(lines) if code_of(text) == wanted]
    if not matches:
        return None, "line-gone"
    distances = sorted(abs(number - recorded) for number in matches)
    if len(distances) > 1 and distances[0] == distances[1]:
        return None, "line-ambiguous"
    return min(matches, key=lambda number: abs(number - recorded)), None


def main():
    parser = argparse.ArgumentParser(description="Copy rtl/ and plant one mutant in the copy")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--dir", required=True, help="folder of the copy")
    parser.add_argument("--id", required=True, help="mutant to plant")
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

    # An equivalence proof compares against a clean copy of the same moment
    shutil.copytree(os.path.join(arguments.dir, "rtl"), os.path.join(arguments.dir, "gold"))

    row = read_row(arguments.table, arguments.id)
    if row is None:
        sys.exit(f"{arguments.id} is not in {arguments.table}")
    target = os.path.join(arguments.dir, row["file"])
    if os.path.isfile(target):
        with open(target) as handle:
            lines = handle.read().split("\n")
        index, reason = find_line(lines, row)
    else:
        index, reason = None, "line-gone"
    if index is None:
        with open(os.path.join(arguments.dir, "result"), "w") as handle:
            handle.write(f"{reason} 0\n")
        print(f"{arguments.id}: {reason.replace('-', ' ')} in {row['file']}")
        return 3

    # The indent and any trailing comment of the line are kept
    text = lines[index]
    indent = text[: len(text) - len(text.lstrip())]
    comment = text[text.index("//"):] if "//" in text else ""
    lines[index] = indent + row["new"] + (" " + comment if comment else "")
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    with open(os.path.join(arguments.dir, "planted.txt"), "w") as handle:
        handle.write(f"{row['file']}:{index + 1}\n-{text.strip()}\n+{lines[index].strip()}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
