#!/usr/bin/env python3
"""Check the figures of routed units and print one table row a unit.

A missing report, a missing key or a line that does not parse is an error. A unit passes
when every net is routed, the router left no DRC violation, no setup, hold, recovery or
removal slack is negative at WC or BC, and every port but a clock has a minimum and a
maximum delay in the constraints of the routed design.
"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")

SUMMARY_KEYS = {
    "design": str,
    "cells": int,
    "macros": int,
    "physical_cells": int,
    "cell_area_um2": float,
    "macro_area_um2": float,
    "core_area_um2": float,
    "utilization_pct": float,
    "signal_nets": int,
    "routed_nets": int,
}
for _corner in CORNERS:
    for _check in CHECKS:
        SUMMARY_KEYS[f"{_check}_endpoints_{_corner}"] = int
        SUMMARY_KEYS[f"{_check}_wns_ps_{_corner}"] = float
        SUMMARY_KEYS[f"{_check}_tns_ps_{_corner}"] = float
        SUMMARY_KEYS[f"{_check}_failing_{_corner}"] = int

PATH_COLUMNS = ["corner", "check", "slack_ps", "levels", "startpoint", "endpoint"]
DELAY_LINE = re.compile(r"^set_(input|output)_delay\s+\S+\s+(.*)\[get_ports \{([^}]+)\}\]\s*$")
CLOCK_PORT = re.compile(r"^create_clock\s.*\[get_ports \{([^}]+)\}\]\s*$")
DRC_LINE = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.?\s*$")
ELAPSED_LINE = re.compile(r"^Total\s+(\d+)\s+(\d+)\s*$")

COLUMNS = ["unit", "cells", "macros", "area_um2", "util_pct", "setup_wns_wc", "setup_tns_wc",
           "setup_wns_bc", "hold_wns_wc", "hold_wns_bc", "hold_tns_bc", "recovery_wns",
           "removal_wns", "nets", "unrouted",
           "drc", "minutes", "peak_gb", "result"]


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().splitlines()


def number(kind, text, where):
    try:
        return kind(text)
    except ValueError:
        raise ReportError(f"{where}: '{text}' is not a {kind.__name__}") from None


def read_summary(path):
    values = {}
    for line_number, line in enumerate(read_lines(path), 1):
        where = f"{path}:{line_number}"
        parts = line.split("\t")
        if len(parts) != 2 or parts[0] not in SUMMARY_KEYS:
            raise ReportError(f"{where}: cannot parse '{line}'")
        key, text = parts
        if key in values:
            raise ReportError(f"{where}: {key} given twice")
        values[key] = number(SUMMARY_KEYS[key], text, where)
    missing = [key for key in SUMMARY_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return values


def read_paths(path):
    lines = read_lines(path)
    if not lines or lines[0].split("\t") != PATH_COLUMNS:
        raise ReportError(f"{path}: header is not {' '.join(PATH_COLUMNS)}")
    rows = []
    for line_number, line in enumerate(lines[1:], 2):
        where = f"{path}:{line_number}"
        parts = line.split("\t")
        if len(parts) != len(PATH_COLUMNS) or parts[0] not in CORNERS or parts[1] not in CHECKS:
            raise ReportError(f"{where}: cannot parse '{line}'")
        row = dict(zip(PATH_COLUMNS, parts))
        row["slack_ps"] = number(float, row["slack_ps"], where)
        row["levels"] = number(int, row["levels"], where)
        rows.append(row)
    return rows


def read_ports(path):
    lines = read_lines(path)
    if not lines or lines[0] != "port\tdirection":
        raise ReportError(f"{path}: header is not port direction")
    ports = {}
    for line_number, line in enumerate(lines[1:], 2):
        parts = line.split("\t")
        if len(parts) != 2 or parts[1] not in ("input", "output", "inout"):
            raise ReportError(f"{path}:{line_number}: cannot parse '{line}'")
        ports[parts[0]] = parts[1]
    if not ports:
        raise ReportError(f"{path}: no port")
    return ports


def read_port_delays(sdc):
    """Clock ports, and for every other port the set of input_min, input_max, output_min
    and output_max delays that the constraints give it."""
    text = "\n".join(read_lines(sdc)).replace("\\\n", " ")
    clocks = set()
    delays = {}
    for line_number, line in enumerate(text.splitlines(), 1):
        where = f"{sdc}:{line_number}"
        if line.startswith("create_clock"):
            match = CLOCK_PORT.match(line)
            if match:
                clocks.update(match.group(1).split())
            elif "get_ports" in line:
                raise ReportError(f"{where}: cannot parse '{line}'")
            continue
        if not re.match(r"^set_(input|output)_delay\b", line):
            continue
        match = DELAY_LINE.match(line)
        if not match:
            raise ReportError(f"{where}: cannot parse '{line}'")
        kind, options, names = match.groups()
        options = options.split()
        bounds = [bound for bound in ("min", "max") if f"-{bound}" in options] or ["min", "max"]
        for name in names.split():
            delays.setdefault(name, set()).update(f"{kind}_{bound}" for bound in bounds)
    if not clocks and not delays:
        raise ReportError(f"{sdc}: no clock port and no port delay")
    return clocks, delays


def ports_without_delays(ports, clocks, delays):
    """Ports that lack a minimum or a maximum delay, clock ports aside."""
    missing = []
    for name, direction in ports.items():
        if name in clocks:
            continue
        kinds = ["input", "output"] if direction == "inout" else [direction]
        needed = {f"{kind}_{bound}" for kind in kinds for bound in ("min", "max")}
        if not needed <= delays.get(name, set()):
            missing.append(f"{name} ({', '.join(sorted(needed - delays.get(name, set())))})")
    return missing


def read_drc(log):
    """Violations left by the last iteration of the detailed router."""
    counts = [int(match.group(1)) for line in read_lines(log) if (match := DRC_LINE.search(line))]
    if not counts:
        raise ReportError(f"{log}: no violation count from the detailed router")
    return counts[-1]


def read_elapsed(path):
    """Run time in seconds and peak memory in MB over the flow's steps."""
    totals = [match for line in read_lines(path) if (match := ELAPSED_LINE.match(line))]
    if len(totals) != 1:
        raise ReportError(f"{path}: no single Total line")
    return int(totals[0].group(1)), int(totals[0].group(2))


def reset_wns(summary, check):
    """Worst slack of a reset check over both corners, none for a unit without reset pins."""
    slacks = [summary[f"{check}_wns_ps_{corner}"] for corner in CORNERS
              if summary[f"{check}_endpoints_{corner}"] > 0]
    return f"{min(slacks):.1f}" if slacks else "none"


def check_unit(work, unit):
    reports = work / "reports/asap7/pdc" / unit
    summary = read_summary(reports / "pnr/pnr.summary")
    paths = read_paths(reports / "pnr/paths.tsv")
    drc = read_drc(work / "logs/asap7/pdc" / unit / "5_2_route.log")
    seconds, memory = read_elapsed(reports / "pnr/elapsed.txt")
    ports = read_ports(reports / "pnr/ports.tsv")
    clocks, delays = read_port_delays(work / "results/asap7/pdc" / unit / "6_final.sdc")
    undelayed = ports_without_delays(ports, clocks, delays)

    if summary["design"] != unit:
        raise ReportError(f"{reports}/pnr/pnr.summary: design is {summary['design']}")
    if summary["signal_nets"] == 0:
        raise ReportError(f"{reports}/pnr/pnr.summary: no signal net")
    for corner in CORNERS:
        for check in CHECKS:
            failing = [row for row in paths
                       if row["corner"] == corner and row["check"] == check and row["slack_ps"] < 0]
            if len(failing) != summary[f"{check}_failing_{corner}"]:
                raise ReportError(f"{reports}/pnr/paths.tsv: {len(failing)} failing {check} "
                                  f"paths at {corner}, summary says "
                                  f"{summary[f'{check}_failing_{corner}']}")

    unrouted = summary["signal_nets"] - summary["routed_nets"]
    negative = [f"{check} at {corner}" for corner in CORNERS for check in CHECKS
                if summary[f"{check}_wns_ps_{corner}"] < 0]
    problems = []
    if unrouted:
        problems.append(f"{unrouted} unrouted nets")
    if drc:
        problems.append(f"{drc} DRC violations")
    if negative:
        problems.append("negative slack: " + ", ".join(negative))
    if undelayed:
        problems.append(f"{len(undelayed)} ports without a min and a max delay, first "
                        + ", ".join(undelayed[:4]))
    row = [unit, summary["cells"], summary["macros"],
           f"{summary['cell_area_um2'] + summary['macro_area_um2']:.1f}",
           f"{summary['utilization_pct']:.1f}",
           f"{summary['setup_wns_ps_WC']:.1f}", f"{summary['setup_tns_ps_WC']:.1f}",
           f"{summary['setup_wns_ps_BC']:.1f}",
           f"{summary['hold_wns_ps_WC']:.1f}", f"{summary['hold_wns_ps_BC']:.1f}",
           f"{summary['hold_tns_ps_BC']:.1f}",
           reset_wns(summary, "recovery"), reset_wns(summary, "removal"),
           summary["routed_nets"], unrouted, drc, f"{seconds / 60:.0f}", f"{memory / 1024:.1f}",
           "FAIL" if problems else "PASS"]
    worst = [row_ for row_ in paths if row_["slack_ps"] < 0]
    return row, problems, worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="flow work folder (build/syn)")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    print("\t".join(COLUMNS))
    status = 0
    for unit in args.units:
        try:
            row, problems, failing = check_unit(args.work, unit)
        except ReportError as error:
            print(f"pnr: {unit}: {error}")
            status = 1
            continue
        print("\t".join(str(value) for value in row))
        if problems:
            status = 1
            print(f"pnr: {unit} fails, {'; '.join(problems)}")
            for path in sorted(failing, key=lambda path_: path_["slack_ps"])[:10]:
                print(f"pnr:   {path['corner']} {path['check']} {path['slack_ps']:.1f} ps, "
                      f"{path['levels']} levels, {path['startpoint']} -> {path['endpoint']}")
    return status


if __name__ == "__main__":
    sys.exit(main())
