#!/usr/bin/env python3
"""Score dumped focusing delays against the exact geometry rounded to 1/16 sample."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import das_reference  # noqa: E402
import dwd_geometry as geo  # noqa: E402
import phantom  # noqa: E402

TARGET_EQUAL = 99.9
TARGET_ERROR = 1
STEP_MAX = 16
NEEDED = {
    "array": {"linear", "phased", "convex"},
    "tx": {"plane", "focused", "diverging"},
    "fs": {"10", "60"},
}


class Tally:
    def __init__(self):
        self.counted = self.equal = self.pairs = self.pairs_equal = 0
        self.worst = 0
        self.worst_all = 0
        self.step_faults = 0
        self.first_fault = ""

    def merge(self, other):
        for key in ("counted", "equal", "pairs", "pairs_equal", "step_faults"):
            setattr(self, key, getattr(self, key) + getattr(other, key))
        self.worst = max(self.worst, other.worst)
        self.worst_all = max(self.worst_all, other.worst_all)
        self.first_fault = self.first_fault or other.first_fault

    def percent(self, part, whole):
        return 100.0 * part / whole if whole else float("nan")

    def meets(self):
        return (self.counted > 0 and self.percent(self.equal, self.counted) >= TARGET_EQUAL
                and self.worst <= TARGET_ERROR and self.step_faults == 0)


def score_folder(folder, delays_name):
    events = phantom.read_events(folder)
    dump = das_reference.read_dump(folder / delays_name)
    rings = sorted(set(dump[:, 0].tolist()))
    if len(rings) != len(events):
        raise ValueError(f"dump holds {len(rings)} events, descriptors {len(events)}")
    tally = Tally()
    starts = set()
    for ring, ev in zip(rings, events):
        starts.add(ev.n0)
        rows = dump[dump[:, 0] == ring]
        if len(rows) != ev.beams * ev.elements * ev.count:
            raise ValueError(f"event {ring} dump has {len(rows)} rows, expected {ev.beams * ev.elements * ev.count}")
        delay = np.zeros((ev.beams, ev.elements, ev.count), dtype=np.int64)
        weight = np.zeros(delay.shape, dtype=np.int64)
        delay[rows[:, 1], rows[:, 3], rows[:, 2]] = rows[:, 4]
        weight[rows[:, 1], rows[:, 3], rows[:, 2]] = rows[:, 5]
        outputs = np.arange(ev.count)
        for b in range(ev.beams):
            error = np.abs(delay[b] - geo.reference(ev, b, outputs))
            counted = weight[b] != 0
            tally.counted += int(np.count_nonzero(counted))
            tally.equal += int(np.count_nonzero(counted & (error == 0)))
            tally.pairs += error.size
            tally.pairs_equal += int(np.count_nonzero(error == 0))
            if np.any(counted):
                tally.worst = max(tally.worst, int(error[counted].max()))
            tally.worst_all = max(tally.worst_all, int(error.max()))

            step = np.diff(delay[b], axis=1)
            faults = (step < 0) | (step > STEP_MAX)
            tally.step_faults += int(np.count_nonzero(faults))
            if np.any(faults) and not tally.first_fault:
                c, n = np.argwhere(faults)[0]
                tally.first_fault = (f"event {ring} beam {b} channel {c} output {n + 1}: "
                                     f"{delay[b, c, n]} to {delay[b, c, n + 1]}")
    return tally, starts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=Path, help="phantom folders with a delay dump")
    parser.add_argument("--delays", default="delays.txt", help="delay dump in each folder")
    args = parser.parse_args()

    failed = False
    total = Tally()
    seen = {key: set() for key in NEEDED}
    from_zero = False
    print(f"{'case':32} {'counted':>9} {'equal %':>8} {'max':>4} {'pairs':>9} {'equal %':>8} {'max':>4} "
          f"{'steps':>6}")
    for folder in args.folders:
        try:
            setup = phantom.read_setup(folder)
            tally, starts = score_folder(folder, args.delays)
        except (OSError, ValueError, KeyError) as problem:
            print(f"{folder.name:32} cannot score: {problem}")
            failed = True
            continue
        for key in NEEDED:
            seen[key].add(setup[key])
        from_zero |= 0 in starts
        total.merge(tally)
        print(f"{setup['name']:32} {tally.counted:9d} {tally.percent(tally.equal, tally.counted):8.3f} "
              f"{tally.worst:4d} {tally.pairs:9d} {tally.percent(tally.pairs_equal, tally.pairs):8.3f} "
              f"{tally.worst_all:4d} {tally.step_faults:6d}")
        if tally.first_fault:
            print(f"  step rule broken first at {tally.first_fault}")
        failed |= not tally.meets()

    print(f"{'all cases':32} {total.counted:9d} {total.percent(total.equal, total.counted):8.3f} "
          f"{total.worst:4d} {total.pairs:9d} {total.percent(total.pairs_equal, total.pairs):8.3f} "
          f"{total.worst_all:4d} {total.step_faults:6d}")
    failed |= not total.meets()
    for key, needed in NEEDED.items():
        missing = needed - seen[key]
        if missing:
            print(f"not covered: {key} {', '.join(sorted(missing))}")
            failed = True
    if not from_zero:
        print("not covered: a line starting at output 0")
        failed = True
    print(f"targets: counted pairs (non-zero weight) equal to the reference >= {TARGET_EQUAL:g} %, "
          f"error <= {TARGET_ERROR} step, every delay step 0 to {STEP_MAX}")
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
