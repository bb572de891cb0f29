#!/usr/bin/env python3
"""Run the mutant table against the unit tests, each mutant in a copy of the RTL."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw import read_rows  # noqa: E402

NOT_KILLED = ("survived", "timeout", "error")


def read_waivers(path):
    waivers = {}
    if not os.path.exists(path):
        return waivers
    with open(path) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != 2 or not fields[1].strip():
                raise SystemExit("{}: a waiver needs an id and a reason: {}".format(path, text))
            waivers[fields[0]] = fields[1]
    if len(waivers) > 2:
        raise SystemExit("{}: at most two mutants may be waived".format(path))
    return waivers


def read_proofs(path):
    proofs = {}
    if not os.path.exists(path):
        return proofs
    with open(path) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != 2:
                raise SystemExit("{}: a proof row needs an id and an sby file: {}".format(path, text))
            proofs[fields[0]] = os.path.join(os.path.dirname(path), fields[1])
    return proofs


def prove(row, proof, build):
    """Run the row's equivalence proof; only a passing proof makes it equivalent."""
    work = os.path.join(build, row["id"], "proof")
    log = os.path.join(build, row["id"], "proof.log")
    with open(log, "w") as handle:
        result = subprocess.run(
            ["sby", "-f", "-d", work, os.path.basename(proof)],
            cwd=os.path.dirname(os.path.abspath(proof)),
            stdout=handle,
            stderr=subprocess.STDOUT,
        )
    return result.returncode == 0


def run_make(test, rtl_dir, build_dir, extra, timeout, log):
    """Run one make test target; returns pass, fail, timeout or error."""
    results = os.path.join(build_dir, "results")
    for mark in ("pass", "fail"):
        path = os.path.join(results, "{}.{}".format(test, mark))
        if os.path.exists(path):
            os.remove(path)
    command = [
        "make", "--no-print-directory", "run-" + test,
        "RTL_DIR=" + rtl_dir, "BUILD_DIR=" + build_dir,
    ] + extra
    with open(log, "a") as handle:
        handle.write("$ {}\n".format(" ".join(command)))
        handle.flush()
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"
    if process.returncode != 0:
        return "error"
    if os.path.exists(os.path.join(results, test + ".fail")):
        return "fail"
    if os.path.exists(os.path.join(results, test + ".pass")):
        return "pass"
    return "error"


def listed(file_list, path):
    """True if a simulator file list names path, relative to the list's folder."""
    if not os.path.isfile(file_list):
        return False
    folder = os.path.dirname(file_list)
    with open(file_list) as handle:
        for text in handle:
            entry = text.split("#")[0].split("//")[0].strip()
            if entry and os.path.normpath(os.path.join(folder, entry)) == os.path.normpath(path):
                return True
    return False


def reads_copy(test, copy, path, build_dir):
    """True if the test's commands take the mutated file rather than the one in rtl/.

    A command may name the file itself, a file list in the copy that names it,
    or the copy folder as the value of a variable that a test script reads.
    """
    result = subprocess.run(
        ["make", "--no-print-directory", "-n", build_target(test) or "run-" + test, "run-" + test,
         "RTL_DIR=" + copy, "BUILD_DIR=" + build_dir],
        capture_output=True,
        text=True,
    )
    if result.returncode != 0:
        return False
    if path in result.stdout:
        return True
    for word in result.stdout.split():
        if word.endswith(".f") and word.startswith(copy + os.sep) and listed(word, path):
            return True
        if re.fullmatch(r"\w+=" + re.escape(copy), word):
            return True
    return False


def build_target(test):
    """Make target that builds a top-level test's binary, or None for a unit test."""
    top = re.fullmatch(r"top_\w+_(large|small)", test)
    return "dv-top-" + top.group(1) if top else None


def check_copy(copy, args, log):
    """The simulator's build-only mode over the whole mutated file list."""
    command = args.build_sim.split() + ["-F", os.path.join(copy, args.rtl_list), "--top", args.top]
    with open(log, "a") as handle:
        handle.write("$ {}\n".format(" ".join(command)))
        handle.flush()
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode == 0


def build_make(test, rtl_dir, build_dir, timeout, log):
    """Build a top-level test's binary without running it; returns pass, fail or timeout."""
    command = ["make", "--no-print-directory", build_target(test),
               "RTL_DIR=" + rtl_dir, "BUILD_DIR=" + build_dir]
    with open(log, "a") as handle:
        handle.write("$ {}\n".format(" ".join(command)))
        handle.flush()
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"
    return "pass" if process.returncode == 0 else "fail"


def apply(row, source, copy):
    """Copy the RTL and change the row's line; returns a note or None if it cannot apply."""
    if os.path.exists(copy):
        shutil.rmtree(copy)
    shutil.copytree(source, copy)
    relative = os.path.relpath(row["file"], "rtl")
    path = os.path.join(copy, relative)
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    note = ""
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        # The old text may have moved with edits above it; take it only where it is unique
        places = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(places) != 1:
            return None
        number = places[0]
        note = "moved to line {}".format(number)
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return note


def read_added(path):
    """Tests added to a row after a survivor, by id; the table itself is never edited."""
    added = {}
    if not os.path.exists(path):
        return added
    with open(path) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != 2 or not fields[1].strip():
                raise SystemExit("{}: a row needs an id and tests: {}".format(path, text))
            added.setdefault(fields[0], []).extend(fields[1].split())
    return added


def row_tests(row, added):
    tests = row["test"].split()
    return tests + [test for test in added.get(row["id"], []) if test not in tests]


def run_row(row, args, limits):
    scratch = os.path.join(args.build, row["id"])
    copy = os.path.join(scratch, "rtl")
    log = os.path.join(scratch, "run.log")
    os.makedirs(scratch, exist_ok=True)
    if os.path.exists(log):
        os.remove(log)
    note = apply(row, args.rtl, copy)
    if note is None:
        return row, "line gone", "", ""

    # A test that ignores RTL_DIR would let every mutant survive unseen
    tests = row_tests(row, args.added)
    mutated = os.path.join(copy, os.path.relpath(row["file"], "rtl"))
    for test in tests:
        if not reads_copy(test, copy, mutated, os.path.join(scratch, "build")):
            return row, "error", test, "the test does not read the mutated file"

    if not check_copy(copy, args, log):
        return row, "no build", "", note
    for test in tests:
        if build_target(test) is None:
            continue
        state = build_make(test, copy, os.path.join(scratch, "build"), limits["build " + test], log)
        if state == "timeout":
            return row, state, test, note
        if state != "pass":
            return row, "no build", test, note

    # A time-out is no kill, but another test of the row may still fail
    stuck = None
    for test in tests:
        state = run_make(test, copy, os.path.join(scratch, "build"), [], limits[test], log)
        if state == "fail":
            return row, "killed", test, note
        if state in ("timeout", "error") and stuck is None:
            stuck = (state, test)
    if stuck is not None:
        return row, stuck[0], stuck[1], note
    return row, "survived", "", note


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--proofs", default="dv/mutants/equivalence/proofs.tsv")
    parser.add_argument("--added", default="dv/mutants/added_tests.tsv",
                        help="tests added to rows after they survived")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--build", required=True, help="scratch and results folder")
    parser.add_argument("--build-sim", required=True, help="simulator command that only builds")
    parser.add_argument("--rtl-list", default="dwd.f", help="file list inside the RTL folder")
    parser.add_argument("--top", default="dwd_top")
    parser.add_argument("--unit", action="append", help="only this unit (repeatable)")
    parser.add_argument("--id", action="append", help="only this row (repeatable)")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)

    rows = read_rows(args.table)
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    if not rows:
        sys.exit("no mutant rows selected from {}".format(args.table))
    waivers = read_waivers(args.waivers)
    args.added = read_added(args.added)

    # Every test must pass on the unchanged RTL first, or no verdict means anything
    tests = sorted({test for row in rows for test in row_tests(row, args.added)})
    baseline = os.path.join(args.build, "baseline")
    os.makedirs(baseline, exist_ok=True)
    limits = {}
    build_limits = {}
    for test in tests:
        log = os.path.join(baseline, test + ".log")
        if os.path.exists(log):
            os.remove(log)
        # A top-level binary is built first, so its build time does not set the run limit
        if build_target(test) is not None:
            start = time.monotonic()
            state = build_make(test, os.path.abspath(args.rtl), os.path.join(baseline, "build"),
                               3600, log)
            if state != "pass":
                sys.exit("{} does not build on the unchanged RTL, see {}".format(test, log))
            build_limits[test] = max(600.0, 10.0 * (time.monotonic() - start))
        start = time.monotonic()
        state = run_make(test, os.path.abspath(args.rtl), os.path.join(baseline, "build"),
                         [], 3600, log)
        took = time.monotonic() - start
        if state != "pass":
            sys.exit("{} does not pass on the unchanged RTL ({}), see {}".format(test, state, log))
        limits[test] = max(120.0, 10.0 * took)
        print("baseline {} passed in {:.0f} s".format(test, took))

    limits.update({"build " + test: limit for test, limit in build_limits.items()})
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, row, args, limits) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            outcomes.append(future.result())
    outcomes.sort(key=lambda outcome: outcome[0]["id"])

    # A survivor with a passing equivalence proof needs no test
    proofs = read_proofs(args.proofs)
    for index, (row, status, test, note) in enumerate(outcomes):
        if status == "survived" and row["id"] in proofs:
            if prove(row, proofs[row["id"]], args.build):
                outcomes[index] = (row, "equivalent", test, note)
            else:
                note = (note + "; " if note else "") + "equivalence proof failed"
                outcomes[index] = (row, status, test, note)

    results = os.path.join(args.build, "results.tsv")
    failing = []
    with open(results, "w") as handle:
        handle.write("id\tunit\tfile\tline\tclass\tstatus\ttest\tnote\n")
        for row, status, test, note in outcomes:
            waived = status in NOT_KILLED and row["id"] in waivers
            if waived:
                note = (note + "; " if note else "") + "waived: " + waivers[row["id"]]
            elif status not in ("killed", "equivalent"):
                failing.append(row["id"])
            fields = [row["id"], row["unit"], row["file"], row["line"], row["class"],
                      status, test, note]
            handle.write("\t".join(fields) + "\n")
            print("{} {:<9} {:<10} {}:{} {}".format(row["id"], row["unit"], status, row["file"],
                                                   row["line"], note))

    counts = {}
    for _, status, _, _ in outcomes:
        counts[status] = counts.get(status, 0) + 1
    print("mutants: " + ", ".join("{} {}".format(counts[key], key) for key in sorted(counts)))
    print("results in " + results)
    if failing:
        print("not killed and not waived: " + " ".join(failing))
        sys.exit(1)


if __name__ == "__main__":
    main()
