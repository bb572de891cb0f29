#!/usr/bin/env python3
"""Line, branch and cover-point figures of the top-level coverage runs."""
import argparse
import re
import sys
from pathlib import Path

TARGET = 90.0
BLOCKS_SHOWN = 30


def read_list(path):
    """RTL sources named by a file list, relative to the repository."""
    base = path.parent
    files = set()
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line and not line.startswith("+") and not line.startswith("-"):
            files.add((base / line).as_posix())
    return files


# Records of an lcov file that carry no line or branch count
INFO_OTHER = ("TN:", "FN:", "FNDA:", "FNF:", "FNH:", "LF:", "LH:", "BRF:", "BRH:")


def read_info(path, rtl):
    """Line and branch counts per RTL file from an lcov file."""
    lines, branches = {}, {}
    source = None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if text == "end_of_record" or text.startswith(INFO_OTHER):
            continue
        if not text.startswith(("SF:", "DA:", "BRDA:")):
            raise SystemExit(f"{path}:{number}: cannot parse '{text}'")
        if text.startswith("SF:"):
            name = Path(text[3:]).as_posix()
            source = name if name in rtl else None
        elif source is None:
            continue
        elif text.startswith("DA:"):
            fields = text[3:].split(",")
            if len(fields) < 2:
                raise SystemExit(f"{path}:{number}: cannot parse '{text}'")
            key = (source, int(fields[0]))
            lines[key] = lines.get(key, 0) + int(fields[1])
        elif text.startswith("BRDA:"):
            fields = text[5:].split(",")
            if len(fields) != 4:
                raise SystemExit(f"{path}:{number}: cannot parse '{text}'")
            key = (source, int(fields[0]), fields[1], fields[2])
            branches[key] = branches.get(key, 0) + (0 if fields[3] == "-" else int(fields[3]))
    return lines, branches


def read_exclusions(path, problems):
    """Exclusion rules that can be read, each with the source text of its first
    and last line. The others are reported and left out."""
    rules = []
    current = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{path}:{number}"
        if raw[0].isspace():
            match = re.match(r"(\d+):(.*)$", text)
            if current is None:
                problems.append(f"{where}: source text '{text}' belongs to no exclusion")
            elif current == "unread":
                pass
            elif not match:
                problems.append(f"{where}: cannot parse source text '{text}' of exclusion {current['rule']}")
                current["broken"] = True
            else:
                line = int(match.group(1))
                if line not in (current["first"], current["last"]):
                    problems.append(f"{where}: exclusion {current['rule']} holds text for line {line},"
                                    f" which is neither its first nor its last line")
                    current["broken"] = True
                elif line in current["text"]:
                    problems.append(f"{where}: exclusion {current['rule']} holds two texts for line {line}")
                    current["broken"] = True
                else:
                    current["text"][line] = match.group(2).strip()
            continue
        match = re.match(r"(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", text)
        if not match:
            problems.append(f"{where}: cannot parse exclusion '{text}'")
            current = "unread"
            continue
        first = int(match.group(2))
        last = int(match.group(3) or first)
        rule = f"{match.group(1)}:{first}" + (f"-{last}" if last != first else "")
        current = {"rule": rule, "where": where, "file": match.group(1), "first": first, "last": last,
                   "reason": match.group(4), "text": {}, "broken": False}
        rules.append(current)
        if last < first:
            problems.append(f"{where}: exclusion {rule} ends before it starts")
            current["broken"] = True
        if len(match.group(4).split()) < 4:
            problems.append(f"{where}: exclusion {rule} without a written reason")
            current["broken"] = True
    read = []
    for rule in rules:
        missing = [line for line in sorted({rule["first"], rule["last"]}) if line not in rule["text"]]
        if missing:
            problems.append(f"{rule['where']}: exclusion {rule['rule']} gives no source text for line "
                            + " or ".join(str(line) for line in missing))
        elif not rule["broken"]:
            read.append(rule)
    return read


def check_exclusions(rules, rtl, list_path, problems):
    """Rules whose first and last lines still hold the source text they give.
    An edit above an excluded line moves it, and a rule by number alone would
    then exclude the code that took its place."""
    current = []
    for rule in rules:
        sources = sorted(name for name in rtl if name == rule["file"] or name.endswith("/" + rule["file"]))
        if len(sources) != 1:
            problems.append(f"{rule['where']}: exclusion {rule['rule']} names "
                            + ("no file" if not sources else "more than one file") + f" of {list_path}")
            continue
        source = Path(sources[0])
        if not source.is_file():
            problems.append(f"{rule['where']}: exclusion {rule['rule']} names {source}, which is missing")
            continue
        lines = [line.strip() for line in source.read_text(errors="replace").splitlines()]
        stale = False
        for line, text in sorted(rule["text"].items()):
            if line > len(lines):
                problems.append(f"{rule['where']}: exclusion {rule['rule']}: line {line} is past the end of"
                                f" {source} ({len(lines)} lines), the rule expects '{text}'")
                stale = True
            elif lines[line - 1] != text:
                places = [str(index + 1) for index, held in enumerate(lines) if held == text]
                if not places:
                    found = "found nowhere in the file"
                elif len(places) <= 3:
                    found = "found at line " + ", ".join(places)
                else:
                    found = f"found {len(places)} times in the file"
                problems.append(f"{rule['where']}: exclusion {rule['rule']}: line {line} now holds"
                                f" '{lines[line - 1]}', the rule expects '{text}' ({found})")
                stale = True
        if not stale:
            current.append(rule)
    return current


def read_points(path):
    """Cover point rows as (row, [properties])."""
    rows = []
    for text in path.read_text().splitlines():
        text = text.split("#", 1)[0]
        if not text.strip():
            continue
        words = text.split()
        if text[0].isspace():
            if not rows:
                raise SystemExit(f"{path}: continuation before the first row")
            rows[-1][1].extend(words)
        else:
            rows.append((words[0], words[1:]))
    return rows


def read_dat(path):
    """Points of a Verilator coverage file as (fields, count)."""
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if text.startswith("#") and number == 1:
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            raise SystemExit(f"{path}:{number}: cannot parse '{text[:80]}'")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        yield fields, int(match.group(2))


def read_user_counts(path):
    """Counts of the cover properties."""
    counts = {}
    for fields, count in read_dat(path):
        if fields.get("page", "").startswith("v_user"):
            name = re.split(r"[.:]", fields.get("o", ""))[-1]
            counts[name] = counts.get(name, 0) + count
    return counts


def read_case_arms(path, rtl):
    """Case arms, which Verilator counts as line points and lcov leaves out of the branches."""
    arms = {}
    for fields, count in read_dat(path):
        source = Path(fields.get("f", "")).as_posix()
        if source in rtl and fields.get("page", "").startswith("v_line") and fields.get("o") == "case":
            key = (source, int(fields["l"]), "case", fields.get("n", ""))
            arms[key] = arms.get(key, 0) + count
    return arms


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


class Exclusions:
    """Exclusion rules with a count of the points each one removes."""

    def __init__(self, rules):
        self.rules = rules
        self.used = [0] * len(rules)

    def excluded(self, source, number):
        for index, rule in enumerate(self.rules):
            name = rule["file"]
            if (source == name or source.endswith("/" + name)) and rule["first"] <= number <= rule["last"]:
                self.used[index] += 1
                return True
        return False

    def apply(self, points):
        return {key: count for key, count in points.items() if not self.excluded(key[0], key[1])}


def figures(directory, rtl, problems, label):
    """Line and branch points of one build, or None when its data is missing."""
    info = directory / "merged.info"
    dat = directory / "merged.dat"
    for path in (info, dat):
        if not path.exists():
            problems.append(f"missing {path}")
            return None
    lines, branches = read_info(info, rtl)
    branches.update(read_case_arms(dat, rtl))
    if not lines:
        problems.append(f"no line points in {info}")
    if not branches:
        problems.append(f"no branch points in {info}")
    return lines, branches


def union(sets):
    """Points of several builds, a point covered when any build covers it.
    The lcov file that Verilator writes over both builds cannot be used,
    because it turns every line that both builds count into a branch."""
    lines, branches = {}, {}
    for data in sets:
        for key, count in data[0].items():
            lines[key] = lines.get(key, 0) + count
        for key, count in data[1].items():
            branches[key] = branches.get(key, 0) + count
    return lines, branches


def check_files(data, rtl, problems, label):
    seen = {key[0] for key in data[0]} | {key[0] for key in data[1]}
    for name in sorted(rtl - seen):
        if has_processes(Path(name)):
            problems.append(f"{label}: no coverage data for {name}")


def has_processes(path):
    """True when a source holds procedural code, which must have coverage points."""
    if not path.exists():
        return True
    text = re.sub(r"//.*|/\*.*?\*/", "", path.read_text(), flags=re.S)
    return re.search(r"\balways", text) is not None


def totals(lines, branches):
    return (sum(1 for c in lines.values() if c), len(lines),
            sum(1 for c in branches.values() if c), len(branches))


def uncovered_blocks(lines, branches):
    """Runs of uncovered points with no covered point between them, per file."""
    points = {}
    for key, count in list(lines.items()) + list(branches.items()):
        entry = points.setdefault((key[0], key[1]), [0, 0, 0])
        entry[0] += 1
        entry[1] += 1 if count else 0
        if key in lines and not count:
            entry[2] += 1
    blocks = []
    current = None
    for (source, number), (total, hit, missed_lines) in sorted(points.items()):
        missed = total - hit
        if hit or current is None or current[0] != source:
            if current is not None:
                blocks.append(current)
            current = None
        if missed and not hit:
            if current is None:
                current = [source, number, number, 0, 0]
            current[2] = number
            current[3] += missed_lines
            current[4] += missed
        elif missed:
            blocks.append([source, number, number, missed_lines, missed])
    if current is not None:
        blocks.append(current)
    blocks.sort(key=lambda block: (-block[4], -block[3], block[0], block[1]))
    return blocks


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=Path, required=True)
    parser.add_argument("--rtl-list", type=Path, required=True)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--points", type=Path, required=True)
    parser.add_argument("--builds", required=True)
    parser.add_argument("--runs", required=True, help="file naming every expected run, one BUILD/CASE a line")
    parser.add_argument("--check", default="all", help="runs, line, branch, point:ROW or all")
    args = parser.parse_args()
    builds = args.builds.split()
    run_problems = []
    problems = []

    # Every expected run must have finished, and every passing run must have
    # left its counts. A failing run fails as its own test and its counts are
    # left out of the figures.
    runs_path = Path(args.runs)
    runs = []
    if runs_path.exists():
        runs = [line.strip() for line in runs_path.read_text().splitlines() if line.strip()]
    else:
        run_problems.append(f"missing {runs_path}")
    if not runs:
        run_problems.append("no coverage runs expected")
    failed_runs = []
    passed_runs = {build: [] for build in builds}
    for run in runs:
        build = run.split("/", 1)[0]
        if build not in passed_runs or "/" not in run:
            run_problems.append(f"run {run} names no build of {' '.join(builds)}")
            continue
        rc = args.dir / f"{run}.rc"
        if not rc.exists():
            run_problems.append(f"run {run} did not finish")
            continue
        code = rc.read_text().strip()
        if code != "0":
            failed_runs.append(f"{run} (exit {code or 'without a code'})")
        elif not (args.dir / f"{run}.dat").exists():
            run_problems.append(f"run {run} passed but left no coverage data")
        else:
            passed_runs[build].append(args.dir / f"{run}.dat")
    print(f"{len(runs)} runs, {sum(len(p) for p in passed_runs.values())} passed with coverage data")
    for text in failed_runs:
        print(f"  failed, left out of the figures: {text}")
    print()

    # Merged data older than a run it should hold is stale
    for build, dats in passed_runs.items():
        merged_dat = args.dir / build / "merged.dat"
        if merged_dat.exists():
            newest = max((dat.stat().st_mtime for dat in dats), default=0.0)
            if merged_dat.stat().st_mtime < newest:
                problems.append(f"{merged_dat} is older than the runs of the {build} build")

    rtl = read_list(args.rtl_list)
    rules = read_exclusions(args.exclusions, problems) if args.exclusions.exists() else []
    if not args.exclusions.exists():
        problems.append(f"missing {args.exclusions}")
    exclusions = Exclusions(check_exclusions(rules, rtl, args.rtl_list, problems))

    # Figures per build and over both
    sets = {build: figures(args.dir / build, rtl, problems, build) for build in builds}
    present = [data for data in sets.values() if data is not None]
    merged = union(present) if len(present) == len(builds) else None
    if merged is not None:
        check_files(merged, rtl, problems, "merged")
    sets = {build: data and (exclusions.apply(data[0]), exclusions.apply(data[1])) for build, data in sets.items()}
    if merged is not None:
        merged = (exclusions.apply(merged[0]), exclusions.apply(merged[1]))
    print(f"{'data':<10} {'lines':>19} {'branches':>19}")
    for label, data in list(sets.items()) + [("merged", merged)]:
        if data is None:
            print(f"{label:<10} missing")
            continue
        hit_lines, all_lines, hit_branches, all_branches = totals(*data)
        print(f"{label:<10} {hit_lines:>6}/{all_lines:<6} {percent(hit_lines, all_lines):5.1f}"
              f" {hit_branches:>6}/{all_branches:<6} {percent(hit_branches, all_branches):5.1f}")
    for index, rule in enumerate(exclusions.rules):
        if not exclusions.used[index]:
            problems.append(f"{rule['where']}: exclusion {rule['rule']} matches no coverage point")
    print(f"{len(exclusions.rules)} exclusions applied")

    # Each build and the union must reach the target
    below = {"line": [], "branch": []}
    for label, data in list(sets.items()) + [("merged", merged)]:
        if data is None:
            below["line"].append(f"no {label} figure")
            below["branch"].append(f"no {label} figure")
            continue
        hit_lines, all_lines, hit_branches, all_branches = totals(*data)
        for kind, hit, total in (("line", hit_lines, all_lines), ("branch", hit_branches, all_branches)):
            if percent(hit, total) < TARGET:
                below[kind].append(f"{kind} coverage of {label} {percent(hit, total):.1f} % is below {TARGET} %")

    if merged is not None:
        lines, branches = merged
        # Per-file table of the merged data
        print()
        print(f"{'file':<32} {'lines':>17} {'branches':>17}")
        for source in sorted({key[0] for key in lines} | {key[0] for key in branches}):
            figure = totals({k: c for k, c in lines.items() if k[0] == source},
                            {k: c for k, c in branches.items() if k[0] == source})
            print(f"{Path(source).name:<32} {figure[0]:>5}/{figure[1]:<5} {percent(*figure[:2]):5.1f}"
                  f" {figure[2]:>5}/{figure[3]:<5} {percent(*figure[2:]):5.1f}")

        # Largest uncovered blocks
        print()
        print(f"largest uncovered blocks (merged): {'file':<26} {'lines':>11} {'points':>6}")
        for source, first, last, missed_lines, missed in uncovered_blocks(lines, branches)[:BLOCKS_SHOWN]:
            span = f"{first}-{last}" if last != first else f"{first}"
            print(f"  {Path(source).name + ':' + span:<58} {missed_lines:>5} {missed:>6}")

    # Cover points per build
    counts = {}
    for build in builds:
        merged_dat = args.dir / build / "merged.dat"
        counts[build] = read_user_counts(merged_dat) if merged_dat.exists() else {}
        if merged_dat.exists() and not counts[build]:
            problems.append(f"no cover properties in {merged_dat}")
    rows = read_points(args.points)
    known = set().union(*(set(c) for c in counts.values())) if counts else set()
    row_missed = {}
    print()
    print(f"{'cover point':<24} " + " ".join(f"{b:>8}" for b in builds))
    for row, names in rows:
        missed = [] if names else ["not measurable in the design"]
        for name in names:
            if name not in known:
                problems.append(f"cover property {name} is not in the coverage data")
            hits = [counts[b].get(name, 0) for b in builds]
            if not all(hits):
                missed.append(name + " (" + ", ".join(b for b, h in zip(builds, hits) if not h) + ")")
            print(f"  {name:<22} " + " ".join(f"{h:>8}" for h in hits))
        row_missed[row] = missed
        print(f"{row:<24} {'hit' if not missed else 'MISSED: ' + '; '.join(missed)}")

    # Verdict
    failed = list(problems)
    if args.check in ("runs", "all"):
        failed = run_problems + failed
    if args.check in ("line", "all"):
        failed += below["line"]
    if args.check in ("branch", "all"):
        failed += below["branch"]
    if args.check.startswith("point:"):
        row = args.check[6:]
        if row not in row_missed:
            failed.append(f"no cover point row {row}")
        elif row_missed[row]:
            failed.append(f"cover point {row} missed: " + "; ".join(row_missed[row]))
    elif args.check == "all":
        failed += [f"cover point {r} missed" for r, m in row_missed.items() if m]
    elif args.check not in ("runs", "line", "branch"):
        failed.append(f"unknown check {args.check}")
    print()
    for text in failed:
        print(f"FAIL {text}")
    if not failed:
        print("PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
