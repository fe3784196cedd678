#!/usr/bin/env python3
"""Check and print the reports that syn/sta.tcl wrote for one corner.

Any missing file, missing key or line that does not parse is an error, so a run that
stopped half way never reads as a pass. Negative slack is reported, not failed.
"""

import argparse
import re
import sys
from pathlib import Path

SUMMARY_KEYS = {
    "corner": str,
    "delay": str,
    "endpoints": int,
    "worst_slack_ps": float,
    "internal_slack_ps": float,
    "total_negative_slack_ps": float,
    "failing_endpoints": int,
    "crossing_endpoints": int,
    "crossing_slack_ps": float,
    "reset_ports": int,
    "recovery_endpoints": int,
    "recovery_slack_ps": float,
    "recovery_failing": int,
    "removal_endpoints": int,
    "removal_slack_ps": float,
    "removal_failing": int,
    "cells": int,
    "registers": int,
    "area_um2": float,
}

PATH_COLUMNS = ["slack_ps", "levels", "arrival_ps", "startpoint", "endpoint"]
UNIT_COLUMNS = ["unit", "endpoints", "failing"] + PATH_COLUMNS
RESET_COLUMNS = ["check"] + PATH_COLUMNS
RESET_CHECKS = ("recovery", "removal")


class ReportError(Exception):
    pass


def number(kind, text, where):
    try:
        return kind(text)
    except ValueError:
        raise ReportError(f"{where}: '{text}' is not a {kind.__name__}") from None


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().splitlines()


def read_summary(path):
    values = {}
    for number_, line in enumerate(read_lines(path), 1):
        where = f"{path}:{number_}"
        parts = line.split("\t")
        if len(parts) != 2 or parts[0] not in SUMMARY_KEYS:
            raise ReportError(f"{where}: cannot parse '{line}'")
        key, text = parts
        if key in values:
            raise ReportError(f"{where}: {key} given twice")
        if key.endswith("_slack_ps") and text == "none":
            values[key] = None
        else:
            values[key] = number(SUMMARY_KEYS[key], text, where)
    missing = [key for key in SUMMARY_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return values


def read_table(path, columns):
    lines = read_lines(path)
    if not lines or lines[0].split("\t") != columns:
        raise ReportError(f"{path}: header is not {' '.join(columns)}")
    rows = []
    for number_, line in enumerate(lines[1:], 2):
        where = f"{path}:{number_}"
        parts = line.split("\t")
        if len(parts) != len(columns):
            raise ReportError(f"{where}: cannot parse '{line}'")
        row = dict(zip(columns, parts))
        for key, kind in (("slack_ps", float), ("arrival_ps", float), ("levels", int),
                          ("endpoints", int), ("failing", int)):
            if key in row:
                row[key] = number(kind, row[key], where)
        if not row["startpoint"] or not row["endpoint"]:
            raise ReportError(f"{where}: empty startpoint or endpoint")
        rows.append(row)
    return rows


def check_corner(directory, corner):
    base = Path(directory) / corner
    summary = read_summary(Path(f"{base}.summary"))
    worst = read_table(Path(f"{base}.worst.tsv"), PATH_COLUMNS)
    failing = read_table(Path(f"{base}.failing.tsv"), PATH_COLUMNS)
    units = read_table(Path(f"{base}.units.tsv"), UNIT_COLUMNS)
    internal = read_table(Path(f"{base}.internal.tsv"), PATH_COLUMNS)
    report = Path(f"{base}.paths.rpt")

    # cross checks between the files
    if summary["corner"] != corner:
        raise ReportError(f"{base}.summary: corner is {summary['corner']}, not {corner}")
    expected_delay = "min" if corner == "BC" else "max"
    if summary["delay"] != expected_delay:
        raise ReportError(f"{base}.summary: {corner} must report {expected_delay} paths")
    if summary["endpoints"] == 0:
        raise ReportError(f"{base}.summary: no timed endpoint, the constraints did not apply")
    if len(failing) != summary["failing_endpoints"]:
        raise ReportError(f"{base}.failing.tsv: {len(failing)} rows, summary says "
                          f"{summary['failing_endpoints']}")
    if sum(unit["endpoints"] for unit in units) != summary["endpoints"]:
        raise ReportError(f"{base}.units.tsv: endpoint counts do not add up to the summary")
    if not worst or abs(worst[0]["slack_ps"] - summary["worst_slack_ps"]) > 0.05:
        raise ReportError(f"{base}.worst.tsv: first row does not match worst_slack_ps")
    # A unit whose registers feed only its outputs (its candidates registered from ports) has
    # registers but no register-to-register path, so only the rows and the summary must agree.
    if summary["internal_slack_ps"] is None:
        if internal:
            raise ReportError(f"{base}.internal.tsv: register paths and summary disagree")
    elif not internal or abs(internal[0]["slack_ps"] - summary["internal_slack_ps"]) > 0.05:
        raise ReportError(f"{base}.internal.tsv: first row does not match internal_slack_ps")
    if not re.search(r"^Startpoint: ", "\n".join(read_lines(report)), re.MULTILINE):
        raise ReportError(f"{report}: no path in the report")

    # recovery and removal
    resets = read_table(Path(f"{base}.reset.tsv"), RESET_COLUMNS)
    for check in RESET_CHECKS:
        rows = [row for row in resets if row["check"] == check]
        endpoints = summary[f"{check}_endpoints"]
        failing_rows = [row for row in rows if row["slack_ps"] < 0]
        if len(failing_rows) != summary[f"{check}_failing"]:
            raise ReportError(f"{base}.reset.tsv: {len(failing_rows)} failing {check} rows, "
                              f"summary says {summary[f'{check}_failing']}")
        if (endpoints == 0) != (summary[f"{check}_slack_ps"] is None) or \
                (endpoints > 0 and (not rows or abs(rows[0]["slack_ps"]
                                                     - summary[f"{check}_slack_ps"]) > 0.05)):
            raise ReportError(f"{base}.reset.tsv: first {check} row does not match the summary")
        if summary["reset_ports"] > 0 and endpoints == 0:
            raise ReportError(f"{base}.summary: no {check} check, the reset pins are not timed")
    if any(row["check"] not in RESET_CHECKS for row in resets):
        raise ReportError(f"{base}.reset.tsv: unknown check")

    # paths between the clocks, under the max delay of the constraints
    if summary["crossing_endpoints"] > 0:
        crossing = Path(f"{base}.crossing.rpt")
        if not re.search(r"^\s*\S+\s+\S+\s+max_delay$", "\n".join(read_lines(crossing)),
                         re.MULTILINE):
            raise ReportError(f"{crossing}: the paths between the clocks carry no max delay")
    elif summary["crossing_slack_ps"] is not None:
        raise ReportError(f"{base}.summary: crossing slack without a crossing path")
    return summary, worst, internal, units


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("directory")
    parser.add_argument("corner", choices=["WC", "BC"])
    args = parser.parse_args()
    try:
        summary, worst, internal, units = check_corner(args.directory, args.corner)
    except ReportError as error:
        print(f"sta: {args.corner}: {error}")
        return 1

    check = "setup" if args.corner == "WC" else "hold"
    print(f"sta: {args.corner} {check}, worst slack {summary['worst_slack_ps']:.1f} ps, "
          f"TNS {summary['total_negative_slack_ps']:.1f} ps, "
          f"{summary['failing_endpoints']} of {summary['endpoints']} endpoints failing")
    print(f"sta: {summary['cells']} cells, {summary['registers']} registers, "
          f"area {summary['area_um2']:.1f} um2")
    for check in RESET_CHECKS:
        slack = summary[f"{check}_slack_ps"]
        print(f"sta: {args.corner} {check}, worst slack "
              f"{'none' if slack is None else f'{slack:.1f} ps'}, "
              f"{summary[f'{check}_failing']} of {summary[f'{check}_endpoints']} reset pins failing")
    if summary["crossing_endpoints"]:
        print(f"sta: clk and pclk crossing, {summary['crossing_endpoints']} endpoints under the "
              f"max delay, worst slack {summary['crossing_slack_ps']:.1f} ps")
    top = worst[0]
    print(f"sta: worst path {top['levels']} levels, {top['startpoint']} -> {top['endpoint']}")
    if internal:
        path = internal[0]
        print(f"sta: worst register path {path['slack_ps']:.1f} ps, {path['levels']} levels, "
              f"{path['startpoint']} -> {path['endpoint']}")
    else:
        print("sta: no path from one register to another")
    print("sta: worst slack per unit (ps, levels, failing/endpoints)")
    for unit in sorted(units, key=lambda row: row["slack_ps"]):
        print(f"sta:   {unit['unit']:<40} {unit['slack_ps']:9.1f} {unit['levels']:4d} "
              f"{unit['failing']:6d}/{unit['endpoints']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
