#!/usr/bin/env python3
# ============================================================================
# summary.py
# Mutant outcomes from the run results
# ============================================================================

import argparse
import os
import sys

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "old", "new", "waiver"]
MAX_WAIVERS = 2


def read_table(path):
    rows = []
    with open(path) as handle:
        for entry in handle:
            fields = entry.rstrip("\n").split("\t")
            if entry.startswith("#") or fields[0] in ("", "id"):
                continue
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def read_result(path):
    try:
        with open(path) as handle:
            words = handle.read().split()
    except FileNotFoundError:
        return "missing", 0
    return words[0], int(words[1]) if len(words) > 1 else 0


def main():
    parser = argparse.ArgumentParser(description="Summarize a mutant run")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--dir", default="build/mutants")
    arguments = parser.parse_args()

    rows = read_table(arguments.table)
    baselines = {}
    for test in sorted({row["test"] for row in rows}):
        state, seconds = read_result(os.path.join(arguments.dir, f"base_{test}", "result"))
        baselines[test] = state
        print(f"baseline {test:18} {state:12} {seconds:4} s")

    # Outcomes
    outcomes = {}
    report = []
    for row in rows:
        state, seconds = read_result(os.path.join(arguments.dir, row["id"], "result"))
        if state in ("line-gone", "build-error", "timeout", "missing"):
            outcome = state
        elif baselines[row["test"]] != "pass":
            outcome = "baseline-failed"
        elif state == "fail":
            outcome = "killed"
        elif state == "equivalent":
            outcome = "equivalent"
        elif row["waiver"]:
            outcome = "waived"
        else:
            outcome = "survived"
        outcomes[outcome] = outcomes.get(outcome, 0) + 1
        report.append((row, outcome, seconds))

    for row, outcome, seconds in report:
        print(f"{row['id']}  {row['unit']:6} {row['class']:7} {row['test']:16} {outcome:15} {seconds:4} s  "
              f"{row['file']}:{row['line']}")

    with open(os.path.join(arguments.dir, "results.tsv"), "w") as handle:
        handle.write("id\tunit\tclass\ttest\toutcome\tseconds\n")
        for row, outcome, seconds in report:
            handle.write(f"{row['id']}\t{row['unit']}\t{row['class']}\t{row['test']}\t{outcome}\t{seconds}\n")

    waivers = sum(1 for row in rows if row["waiver"])
    order = ["killed", "survived", "waived", "equivalent", "build-error", "timeout", "line-gone", "baseline-failed",
             "missing"]
    counts = ", ".join(f"{outcomes.get(name, 0)} {name}" for name in order if outcomes.get(name) or name in order[:5])
    print(f"mutants: {len(rows)} rows, {counts}")

    # Anything but a kill or a waiver fails the run
    bad = sum(count for name, count in outcomes.items() if name not in ("killed", "waived", "equivalent"))
    if waivers > MAX_WAIVERS:
        print(f"mutants: {waivers} waivers, at most {MAX_WAIVERS} are allowed")
        return 1
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
