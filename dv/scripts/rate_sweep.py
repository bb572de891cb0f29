#!/usr/bin/env python3
"""Shortest line length at which each rated point keeps its utilization floor."""

import argparse
import math
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dwd_geometry as geo  # noqa: E402
import utilization  # noqa: E402

UTILIZATION = Path(__file__).resolve().parent / "utilization.py"
CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"
LENGTHS = [64, 96, 128, 192, 256, 384, 512, 768]
KEY = re.compile(r"^\s*(\w+)\s*=\s*(\S+)")
TILE = 64
ASSERTION = re.compile(r"%Error:.*Assertion failed")

# Template keys the hold rule below knows; any other could move the start lag
KNOWN = {"name", "builds", "seed", "events", "channels", "beams", "beam_pitch", "scale_mm", "f_number", "cycles",
         "count", "hold", "fire_gap", "axi_latency", "rated", "min_active", "min_utilization"}

# Testbench defaults for a linear array
PITCH_MM = 0.3
APERTURE_MIN_MM = 1.0


def read_keys(template):
    keys = {}
    for line in template.read_text().splitlines():
        if (found := KEY.match(line)):
            keys[found.group(1)] = found.group(2)
    unknown = set(keys) - KNOWN
    if unknown:
        raise SystemExit(f"{template}: keys {', '.join(sorted(unknown))} are outside the start hold rule")
    return keys


def start_lag(keys, count, per_tile):
    """Largest lead of a needed sample over its output index along the line.

    With per_tile set, a pair counts as active over its whole tile, as the
    zero flags are kept per tile. Some rated cases took their hold that way.
    """
    beams = int(keys["beams"])
    place = np.arange(beams) - (beams - 1) / 2.0
    event = geo.Event(
        scale=int(round(float(keys["scale_mm"]) * (1 << geo.SCALE_FRAC))),
        count=count,
        slope=int(round(32768 / (2 * float(keys["f_number"])))),
        ap_min=geo.to_pos(APERTURE_MIN_MM),
        **geo.linear_array(int(keys["channels"]), PITCH_MM),
        **geo.beams_linear(place * float(keys["beam_pitch"])),
    )
    outputs = np.arange(count)
    lead = 0
    for beam in range(beams):
        delays = geo.reference(event, beam, outputs) >> 4
        active = geo.active(event, beam, outputs)
        if per_tile:
            for first in range(0, count, TILE):
                active[:, first:first + TILE] = active[:, first:first + TILE].any(axis=1, keepdims=True)
        if active.any():
            lead = max(lead, int((np.where(active, delays, 0) - outputs[None, :]).max()))
    return lead


def start_hold(keys, count, per_tile):
    return 8 * math.ceil((start_lag(keys, count, per_tile) + TILE) / 8)


def hold_rule(template, keys):
    """Which form of the rule gives the template's own hold at its own length."""
    count, hold = int(keys["count"]), int(keys["hold"])
    for per_tile in (False, True):
        if start_hold(keys, count, per_tile) == hold:
            return per_tile
    raise SystemExit(f"{template}: hold {hold} is not the start lag plus a tile at {count} outputs "
                     f"({start_hold(keys, count, False)}, or {start_hold(keys, count, True)} by tile)")


def variant(template, length, folder):
    """Write the template with its line length and start hold replaced, every other key as it is.

    The hold is the start lag of the shorter line plus one tile, rounded up
    to 8, which is the rule the template's own hold was taken by.
    """
    keys = read_keys(template)
    hold = start_hold(keys, length, hold_rule(template, keys))
    name = f"{template.stem}_{length}"
    lines, seen = [], set()
    for line in template.read_text().splitlines():
        found = KEY.match(line)
        if found and found.group(1) in ("name", "count", "hold"):
            key = found.group(1)
            value = {"name": name, "count": length, "hold": hold}[key]
            if key in seen:
                raise SystemExit(f"{template}: {key} is set twice")
            seen.add(key)
            line = f"{key} = {value}"
        lines.append(line)
    if seen != {"name", "count", "hold"}:
        raise SystemExit(f"{template}: expected a name, a count and a hold line")
    path = folder / f"{name}.case"
    path.write_text("\n".join(lines) + "\n")
    return path, hold


def template_build(template):
    build = read_keys(template).get("builds")
    if build not in ("large", "small"):
        raise SystemExit(f"{template}: no single build, so the rate binary is not known")
    return build


def judge(lines, status, minimum):
    """Utilization of each event and a verdict: pass, fail (below the floor) or error."""
    run = utilization.parse(lines)
    figures = [100.0 * busy / span if span else None for busy, span, _ in run["verdicts"]]
    found = utilization.problems(run, minimum)
    below = [text for text in found if "is below" in text]
    other = [text for text in found if text not in below]
    mismatches = any(line.startswith("FAIL ") for line in lines)
    assertions = [line for line in lines if ASSERTION.search(line) and "utilization:" not in line]
    if other:
        return figures, "error", "; ".join(other)
    if mismatches:
        return figures, "error", "output mismatches"
    if assertions:
        return figures, "error", f"{len(assertions)} failed assertions besides the utilization floor"
    if below:
        return figures, "fail", f"{len(below)} events below {minimum}%"

    # Every event at or above the floor, so anything else that failed the run is an error
    if status != 0 or not run["passed"]:
        return figures, "error", f"exit status {status}" + ("" if run["passed"] else ", no PASS line")
    return figures, "pass", ""


def run_one(case, binary, logs, timeout):
    minimum = utilization.case_minimum(case)
    events = int(read_keys(case)["events"])
    log = logs / f"{case.stem}.log"
    command = [sys.executable, str(UTILIZATION), "run", "--case", str(case), "--", "./Vdwd_top", "--case",
               str(case)]
    start = time.time()

    # The testbench runs in a session of its own, so a time-out stops it and its parent together
    with open(log, "w") as output:
        process = subprocess.Popen(command, cwd=binary.parent, stdout=output, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = None
    wall = int(time.time() - start)
    if minimum == 0:
        return [], "error", f"{case.name} sets no min_utilization", wall
    if status is None:
        return [], "error", f"timed out after {timeout} s", wall
    lines = log.read_text(errors="replace").splitlines()
    figures, verdict, reason = judge(lines, status, minimum)
    if verdict != "error" and len(figures) != events:
        return figures, "error", f"{len(figures)} utilization verdicts for {events} events", wall
    return figures, verdict, reason, wall


def shortest(results, lengths):
    """Walk down from the longest length while every run passes."""
    answer = None
    for length in sorted(lengths, reverse=True):
        verdict = results[length][1]
        if verdict == "error":
            return None, f"not known, the run at {length} did not finish cleanly"
        if verdict == "fail":
            break
        answer = length
    if answer is None:
        return None, "none"
    return answer, str(answer)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path, default=Path("build"))
    parser.add_argument("--binary", action="append", default=[], metavar="BUILD=PATH",
                        help="rate binary of a build, for example large=build/dv_top/large-rate/Vdwd_top")
    parser.add_argument("--lengths", type=int, nargs="+", default=LENGTHS)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per run")
    parser.add_argument("points", nargs="+", help="case names of the rated points")
    args = parser.parse_args()

    binaries = {}
    for item in args.binary:
        build, _, path = item.partition("=")
        binaries[build] = Path(path).resolve()
    folder = (args.build_dir / "rate_sweep").resolve()
    logs = folder / "logs"
    logs.mkdir(parents=True, exist_ok=True)

    # Cases first, so a bad template stops the sweep before any run
    jobs, holds = [], {}
    for point in args.points:
        template = CASES / f"{point}.case"
        build = template_build(template)
        if build not in binaries or not binaries[build].exists():
            raise SystemExit(f"{point}: no rate binary for the {build} build")
        for length in args.lengths:
            case, hold = variant(template, length, folder)
            holds[point, length] = hold
            jobs.append((point, length, case, binaries[build]))

    # Longest runs first, so the two slots end close together
    results = {point: {} for point in args.points}
    order = sorted(jobs, key=lambda job: -job[1])
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, case, binary, logs, args.timeout): (point, length)
                   for point, length, case, binary in order}
        for future, (point, length) in futures.items():
            results[point][length] = future.result()
            figures, verdict, reason, wall = results[point][length]
            print(f"{point} at {length}: {verdict} {reason} ({wall} s)", flush=True)

    errors = 0
    summary = []
    for point in args.points:
        print(f"\n{point} ({template_build(CASES / f'{point}.case')} build)")
        print(f"  {'length':>6} {'hold':>5}  {'utilization % by event':<26} {'result':<6} {'wall s':>6}  note")
        for length in args.lengths:
            figures, verdict, reason, wall = results[point][length]
            text = ", ".join("-" if f is None else f"{f:.2f}" for f in figures) or "-"
            print(f"  {length:6d} {holds[point, length]:5d}  {text:<26} {verdict:<6} {wall:6d}  {reason}")
            errors += verdict == "error"
        _, answer = shortest(results[point], args.lengths)
        summary.append((point, answer))
        print(f"  shortest length from which every longer one passes: {answer}")

    print("\npoint                             shortest length at the floor")
    for point, answer in summary:
        print(f"{point:33} {answer}")
    if errors:
        print(f"{errors} runs did not finish cleanly; their logs are in {logs}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
