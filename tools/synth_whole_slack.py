#!/usr/bin/env python3
"""Print the whole-top setup slack in ps from a gatesyn log (FLOW-040)."""

import re
import sys

CODE = "[FLOW-040]"

# The note's two endings with one clock: met, or missed by the figure
HEAD = r"^Note: \[FLOW-040\] \d+ cells, \d+ of them registers, area [0-9.]+; the clock of \d+ ps "
TAIL = r", by an estimate of the layout \(wires, clock tree, buffers at the ports\)$"
WORDINGS = (
    (re.compile(HEAD + r"is missed by (\d+(?:\.\d+)?) ps" + TAIL), "-"),
    (re.compile(HEAD + r"is met with (\d+(?:\.\d+)?) ps to spare" + TAIL), "+"),
)


def whole_slack(lines):
    notes = [line.rstrip("\n") for line in lines if CODE in line]
    if not notes:
        raise ValueError("no FLOW-040 note")
    if len(notes) > 1:
        raise ValueError(f"{len(notes)} FLOW-040 notes, expected one")
    for pattern, sign in WORDINGS:
        match = pattern.match(notes[0])
        if match:
            return sign + match.group(1)
    raise ValueError(f"FLOW-040 note not recognised: '{notes[0]}'")


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: synth_whole_slack.py SYNTH_LOG")
    path = sys.argv[1]
    try:
        with open(path) as log:
            slack = whole_slack(log)
    except (OSError, ValueError) as error:
        sys.exit(f"synth_whole_slack: {path}: {error}")
    print(slack)


if __name__ == "__main__":
    main()
