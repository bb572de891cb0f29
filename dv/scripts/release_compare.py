#!/usr/bin/env python3
"""Compare the port records of this tree's RTL and the release RTL, case by case."""
import bisect
import re
import sys
from pathlib import Path

CHANNELS = ("aw", "w", "status", "ar", "fetch", "irq", "apb")
# The testbench reads STATUS until no event is live, as often as timing takes
POLLS = "poll"
# Line traffic keeps its order only within a line
PER_LINE = ("aw", "w", "ar")

# Differences that a change of the specification explains: channel, this
# tree's line, the release's line, and the reason. Both lines must name the
# same address.
TABLE_6 = r"apb 2[8a][0-3][0-9a-f]{2}"
TABLE_6_REASON = ('interface.rst, Tables: "The transmit window (table 6) is the last, at 0x28000 + 0x2000*b + 4*w", '
                  'unmapped in release 1.0')
EXPLAINED = [
    ("apb", r"apb 00000 44570101 0", r"apb 00000 44570100 0",
     'interface.rst, Register map, ID: "[7:0] MINOR version (1)", 0 in release 1.0'),
    ("apb", TABLE_6 + r" [0-9a-f]{8} 0", TABLE_6 + r" 00000000 1", TABLE_6_REASON),
    ("apb", TABLE_6 + r" write 0", TABLE_6 + r" write 1", TABLE_6_REASON),
]

OPEN_REASON = ('interface.rst, Status record and completion: "An OVERRUN or ABORTED event stops at a point that '
               'depends on timing", and the model leaves its lines and status open')


class Spans:
    """Byte ranges merged where they touch, and which one holds an address."""

    def __init__(self, ranges):
        self.ranges = []
        for start, end in sorted(ranges):
            if self.ranges and start < self.ranges[-1][1]:
                self.ranges[-1][1] = max(self.ranges[-1][1], end)
            else:
                self.ranges.append([start, end])
        self.starts = [start for start, _ in self.ranges]

    def find(self, start, end):
        index = bisect.bisect_left(self.starts, end)
        return index - 1 if index > 0 and self.ranges[index - 1][1] > start else None


def span(line):
    fields = line.split()
    start = int(fields[1], 16)
    return start, start + 16 * (int(fields[2]) if fields[0] in ("aw", "ar") else 1)


class Record:
    def __init__(self, path):
        self.channels = {name: [] for name in CHANNELS}
        self.fires, self.lines, self.open_lines, self.open_statuses = [], [], [], set()
        for number, line in enumerate(path.read_text().splitlines(), 1):
            fields = line.split()
            if fields[0] == "line" and len(fields) == 3:
                self.lines.append((int(fields[1], 16), int(fields[1], 16) + int(fields[2])))
            elif fields[:2] == ["open", "line"] and len(fields) == 4:
                self.open_lines.append((int(fields[2], 16), int(fields[2], 16) + int(fields[3])))
            elif fields[:2] == ["open", "status"] and len(fields) == 3:
                self.open_statuses.add(int(fields[2]))
            elif fields[0] == POLLS:
                continue
            elif fields[0] == "fire":
                self.fires.append((number, line))
            elif fields[0] in self.channels:
                self.channels[fields[0]].append((number, line))
            else:
                raise ValueError(f"{path}:{number}: unknown record {line!r}")


def verdict(folder, pair):
    """The harness's closing line, or None where it did not finish."""
    log = folder / f"{pair}.log"
    if not log.exists() or not (folder / f"{pair}.ports").exists():
        return None
    for line in reversed(log.read_text(errors="replace").splitlines()):
        if line.startswith(("PASS ", "FAIL ")):
            return line.split(" ", 1)[0]
    return None


def explain(name, current, release):
    if current.split()[:2] != release.split()[:2]:
        return None
    for channel, mine, theirs, reason in EXPLAINED:
        if channel == name and re.fullmatch(mine, current) and re.fullmatch(theirs, release):
            return reason
    return None


def compare(records, cuts):
    """Differences as (line numbers, lines, reason or None), and whether open records differ.

    Records from the cut on are left out. Where the runs were cut, only what
    both runs have of each stream is compared, because the cut falls at
    another point of each run.
    """
    whole = cuts == [None, None]
    cuts = [float("inf") if cut is None else cut for cut in cuts]
    lines = Spans(records[0].lines + records[1].lines)
    open_lines = Spans(records[0].open_lines + records[1].open_lines)
    open_statuses = records[0].open_statuses | records[1].open_statuses
    found, held = [], ([], [])
    for name in CHANNELS:
        streams = ({}, {})
        for side, record in enumerate(records):
            for index, (number, line) in enumerate(record.channels[name]):
                if number >= cuts[side]:
                    break
                if (name == "status" and index in open_statuses) or \
                        (name in ("aw", "w") and open_lines.find(*span(line)) is not None):
                    held[side].append(line)
                    continue
                key = lines.find(*span(line)) if name in PER_LINE else None
                streams[side].setdefault(key, []).append((number, line))
        for key in sorted(set(streams[0]) | set(streams[1]), key=lambda k: -1 if k is None else k):
            mine, theirs = streams[0].get(key, []), streams[1].get(key, [])
            for (number, line), (other_number, other) in zip(mine, theirs):
                if line != other:
                    found.append(((number, other_number), (line, other), explain(name, line, other)))
            if whole and len(mine) != len(theirs):
                shorter = min(len(mine), len(theirs))
                end = (0, f"(end of {name})")
                first = mine[shorter] if len(mine) > shorter else end
                second = theirs[shorter] if len(theirs) > shorter else end
                found.append(((first[0], second[0]), (first[1], second[1]), None))
    found.sort(key=lambda item: item[0])
    return found, held[0] != held[1]


def main():
    root = Path(sys.argv[1])
    words = sys.argv[2:]
    # Cases after --mended test a fault of the release that this tree mends
    split = words.index("--mended") if "--mended" in words else len(words)
    pairs, mended = words[:split], set(words[split + 1:])
    counts = {"equal": 0, "explained": 0, "open": 0, "cut": 0, "mended": 0}
    failed = {"no result": [], "unexplained": []}
    for pair in pairs:
        states = [verdict(root / side, pair) for side in ("current", "release")]
        label = f"{pair:<48} this tree {states[0] or 'did not finish'}, release {states[1] or 'did not finish'}"
        if None in states:
            print(f"{label}: not compared")
            failed["no result"].append(pair)
            continue
        records = [Record(root / side / f"{pair}.ports") for side in ("current", "release")]

        # Fires the testbench timed against the block's progress can fall on
        # other samples, and from there the runs capture other data
        fires = [[line for _, line in record.fires] for record in records]
        index = next((i for i, (mine, theirs) in enumerate(zip(*fires)) if mine != theirs), None)
        if index is None and len(fires[0]) != len(fires[1]):
            index = min(map(len, fires))
        cuts = [None, None]
        if index is not None:
            cuts = [record.fires[index][0] if index < len(record.fires) else 1 << 62 for record in records]
        found, open_differ = compare(records, cuts)
        open_ones = [item for item in found if item[2] is None]
        note = ", open records differ" if open_differ else ""
        note += f", compared up to fire {index} of {len(fires[0])}" if index is not None else ""
        print(f"{label}: {len(found)} lines differ, {len(open_ones)} unexplained{note}" if found else
              f"{label}: equal{note}")
        if index is not None:
            first = [side[index] if index < len(side) else "(no fire)" for side in fires]
            print(f"    fire {index}: {first[0]} here, {first[1]} on the release")
        shown = found[:1] + [item for item in open_ones[:1] if item is not found[0]]
        for numbers, lines, reason in shown:
            print(f"    line {numbers[0]}: {lines[0]}")
            print(f"    release line {numbers[1]}: {lines[1]}")
            print(f"    {reason or 'unexplained'}")
        if open_differ:
            print(f"    {OPEN_REASON}")
        # A mended fault explains a difference only where the release fails
        # the reference model and this tree passes
        if open_ones and pair.rsplit("_", 1)[0] in mended and states == ["PASS", "FAIL"]:
            print(f"    the release has the fault that this case tests, mended in this tree")
            counts["mended"] += 1
        elif open_ones:
            failed["unexplained"].append(pair)
        else:
            counts["cut" if index is not None else "open" if open_differ else "explained" if found else "equal"] += 1
    print(f"{len(pairs)} case runs compared: {counts['equal']} equal, {counts['explained']} differ only as the "
          f"specification changed, {counts['open']} differ also in open records, {counts['cut']} compared up to "
          f"a fire on another sample, {counts['mended']} fail on the release where it has a mended fault, "
          f"{len(failed['unexplained'])} differ unexplained, "
          f"{len(failed['no result'])} did not finish")
    return 1 if any(failed.values()) or not pairs else 0


if __name__ == "__main__":
    sys.exit(main())
