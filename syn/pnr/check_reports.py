#!/usr/bin/env python3
# ============================================================================
# check_reports.py
# Reads the layout flow's reports of each unit
# ============================================================================

"""Checks every laid-out unit for routing, DRC, port delays and timing at each corner.

Exits 1 when a report is missing, a section is missing, a line cannot be
parsed, or a target is missed.
"""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")
DELAYS = ("max", "min")

# Metrics of the final report that the table needs
METRICS = (
    "finish__design__instance__count__stdcell",
    "finish__design__instance__count__macros",
    "finish__design__instance__count__class:tap_cell",
    "finish__design__instance__area__stdcell",
    "finish__design__instance__area__macros",
    "finish__design__core__area",
)

# Cells of the netlist as it enters the floorplan, before any repair
FLOORPLAN_METRICS = (
    "floorplan__design__instance__count__stdcell",
)


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


# ============================================================================
# Timing and wiring
# ============================================================================

def read_signoff(path):
    """Returns {(delay, corner): {group: slack}} and the wiring counts."""
    timing = {}
    wiring = {}
    section = None
    ended = False
    for number, line in enumerate(read_text(path).splitlines(), 1):
        text = line.strip()
        where = f"{path}:{number}"
        if ended:
            raise ReportError(f"{where}: text after the end: '{text}'")
        if not text or re.fullmatch(r"-+", text) or re.fullmatch(r"Group\s+Slack", text):
            continue
        if re.fullmatch(r"design \S+", text):
            continue
        match = re.fullmatch(r"section (max|min) (\S+)", text)
        if match:
            section = (match.group(1), match.group(2))
            timing[section] = {}
            continue
        if text == "section wiring":
            section = "wiring"
            continue
        if text == "end":
            ended = True
            continue
        match = re.fullmatch(r"(nets|unrouted) (\d+)", text)
        if match and section == "wiring":
            wiring[match.group(1)] = int(match.group(2))
            continue
        # Group names can hold a space, as "path delay" does
        match = re.fullmatch(r"(\S+(?: \S+)*)\s+(-?\d+(?:\.\d+)?)", text)
        if match and isinstance(section, tuple):
            timing[section][match.group(1)] = float(match.group(2))
            continue
        raise ReportError(f"{where}: unparsed line '{text}'")
    if not ended:
        raise ReportError(f"{path}: no end line, the report was cut short")
    for delay in DELAYS:
        for corner in CORNERS:
            if (delay, corner) not in timing:
                raise ReportError(f"{path}: no section '{delay} {corner}'")
    for key in ("nets", "unrouted"):
        if key not in wiring:
            raise ReportError(f"{path}: no '{key}' line in the wiring section")
    return timing, wiring


def clocks_of(sdc_path):
    clocks = re.findall(r"create_clock\s.*?-name\s+\{?(\w+)\}?", read_text(sdc_path))
    if not clocks:
        raise ReportError(f"{sdc_path}: no clock")
    return sorted(set(clocks))


# ============================================================================
# Port delays
# ============================================================================

def read_ports(path):
    """Every bit of the top module's ports, as {name: direction}."""
    ports = {}
    text = read_text(path)
    for match in re.finditer(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([^;]+);",
                             text, re.MULTILINE):
        direction, high, low, names = match.groups()
        for name in (item.strip() for item in names.split(",")):
            if not re.fullmatch(r"\\?[\w$.\[\]]+", name):
                raise ReportError(f"{path}: unparsed port '{name}'")
            if high is None:
                ports[name] = direction
                continue
            step = 1 if int(high) >= int(low) else -1
            for bit in range(int(low), int(high) + step, step):
                ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise ReportError(f"{path}: no port")
    return ports


def read_port_delays(path):
    """The clock ports and {(port, kind, delay)} of the written constraints."""
    clock_ports = set()
    delays = set()
    for number, line in enumerate(read_text(path).splitlines(), 1):
        text = line.strip()
        match = re.fullmatch(r"create_clock\s.*\[get_ports \{(\S+)\}\]", text)
        if match:
            clock_ports.add(match.group(1))
            continue
        if not re.match(r"set_(input|output)_delay\b", text):
            continue
        match = re.fullmatch(r"set_(input|output)_delay\s+-?[\d.]+\s+-clock \[get_clocks \{\w+\}\]"
                             r"\s+(?:-clock_fall\s+)?-(min|max)\s+-add_delay\s+"
                             r"\[get_ports \{([^}]+)\}\]", text)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line '{text}'")
        for port in match.group(3).split():
            delays.add((port, match.group(1), match.group(2)))
    return clock_ports, delays


def ports_without_delays(netlist, sdc):
    """Ports but the clocks that lack a minimum or a maximum delay."""
    ports = read_ports(netlist)
    clock_ports, delays = read_port_delays(sdc)
    missing = []
    for port, direction in sorted(ports.items()):
        if port in clock_ports:
            continue
        kind = "input" if direction == "input" else "output"
        for delay in DELAYS:
            if (port, kind, delay) not in delays:
                missing.append(f"{port} ({kind} {delay})")
    return missing


# ============================================================================
# Router DRC
# ============================================================================

def read_drc(path):
    """Counts the violations of the detailed router's DRC report."""
    count = 0
    for number, line in enumerate(read_text(path).splitlines(), 1):
        text = line.strip()
        if not text:
            continue
        if text.startswith("violation type:"):
            count += 1
        elif re.match(r"(srcs:|bbox\s*=|comment:|congestion information)", text):
            continue
        else:
            raise ReportError(f"{path}:{number}: unparsed line '{text}'")
    return count


def read_route_log(path):
    """The last violation count that the detailed router printed."""
    counts = re.findall(r"Number of violations = (\d+)", read_text(path))
    if not counts:
        raise ReportError(f"{path}: no violation count")
    return int(counts[-1])


def read_exit_code(path):
    text = read_text(path).strip()
    if not re.fullmatch(r"\d+", text):
        raise ReportError(f"{path}: unparsed exit code '{text}'")
    return int(text)


def read_metrics(path, keys):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    for key in keys:
        if key not in metrics:
            raise ReportError(f"{path}: no metric {key}")
    return metrics


# ============================================================================
# One unit
# ============================================================================

def check_unit(work, unit):
    design = f"bqt_{unit}"
    reports = work / "reports" / PLATFORM / design / VARIANT
    logs = work / "logs" / PLATFORM / design / VARIANT
    results = work / "results" / PLATFORM / design / VARIANT

    timing, wiring = read_signoff(reports / "bqt_signoff.rpt")
    clocks = clocks_of(results / "6_final.sdc")
    missing_delays = ports_without_delays(results / "6_final.v", results / "6_final.sdc")
    drc = read_drc(reports / "5_route_drc.rpt")
    route_drc = read_route_log(logs / "5_2_route.log")
    metrics = read_metrics(logs / "6_report.json", METRICS)
    floorplan = read_metrics(logs / "2_1_floorplan.json", FLOORPLAN_METRICS)
    try:
        equiv = read_exit_code(work / "equiv" / design / "exit_code")
    except ReportError as error:
        equiv = None
        equiv_error = str(error)

    failures = []
    if equiv is None:
        failures.append(equiv_error)
    elif equiv != 0:
        failures.append(f"equivalence check ended with exit code {equiv}, not 0")
    if missing_delays:
        failures.append(f"{len(missing_delays)} port delays missing, such as {missing_delays[0]}")
    if wiring["unrouted"]:
        failures.append(f"{wiring['unrouted']} unrouted nets")
    if drc or route_drc:
        failures.append(f"{max(drc, route_drc)} router DRC violations")

    worst = {}
    for (delay, corner), groups in timing.items():
        for clock in clocks:
            if clock not in groups:
                raise ReportError(f"{design}: no {clock} slack at {delay} {corner}")
        for group, slack in groups.items():
            worst[(delay, corner, group)] = slack
            if slack < 0:
                kind = "setup" if delay == "max" else "hold"
                failures.append(f"{kind} slack {slack:.1f} ps on {group} at {corner}")

    # The standard-cell count leaves out fillers and holds the tap cells
    cells = (metrics["finish__design__instance__count__stdcell"]
             - metrics["finish__design__instance__count__class:tap_cell"])
    row = {
        "unit": design,
        "netlist": floorplan["floorplan__design__instance__count__stdcell"],
        "cells": cells,
        "macros": metrics["finish__design__instance__count__macros"],
        "core_um2": metrics["finish__design__core__area"],
        "nets": wiring["nets"],
        "unrouted": wiring["unrouted"],
        "drc": max(drc, route_drc),
        "equiv": equiv,
        "worst": worst,
        "failures": failures,
    }
    return row


def slack_text(worst, delay, corner, group):
    slack = worst.get((delay, corner, group))
    return "-" if slack is None else f"{slack:.0f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, type=Path, help="the flow's work folder")
    parser.add_argument("units", nargs="+", help="units, such as qm or shp")
    args = parser.parse_args()

    rows = []
    errors = []
    for unit in args.units:
        try:
            rows.append(check_unit(args.work, unit))
        except ReportError as error:
            errors.append(str(error))

    print(f"{'unit':<12}{'netlist':>8}{'cells':>8}{'macros':>7}{'core_um2':>10}{'unrouted':>9}{'drc':>5}{'equiv':>6}"
          f"  {'group':<13}{'setup_WC':>9}{'setup_BC':>9}{'hold_WC':>8}{'hold_BC':>8}")
    for row in rows:
        groups = sorted({group for (_, _, group) in row["worst"]})
        for index, group in enumerate(groups):
            lead = (f"{row['unit']:<12}{row['netlist']:>8}{row['cells']:>8}{row['macros']:>7}{row['core_um2']:>10.0f}"
                    f"{row['unrouted']:>9}{row['drc']:>5}{'-' if row['equiv'] is None else row['equiv']:>6}") if index == 0 else " " * 65
            print(f"{lead}  {group:<13}"
                  f"{slack_text(row['worst'], 'max', 'WC', group):>9}"
                  f"{slack_text(row['worst'], 'max', 'BC', group):>9}"
                  f"{slack_text(row['worst'], 'min', 'WC', group):>8}"
                  f"{slack_text(row['worst'], 'min', 'BC', group):>8}")
    print("Netlist counts the cells that enter the floorplan and cells those of the")
    print("final layout, fillers and taps left out. Slack is in ps, setup at maximum")
    print("and hold at minimum delay for each corner.")
    print("The equivalence column holds the exit code of the check, which passes only at 0.")

    for row in rows:
        for failure in row["failures"]:
            errors.append(f"{row['unit']}: {failure}")
    for error in errors:
        print(f"pnr: FAIL {error}")
    if errors:
        return 1
    print(f"pnr: pass, {len(rows)} units routed and proven equal to the RTL, with no DRC "
          "violation, no negative slack and both delays on every port")
    return 0


if __name__ == "__main__":
    sys.exit(main())
