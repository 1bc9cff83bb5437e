#!/usr/bin/env python3
# ============================================================================
# check_reports.py
# Reads the layout flow's reports of each unit
# ============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
DELAYS = ("max", "min")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def lines(path):
    """Numbered lines of a report that are not blank."""
    return [(f"{path}:{number}", line.strip()) for number, line in enumerate(read(path).splitlines(), 1) if line.strip()]


def unparsed(where, text):
    return ReportError(f"{where}: unparsed line '{text}'")


# ============================================================================
# Reports
# ============================================================================

def signoff(path):
    """Worst slack by (delay, corner) and group, and the wiring counts, of the signoff report."""
    timing, wiring, section, ended = {}, {}, None, False
    for where, text in lines(path):
        if ended:
            raise ReportError(f"{where}: text after the end: '{text}'")
        match = re.fullmatch(r"section (max|min) (\S+)|section (wiring)|(nets|unrouted) (\d+)|"
                             r"(\S+(?: \S+)*)\s+(-?\d+(?:\.\d+)?)|(end)|design \S+|-+|Group\s+Slack", text)
        if not match or (match[4] and section != "wiring") or (match[6] and not isinstance(section, tuple)):
            raise unparsed(where, text)
        if match[1]:
            section = (match[1], match[2])
            timing[section] = {}
        elif match[3]:
            section = "wiring"
        elif match[4]:
            wiring[match[4]] = int(match[5])
        elif match[6]:
            # Group names can hold a space, as "path delay" does
            timing[section][match[6]] = float(match[7])
        ended = match[8] is not None
    if not ended:
        raise ReportError(f"{path}: no end line, the report was cut short")
    missing = [f"section '{delay} {corner}'" for delay in DELAYS for corner in CORNERS if (delay, corner) not in timing]
    missing += [f"'{key}' line in the wiring section" for key in ("nets", "unrouted") if key not in wiring]
    if missing:
        raise ReportError(f"{path}: no {missing[0]}")
    return timing, wiring


def missing_delays(netlist, sdc):
    """Ports but the clocks that lack a minimum or a maximum delay in the written constraints."""
    ports = {}
    for direction, high, low, names in re.findall(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([^;]+);",
                                                  read(netlist), re.M):
        for name in (item.strip() for item in names.split(",")):
            if not re.fullmatch(r"\\?[\w$.\[\]]+", name):
                raise ReportError(f"{netlist}: unparsed port '{name}'")
            bits = range(min(int(high), int(low)), max(int(high), int(low)) + 1) if high else [None]
            ports.update({name if bit is None else f"{name}[{bit}]": direction for bit in bits})
    if not ports:
        raise ReportError(f"{netlist}: no port")
    clocks, delays = set(), set()
    for where, text in lines(sdc):
        clock = re.fullmatch(r"create_clock\s.*\[get_ports \{(\S+)\}\]", text)
        clocks |= {clock[1]} if clock else set()
        if re.match(r"set_(input|output)_delay\b", text):
            match = re.fullmatch(r"set_(input|output)_delay\s+-?[\d.]+\s+-clock \[get_clocks \{\w+\}\]\s+"
                                 r"(?:-clock_fall\s+)?-(min|max)\s+-add_delay\s+\[get_ports \{([^}]+)\}\]", text)
            if not match:
                raise unparsed(where, text)
            delays |= {(port, match[1], match[2]) for port in match[3].split()}
    kinds = {port: "input" if direction == "input" else "output" for port, direction in ports.items()}
    return [f"{port} ({kinds[port]} {delay})" for port in sorted(ports) if port not in clocks
            for delay in DELAYS if (port, kinds[port], delay) not in delays]


def drc(report, log):
    """Violations of the detailed router's DRC report, or the last count of its log if higher."""
    count = 0
    for where, text in lines(report):
        if not re.match(r"violation type:|srcs:|bbox\s*=|comment:|congestion information", text):
            raise unparsed(where, text)
        count += text.startswith("violation type:")
    counts = re.findall(r"Number of violations = (\d+)", read(log))
    if not counts:
        raise ReportError(f"{log}: no violation count")
    return max(count, int(counts[-1]))


def metric(path, key):
    try:
        metrics = json.loads(read(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    if key not in metrics:
        raise ReportError(f"{path}: no metric {key}")
    return metrics[key]


# ============================================================================
# One unit
# ============================================================================

def check_unit(work, unit):
    design = f"bqt_{unit}"
    reports, logs, results = (work / kind / "asap7" / design / "base" for kind in ("reports", "logs", "results"))
    timing, wiring = signoff(reports / "bqt_signoff.rpt")
    clocks = sorted(set(re.findall(r"create_clock\s.*?-name\s+\{?(\w+)\}?", read(results / "6_final.sdc"))))
    if not clocks:
        raise ReportError(f"{results / '6_final.sdc'}: no clock")
    ports = missing_delays(results / "6_final.v", results / "6_final.sdc")
    violations = drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    # The standard-cell count leaves out fillers and holds the tap cells
    cells = (metric(logs / "6_report.json", "finish__design__instance__count__stdcell")
             - metric(logs / "6_report.json", "finish__design__instance__count__class:tap_cell"))
    netlist = metric(logs / "2_1_floorplan.json", "floorplan__design__instance__count__stdcell")
    # A unit without an equivalence verdict still shows its figures
    try:
        equiv = read(work / "equiv" / design / "exit_code").strip()
        if not re.fullmatch(r"\d+", equiv):
            raise ReportError(f"{work / 'equiv' / design / 'exit_code'}: unparsed exit code '{equiv}'")
        failures = [f"equivalence check ended with exit code {equiv}, not 0"] if equiv != "0" else []
    except ReportError as error:
        equiv, failures = "-", [str(error)]
    failures += [f"{len(ports)} port delays missing, such as {ports[0]}"] if ports else []
    failures += [f"{wiring['unrouted']} unrouted nets"] if wiring["unrouted"] else []
    failures += [f"{violations} router DRC violations"] if violations else []
    for (delay, corner), groups in timing.items():
        for clock in set(clocks) - set(groups):
            raise ReportError(f"{design}: no {clock} slack at {delay} {corner}")
        failures += [f"{'setup' if delay == 'max' else 'hold'} slack {slack:.1f} ps on {group} at {corner}"
                     for group, slack in groups.items() if slack < 0]
    return {"unit": design, "netlist": netlist, "cells": cells, "unrouted": wiring["unrouted"], "drc": violations,
            "equiv": equiv, "timing": timing, "failures": failures}


def main():
    parser = argparse.ArgumentParser(description="Check the routing, DRC, port delays, timing at each corner "
                                     "and equivalence of every laid-out unit")
    parser.add_argument("--work", required=True, type=Path, help="the flow's work folder")
    parser.add_argument("units", nargs="+", help="units, such as qm or shp")
    arguments = parser.parse_args()

    rows, errors = [], []
    for unit in arguments.units:
        try:
            rows.append(check_unit(arguments.work, unit))
        except ReportError as error:
            errors.append(str(error))

    print(f"{'unit':<12}{'netlist':>8}{'cells':>8}{'unrouted':>9}{'drc':>5}{'equiv':>6}  {'group':<13}"
          + "".join(f"{kind}_{corner}".rjust(9) for kind in ("setup", "hold") for corner in CORNERS))
    for row in rows:
        groups = sorted({group for slacks in row["timing"].values() for group in slacks})
        for index, group in enumerate(groups):
            lead = f"{row['unit']:<12}{row['netlist']:>8}{row['cells']:>8}{row['unrouted']:>9}{row['drc']:>5}" \
                   f"{row['equiv']:>6}" if index == 0 else ""
            slacks = [row["timing"][(delay, corner)].get(group) for delay in DELAYS for corner in CORNERS]
            print(f"{lead:<48}  {group:<13}" + "".join("-".rjust(9) if slack is None else f"{slack:9.0f}"
                                                      for slack in slacks))
    print("Netlist counts the cells that enter the floorplan and cells those of the final layout, fillers")
    print("and taps left out. Slack is in ps, setup at maximum and hold at minimum delay for each corner.")
    print("The equivalence column holds the exit code of the check, which passes only at 0.")

    errors += [f"{row['unit']}: {failure}" for row in rows for failure in row["failures"]]
    for error in errors:
        print(f"pnr: FAIL {error}")
    if not errors:
        print(f"pnr: pass, {len(rows)} units routed and proven equal to the RTL, with no DRC violation, "
              "no negative slack and both delays on every port")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
