#!/usr/bin/env python3
"""Write the random-length rated cases: line lengths drawn on a fixed seed, start holds from the geometry."""

import argparse
import math
import random
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import dwd_geometry as geo  # noqa: E402

HERE = Path(__file__).resolve().parent

# Rated points of the two builds, with the settings of the other rated cases
POINTS = {
    "large": dict(channels=128, beams=8, beam_pitch=0.08),
    "small": dict(channels=64, beams=4, beam_pitch=0.2),
}
PITCH_MM = 0.3
SCALE_MM = 38.961
F_NUMBER = 0.5
APERTURE_MIN_MM = 1.0

# Cases: build, seed, events, longest line, and whether the case is the short one that make test runs
CASES = {
    "top_rate_random_large": ("large", 61, 12, 4095, False),
    "top_rate_random_small": ("small", 62, 12, 4095, False),
    "top_rate_random_short_small": ("small", 63, 6, 1535, True),
}


def draw_lengths(seed, events, longest):
    """Long and short lines in turn, uniform within each range, never a multiple of 64."""
    rng = random.Random(seed)
    lengths = []
    for k in range(events):
        low, high = (65, 511) if k % 2 else (512, longest)
        while True:
            count = rng.randint(low, high)
            if count % 64:
                break
        lengths.append(count)
    return lengths


def event(point, count):
    beams = point["beams"]
    place = np.arange(beams) - (beams - 1) / 2.0
    return geo.Event(
        scale=int(round(SCALE_MM * (1 << geo.SCALE_FRAC))),
        count=count,
        slope=int(round(32768 / (2 * F_NUMBER))),
        ap_min=geo.to_pos(APERTURE_MIN_MM),
        **geo.linear_array(point["channels"], PITCH_MM),
        **geo.beams_linear(place * point["beam_pitch"]),
    )


def start_hold(point, count):
    """Start lag of the line (largest lead of a needed sample over its output index) plus a tile, up to 8."""
    ev = event(point, count)
    outputs = np.arange(count)
    lead = 0
    for beam in range(ev.beams):
        delays = geo.reference(ev, beam, outputs) >> 4
        # Zero flags are kept per tile, so a pair counts over its whole tile.
        # This takes a pair as active wherever the aperture reaches it in the
        # tile, which can put the hold up to 8 samples above the other rated
        # cases' for the same line.
        active = geo.active(ev, beam, outputs)
        for first in range(0, count, 64):
            active[:, first:first + 64] = active[:, first:first + 64].any(axis=1, keepdims=True)
        if active.any():
            lead = max(lead, int((np.where(active, delays, 0) - outputs[None, :]).max()))
    return 8 * math.ceil((lead + 64) / 8)


def case_text(name, build, seed, lengths, short):
    point = POINTS[build]
    holds = [start_hold(point, count) for count in lengths]
    what = "Short random-length" if short else "Random-length"
    lines = [
        f"# {what} rated case: {point['channels']} channels x {point['beams']} beams at 60 MSPS",
        f"# on the {build} build, events of random lengths back to back, long and short in turn,",
        "# from the skin at f-number 0.5, bus latency up to 480 with back pressure.",
        f"# Written by dv/tests/cases/draw_rate_lengths.py, lengths drawn with seed {seed}, start holds",
        "# from the geometry: the start lag of the line plus one tile, rounded up to 8.",
        f"name = {name}",
        f"builds = {build}",
        f"seed = {seed}",
        f"events = {len(lengths)}",
        f"channels = {point['channels']}",
        f"beams = {point['beams']}",
        f"beam_pitch = {point['beam_pitch']}",
        f"scale_mm = {SCALE_MM}",
        "f_number = 0.5",
        "cycles = 8",
    ]
    for k, (count, hold) in enumerate(zip(lengths, holds)):
        lines.append(f"e{k}.count = {count}")
        lines.append(f"e{k}.hold = {hold}")
    lines += [
        "fire_gap = 4",
        "axi_latency = 480",
        "backpressure = 30",
        "rated = 1",
        "min_active = 90",
        "min_utilization = 98",
    ]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true",
                        help="print the holds of the existing rated lengths instead of writing cases")
    args = parser.parse_args()
    if args.check:
        for build, count in [("large", 128), ("large", 256), ("large", 1024), ("large", 1032),
                             ("small", 512), ("small", 1024), ("small", 1032)]:
            print(f"{build} {count} outputs: hold {start_hold(POINTS[build], count)}")
        return 0
    for name, (build, seed, events, longest, short) in CASES.items():
        lengths = draw_lengths(seed, events, longest)
        (HERE / f"{name}.case").write_text(case_text(name, build, seed, lengths, short))
        print(f"{name}: {' '.join(str(c) for c in lengths)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
