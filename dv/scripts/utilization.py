#!/usr/bin/env python3
"""Utilization verdicts of rated-point runs: run a case and check them, or tabulate logs."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

# Status flags that mean the event formed no lines, or lost samples
INVALID, MISSED, OVERRUN, ABORTED, SPREAD = 1 << 1, 1 << 2, 1 << 3, 1 << 5, 1 << 8
NO_LINES = INVALID | MISSED | OVERRUN | ABORTED

# A rated point keeps the beams of a pass within the spread limit as well
NOT_RATED = NO_LINES | SPREAD

BANNER = re.compile(r"utilization: events below (\d+)% fail")
VERDICT = re.compile(r"utilization tag (\d+): (\d+) of (\d+) cycles, [0-9.]+% \(waits: ([^)]*)\)")
DROPPED = re.compile(r"utilization tag (\d+): (dropped|ended without)")
EVENT = re.compile(r"^event slot (\d+): flags 0x([0-9a-f]+),")
DETAIL = re.compile(r"utilization tag (\d+) detail: waits by tile: tile 0 (\d+),")
TIMELINE = re.compile(r"utilization tag (\d+) timeline: fire (\S+) cycles after the previous capture ended,.* first beat (\d+)$")
WALL = re.compile(r"^wall time: (\d+) s$")
GAP = re.compile(r"utilization gap tag (\d+) to (\d+): (\d+) cycles,")
UNBALANCED = re.compile(r"utilization tag (\d+): causes give")
BLOCK = re.compile(r"utilization tag (\d+) block tile (\d+) pass (\d+) group (\d+): (\d+) outputs, (\d+) beats, "
                   r"header leads: focus (-?\d+), apod (-?\d+), taken (-?\d+), waits: (.*)$")
PLANNER_EVENT = re.compile(r"focus tag (\d+) planner: event taken")
PLANNER_HOLD = re.compile(r"focus tag (\d+) planner hold pass: (\d+) cycles, (.*)$")
PLANNER_BLOCK = re.compile(r"focus tag (\d+) planner block tile (\d+) pass (\d+) group (\d+): ([a-z ]+), "
                           r"(\d+) near lanes, (.*)$")
STEPPER_BLOCK = re.compile(r"focus tag (\d+) stepper block tile (\d+) pass (\d+) group (\d+): (\d+) outputs, "
                           r"cycles: (.*)$")

# Causes of an idle engine cycle, in the monitor's priority order
CAUSES = ["delays", "weights", "prefetch", "refill", "accumulator", "hold"]
CASE_MIN = re.compile(r"^\s*min_utilization\s*=\s*(\d+)\s*(#.*)?$")


def case_minimum(path):
    for line in Path(path).read_text().splitlines():
        found = CASE_MIN.match(line)
        if found:
            return int(found.group(1))
    return 0


def counts(text):
    """'name 12, other name 3' as a dictionary."""
    found = {}
    for item in text.split(","):
        name, _, count = item.strip().rpartition(" ")
        found[name] = int(count)
    return found


def parse(lines):
    run = {"minimum": None, "verdicts": [], "dropped": 0, "events": [], "passed": False, "extras": [],
           "wall": None, "unbalanced": 0}
    timeline, gap = (None, None), None
    for line in lines:
        if (found := BANNER.search(line)):
            run["minimum"] = int(found.group(1))
        elif (found := VERDICT.search(line)):
            waits = counts(found.group(4))
            run["verdicts"].append((int(found.group(2)), int(found.group(3)), waits))
            run["extras"].append({"tile0": None, "gap": gap, "fire": timeline[0], "start": timeline[1]})
            timeline, gap = (None, None), None
        elif UNBALANCED.search(line):
            run["unbalanced"] += 1
        elif DROPPED.search(line):
            run["dropped"] += 1
            timeline, gap = (None, None), None
        elif (found := EVENT.match(line)):
            run["events"].append((int(found.group(1)), int(found.group(2), 16)))
        elif line.startswith("PASS "):
            run["passed"] = True
        elif (found := DETAIL.search(line)):
            if run["extras"]:
                run["extras"][-1]["tile0"] = int(found.group(2))
        elif (found := TIMELINE.search(line)):
            after_end = None if found.group(2) == "none" else int(found.group(2))
            timeline, gap = (after_end, int(found.group(3))), None
        elif (found := GAP.search(line)):
            gap = int(found.group(3))
        elif (found := WALL.match(line)):
            run["wall"] = int(found.group(1))
    return run


def problems(run, minimum):
    """Everything that keeps a case with a utilization floor from passing."""
    found = []
    if run["minimum"] != minimum:
        found.append(f"the utilization monitor did not report a floor of {minimum}% (is it bound?)")
    forming = [(slot, flags) for slot, flags in run["events"] if not flags & NO_LINES]
    lost = [(slot, flags) for slot, flags in run["events"] if flags & NOT_RATED]
    if not run["events"]:
        found.append("no event report")
    for slot, flags in lost:
        found.append(f"event slot {slot} ended with flags 0x{flags:03x} at a rated point")
    if len(run["verdicts"]) != len(forming):
        found.append(f"{len(run['verdicts'])} utilization verdicts for {len(forming)} events that formed lines")
    for k, (busy, span, waits) in enumerate(run["verdicts"]):
        if span == 0 or busy * 100 < minimum * span:
            found.append(f"event {k}: {busy} of {span} cycles is below {minimum}%")
        explained = sum(waits.get(c, 0) for c in CAUSES)
        if set(waits) != set(CAUSES + ["unexplained"]) or waits["unexplained"] or explained != span - busy:
            found.append(f"event {k}: the causes give {explained} of {span - busy} idle cycles")
    if run["unbalanced"]:
        found.append(f"the monitor found {run['unbalanced']} events whose causes do not add up")
    return found


def run_case(args):
    minimum = case_minimum(args.case)
    process = subprocess.Popen(args.command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               errors="replace")
    lines = []
    for line in process.stdout:
        sys.stdout.write(line)
        lines.append(line.rstrip("\n"))
    status = process.wait()
    if minimum == 0:
        return status
    found = problems(parse(lines), minimum)
    for text in found:
        print(f"utilization check: {text}")
    if not found:
        print(f"utilization check: every event at or above {minimum}%")
    return 1 if found or status else 0


def percent(busy, span):
    return f"{100.0 * busy / span:6.2f}" if span else "   n/a"


def report(args):
    causes = CAUSES
    extra = ["tile 0", "gap", "fire", "start"]
    print(f"{'test':40} {'ev':>2} {'util %':>6} {'cycles':>7}  " + " ".join(f"{c:>8}" for c in causes) +
          "  " + " ".join(f"{c:>6}" for c in extra) + "  result")
    for path in args.logs:
        name = path.stem
        status = path.with_suffix(".rc")
        if not path.exists() or not status.exists():
            print(f"{name:40}  - not run")
            continue
        run = parse(path.read_text(errors="replace").splitlines())
        result = "pass" if status.read_text().strip() == "0" else "FAIL"
        if not run["verdicts"]:
            print(f"{name:40}  - no utilization verdict{'':50}  {result}")
        for k, (busy, span, waits) in enumerate(run["verdicts"]):
            extra = run["extras"][k]
            figures = [extra["tile0"], extra["gap"], extra["fire"], extra["start"]]
            print(f"{name:40} {k:2d} {percent(busy, span)} {span:7d}  " +
                  " ".join(f"{waits.get(c, 0):8d}" for c in causes) + "  " +
                  " ".join(f"{'-' if f is None else f:>6}" for f in figures) + f"  {result}")
    for path in args.logs:
        if path.exists():
            wall = parse(path.read_text(errors="replace").splitlines())["wall"]
            print(f"{path.stem:40} wall time {'-' if wall is None else wall} s")
    print("tile 0: waits before beats of the first tile; gap: idle cycles since the previous event's last beat;")
    print("fire: cycles from the previous capture end to the fire; start: cycles from the fire to the first beat")
    return 0


def breakdown(lines):
    """Events in the order of their verdicts, each with its blocks as the three monitors saw them."""
    events, pending, keyed = [], [], {}
    occurrence = {"engine": {}, "planner": {}, "stepper": {}}

    def current(kind, tag, advance=False):
        seen = occurrence[kind]
        if advance:
            seen[tag] = seen.get(tag, 0) + 1
        key = (tag, seen.get(tag, 1) - 1)
        return keyed.setdefault(key, {"planner": [], "stepper": [], "hold": None})

    for line in lines:
        if (found := BLOCK.search(line)):
            waits = counts(found.group(10))
            pending.append({"tile": int(found.group(2)), "pass": int(found.group(3)), "group": int(found.group(4)),
                            "outputs": int(found.group(5)), "beats": int(found.group(6)), "waits": waits,
                            "focus lead": int(found.group(7)), "apod lead": int(found.group(8)),
                            "taken lead": int(found.group(9))})
        elif (found := VERDICT.search(line)):
            tag = int(found.group(1))
            event = current("engine", tag, advance=True)
            event.update({"tag": tag, "busy": int(found.group(2)), "span": int(found.group(3)),
                          "waits": counts(found.group(4)), "blocks": pending})
            events.append(event)
            pending = []
        elif DROPPED.search(line):
            current("engine", int(DROPPED.search(line).group(1)), advance=True)
            pending = []
        elif (found := PLANNER_EVENT.search(line)):
            current("planner", int(found.group(1)), advance=True)
        elif (found := PLANNER_HOLD.search(line)):
            hold = counts(found.group(3))
            hold["cycles"] = int(found.group(2))
            current("planner", int(found.group(1)))["hold"] = hold
        elif (found := PLANNER_BLOCK.search(line)):
            cycles = counts(found.group(7))
            cycles.update({"tile": int(found.group(2)), "pass": int(found.group(3)), "group": int(found.group(4)),
                           "skin": found.group(5) == "near skin",
                           "near lanes": int(found.group(6))})
            current("planner", int(found.group(1)))["planner"].append(cycles)
        elif (found := STEPPER_BLOCK.search(line)):
            tag, tile, group = int(found.group(1)), int(found.group(2)), int(found.group(4))
            cycles = counts(found.group(6))
            cycles.update({"tile": tile, "pass": int(found.group(3)), "group": group, "outputs": int(found.group(5))})
            first = tile == 0 and int(found.group(3)) == 0 and group == 0
            current("stepper", tag, advance=first)["stepper"].append(cycles)
    return events


PLANNER_KINDS = ["loads", "full rounds", "near rounds", "store full", "handoff", "steppers busy", "near row"]
STEPPER_KINDS = ["outputs", "past end", "anchors", "conversion", "buffer full", "header queue full", "no block"]
CLASSES = ["first tile", "first tile, near skin", "middle tiles", "last tile"]


def classify(event):
    """Name the class of every block of an event: first, middle or last tile, and near skin from the planner."""
    last = max(b["tile"] for b in event["blocks"])
    skin = {(b["tile"], b["pass"], b["group"]) for b in event["planner"] if b["skin"]}
    for b in event["blocks"] + event["planner"] + event["stepper"]:
        if b["tile"] == 0:
            b["class"] = "first tile, near skin" if (0, b["pass"], b["group"]) in skin else "first tile"
        else:
            b["class"] = "last tile" if b["tile"] == last else "middle tiles"


def median_row(rows, keys):
    row = []
    for k in keys:
        values = sorted(r.get(k, 0) for r in rows)
        middle = len(values) // 2
        row.append(values[middle] if len(values) % 2 else (values[middle - 1] + values[middle]) / 2)
    return row


def blocks(args):
    status = 0
    for path in args.logs:
        print(f"{path.stem}")
        if not path.exists():
            print("  not run")
            status = 1
            continue
        events = breakdown(path.read_text(errors="replace").splitlines())
        if not events or not all(e["blocks"] for e in events):
            print("  no block lines, which the monitors print only for a case with a utilization floor")
            continue
        print(f"  {'ev':>2} {'tag':>3} {'util %':>6} {'cycles':>6} {'outputs':>7} " +
              " ".join(f"{c:>8}" for c in CAUSES) + f" {'hold pass':>9}  idle cycles by class")
        for k, e in enumerate(events):
            classify(e)
            outputs = sum(b["outputs"] for b in e["blocks"] if b["group"] == 0 and b["pass"] == 0)
            hold = e["hold"]["cycles"] if e["hold"] else "-"
            idle = {}
            for b in e["blocks"]:
                idle[b["class"]] = idle.get(b["class"], 0) + sum(b["waits"].get(c, 0) for c in CAUSES)
            print(f"  {k:2d} {e['tag']:3d} {percent(e['busy'], e['span'])} {e['span']:6d} {outputs:7d} " +
                  " ".join(f"{e['waits'].get(c, 0):8d}" for c in CAUSES) + f" {hold:>9}  " +
                  ", ".join(f"{name} {idle[name]}" for name in CLASSES if name in idle))

        # Median block of each class over every event of the log, column by column
        print("  median block by class: engine outputs, header leads (cycles from the header's offer or take to the "
              "block's first beat)")
        print("  and idle cycles; planner and stepper cycles")
        for name in CLASSES:
            engine = [b for e in events for b in e["blocks"] if b["class"] == name]
            planner = [b for e in events for b in e["planner"] if b.get("class") == name]
            stepper = [b for e in events for b in e["stepper"] if b.get("class") == name]
            if engine:
                leads = ["focus lead", "apod lead", "taken lead"]
                row = median_row(engine, ["outputs"] + leads) + median_row([b["waits"] for b in engine], CAUSES)
                print(f"  {name:22} engine  ({len(engine)} blocks) outputs {row[0]:g}, " +
                      ", ".join(f"{c} {v:g}" for c, v in zip(leads + CAUSES, row[1:])))
            if planner:
                row = median_row(planner, PLANNER_KINDS)
                print(f"  {name:22} planner ({len(planner)} blocks) " +
                      ", ".join(f"{c} {v:g}" for c, v in zip(PLANNER_KINDS, row)))
            if stepper:
                row = median_row(stepper, STEPPER_KINDS)
                print(f"  {name:22} stepper ({len(stepper)} blocks) " +
                      ", ".join(f"{c} {v:g}" for c, v in zip(STEPPER_KINDS, row)))
        holds = [e["hold"] for e in events if e["hold"]]
        if holds:
            row = median_row(holds, ["cycles"] + PLANNER_KINDS[:2])
            print(f"  hold pass per event, median: {row[0]:g} cycles, loads {row[1]:g}, full rounds {row[2]:g}")
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="action", required=True)
    check = sub.add_parser("run", help="run a testbench command and check its utilization verdicts")
    check.add_argument("--case", required=True, type=Path, help="case file, read for min_utilization")
    check.add_argument("command", nargs=argparse.REMAINDER, help="-- then the testbench command")
    table = sub.add_parser("report", help="tabulate utilization verdicts of test logs")
    table.add_argument("logs", nargs="+", type=Path)
    detail = sub.add_parser("blocks", help="break the idle cycles of test logs down by block and generator")
    detail.add_argument("logs", nargs="+", type=Path)
    args = parser.parse_args()
    if args.action == "run":
        if args.command and args.command[0] == "--":
            args.command = args.command[1:]
        if not args.command:
            parser.error("no command to run")
        return run_case(args)
    if args.action == "blocks":
        return blocks(args)
    return report(args)


if __name__ == "__main__":
    sys.exit(main())
