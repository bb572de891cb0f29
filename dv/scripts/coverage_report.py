#!/usr/bin/env python3
"""Line, branch and cover-point figures of the top-level coverage runs."""
import argparse
import re
import sys
from pathlib import Path

TARGET = 90.0


def read_list(path):
    """RTL sources named by a file list, relative to the repository."""
    base = path.parent
    files = set()
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line and not line.startswith("+") and not line.startswith("-"):
            files.add((base / line).as_posix())
    return files


def read_info(path, rtl):
    """Line and branch counts per RTL file from an lcov file."""
    lines, branches = {}, {}
    source = None
    for text in path.read_text().splitlines():
        if text.startswith("SF:"):
            name = Path(text[3:]).as_posix()
            source = name if name in rtl else None
        elif source is None:
            continue
        elif text.startswith("DA:"):
            number, count = text[3:].split(",")[:2]
            key = (source, int(number))
            lines[key] = lines.get(key, 0) + int(count)
        elif text.startswith("BRDA:"):
            number, block, branch, count = text[5:].split(",")
            key = (source, int(number), block, branch)
            branches[key] = branches.get(key, 0) + (0 if count == "-" else int(count))
    return lines, branches


def read_exclusions(path):
    """Exclusions as (file, first line, last line, reason)."""
    rules = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", text)
        if not match:
            raise SystemExit(f"{path}:{number}: cannot parse exclusion '{text}'")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        rules.append((match.group(1), first, last, match.group(4)))
    return rules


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
    for text in path.read_text(errors="replace").splitlines():
        if text.startswith("C '"):
            body, _, count = text[3:].rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
            yield fields, int(count)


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
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=Path, required=True)
    parser.add_argument("--rtl-list", type=Path, required=True)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--points", type=Path, required=True)
    parser.add_argument("--builds", required=True)
    parser.add_argument("--check", default="all", help="line, branch, point:ROW or all")
    args = parser.parse_args()
    builds = args.builds.split()
    problems = []

    # Every case must have run to a pass on every build
    runs = sorted(args.dir.glob("*/top_*.rc"))
    if not runs:
        problems.append("no coverage runs found")
    for rc in runs:
        code = rc.read_text().strip()
        if code != "0":
            problems.append(f"run {rc.parent.name}/{rc.stem} exited {code}")

    rtl = read_list(args.rtl_list)
    info = args.dir / "merged.info"
    if not info.exists():
        raise SystemExit(f"missing {info}")
    lines, branches = read_info(info, rtl)
    branches.update(read_case_arms(args.dir / "merged.dat", rtl))

    # Exclusions, each of which must still match a point
    rules = read_exclusions(args.exclusions)
    used = [0] * len(rules)

    def excluded(source, number):
        for index, (name, first, last, _) in enumerate(rules):
            if source.endswith(name) and first <= number <= last:
                used[index] += 1
                return True
        return False

    lines = {key: count for key, count in lines.items() if not excluded(key[0], key[1])}
    branches = {key: count for key, count in branches.items() if not excluded(key[0], key[1])}
    for index, (name, first, last, _) in enumerate(rules):
        if not used[index]:
            problems.append(f"exclusion {name}:{first}-{last} matches no coverage point")

    # Per-file table
    files = sorted({key[0] for key in lines} | {key[0] for key in branches})
    print(f"{'file':<32} {'lines':>15} {'branches':>15}")
    total = [0, 0, 0, 0]
    for source in files:
        line_counts = [c for k, c in lines.items() if k[0] == source]
        branch_counts = [c for k, c in branches.items() if k[0] == source]
        figures = [sum(1 for c in line_counts if c), len(line_counts),
                   sum(1 for c in branch_counts if c), len(branch_counts)]
        total = [a + b for a, b in zip(total, figures)]
        print(f"{Path(source).name:<32} {figures[0]:>5}/{figures[1]:<5} {percent(*figures[:2]):5.1f}"
              f" {figures[2]:>5}/{figures[3]:<5} {percent(*figures[2:]):5.1f}")
    line_percent = percent(*total[:2])
    branch_percent = percent(*total[2:])
    print(f"{'total':<32} {total[0]:>5}/{total[1]:<5} {line_percent:5.1f}"
          f" {total[2]:>5}/{total[3]:<5} {branch_percent:5.1f}")
    missing_files = sorted(name for name in rtl if name not in files)
    for name in missing_files:
        problems.append(f"no coverage data for {name}")
    print(f"{len(rules)} exclusions, {sum(used)} points excluded")

    # Cover points per build
    counts = {}
    for build in builds:
        merged = args.dir / build / "merged.dat"
        if not merged.exists():
            problems.append(f"missing {merged}")
            counts[build] = {}
        else:
            counts[build] = read_user_counts(merged)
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
    if args.check in ("line", "all") and line_percent < TARGET:
        failed.append(f"line coverage {line_percent:.1f} % is below {TARGET} %")
    if args.check in ("branch", "all") and branch_percent < TARGET:
        failed.append(f"branch coverage {branch_percent:.1f} % is below {TARGET} %")
    if args.check.startswith("point:"):
        row = args.check[6:]
        if row not in row_missed:
            failed.append(f"no cover point row {row}")
        elif row_missed[row]:
            failed.append(f"cover point {row} missed: " + "; ".join(row_missed[row]))
    elif args.check == "all":
        failed += [f"cover point {r} missed" for r, m in row_missed.items() if m]
    print()
    for text in failed:
        print(f"FAIL {text}")
    if not failed:
        print("PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
