#!/usr/bin/env python3
"""Compare the whole-top timing estimate of the flat top with the README's
figure for its build, and fail when it is lower or either cannot be read."""

import argparse
import re
import sys
from pathlib import Path

ROW = "timing, whole block"
FIGURE = r"\b{build} ([+-]\d+(?:\.\d+)?) ps\b"
NUMBER = re.compile(r"^[+-]?\d+(?:\.\d+)?$")


def stated_slack(readme, build):
    cells = None
    for line in readme.read_text().splitlines():
        parts = [part.strip() for part in line.strip().strip("|").split("|")]
        if line.startswith("|") and parts[0] == ROW:
            if cells is not None:
                raise ValueError(f"more than one row '{ROW}'")
            cells = parts
    if cells is None or len(cells) < 2:
        raise ValueError(f"no row '{ROW}' with a figure")
    figures = re.findall(FIGURE.format(build=build), cells[1])
    if len(figures) != 1:
        raise ValueError(f"{len(figures)} figures '{build} +/-N ps' in row '{ROW}', expected one")
    return figures[0]


def read_summary(path):
    figures = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        figures[key] = value
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--readme", type=Path, required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--params", required=True, help="the build's parameters of the top")
    parser.add_argument("--summary", type=Path, required=True, help="summary.txt of the run")
    parser.add_argument("--measured", required=True,
                        help="whole-top slack in ps read from the log, empty if unread")
    args = parser.parse_args()
    label = f"synth-judge {args.top} {args.build}"

    def fail(reason):
        print(f"{label}: FAILED, {reason}")
        sys.exit(1)

    try:
        summary = read_summary(args.summary)
    except OSError as error:
        fail(f"no summary of the run ({error})")
    run = (summary.get("top"), summary.get("params"))
    if run != (args.top, args.params):
        fail(f"{args.summary} holds top '{run[0]}' with '{run[1]}', "
             f"expected '{args.top}' with '{args.params}'")

    try:
        stated = stated_slack(args.readme, args.build)
    except (OSError, ValueError) as error:
        fail(f"no stated figure in {args.readme} ({error})")
    if not NUMBER.match(args.measured):
        fail(f"no whole-top estimate read from the log (stated {stated} ps)")

    verdict = "pass" if float(args.measured) >= float(stated) else "FAILED"
    print(f"{label}: whole-top estimate {args.measured} ps, stated {stated} ps "
          f"({args.readme}): {verdict}")
    sys.exit(0 if verdict == "pass" else 1)


if __name__ == "__main__":
    main()
