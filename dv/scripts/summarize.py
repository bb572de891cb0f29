#!/usr/bin/env python3
"""Summarize test marks against the known-failures list."""
import sys
from pathlib import Path


def main():
    results = Path(sys.argv[1])
    known = {}
    for line in Path(sys.argv[2]).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    tests = sys.argv[3:]
    failed, known_failed, fixed = [], [], []
    for name in tests:
        passed = (results / f"{name}.pass").exists()
        if passed and name in known:
            fixed.append(name)
        elif not passed and name in known:
            known_failed.append(name)
        elif not passed:
            failed.append(name)
    width = max((len(t) for t in tests), default=4)
    for name in tests:
        if name in failed:
            state = "FAIL"
        elif name in known_failed:
            state = "known issue"
        elif name in fixed:
            state = "pass (listed as known issue)"
        else:
            state = "pass"
        print(f"{name:<{width}}  {state}")
    print(f"{len(tests)} tests: {len(tests) - len(failed) - len(known_failed)} passed, "
          f"{len(known_failed)} known issues, {len(failed)} failed")
    if not tests:
        print("no tests were run")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
