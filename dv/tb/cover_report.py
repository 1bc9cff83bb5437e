#!/usr/bin/env python3
# ============================================================================
# cover_report.py
# Hit counts of the cover points from merged coverage data
# ============================================================================

import argparse
import re
import sys
from collections import OrderedDict
from pathlib import Path

# Labels of cover properties in the sources, one label line above the keyword
LABEL = re.compile(r"^\s*(bqt_\w+)\s*:\s*\n\s*cover\s+property", re.MULTILINE)
GROUP = re.compile(r"^\s*covergroup\s+(bqt_\w+)", re.MULTILINE)


def read_points(path):
    """Return (kind, name, count) for every cover property and covergroup bin."""
    points = []
    with open(path, encoding="latin-1") as data:
        for number, line in enumerate(data, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)\s*$", line)
            if not match:
                sys.exit(f"cover: unparsed line {number} of {path}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            kind = fields.get("t")
            if kind == "user":
                points.append(("property", fields["o"], int(match.group(2))))
            elif kind == "covergroup":
                points.append(("bin", fields["h"], int(match.group(2))))
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("sources", nargs="+", help="files that hold cover points")
    args = parser.parse_args()

    expected_properties = set()
    expected_groups = set()
    for source in args.sources:
        text = Path(source).read_text()
        expected_properties.update(LABEL.findall(text))
        expected_groups.update(GROUP.findall(text))

    # Instances of one module add up under the property's label
    hits = OrderedDict()
    for kind, name, count in sorted(read_points(args.data)):
        hits[(kind, name)] = hits.get((kind, name), 0) + count

    missing = sorted(expected_properties - {name for kind, name in hits if kind == "property"})
    seen_groups = {name.split(".")[0] for kind, name in hits if kind == "bin"}
    missing += sorted(expected_groups - seen_groups)

    print(f"{'cover point':64} {'hits':>10}")
    for (kind, name), count in hits.items():
        print(f"{name:64} {count:>10}")
    for name in missing:
        print(f"{name:64} {'not built':>10}")

    never = [name for (kind, name), count in hits.items() if count == 0]
    print(f"cover: {len(hits)} points, {len(never)} never hit, {len(missing)} not in the data")
    for name in never:
        print(f"cover: {name} never hit")
    return 1 if never or missing or not hits else 0


if __name__ == "__main__":
    sys.exit(main())
