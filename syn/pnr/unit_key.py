#!/usr/bin/env python3
# ============================================================================
# unit_key.py
# Content key of one unit's layout inputs
# ============================================================================

"""Writes a digest of the sources of one unit and of the given settings files.

The key file is rewritten only when the digest changes, so that its time
stamp moves only when the content does.
"""

import argparse
import hashlib
import re
import sys
from pathlib import Path

DECLARATION = re.compile(
    r"^\s*(?:module|macromodule|package|interface)\s+(?:automatic\s+|static\s+)?(\w+)",
    re.MULTILINE,
)
INCLUDE = re.compile(r'^\s*`include\s+"([^"]+)"', re.MULTILINE)
WORD = re.compile(r"\b\w+\b")
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.DOTALL)


def read_list(list_path):
    sources = []
    for line in list_path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("//") or line.startswith("#"):
            continue
        sources.append(list_path.parent / line)
    return sources


# ============================================================================
# Sources the top depends on
# ============================================================================

def unit_sources(sources, top):
    texts = {}
    declared = {}
    for path in sources:
        if not path.is_file():
            sys.exit(f"unit_key: source {path} not found")
        texts[path] = path.read_text()
        for name in DECLARATION.findall(texts[path]):
            declared.setdefault(name, set()).add(path)

    if top not in declared:
        sys.exit(f"unit_key: no source declares {top}")

    # A file needs every file that declares a name it uses, and every include
    needed = set()
    pending = list(declared[top])
    while pending:
        path = pending.pop()
        if path in needed:
            continue
        needed.add(path)
        code = COMMENT.sub(" ", texts[path])
        for word in set(WORD.findall(code)):
            pending.extend(declared.get(word, ()))
        for name in INCLUDE.findall(code):
            include = path.parent / name
            if not include.is_file():
                sys.exit(f"unit_key: include {include} of {path} not found")
            texts.setdefault(include, include.read_text())
            pending.append(include)

    # List order first, includes after, so the key does not hang on the search
    ordered = [path for path in sources if path in needed]
    ordered += sorted(path for path in needed if path not in sources)
    return ordered, texts


# ============================================================================
# Digest
# ============================================================================

def digest(parts):
    total = hashlib.sha256()
    lines = []
    for name, data in parts:
        part = hashlib.sha256(data).hexdigest()
        total.update(name.encode() + b"\0" + part.encode() + b"\n")
        lines.append(f"{part}  {name}")
    return total.hexdigest(), lines


def label(path, root):
    resolved = path.resolve()
    try:
        return str(resolved.relative_to(root.resolve()))
    except ValueError:
        return str(resolved)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", required=True, type=Path, help="file list of the sources")
    parser.add_argument("--top", required=True, help="top module of the unit")
    parser.add_argument("--root", type=Path, default=Path.cwd(), help="folder that labels are relative to")
    parser.add_argument("--out", required=True, type=Path, help="key file")
    parser.add_argument("settings", nargs="*", type=Path, help="further files that the layout reads")
    args = parser.parse_args()

    sources, texts = unit_sources(read_list(args.list), args.top)

    parts = [("top " + args.top, args.top.encode())]
    for path in sources:
        parts.append((label(path, args.root), texts[path].encode()))
    for path in args.settings:
        if not path.is_file():
            sys.exit(f"unit_key: settings file {path} not found")
        parts.append((label(path, args.root), path.read_bytes()))

    key, lines = digest(parts)
    content = "\n".join([key] + lines) + "\n"

    if args.out.is_file() and args.out.read_text() == content:
        return
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(content)


if __name__ == "__main__":
    main()
