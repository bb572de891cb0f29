#!/usr/bin/env python3
"""Check one unit's layout reports and print its figures.

Fails on a missing report or key, on a line it cannot read, and on any
unrouted net, router DRC violation or negative slack.
"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NUMBER = r"-?[0-9]+(?:\.[0-9]+)?(?:[eE][-+]?[0-9]+)?"

# Every line of layout_summary.txt, as written by syn/layout_summary.tcl
SUMMARY_LINES = {
    "setup_slack": re.compile(rf"^setup_slack (\w+) ({NUMBER})$"),
    "hold_slack": re.compile(rf"^hold_slack (\w+) ({NUMBER})$"),
    "cells": re.compile(r"^cells ([0-9]+)$"),
    "macros": re.compile(r"^macros ([0-9]+)$"),
    "area_um2": re.compile(rf"^area_um2 ({NUMBER})$"),
    "die_um": re.compile(rf"^die_um ({NUMBER}) ({NUMBER})$"),
    "signal_nets": re.compile(r"^signal_nets ([0-9]+)$"),
    "unrouted_nets": re.compile(r"^unrouted_nets ([0-9]+)$"),
}

# The router's violation list: one header line per marker, then its details
DRC_HEADER = re.compile(r"^\s*violation type:\s*(.+?)\s*$")
DRC_DETAIL = re.compile(r"^\s+(srcs:|bbox = |congestion information:|comment:)")


def fail(message):
    print(f"layout_report: {message}", file=sys.stderr)
    sys.exit(1)


def read_summary(path):
    if not path.is_file():
        fail(f"no {path}")
    figures = {"setup_slack": {}, "hold_slack": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for key, pattern in SUMMARY_LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            fail(f"{path}:{number}: cannot read '{line}'")
        if key in ("setup_slack", "hold_slack"):
            value = float(match.group(2))
            figures[key][match.group(1)] = value
        elif key == "die_um":
            figures[key] = (float(match.group(1)), float(match.group(2)))
        elif key == "area_um2":
            figures[key] = float(match.group(1))
        else:
            figures[key] = int(match.group(1))
    for key in SUMMARY_LINES:
        if key not in figures:
            fail(f"{path}: no {key} line")
    for key in ("setup_slack", "hold_slack"):
        for corner in CORNERS:
            if corner not in figures[key]:
                fail(f"{path}: no {key} for corner {corner}")
    return figures


def count_drc(path):
    if not path.is_file():
        fail(f"no router DRC report {path}")
    violations = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = DRC_HEADER.match(line)
        if match:
            violations[match.group(1)] = violations.get(match.group(1), 0) + 1
        elif not DRC_DETAIL.match(line):
            fail(f"{path}:{number}: cannot read '{line}'")
    return violations


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", type=Path, help="the flow's report folder of one layout")
    parser.add_argument("--name", default="layout", help="name for the printed lines")
    args = parser.parse_args()

    figures = read_summary(args.reports / "layout_summary.txt")
    violations = count_drc(args.reports / "5_route_drc.rpt")

    name = args.name
    print(f"{name}: {figures['cells']} cells, {figures['macros']} macros, "
          f"{figures['area_um2']:.1f} um2 of cells and macros, die {figures['die_um'][0]:.1f} x {figures['die_um'][1]:.1f} um")
    for corner in CORNERS:
        print(f"{name}: {corner} setup slack {figures['setup_slack'][corner]:.1f} ps, "
              f"hold slack {figures['hold_slack'][corner]:.1f} ps")
    print(f"{name}: {figures['unrouted_nets']} of {figures['signal_nets']} signal nets unrouted, "
          f"{sum(violations.values())} router DRC violations")

    problems = []
    if figures["unrouted_nets"]:
        problems.append(f"{figures['unrouted_nets']} unrouted nets")
    if violations:
        kinds = ", ".join(f"{count} {kind}" for kind, count in sorted(violations.items()))
        problems.append(f"DRC violations ({kinds})")
    for key, label in (("setup_slack", "setup"), ("hold_slack", "hold")):
        for corner in CORNERS:
            if figures[key][corner] < 0:
                problems.append(f"negative {label} slack at {corner}")
    if problems:
        fail(f"{name}: FAILED, " + ", ".join(problems))
    print(f"{name}: clean")


if __name__ == "__main__":
    main()
