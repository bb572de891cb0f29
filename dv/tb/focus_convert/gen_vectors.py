#!/usr/bin/env python3
"""Anchor pairs and expected forward differences for the converter testbench."""

import argparse
import random
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
from focus_study import convert  # noqa: E402

# Anchor fields as the converter reads them: value [103:56], slope [55:29],
# curve [28:0], each two's complement
WIDTHS = (48, 27, 29)
# Spans of 1 to 32 outputs
SHIFT_MAX = 5
DIFF_WIDTHS = (54, 44, 44, 44, 44, 44)


def field_range(width):
    return -(1 << (width - 1)), (1 << (width - 1)) - 1


def random_full(rng):
    """Every field anywhere in its range."""
    return [rng.randint(*field_range(width)) for width in WIDTHS]


def random_extreme(rng):
    """Fields at or next to the ends of their ranges, and around zero."""
    fields = []
    for width in WIDTHS:
        low, high = field_range(width)
        fields.append(rng.choice([low, low + 1, high - 1, high, 0, 1, -1]))
    return fields


def random_close(rng, start):
    """An end anchor a few units from the start, so that most sums are near
    zero and their carries and borrows run the whole width."""
    fields = []
    for value, width in zip(start, WIDTHS):
        low, high = field_range(width)
        fields.append(min(max(value + rng.randint(-3, 3), low), high))
    return fields


def pack(fields):
    word = 0
    for value, width in zip(fields, WIDTHS):
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def expected(start, end, shift):
    diffs = convert([np.array([value], dtype=np.int64) for value in start],
                    [np.array([value], dtype=np.int64) for value in end], shift)
    word = 0
    for diff, width in zip(diffs, DIFF_WIDTHS):
        word = (word << width) | (int(diff[0]) & ((1 << width) - 1))
    return word


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=20000)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    with open(args.out / "vectors.hex", "w") as handle:
        for index in range(args.count):
            start = rng.choice((random_full, random_extreme))(rng)
            if index % 3 == 0:
                end = random_close(rng, start)
            else:
                end = rng.choice((random_full, random_extreme))(rng)
            shift = index % (SHIFT_MAX + 1)
            handle.write(f"{shift:x} {pack(start):x} {pack(end):x} {expected(start, end, shift):x}\n")
    print(f"{args.count} vectors in {args.out}")


if __name__ == "__main__":
    main()
