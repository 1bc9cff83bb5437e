#!/usr/bin/env python3
# ============================================================================
# draw.py
# Draws mutant lines and their faults
# ============================================================================

import argparse
import hashlib
import itertools
import os
import re
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from plant import COLUMNS, code_of  # noqa: E402

# ============================================================================
# Operators
# ============================================================================


def plus_one(match):
    size, base, digits = re.fullmatch(r"(?:(\d+)'s?([dh]))?([0-9a-f_]+)", match.group(0), re.I).groups()
    value = int(digits.replace("_", ""), 16 if base in ("h", "H") else 10) + 1
    if not base or value < 1 << int(size):
        return match.group(0)[:-len(digits)] + (format(value, "x") if base in ("h", "H") else str(value))


# A fault goes on the first match in the line's expressions, outside any
# index but for flip_bit_select. The order is fixed, because a line's
# operator is a seeded pick by position among those that apply to it.
BINARY = r"(?<=[\w)\]}'] )%s(?= |$)"
OPERATORS = [
    ("eq_to_ne",             r"(?<![=!<>])==(?!=)",                   "!="),
    ("ne_to_eq",             r"!=(?!=)",                              "=="),
    ("lt_to_le",             r"(?<!<)<(?![<=])",                      "<="),
    ("le_to_lt",             r"(?<![<>=!])<=",                        "<"),
    ("gt_to_ge",             r"(?<![>-])>(?![>=])",                   ">="),
    ("ge_to_gt",             r"(?<!>)>=",                             ">"),
    ("and_to_or",            r"&&",                                   "||"),
    ("or_to_and",            r"\|\|",                                 "&&"),
    ("add_to_sub",           BINARY % r"\+",                          "-"),
    ("sub_to_add",           BINARY % "-",                            "+"),
    ("invert_condition",     None,                                    None),
    ("swap_bit_constant",    r"1'b[01](?!\w)|(?<![\w'])'[01](?!\w)",  lambda match: match[0][:-1] + "10"[int(match[0][-1])]),
    ("drop_else_assignment", None,                                    None),
    ("constant_plus_one",    r"(?i)(?<![\w'$.])(\d+'s?[dh][0-9a-f_]+|\d[\d_]*)(?![\w'.])", plus_one),
    ("flip_bit_select",      r"(?<=[\w)\]]\[)\d+(?=\])",              lambda match: str(int(match[0]) ^ 1)),
    ("bitand_to_bitor",      BINARY % "&",                            "|"),
    ("bitor_to_bitand",      BINARY % r"\|",                          "&"),
    ("drop_negation",        r"!(?!=)",                               ""),
]


def mutate(operator, line, place):
    """The line with the fault, or None where the operator does not apply."""
    name, pattern, replacement = operator
    if name == "invert_condition" and place["condition"]:
        start, end = place["condition"]
        return line[:start] + "!(" + line[start:end] + ")" + line[end:]
    if name == "drop_else_assignment" and place["else_body"] and line.split("//")[0].rstrip().endswith(";"):
        return re.match(r"\s*", line)[0] + ("else ;" if line.strip().startswith("else ") else ";")
    for start, end in place["regions"] if pattern else []:
        for match in re.compile(pattern).finditer(line, start, end):
            inside = line.count("[", 0, match.start()) > line.count("]", 0, match.start())
            new = replacement if isinstance(replacement, str) else replacement(match)
            if new is not None and (name == "flip_bit_select" or not inside):
                return line[:match.start()] + new + line[match.end():]
    return None


# ============================================================================
# Lines that can take a fault
# ============================================================================

# Declarations, headers, instances, loops, case heads and generate conditions
SKIP = re.compile(r"\s*((logic|wire|reg|bit|byte|int|integer|longint|genvar|localparam|parameter|typedef|input|"
                  r"output|inout|import|struct|enum|union|type|const|var|automatic|function|endfunction|task|"
                  r"endtask|module|endmodule|package|endpackage|interface|generate|endgenerate|begin|end|endcase|"
                  r"always\w*|initial|final|assert|assume|cover|property|sequence|for|while|repeat|foreach|"
                  r"case[zx]?|unique|priority)\b(?!\s+else)|default\s*:?$|[.)]|.*#\(|(end\s+)?(else\s+)?if\b.*"
                  r"\bbegin\s*:)")
ASSIGNMENT = re.compile(r"\s*(assign\s+)?([A-Za-z_][\w$]*(\s*\[[^\]]*\])*(\.[A-Za-z_][\w$]*(\s*\[[^\]]*\])*)*"
                        r"|\{[^}]*\})\s*(<=|=)(?!=)")
LABEL = re.compile(r"(?!\s*(if|else|assign)\b)\s*[\w:']+(\s*,\s*[\w:']+)*\s*:(?!:)")
RESET = re.compile(r"\s*if\s*\(\s*[!~]\s*(\w*rst\w*|presetn)\s*\)")
CONSTANT_FUNCTION = re.compile(r"\s*function\s+(automatic\s+)?(int|integer|longint)\b")
CONTROL_WORDS = set("valid ready vld rdy state ptr pointer head tail req ack grant gnt busy full empty pop push start "
                    "done pending stall fire taken take accept enable en we re sel last sop eop tvalid tready tlast "
                    "fill fetch init wait turn refuse error drop xoff pause hit match eligible ok alive commit "
                    "issue".split())


def statement(code, previous):
    """Kind, fault regions and assigned name of a line that starts a statement."""
    place = {"kind": None, "condition": None, "else_body": False, "regions": [], "target": ""}
    label = LABEL.match(code)
    head = re.compile(r"\s*(end\s+)?(else\s+)?(if\b|return\b)?").match(code, label.end() if label else 0)
    assignment = ASSIGNMENT.match(code, head.end())
    if SKIP.match(code):
        return place
    if head[3] == "if":
        opening, depth = code.index("(", head.end()), 0
        for closing in range(opening, len(code)):
            depth += {"(": 1, ")": -1}.get(code[closing], 0)
            if depth == 0:
                place["condition"] = (opening + 1, closing)
                break
        inline = ASSIGNMENT.match(code, closing + 1) if place["condition"] else None
        place.update(kind="if", regions=[(opening + 1, closing if place["condition"] else len(code))]
                     + ([(inline.end(), len(code))] if inline else []))
    elif head[3]:
        place.update(kind="return", regions=[(head.end(), len(code))])
    elif assignment:
        place.update(kind="assign", regions=[(assignment.end(), len(code))], target=assignment[2])
        place["else_body"] = head[2] is not None or (re.search(r"\belse(\s+begin)?$", previous) is not None
                                                    and "else if" not in previous and not assignment[1])
    return place


def classify(code, place):
    expression = code[slice(*place["regions"][-1])]
    if place["kind"] == "if" and not place["continued"] or re.search(r"&&|\|\|", expression):
        return "control"
    if set(part.lower() for part in re.split(r"[_.\[\]\s]+", place["target"])) & CONTROL_WORDS:
        return "control"
    if re.search(r"[-+*{]|<<|>>", expression):
        return "data"
    return "control" if re.search(r"[=!<>]", expression) and "?" not in expression else "data"


def scan(path):
    """Number, text, place and class of each line of a file that can take a fault."""
    lines = open(path).read().split("\n")
    # Block comments are blanked, keeping the line numbers
    text = re.sub(r"/\*.*?\*/", lambda match: re.sub(r"[^\n]", " ", match[0]), "\n".join(lines), flags=re.S)
    hidden, function, reset, open_place, depth, previous = 0, False, None, None, 0, ""
    for number, code in enumerate(text.split("\n"), start=1):
        code = code.split("//")[0].rstrip()
        stripped = code.strip()

        # Checker blocks and constant functions
        hidden += bool(re.match(r"`if(n)?def\b", stripped)) - bool(re.match(r"`endif\b", stripped))
        if hidden or not stripped or stripped.startswith("`"):
            continue
        if function or CONSTANT_FUNCTION.match(code):
            function = not stripped.startswith("endfunction")
            continue

        # Reset branches end at their closing end or at the semicolon of their one statement
        in_reset = reset is not None or RESET.match(code) is not None
        if reset is None and in_reset:
            reset = 1 if stripped.endswith("begin") else 0 if stripped.endswith(")") else None
        elif reset == 0:
            reset = None if stripped.endswith(";") else 0
        elif reset is not None:
            reset -= len(re.findall(r"\bend\b", code))
            reset, in_reset = (reset + len(re.findall(r"\bbegin\b", code)), True) if reset > 0 else (None, False)
        if in_reset:
            previous = stripped
            continue

        # A statement runs on while its brackets are open or its expression lacks a semicolon
        if open_place:
            place = dict(open_place, regions=[(len(code) - len(stripped), len(code))], condition=None,
                         else_body=False, continued=True)
        else:
            place, depth = dict(statement(code, previous), continued=False), 0
        depth += code.count("(") + code.count("{") - code.count(")") - code.count("}")
        open_place = None if depth <= 0 and (place["kind"] in (None, "if") or stripped.endswith(";")) else place
        previous = stripped
        if place["kind"] and place["regions"]:
            yield number, lines[number - 1], place, classify(code, place)


def candidates(paths, since):
    """Lines that can take a fault, in the files named and the folders' files but packages."""
    files = [path for path in paths if not os.path.isdir(path)] + sorted(
        os.path.join(path, name) for path in paths if os.path.isdir(path) for name in os.listdir(path)
        if name.endswith(".sv") and not name.endswith("_pkg.sv"))
    found = []
    for path in files:
        diff = subprocess.run(["git", "diff", "-U0", since, "--", path], capture_output=True, text=True,
                              check=True).stdout if since else ""
        fresh = {line for first, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M)
                 for line in range(int(first), int(first) + int(count or 1))}
        for number, text, place, kind in scan(path):
            operators = [operator for operator in OPERATORS if mutate(operator, text, place)]
            if operators and (not since or number in fresh):
                found.append({"unit": os.path.basename(os.path.dirname(path)), "file": os.path.normpath(path),
                              "line": number, "text": text, "place": place, "class": kind, "operators": operators})
    return found


# ============================================================================
# Draw
# ============================================================================

def seeded(seed, label, size=65536):
    """A seeded byte stream, the random source of shuf and of a fault's pick."""
    return b"".join(hashlib.sha256(f"{seed}:{label}:{index}".encode()).digest() for index in range(size // 32))


def draw(pool, count, seed):
    """Units share the count by their number of lines, largest remainder first. A unit's lines
    are shuffled by kind and taken from each kind in turn, odd shares leaning to each kind in turn."""
    units = sorted({item["unit"] for item in pool})
    shares = {unit: count * sum(item["unit"] == unit for item in pool) / len(pool) for unit in units}
    totals = {unit: int(shares[unit]) for unit in units}
    for unit in sorted(units, key=lambda unit: (totals[unit] - shares[unit], unit))[:count - sum(totals.values())]:
        totals[unit] += 1
    picked, kinds = [], ["control", "data"]
    for unit in units:
        lines = {f"{item['file']}:{item['line']}": item for item in pool if item["unit"] == unit}
        turns = []
        for kind in kinds:
            with tempfile.NamedTemporaryFile() as source:
                source.write(seeded(seed, f"{unit}-{kind}"))
                source.flush()
                keys = "".join(key + "\n" for key in sorted(lines) if lines[key]["class"] == kind)
                turns.append(subprocess.run(["shuf", f"--random-source={source.name}"], input=keys,
                                            capture_output=True, text=True, check=True).stdout.split())
        picked += [lines[key] for pair in itertools.zip_longest(*turns) for key in pair if key][:totals[unit]]
        if totals[unit] % 2:
            kinds.reverse()
    return sorted(picked, key=lambda item: (item["file"], item["line"]))


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines and their faults into a table")
    parser.add_argument("--table", required=True, help="a new table starts with its banner")
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST", help="test of a unit's rows")
    parser.add_argument("--since", metavar="REVISION", help="draw only lines added or changed after a revision")
    parser.add_argument("paths", nargs="+", help="unit folders (rtl/sched), or files, packages included")
    arguments = parser.parse_args()
    tests = dict(pair.split("=", 1) for pair in arguments.test)
    rule = "# " + "=" * 76 + "\n"
    text = open(arguments.table).read() if os.path.exists(arguments.table) else \
        f"{rule}# {os.path.basename(arguments.table)}\n# Deliberate test bugs planted in copies of the RTL\n{rule}" \
        + "\t".join(COLUMNS) + "\n"
    rows = [dict(zip(COLUMNS, entry.split("\t"))) for entry in text.splitlines() if re.match(r"m\d+\t", entry)]

    # A drawn line is also known by its text, because lines move as the design changes
    taken = {(row["file"], code_of(row["old"])) for row in rows}
    pool = [item for item in candidates(arguments.paths, arguments.since)
            if (item["file"], code_of(item["text"])) not in taken]
    untested = sorted({item["unit"] for item in pool} - set(tests))
    if not pool:
        sys.exit("draw: no line left to draw")
    if untested:
        sys.exit(f"draw: no --test for {' '.join(untested)}")

    # Ids go on from every earlier draw, so that a removed row's id is never given again
    drawn = sum(int(count) for count in re.findall(r"^# draw with seed \S+: (\d+) rows", text, re.M))
    first = 1 + max([drawn] + [int(row["id"][1:]) for row in rows])
    picked = draw(pool, arguments.count, arguments.seed)
    text += f"# draw with seed {arguments.seed}: {len(picked)} rows\n# drawn from {' '.join(arguments.paths)}"
    text += f", lines changed after {arguments.since}\n" if arguments.since else "\n"
    for number, item in enumerate(picked, start=first):
        pick = int.from_bytes(seeded(arguments.seed, f"{item['file']}:{item['line']}", 32)[:8], "big")
        operator = item["operators"][pick % len(item["operators"])]
        text += "\t".join([f"m{number:02d}", item["unit"], item["file"], str(item["line"]), item["class"],
                           operator[0], tests[item["unit"]], item["text"].strip(),
                           mutate(operator, item["text"], item["place"]).strip(), ""]) + "\n"
    with open(arguments.table, "w") as handle:
        handle.write(text)
    print(f"{len(picked)} rows drawn from {len(pool)} lines into {arguments.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
