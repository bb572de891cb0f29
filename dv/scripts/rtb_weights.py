#!/usr/bin/env python3
"""Sum of the transmit weights against depth over the interior lines of RTB phantom frames."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import phantom  # noqa: E402
import rtb_reference as rtb  # noqa: E402

RIPPLE_LIMIT = 1.1
WIDTH_MIN = 1.25
DEPTH_MIN_MM = 3.0


def frame_sums(case):
    """Weight sum of every interior line at every output from 3 mm on, and the focal half-width in spacings."""
    events = [phantom.geometry_event(case, e) for e in range(case["events"])]
    fields = phantom.focus_fields(case)
    per_event = case["lines_per_event"]
    ev = events[0]
    outputs = np.arange(ev.count)
    deep = (ev.n0 + outputs) / 2.0 / ev.samples_per_mm() >= DEPTH_MIN_MM
    sums = []
    for line in range(per_event - 1, case["image_lines"] - per_event + 1):
        total = np.zeros(ev.count)
        for e in range(line - per_event + 1, line + 1):
            total += rtb.line_weight(events[e], fields, line - e, outputs, case["tx_window"])
        sums.append(total[deep])
    spacing = fields.spacing / 4096.0 + fields.growth / float(1 << 20) * fields.focus / 4096.0
    return sums, fields.focal_width / 4096.0 / spacing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="+", type=Path, help="phantom case files with tx = rtb")
    args = parser.parse_args()

    failed = False
    print(f"{'case':28} {'lines':>5} {'min':>6} {'max':>6} {'ripple':>7} {'hw/spacing':>10}")
    for path in args.cases:
        case = phantom.read_case(path)
        if case["tx"] != "rtb":
            print(f"{case['name']:28} not an RTB frame")
            failed = True
            continue
        sums, width = frame_sums(case)
        if not sums:
            print(f"{case['name']:28} no line is formed by every event that can reach it")
            failed = True
            continue
        values = np.concatenate(sums)
        ripple = rtb.ripple(values)
        applies = case["tx_window"] == "hann" and width >= WIDTH_MIN
        passed = applies and ripple <= RIPPLE_LIMIT
        note = "" if passed else "  FAIL" if applies else "  FAIL, the limit does not apply"
        print(f"{case['name']:28} {len(sums):5d} {values.min():6.3f} {values.max():6.3f} {ripple:7.3f} "
              f"{width:10.2f}{note}")
        failed |= not passed
    print(f"limit: ripple at most {RIPPLE_LIMIT:g} for a Hann window with a focal half-width of at least "
          f"{WIDTH_MIN:g} line spacings, from {DEPTH_MIN_MM:g} mm")
    print("FAIL" if failed else "PASS")
    return int(failed)


if __name__ == "__main__":
    sys.exit(main())
