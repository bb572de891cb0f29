#!/usr/bin/env python3
"""Table of formal task results; exits non-zero unless every task passed."""

import os
import re
import sys


def task_line(folder, name):
    """Result, engine, mode, depth and wall time of one task, from its own logs."""
    result = os.path.join(folder, name + ".result")
    log = os.path.join(folder, name, "logfile.txt")
    config = os.path.join(folder, name, "config.sby")
    row = {"task": name, "status": "FAIL", "engine": "?", "mode": "?", "depth": "?",
           "seconds": "?", "cpu": "?", "detail": ""}
    if not os.path.exists(result):
        row["detail"] = "no result, the task did not run"
        return row
    with open(result) as handle:
        code = handle.read().strip()
    if not os.path.exists(log):
        row["detail"] = "no log, exit code " + code
        return row
    with open(log) as handle:
        text = handle.read()
    if os.path.exists(config):
        with open(config) as handle:
            options = handle.read()
        mode = re.search(r"^mode\s+(\w+)", options, re.M)
        depth = re.search(r"^depth\s+(\d+)", options, re.M)
        engine = re.search(r"^\[engines\]\s*\n([^\n\[]+)", options, re.M)
        row["mode"] = mode.group(1) if mode else "?"
        row["depth"] = depth.group(1) if depth else "20"
        row["engine"] = engine.group(1).strip() if engine else "?"
    elapsed = re.search(r"summary: Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", text)
    if elapsed:
        row["seconds"] = elapsed.group(1)
    process = re.search(r"summary: Elapsed process time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", text)
    if process:
        row["cpu"] = process.group(1)
    done = re.search(r"DONE \((\w+), rc=(\d+)\)", text)
    if code == "0" and done and done.group(1) == "PASS":
        row["status"] = "pass"
    else:
        row["detail"] = "sby {}".format(done.group(1) if done else "ended without a result")
    if row["mode"] == "cover":
        reached = len(set(re.findall(r"engine_\d+: .*Reached cover statement .*? at (.*)$", text,
                                     re.M)))
        missed = []
        block = text.split("unreached cover statements:", 1)
        if len(block) == 2:
            missed = re.findall(r"summary:\s+(\S+) at ", block[1])
        row["detail"] = ("{} covers reached".format(reached) +
                         ("; unreached: " + " ".join(missed) if missed else "") +
                         ("; " + row["detail"] if row["detail"] else ""))
    if row["mode"] == "prove":
        # Both halves of a k-induction report, and both must pass
        returned = re.findall(r"summary: engine_\d+ \([^)]*\) returned (\w+)(?: for (\w+))?", text)
        parts = ["{} {}".format(part or "proof", verdict.lower()) for verdict, part in returned]
        row["detail"] = ", ".join(parts) + ("; " + row["detail"] if row["detail"] else "")
    failed = re.findall(r"summary:\s+failed assertion (\S+)", text)
    if failed:
        row["detail"] += "; failed: " + " ".join(sorted(set(failed)))
    return row


def main():
    folder = sys.argv[1]
    rows = [task_line(folder, name) for name in sys.argv[2:]]
    print("{:<22} {:<6} {:<16} {:<6} {:>5} {:>6} {:>5}  {}".format(
        "task", "result", "engine", "mode", "depth", "wall s", "cpu s", "detail"))
    for row in rows:
        print("{task:<22} {status:<6} {engine:<16} {mode:<6} {depth:>5} {seconds:>6} {cpu:>5}  {detail}"
              .format(**row))
    if any(row["status"] != "pass" for row in rows):
        sys.exit(1)


if __name__ == "__main__":
    main()
