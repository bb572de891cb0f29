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
sys.stdout.reconfigure(line_buffering=True)
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw import read_rows  # noqa: E402

NOT_KILLED = ("survived", "timeout", "error")
TABLE = "dv/mutants/mutants.tsv"
# Wall-clock limit, in seconds, of a command that has no measured run to scale from
LONG_TIMEOUT = 3600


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
    """Run the row's equivalence proof; only a passing proof makes it equivalent.

    Returns (passed, processor seconds).
    """
    work = os.path.join(build, row["id"], "proof")
    log = os.path.join(build, row["id"], "proof.log")
    if os.path.exists(log):
        os.remove(log)
    code, cpu = run_logged(["sby", "-f", "-d", work, os.path.basename(proof)], log, LONG_TIMEOUT,
                           cwd=os.path.dirname(os.path.abspath(proof)))
    return code == 0, cpu


def run_logged(command, log, timeout, cwd=None):
    """Run a command with its output appended to log.

    Returns (exit code or None after a time-out, processor seconds of the
    command and every process it waited for). The time is read from the
    kernel's account of the process tree, so runs side by side do not blur it.
    """
    with open(log, "a") as handle:
        handle.write("$ {}\n".format(" ".join(command)))
        handle.flush()
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd,
                                   start_new_session=True)
        deadline = time.monotonic() + timeout
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                _, status, usage = os.wait4(process.pid, 0)
                process.returncode = -signal.SIGKILL
                return None, usage.ru_utime + usage.ru_stime
            time.sleep(0.1)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


def run_make(test, rtl_dir, build_dir, timeout, log):
    """Run one make test target; returns (pass, fail, timeout or error, processor seconds)."""
    results = os.path.join(build_dir, "results")
    for mark in ("pass", "fail"):
        path = os.path.join(results, "{}.{}".format(test, mark))
        if os.path.exists(path):
            os.remove(path)
    command = [
        "make", "--no-print-directory", "run-" + test,
        "RTL_DIR=" + rtl_dir, "BUILD_DIR=" + build_dir,
    ]
    code, cpu = run_logged(command, log, timeout)
    if code is None:
        return "timeout", cpu
    if code != 0:
        return "error", cpu
    if os.path.exists(os.path.join(results, test + ".fail")):
        return "fail", cpu
    if os.path.exists(os.path.join(results, test + ".pass")):
        return "pass", cpu
    return "error", cpu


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


def test_exists(test):
    """True if make knows a run target for the test."""
    result = subprocess.run(["make", "--no-print-directory", "-n", "run-" + test],
                            stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    return result.returncode == 0


def build_target(test):
    """Make target that builds a top-level test's binary, or None for a unit test."""
    top = re.fullmatch(r"top_\w+_(large|small)", test)
    return "dv-top-" + top.group(1) if top else None


def check_copy(copy, args, log):
    """The simulator's build-only mode over the whole mutated file list.

    Returns (built, processor seconds).
    """
    command = args.build_sim.split() + ["-F", os.path.join(copy, args.rtl_list), "--top", args.top]
    code, cpu = run_logged(command, log, LONG_TIMEOUT)
    return code == 0, cpu


def build_make(test, rtl_dir, build_dir, timeout, log):
    """Build a top-level test's binary without running it.

    Returns (pass, fail or timeout, processor seconds).
    """
    command = ["make", "--no-print-directory", build_target(test),
               "RTL_DIR=" + rtl_dir, "BUILD_DIR=" + build_dir]
    code, cpu = run_logged(command, log, timeout)
    if code is None:
        return "timeout", cpu
    return ("pass" if code == 0 else "fail"), cpu


def git(*words):
    """Output of a read-only git command, or None where git or the history is missing."""
    try:
        result = subprocess.run(["git"] + list(words), capture_output=True, text=True)
    except OSError:
        return None
    return result.stdout if result.returncode == 0 else None


def follow_line(row):
    """The row's line in the working tree, mapped through the diff since the commit
    that added the row to the table, or None if the line itself was changed."""
    added = git("log", "--format=%H", "-G", "^" + row["id"] + "\t", "--", TABLE)
    if not added or not added.split():
        return None
    commit = added.split()[-1]
    diff = git("diff", "-U0", commit, "--", row["file"])
    if diff is None:
        return None
    number = int(row["line"])
    shift = 0
    for text in diff.splitlines():
        hunk = re.match(r"@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", text)
        if not hunk:
            continue
        old_start = int(hunk.group(1))
        old_count = int(hunk.group(2)) if hunk.group(2) is not None else 1
        new_count = int(hunk.group(4)) if hunk.group(4) is not None else 1
        # A hunk with no old lines inserts after old_start
        first = old_start if old_count else old_start + 1
        if old_count and first <= number < first + old_count:
            return None
        if first <= number:
            shift += new_count - old_count
    return number + shift


def apply(row, source, copy):
    """Copy the RTL and change the row's line.

    Returns (note, None) when the mutant is in place, or (None, reason) when
    the row's old text cannot be found where the row says.
    """
    if os.path.exists(copy):
        shutil.rmtree(copy)
    shutil.copytree(source, copy)
    relative = os.path.relpath(row["file"], "rtl")
    path = os.path.join(copy, relative)
    if not os.path.exists(path):
        return None, "the file no longer exists"
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    note = ""
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        # Edits above the line move it. We follow it through the file's changes
        # since the row was drawn, or else take the old text where it is unique.
        followed = follow_line(row)
        places = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if followed is not None and 0 < followed <= len(lines) and \
                lines[followed - 1].strip() == row["old"]:
            number = followed
            note = "moved to line {}, followed through the changes since the draw".format(number)
        elif len(places) == 1:
            number = places[0]
            note = "moved to line {}".format(number)
        else:
            where = "nowhere else" if not places else "{} times elsewhere".format(len(places))
            return None, "the line no longer holds the old text, which occurs {} in the file".format(
                where)
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return note, None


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


def row_tests(row, added, cost=None):
    """The row's own tests and those added after it survived, in the order they run.

    Once timed, the added tests come first, because the row survived its own
    tests when they were added, and each group runs cheapest first.
    """
    own = row["test"].split()
    extra = [test for test in added.get(row["id"], []) if test not in own]
    if not cost:
        return own + extra
    return sorted(extra, key=lambda test: cost.get(test, 0.0)) + \
        sorted(own, key=lambda test: cost.get(test, 0.0))


def run_row(row, args, limits):
    """Apply one row and run its tests; returns (row, status, test, note, processor seconds)."""
    scratch = os.path.join(args.build, row["id"])
    copy = os.path.join(scratch, "rtl")
    build = os.path.join(scratch, "build")
    log = os.path.join(scratch, "run.log")
    os.makedirs(scratch, exist_ok=True)
    if os.path.exists(log):
        os.remove(log)
    note, gone = apply(row, args.rtl, copy)
    if note is None:
        return row, "line gone", "", gone, 0.0

    # A test that ignores RTL_DIR would let every mutant survive unseen
    tests = row_tests(row, args.added, limits["cost"])
    mutated = os.path.join(copy, os.path.relpath(row["file"], "rtl"))
    for test in tests:
        if not reads_copy(test, copy, mutated, build):
            return row, "error", test, "the test does not read the mutated file", 0.0

    built, cpu = check_copy(copy, args, log)
    if not built:
        return row, "no build", "", note, cpu

    # The cheapest test runs first and the first failure ends the row. A
    # top-level testbench is built only when its first test comes up, so a row
    # that a unit test kills never pays for it. A time-out is no kill, but
    # another test of the row may still fail.
    stuck = None
    for test in tests:
        if build_target(test) is not None:
            state, spent = build_make(test, copy, build, limits["build " + test], log)
            cpu += spent
            if state == "timeout":
                return row, state, test, note, cpu
            if state != "pass":
                return row, "no build", test, note, cpu
        state, spent = run_make(test, copy, build, limits[test], log)
        cpu += spent
        if state == "fail":
            return row, "killed", test, note, cpu
        if state in ("timeout", "error") and stuck is None:
            stuck = (state, test)
    if stuck is not None:
        return row, stuck[0], stuck[1], note, cpu
    return row, "survived", "", note, cpu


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
    began = time.monotonic()

    rows = read_rows(args.table)
    global TABLE
    TABLE = args.table
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    if not rows:
        sys.exit("no mutant rows selected from {}".format(args.table))
    waivers = read_waivers(args.waivers)
    args.added = read_added(args.added)

    # Every test named must exist as a make target
    tests = sorted({test for row in rows for test in row_tests(row, args.added)})
    missing = [test for test in tests if not test_exists(test)]
    if missing:
        sys.exit("missing tests, no make target run-TEST: " + " ".join(missing))

    # Every test must pass on the unchanged RTL first, or no verdict means anything
    baseline = os.path.join(args.build, "baseline")
    os.makedirs(baseline, exist_ok=True)
    source = os.path.abspath(args.rtl)
    build_limits = {}
    baseline_cpu = 0.0
    for target in sorted({build_target(test) for test in tests} - {None}):
        log = os.path.join(baseline, target + ".log")
        if os.path.exists(log):
            os.remove(log)
        start = time.monotonic()
        command = ["make", "--no-print-directory", target, "RTL_DIR=" + source,
                   "BUILD_DIR=" + os.path.join(baseline, "build")]
        code, cpu = run_logged(command, log, LONG_TIMEOUT)
        baseline_cpu += cpu
        if code != 0:
            sys.exit("{} does not build on the unchanged RTL, see {}".format(target, log))
        # Builds of mutated copies run side by side, so they get a wide margin
        took = time.monotonic() - start
        build_limits[target] = max(600.0, 10.0 * took)
        print("baseline {} built in {:.0f} s, {:.0f} s of processor time".format(target, took, cpu))

    def baseline_run(test):
        log = os.path.join(baseline, test + ".log")
        if os.path.exists(log):
            os.remove(log)
        start = time.monotonic()
        state, cpu = run_make(test, source, os.path.join(baseline, "build"), 3600, log)
        return test, state, time.monotonic() - start, cpu, log

    # Time limits follow the wall time, but tests are ordered by processor time,
    # which does not change with the load of the machine
    limits = {"cost": {}}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, state, took, cpu, log in pool.map(baseline_run, tests):
            if state != "pass":
                sys.exit("{} does not pass on the unchanged RTL ({}), see {}".format(test, state, log))
            # A short top-level case that a mutant hangs ends at its own cycle
            # watchdog, which can take ten times its passing run or more
            limits[test] = max(600.0, 10.0 * took)
            limits["cost"][test] = cpu
            baseline_cpu += cpu
            print("baseline {} passed in {:.0f} s, {:.0f} s of processor time".format(test, took, cpu))
    for test in tests:
        if build_target(test) is not None:
            limits["build " + test] = build_limits[build_target(test)]

    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, row, args, limits) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            outcomes.append(future.result())
    outcomes.sort(key=lambda outcome: outcome[0]["id"])

    # A survivor with a passing equivalence proof needs no test
    proofs = read_proofs(args.proofs)
    for index, (row, status, test, note, cpu) in enumerate(outcomes):
        if status == "survived" and row["id"] in proofs:
            proved, spent = prove(row, proofs[row["id"]], args.build)
            if proved:
                outcomes[index] = (row, "equivalent", test, note, cpu + spent)
            else:
                note = (note + "; " if note else "") + "equivalence proof failed"
                outcomes[index] = (row, status, test, note, cpu + spent)

    results = os.path.join(args.build, "results.tsv")
    failing = []
    with open(results, "w") as handle:
        handle.write("id\tunit\tfile\tline\tclass\tstatus\ttest\tnote\tcpu\n")
        for row, status, test, note, cpu in outcomes:
            waived = status in NOT_KILLED and row["id"] in waivers
            if waived:
                note = (note + "; " if note else "") + "waived: " + waivers[row["id"]]
            elif status not in ("killed", "equivalent"):
                failing.append(row["id"])
            fields = [row["id"], row["unit"], row["file"], row["line"], row["class"],
                      status, test, note, "{:.0f}".format(cpu)]
            handle.write("\t".join(fields) + "\n")
            print("{} {:<9} {:<10} {:>6.0f} s {}:{} {}".format(row["id"], row["unit"], status, cpu,
                                                            row["file"], row["line"], note))

    counts = {}
    for _, status, _, _, _ in outcomes:
        counts[status] = counts.get(status, 0) + 1
    print("mutants: " + ", ".join("{} {}".format(counts[key], key) for key in sorted(counts)))
    rows_cpu = sum(outcome[4] for outcome in outcomes)
    print("processor time: baseline {:.0f} s, rows {:.0f} s".format(baseline_cpu, rows_cpu))
    print("results in {}, {:.0f} s of wall time".format(results, time.monotonic() - began))
    gone = [row["id"] for row, status, _, _, _ in outcomes if status == "line gone"]
    if gone:
        print("old text no longer on its line, the row cannot be applied: " + " ".join(gone))
    if failing:
        print("not killed and not waived: " + " ".join(failing))
        sys.exit(1)


if __name__ == "__main__":
    main()
