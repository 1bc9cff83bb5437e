#!/usr/bin/env python3
# ============================================================================
# draw.py
# Draws mutant lines and their faults
# ============================================================================

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

TABLE_COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "old", "new", "waiver"]

# ============================================================================
# Operators
# ============================================================================

# The order must not change, because a line's fault is a seeded choice by
# position among the operators that apply to it.
OPERATORS = [
    "eq_to_ne",
    "ne_to_eq",
    "lt_to_le",
    "le_to_lt",
    "gt_to_ge",
    "ge_to_gt",
    "and_to_or",
    "or_to_and",
    "add_to_sub",
    "sub_to_add",
    "invert_condition",
    "swap_bit_constant",
    "drop_else_assignment",
    "constant_plus_one",
    "flip_bit_select",
    "bitand_to_bitor",
    "bitor_to_bitand",
    "drop_negation",
]

TOKEN = re.compile(
    r"\s+"
    r"|\d*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+"
    r"|'[01xXzZ]"
    r"|\d[\d_]*"
    r"|[A-Za-z_$][\w$]*"
    r"|<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|->|\*\*|~&|~\||~\^|\^~|::|\+\+|--"
    r"|."
)

OPERAND_END = re.compile(r"[\w$)\]}']$")


def tokenize(text, start, end):
    tokens = []
    position = start
    depth = 0
    while position < end:
        match = TOKEN.match(text, position)
        value = match.group(0)
        if value == "[":
            depth += 1
        if not value.isspace():
            tokens.append((position, value, depth))
        if value == "]":
            depth -= 1
        position = match.end()
    return tokens


def replace(text, position, old, new):
    return text[:position] + new + text[position + len(old):]


def binary_at(tokens, index):
    return index > 0 and OPERAND_END.search(tokens[index - 1][1]) is not None


def plus_one(literal):
    match = re.fullmatch(r"(\d*)'([sS]?)([dDhH])\s*([0-9a-fA-F_]+)", literal)
    if match:
        size, signed, base, digits = match.groups()
        radix = 10 if base in "dD" else 16
        value = int(digits.replace("_", ""), radix) + 1
        if size and value >= (1 << int(size)):
            return None
        text = str(value) if radix == 10 else format(value, "x")
        return f"{size}'{signed}{base}{text}"
    if re.fullmatch(r"\d[\d_]*", literal):
        return str(int(literal.replace("_", "")) + 1)
    return None


def apply_operator(name, line, regions, statement):
    """Returns the mutated line, or None where the operator does not apply."""
    simple = {
        "eq_to_ne": ("==", "!="),
        "ne_to_eq": ("!=", "=="),
        "lt_to_le": ("<", "<="),
        "le_to_lt": ("<=", "<"),
        "gt_to_ge": (">", ">="),
        "ge_to_gt": (">=", ">"),
        "and_to_or": ("&&", "||"),
        "or_to_and": ("||", "&&"),
    }
    for start, end in regions:
        tokens = tokenize(line, start, end)
        for index, (position, value, depth) in enumerate(tokens):
            if name in simple and value == simple[name][0]:
                return replace(line, position, value, simple[name][1])
            if name == "add_to_sub" and value == "+" and depth == 0 and binary_at(tokens, index):
                return replace(line, position, value, "-")
            if name == "sub_to_add" and value == "-" and depth == 0 and binary_at(tokens, index):
                return replace(line, position, value, "+")
            if name == "bitand_to_bitor" and value == "&" and depth == 0 and binary_at(tokens, index):
                return replace(line, position, value, "|")
            if name == "bitor_to_bitand" and value == "|" and depth == 0 and binary_at(tokens, index):
                return replace(line, position, value, "&")
            if name == "swap_bit_constant":
                swapped = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}.get(value)
                if swapped:
                    return replace(line, position, value, swapped)
            if name == "constant_plus_one" and depth == 0 and not re.fullmatch(r"\d*'[sS]?[bB].*", value):
                bigger = plus_one(value)
                following = tokens[index + 1][1] if index + 1 < len(tokens) else ""
                if bigger and following != "'" and not (value.isdigit() and following == "'"):
                    return replace(line, position, value, bigger)
            if name == "flip_bit_select" and depth == 1 and value.isdigit():
                before = tokens[index - 1][1] if index > 0 else ""
                after = tokens[index + 1][1] if index + 1 < len(tokens) else ""
                if before == "[" and after == "]" and index > 1 and OPERAND_END.search(tokens[index - 2][1]):
                    return replace(line, position, value, str(int(value) ^ 1))
            if name == "drop_negation" and value == "!" and depth == 0:
                return replace(line, position, value, "")
    if name == "invert_condition" and statement["condition"]:
        start, end = statement["condition"]
        return line[:start] + "!(" + line[start:end] + ")" + line[end:]
    if name == "drop_else_assignment" and statement["else_body"] and strip_comment(line).rstrip().endswith(";"):
        indent = re.match(r"\s*", line).group(0)
        body = line.strip()
        if body.startswith("else "):
            return indent + "else ;"
        return indent + ";"
    return None


# ============================================================================
# Line classification
# ============================================================================

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|localparam|parameter|"
    r"typedef|input|output|inout|import|export|struct|enum|union|type|const|var|automatic|"
    r"function|endfunction|task|endtask|module|endmodule|package|endpackage|interface|"
    r"generate|endgenerate|begin|end|endcase|default\s*:?\s*$|always|always_ff|always_comb|"
    r"always_latch|initial|final|assert|assume|cover|property|sequence)\b"
)
USER_DECLARATION = re.compile(
    r"^\s*[A-Za-z_]\w*(::\w+)?(\s*#\(.*\))?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*"
    r"\s*(,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*)*;\s*$"
)
ASSIGNMENT = re.compile(
    r"^(\s*(assign\s+)?)"
    r"([A-Za-z_][\w$]*(\s*\[[^\]]*\])*(\.[A-Za-z_][\w$]*(\s*\[[^\]]*\])*)*|\{[^}]*\})"
    r"\s*(<=|=)(?!=)"
)
CASE_LABEL = re.compile(r"^(\s*([A-Za-z_][\w:]*|\d*'[sSbBoOdDhH0-9a-fA-F_]+|\d+|default)"
                        r"(\s*,\s*([A-Za-z_][\w:]*|\d*'[sSbBoOdDhH0-9a-fA-F_]+|\d+))*\s*:)(?!:)")
RESET_BRANCH = re.compile(r"^\s*if\s*\(\s*(!|~)\s*\w*rst\w*\s*\)")
CONSTANT_FUNCTION = re.compile(r"^\s*function\s+(automatic\s+)?(int|integer|longint)\b")
GENERATE_IF = re.compile(r"^\s*(end\s+)?(else\s+)?if\b.*\bbegin\s*:\s*\w+\s*$")
CONTROL_WORDS = {
    "valid", "ready", "vld", "rdy", "state", "ptr", "pointer", "head", "tail", "req", "ack",
    "grant", "gnt", "busy", "full", "empty", "pop", "push", "start", "done", "pending", "stall",
    "fire", "taken", "take", "accept", "enable", "en", "we", "re", "sel", "last", "sop", "eop",
    "tvalid", "tready", "tlast", "fill", "fetch", "init", "wait", "turn", "refuse", "error",
    "drop", "xoff", "pause", "hit", "match", "eligible", "ok", "alive", "commit", "issue",
}


def control_name(name):
    return any(part.lower() in CONTROL_WORDS for part in re.split(r"[_.\[\]\s]+", name))


def strip_comment(line):
    position = line.find("//")
    return line if position < 0 else line[:position]


def matching_paren(text, open_position):
    depth = 0
    for position in range(open_position, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return position
    return -1


def scan_file(path):
    """Yields (line number, text, statement) for lines that can take a fault."""
    with open(path) as handle:
        lines = handle.read().split("\n")

    in_block_comment = False
    preprocessor_depth = 0
    header_depth = None
    reset_depth = None
    in_constant_function = False
    open_kind = None
    paren_depth = 0
    previous_code = ""

    for number, raw in enumerate(lines, start=1):
        text = raw
        if in_block_comment:
            if "*/" not in text:
                continue
            text = " " * (text.index("*/") + 2) + text[text.index("*/") + 2:]
            in_block_comment = False
        while "/*" in text:
            start = text.index("/*")
            stop = text.find("*/", start + 2)
            if stop < 0:
                text = text[:start]
                in_block_comment = True
                break
            text = text[:start] + " " * (stop + 2 - start) + text[stop + 2:]
        code = strip_comment(text).rstrip()
        stripped = code.strip()

        # Preprocessor blocks hold checkers and synthesis-only text
        if re.match(r"`(ifdef|ifndef)\b", stripped):
            preprocessor_depth += 1
            continue
        if re.match(r"`endif\b", stripped):
            preprocessor_depth -= 1
            continue
        if preprocessor_depth > 0 or not stripped or stripped.startswith("`"):
            continue

        # Module headers and instance port lists
        if header_depth is None and re.match(r"(module|interface)\b", stripped):
            header_depth = 0
        if header_depth is not None:
            header_depth += code.count("(") - code.count(")")
            if stripped.endswith(";") and header_depth <= 0:
                header_depth = None
            previous_code = stripped
            continue

        # Constant functions only size the design
        if in_constant_function:
            if re.match(r"\s*endfunction\b", code):
                in_constant_function = False
            continue
        if CONSTANT_FUNCTION.match(code):
            in_constant_function = True
            continue

        # Reset branches hold only reset values
        if reset_depth == 0:
            if stripped.endswith(";"):
                reset_depth = None
            previous_code = stripped
            continue
        if reset_depth is not None:
            reset_depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            if reset_depth > 0:
                previous_code = stripped
                continue
            reset_depth = None
        elif RESET_BRANCH.match(code):
            if stripped.endswith("begin"):
                reset_depth = 1
            elif stripped.endswith(")"):
                reset_depth = 0
            previous_code = stripped
            continue

        continuation = open_kind is not None
        kind = open_kind
        statement = {"condition": None, "else_body": False, "regions": []}

        if not continuation:
            paren_depth = 0
            body_start = 0
            label = CASE_LABEL.match(code)
            if label and not re.match(r"\s*(if|else|assign)\b", code):
                body_start = label.end()
            body = code[body_start:]
            if DECLARATION.match(code) and not re.match(r"\s*(end\s+else|begin\s*:)", code):
                kind = "skip"
            elif USER_DECLARATION.match(code) and not ASSIGNMENT.match(code):
                kind = "skip"
            elif stripped.startswith((".", ")", "#(")) or "#(" in code:
                kind = "skip"
            elif re.match(r"\s*(for|while|repeat|foreach|case|casez|unique|priority)\b", body) or GENERATE_IF.match(code):
                kind = "skip"
            elif re.match(r"\s*(end\s+)?else\s+if\b|\s*if\b", body):
                kind = "if"
                open_position = code.index("(", body_start + body.index("if"))
                close_position = matching_paren(code, open_position)
                if close_position > 0:
                    statement["condition"] = (open_position + 1, close_position)
                    statement["regions"].append((open_position + 1, close_position))
                    rest = code[close_position + 1:]
                    inline = ASSIGNMENT.match(rest)
                    if inline:
                        statement["regions"].append((close_position + 1 + inline.end(), len(code)))
                else:
                    statement["regions"].append((open_position + 1, len(code)))
            elif re.match(r"\s*return\b", body):
                kind = "return"
                statement["regions"].append((body_start + body.index("return") + 6, len(code)))
            elif re.match(r"\s*(end\s+)?else\b", body):
                inline = ASSIGNMENT.match(body[body.index("else") + 4:])
                if inline:
                    kind = "assign"
                    offset = body_start + body.index("else") + 4
                    statement["regions"].append((offset + inline.end(), len(code)))
                    statement["else_body"] = True
                else:
                    kind = "skip"
            else:
                assignment = ASSIGNMENT.match(body)
                if assignment:
                    kind = "assign"
                    statement["regions"].append((body_start + assignment.end(), len(code)))
                    if re.search(r"\belse(\s+begin)?$", previous_code) and not re.search(
                        r"\belse\s+if\b", previous_code
                    ):
                        statement["else_body"] = not ASSIGNMENT.match(body).group(2)
                else:
                    kind = "skip"
        else:
            statement["regions"].append((len(code) - len(code.lstrip()), len(code)))

        # Statements that run past this line
        paren_depth += code.count("(") + code.count("{") - code.count(")") - code.count("}")
        if kind in ("assign", "return", "skip_statement") or (kind == "skip" and not continuation):
            finished = stripped.endswith(";") and paren_depth <= 0
        elif kind == "if":
            finished = paren_depth <= 0
        else:
            finished = stripped.endswith(";") or paren_depth <= 0
        if kind == "skip" and not finished and not stripped.endswith(("begin", "end")):
            open_kind = "skip"
        elif kind in ("assign", "return", "if") and not finished:
            open_kind = kind
        else:
            open_kind = None
        if kind == "skip" and (stripped.endswith(("begin", "end")) or stripped.startswith("end")):
            open_kind = None
        previous_code = stripped

        if kind in ("assign", "return", "if") and statement["regions"]:
            statement["kind"] = kind
            statement["continuation"] = continuation
            yield number, raw, statement


def classify(line, statement):
    code = strip_comment(line)
    if statement["kind"] == "if" and not statement["continuation"]:
        return "control"
    target = ASSIGNMENT.match(re.sub(r"^\s*(end\s+)?else\s+", "", CASE_LABEL.sub("", code, count=1)))
    if target and control_name(target.group(3)):
        return "control"
    start, end = statement["regions"][-1]
    values = [value for _, value, _ in tokenize(code, start, end)]
    if "&&" in values or "||" in values:
        return "control"
    if any(value in ("+", "-", "*", "<<", ">>", "{", "+:", "-:") for value in values):
        return "data"
    if any(value in ("==", "!=", "<", ">", "<=", ">=", "!") for value in values) and "?" not in values:
        return "control"
    return "data"


# ============================================================================
# Test choice
# ============================================================================

TEST_RULES = [
    ("calloc", None, "unit_calloc"),
    ("cbuf", None, "unit_calloc"),
    ("qm", None, "unit_qm"),
    ("shp", None, "unit_shp"),
    ("common", r"bqt_ram_", "unit_ram"),
    ("common", None, "top_smoke_1"),
    ("adm", r"express|expr", "top_express_1"),
    ("adm", r"wred|pool|thresh|xoff|xon|headroom|lossless|color|shared|alpha|dyn", "top_admission_1"),
    ("adm", r"error|bad|runt|giant|malformed|truncat|fcs|abort", "top_errors_1"),
    ("adm", None, "top_smoke_1"),
    ("deq", r"express|expr|ptp|sync", "top_express_1"),
    ("deq", None, "top_smoke_1"),
    ("sched", None, "top_random_1"),
    ("regs", None, "top_smoke_1"),
    ("top", None, "top_smoke_1"),
]


def choose_test(unit, path, line):
    text = path + " " + line
    for rule_unit, pattern, test in TEST_RULES:
        if rule_unit == unit and (pattern is None or re.search(pattern, text, re.IGNORECASE)):
            return test
    return "top_smoke_1"


# ============================================================================
# Draw
# ============================================================================


def seeded_bytes(seed, label, count=65536):
    blocks = []
    index = 0
    while len(blocks) * 32 < count:
        blocks.append(hashlib.sha256(f"{seed}:{label}:{index}".encode()).digest())
        index += 1
    return b"".join(blocks)[:count]


def seeded_index(seed, label, size):
    return int.from_bytes(hashlib.sha256(f"{seed}:{label}".encode()).digest()[:8], "big") % size


def shuf(items, count, seed, label, work):
    """Draws count items with shuf, reading its random bytes from a seeded file."""
    source = os.path.join(work, f"random-{label}.bin")
    with open(source, "wb") as handle:
        handle.write(seeded_bytes(seed, label))
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [item for item in result.stdout.split("\n") if item]


def apportion(total, weights):
    """Largest remainder split of total in proportion to weights."""
    whole = sum(weights.values())
    shares = {key: total * weight / whole for key, weight in weights.items()}
    counts = {key: int(share) for key, share in shares.items()}
    order = sorted(weights, key=lambda key: (-(shares[key] - counts[key]), key))
    for key in order[: total - sum(counts.values())]:
        counts[key] += 1
    return counts


def design_files(root, packages=False):
    files = []
    with open(os.path.join(root, "rtl", "bqt_top.f")) as handle:
        for entry in handle:
            entry = entry.strip()
            if not entry or entry.startswith(("+", "-", "#", "//")):
                continue
            if entry.endswith("_pkg.sv") and not packages:
                continue
            files.append(os.path.join("rtl", entry))
    return files


def changed_lines(root, since, path):
    """Numbers of the lines of a file that were added or changed after a commit."""
    result = subprocess.run(
        ["git", "-C", root, "diff", "--no-color", "--no-ext-diff", "-U0", "-M", since, "--", path],
        capture_output=True,
        text=True,
        check=True,
    )
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        first = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(first, first + count))
    return numbers


def candidates(root, packages=False, exclude=(), files=(), since=None):
    found = []
    for path in design_files(root, packages):
        unit = path.split("/")[1]
        if unit in exclude or (files and path not in files):
            continue
        fresh = changed_lines(root, since, path) if since else None
        for number, text, statement in scan_file(os.path.join(root, path)):
            if fresh is not None and number not in fresh:
                continue
            applicable = [name for name in OPERATORS if apply_operator(name, text, statement["regions"], statement)]
            if applicable:
                found.append(
                    {
                        "unit": unit,
                        "file": path,
                        "line": number,
                        "text": text,
                        "statement": statement,
                        "operators": applicable,
                        "class": classify(text, statement),
                    }
                )
    return found


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for entry in handle:
            if entry.startswith("#") or not entry.strip():
                continue
            fields = entry.rstrip("\n").split("\t")
            # Catch and proof rows name drawn rows and are not draws
            if not re.fullmatch(r"m\d+", fields[0]):
                continue
            rows.append(dict(zip(TABLE_COLUMNS, fields + [""] * (len(TABLE_COLUMNS) - len(fields)))))
    return rows


def code_of(text):
    return re.sub(r"\s+", "", strip_comment(text))


def draw(root, count, seed, existing, **scope):
    pool = candidates(root, **scope)

    # Lines move as the design changes, so a drawn line is also known by its text
    taken = {(row["file"], row["line"]) for row in existing}
    taken_text = {(row["file"], code_of(row["old"])) for row in existing}
    pool = [
        item
        for item in pool
        if (item["file"], str(item["line"])) not in taken and (item["file"], code_of(item["text"])) not in taken_text
    ]

    # Units weigh by their count of lines that can take a fault
    sizes = {}
    by_key = {}
    for item in pool:
        sizes[item["unit"]] = sizes.get(item["unit"], 0) + 1
        by_key.setdefault((item["unit"], item["class"]), []).append(item)
    totals = apportion(count, sizes)

    # Each unit splits its share evenly, and odd shares lean to each class in turn
    plan = {"control": {}, "data": {}}
    lean_control = True
    for unit in sorted(totals):
        control = totals[unit] // 2
        if totals[unit] % 2:
            control += 1 if lean_control else 0
            lean_control = not lean_control
        control = min(control, len(by_key.get((unit, "control"), [])))
        data = min(totals[unit] - control, len(by_key.get((unit, "data"), [])))
        control = min(totals[unit] - data, len(by_key.get((unit, "control"), [])))
        plan["control"][unit] = control
        plan["data"][unit] = data

    picked = []
    with tempfile.TemporaryDirectory() as work:
        for kind in ("control", "data"):
            for unit in sorted(plan[kind]):
                wanted = plan[kind][unit]
                if wanted == 0:
                    continue
                items = {f"{item['file']}:{item['line']}": item for item in by_key[(unit, kind)]}
                for key in shuf(sorted(items), wanted, seed, f"{unit}-{kind}", work):
                    picked.append(items[key])
    picked.sort(key=lambda item: (item["file"], item["line"]))
    return picked, sizes


def scope_text(scope):
    """Comment line that records where a later draw took its lines from."""
    parts = []
    if scope["files"]:
        parts.append("from " + ", ".join(scope["files"]) + " only")
    if scope["since"]:
        parts.append(f"from lines added or changed after commit {scope['since']}")
    if scope["packages"]:
        parts.append("with the packages' functions")
    if scope["exclude"]:
        parts.append("without " + " and ".join(f"rtl/{unit}" for unit in scope["exclude"]))
    return "# drawn " + ", ".join(parts) + "\n" if parts else ""


def write_rows(path, rows, seed, fresh, scope=None):
    with open(path, "a" if not fresh else "w") as handle:
        if fresh:
            handle.write(
                "# ============================================================================\n"
                "# mutants.tsv\n"
                "# Deliberate test bugs planted in copies of the RTL\n"
                "# ============================================================================\n"
                "#\n"
                "# Every row is a one-line fault that is planted on purpose in a copy of rtl/\n"
                "# and run against the named test, which must fail. The lines were drawn by\n"
                "# dv/mutants/draw.py with shuf from the files of rtl/bqt_top.f less the\n"
                "# packages, in proportion to each unit's count of lines that can take a\n"
                "# fault, half in control logic and half in the datapath. Reset branches,\n"
                "# constant functions, generate conditions and checker code are not drawn.\n"
                "#\n"
                "# Rows are never edited after a run. A row is removed only if it does not\n"
                "# build or its line is gone, and later draws only add rows. The waiver\n"
                "# column holds the reason for at most two waived survivors.\n"
                "#\n"
            )
            handle.write("\t".join(TABLE_COLUMNS) + "\n")
        handle.write(f"# draw with seed {seed}: {len(rows)} rows\n")
        if scope:
            handle.write(scope_text(scope))
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in TABLE_COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines and their faults")
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--add", action="store_true", help="append a later draw to the table")
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--packages", action="store_true", help="draw from the packages' functions too")
    parser.add_argument("--exclude", action="append", default=[], metavar="UNIT", help="leave a unit out")
    parser.add_argument("--file", action="append", default=[], metavar="PATH", help="draw from this file only")
    parser.add_argument("--since", metavar="COMMIT", help="draw only lines added or changed after a commit")
    arguments = parser.parse_args()
    scope = {
        "packages": arguments.packages,
        "exclude": arguments.exclude,
        "files": arguments.file,
        "since": arguments.since,
    }

    if arguments.list:
        for item in candidates(arguments.root, **scope):
            print(f"{item['class']:8} {item['file']}:{item['line']:<5} {','.join(item['operators']):40} "
                  f"{item['text'].strip()}")
        return 0

    table = os.path.join(arguments.root, arguments.table)
    existing = read_table(table)
    if existing and not arguments.add:
        sys.exit(f"{arguments.table} already holds a draw; use --add with a new seed for more rows")

    picked, sizes = draw(arguments.root, arguments.count, arguments.seed, existing, **scope)

    # Ids follow the draws, so a removed row's id is never given again
    drawn = 0
    if existing:
        with open(table) as handle:
            for entry in handle:
                match = re.match(r"# draw with seed \S+: (\d+) rows", entry)
                if match:
                    drawn += int(match.group(1))
    first = 1 + max([drawn] + [int(row["id"][1:]) for row in existing])
    rows = []
    for number, item in enumerate(picked, start=first):
        operator = item["operators"][
            seeded_index(arguments.seed, f"{item['file']}:{item['line']}", len(item["operators"]))
        ]
        new = apply_operator(operator, item["text"], item["statement"]["regions"], item["statement"])
        rows.append(
            {
                "id": f"m{number:02d}",
                "unit": item["unit"],
                "file": item["file"],
                "line": item["line"],
                "class": item["class"],
                "operator": operator,
                "test": choose_test(item["unit"], item["file"], item["text"]),
                "old": item["text"].strip(),
                "new": new.strip(),
                "waiver": "",
            }
        )
    write_rows(table, rows, arguments.seed, fresh=not existing, scope=scope)

    for unit in sorted(sizes):
        drawn = [row for row in rows if row["unit"] == unit]
        print(f"{unit:8} {sizes[unit]:5} lines  {len(drawn):2} drawn")
    print(f"{len(rows)} rows written to {arguments.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
