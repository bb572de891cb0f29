#!/usr/bin/env python3
"""Table of formal task results; exits non-zero unless every task passed."""

import os
import re
import sys

# Each mode passes only with these engine results, all of them present
NEEDED = {
    "prove": {"basecase": "pass", "induction": "pass"},
    "bmc": {"proof": "pass"},
    "cover": {"proof": "pass"},
}


def read_text(path):
    """Text of a file, or None when it is missing or cannot be read."""
    try:
        with open(path, errors="strict") as handle:
            return handle.read()
    except (OSError, UnicodeDecodeError):
        return None


def task_line(folder, name):
    """Result, engine, mode, depth and wall time of one task, from its own logs."""
    result = read_text(os.path.join(folder, name + ".result"))
    text = read_text(os.path.join(folder, name, "logfile.txt"))
    options = read_text(os.path.join(folder, name, "config.sby"))
    status_file = read_text(os.path.join(folder, name, "status"))
    row = {"task": name, "status": "FAIL", "engine": "?", "mode": "?", "depth": "?",
           "seconds": "?", "cpu": "?", "detail": ""}
    problems = []
    if result is None:
        row["detail"] = "no readable exit code"
        return row
    code = result.strip()
    if text is None:
        row["detail"] = "no readable log, exit code " + code
        return row
    if options is None:
        row["detail"] = "no readable task options, exit code " + code
        return row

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

    # The exit code, the final line of the log and the status file must all
    # say pass, and every engine result the mode needs must be a pass
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    verdict = done[-1][0] if done else None
    state = status_file.split()[0] if status_file and status_file.split() else None
    returned = re.findall(r"summary: engine_\d+ \([^)]*\) returned (\w+)(?: for (\w+))?", text)
    results = {}
    for answer, part in returned:
        results.setdefault(part or "proof", set()).add(answer.lower())
    needed = NEEDED.get(row["mode"])
    if code == "124":
        problems.append("stopped at the time limit")
    elif code != "0":
        problems.append("exit code " + (code or "empty"))
    if verdict is None:
        problems.append("no final result in the log")
    elif verdict != "PASS":
        problems.append("sby " + verdict)
    if state != "PASS":
        problems.append("status " + (state or "missing"))
    if needed is None:
        problems.append("unknown mode " + row["mode"])
    else:
        for part, answer in needed.items():
            if results.get(part) != {answer}:
                problems.append("{} {}".format(
                    part, "/".join(sorted(results[part])) if part in results else "missing"))

    undecided = code == "124" or verdict in ("UNKNOWN", "TIMEOUT") or "unknown" in {
        a for answers in results.values() for a in answers}
    if not problems:
        row["status"] = "pass"
    elif undecided and verdict != "FAIL":
        row["status"] = "UNDECIDED"

    if row["mode"] == "cover":
        reached = len(set(re.findall(r"engine_\d+: .*Reached cover statement .*? at (.*)$", text,
                                     re.M)))
        missed = []
        block = text.split("unreached cover statements:", 1)
        if len(block) == 2:
            missed = re.findall(r"summary:\s+(\S+) at ", block[1])
        if reached == 0:
            problems.append("no cover reached")
            row["status"] = "FAIL"
        row["detail"] = "{} covers reached".format(reached)
        if missed:
            row["detail"] += "; unreached: " + " ".join(missed)
    elif row["mode"] == "prove":
        row["detail"] = ", ".join("{} {}".format(part, "/".join(sorted(answers)))
                                  for part, answers in sorted(results.items()))

    # An assertion that fails the induction step only is undecided, not false
    failed = sorted(set(re.findall(r"summary:\s+failed assertion (\S+)", text)))
    if failed:
        label = "undecided" if row["status"] == "UNDECIDED" else "failed"
        row["detail"] += "; {}: {}".format(label, " ".join(failed))
    if problems and row["status"] != "pass":
        row["detail"] += "; " + ", ".join(problems)
    row["detail"] = row["detail"].lstrip("; ")
    return row


def main():
    if len(sys.argv) < 3:
        print("usage: summary.py FOLDER TASK...", file=sys.stderr)
        sys.exit(2)
    folder = sys.argv[1]
    rows = [task_line(folder, name) for name in sys.argv[2:]]
    print("{:<22} {:<9} {:<16} {:<6} {:>5} {:>6} {:>5}  {}".format(
        "task", "result", "engine", "mode", "depth", "wall s", "cpu s", "detail"))
    for row in rows:
        print("{task:<22} {status:<9} {engine:<16} {mode:<6} {depth:>5} {seconds:>6} {cpu:>5}  "
              "{detail}".format(**row))
    passed = sum(row["status"] == "pass" for row in rows)
    undecided = sum(row["status"] == "UNDECIDED" for row in rows)
    print("{} of {} tasks passed, {} undecided, {} failed".format(
        passed, len(rows), undecided, len(rows) - passed - undecided))
    if passed != len(rows):
        sys.exit(1)


if __name__ == "__main__":
    main()
