#!/usr/bin/env python3
# ============================================================================
# unit_key.py
# Content key of one unit's layout inputs
# ============================================================================

"""Writes a digest of the given files, one line per file under a total.

The key file is rewritten only when the digest changes, so that its time
stamp moves only when the content does.
"""

import argparse
import hashlib
import sys
from pathlib import Path


def label(path, root):
    resolved = path.resolve()
    try:
        return str(resolved.relative_to(root.resolve()))
    except ValueError:
        return str(resolved)


def key_text(paths, root):
    total = hashlib.sha256()
    lines = []
    for path in paths:
        name = label(path, root)
        part = hashlib.sha256(path.read_bytes()).hexdigest()
        total.update(name.encode() + b"\0" + part.encode() + b"\n")
        lines.append(f"{part}  {name}")
    return "\n".join([total.hexdigest()] + lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path, help="key file")
    parser.add_argument("--root", type=Path, default=Path.cwd(), help="folder that names are relative to")
    parser.add_argument("inputs", nargs="+", type=Path, help="files whose content decides the layout")
    args = parser.parse_args()

    missing = [str(path) for path in args.inputs if not path.is_file()]
    if missing:
        sys.exit(f"unit_key: missing {' '.join(missing)}")

    content = key_text(args.inputs, args.root)
    if args.out.is_file() and args.out.read_text() == content:
        return
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(content)


if __name__ == "__main__":
    main()
