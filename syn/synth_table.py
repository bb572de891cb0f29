#!/usr/bin/env python3
"""Collect the synthesis figures of every unit and top into one table.

Reads summary.txt under BUILD_DIR/synth/<build>/<top>/ and fails on a
missing folder or key, or a line it cannot read.
"""

import argparse
import re
import sys
from pathlib import Path

KEYS = ("top", "params", "cells", "registers", "macros", "area_um2",
        "setup_slack_ps", "ideal_slack_ps", "worst_path")
# Runs before the whole-top estimate was recorded lack it
OPTIONAL_KEYS = ("whole_slack_ps",)
LINE = re.compile(r"^(\w+) ?(.*)$")


def read_summary(path):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = LINE.match(line)
        if not match or match.group(1) not in KEYS + OPTIONAL_KEYS:
            sys.exit(f"synth_table: {path}:{number}: cannot read '{line}'")
        figures[match.group(1)] = match.group(2)
    missing = [key for key in KEYS if key not in figures]
    if missing:
        sys.exit(f"synth_table: {path}: no {', '.join(missing)}")
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("synth_dir", type=Path, help="BUILD_DIR/synth")
    parser.add_argument("--builds", nargs="+", default=["large", "small"])
    parser.add_argument("--tops", nargs="+", required=True)
    args = parser.parse_args()

    rows = []
    failed = False
    for build in args.builds:
        for top in args.tops:
            path = args.synth_dir / build / top / "summary.txt"
            if not path.is_file():
                rows.append((build, top, "not run", "", "", "", "", ""))
                failed = True
                continue
            figures = read_summary(path)
            slack = float(figures["setup_slack_ps"])
            failed |= slack < 0
            rows.append((build, top, figures["cells"], figures["registers"], figures["macros"],
                         f"{float(figures['area_um2']):.0f}", f"{slack:+.1f}",
                         figures.get("whole_slack_ps", "-")))

    header = ("build", "top", "cells", "registers", "macros", "area um2", "setup slack ps",
              "whole-top ps")
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(value).ljust(width) for value, width in zip(row, widths)).rstrip())
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
