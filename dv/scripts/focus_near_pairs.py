#!/usr/bin/env python3
"""Most near pairs per block and beam unit over the focusing study's geometries."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import focus_study as model  # noqa: E402

BUILDS = {"large": 16, "small": 8}


def near_counts(ev, lanes):
    """Near pairs of every (beam, tile, group), shape (beams, tiles, groups)."""
    plan = model.Plan(ev)
    tiles = (ev.count + model.TILE - 1) // model.TILE
    groups = (ev.elements + lanes - 1) // lanes
    counts = np.zeros((ev.beams, tiles, groups), dtype=np.int64)
    spans = np.zeros_like(counts)
    for beam in range(ev.beams):
        codes = plan.block_codes(beam, np.arange(ev.elements), tiles)
        for group in range(groups):
            rows = codes[group * lanes:(group + 1) * lanes]
            near = rows != model.FAR
            counts[beam, :, group] = near.sum(axis=0)
            for tile in range(tiles):
                spans[beam, tile, group] = sum(
                    len(model.dense_anchors(int(c))) - 1 for c in rows[near[:, tile], tile])
    return counts, spans


def survey(cases, lanes, units):
    rows = []
    for name, ev in cases:
        counts, spans = near_counts(ev, lanes)
        flat = np.unravel_index(np.argmax(counts), counts.shape)
        # Pairs of one block: the beams of a pass at the same tile and group
        passes = (ev.beams + units - 1) // units
        block = max(int(counts[p * units:(p + 1) * units, t, g].sum())
                    for p in range(passes) for t in range(counts.shape[1])
                    for g in range(counts.shape[2]))
        rows.append((name, int(counts.max()), int(spans.max()), block,
                     tuple(int(v) for v in flat)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--quick", action="store_true", help="shorter study lines")
    parser.add_argument("--sweep", action="store_true",
                        help="also the near-skin geometries with lines from n0 = 1 to 130")
    args = parser.parse_args()

    sets = [("study", model.geometries(args.quick))]
    if args.sweep:
        picks = ("skin", "short", "phased diverging", "phased focused -45", "linear plane 45",
                 "array 31.5")
        swept = []
        for n0 in (1, 2, 3, 5, 8, 13, 20, 31, 40, 50, 63, 64, 70, 100, 130):
            for name, ev in model.geometries(quick=True):
                if name.startswith(picks):
                    ev.n0 = n0
                    ev.count = min(ev.count, 512)
                    swept.append((f"{name}, n0 {n0}", ev))
        sets.append(("sweep", swept))

    for build, lanes in BUILDS.items():
        units = 8 if build == "large" else 4
        print(f"{build} build, {lanes} lanes, {units} units")
        print(f"  {'set':5s} {'geometry':52s} {'unit':>5s} {'spans':>6s} {'block':>6s}"
              "  (beam, tile, group) of the worst unit")
        worst = (0, "")
        for label, cases in sets:
            for name, unit, spans, block, where in survey(cases, lanes, units):
                print(f"  {label:5s} {name:52s} {unit:5d} {spans:6d} {block:6d}  {where}")
                worst = max(worst, (unit, name))
        print(f"  most near pairs per block and beam unit: {worst[0]} ({worst[1]})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
