#!/usr/bin/env python3
"""Check the figures of routed units and print one table row a unit.

A missing report, a missing key or a line that does not parse is an error. A unit passes
when every net is routed, the router left no DRC violation and no setup or hold slack is
negative at WC or BC.
"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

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
DRC_LINE = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.?\s*$")
ELAPSED_LINE = re.compile(r"^Total\s+(\d+)\s+(\d+)\s*$")

COLUMNS = ["unit", "cells", "macros", "area_um2", "util_pct", "setup_wns_wc", "setup_tns_wc",
           "setup_wns_bc", "hold_wns_wc", "hold_wns_bc", "hold_tns_bc", "nets", "unrouted",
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


def check_unit(work, unit):
    reports = work / "reports/asap7/pdc" / unit
    summary = read_summary(reports / "pnr/pnr.summary")
    paths = read_paths(reports / "pnr/paths.tsv")
    drc = read_drc(work / "logs/asap7/pdc" / unit / "5_2_route.log")
    seconds, memory = read_elapsed(reports / "pnr/elapsed.txt")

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
    row = [unit, summary["cells"], summary["macros"],
           f"{summary['cell_area_um2'] + summary['macro_area_um2']:.1f}",
           f"{summary['utilization_pct']:.1f}",
           f"{summary['setup_wns_ps_WC']:.1f}", f"{summary['setup_tns_ps_WC']:.1f}",
           f"{summary['setup_wns_ps_BC']:.1f}",
           f"{summary['hold_wns_ps_WC']:.1f}", f"{summary['hold_wns_ps_BC']:.1f}",
           f"{summary['hold_tns_ps_BC']:.1f}",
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
