#!/usr/bin/env python3
"""Events and probes for the model 3 planner testbench, with the chapter's results."""

import argparse
import random
from pathlib import Path

UNITS_MAX = 8
PASSES = 4
TILE = 64
K_MAX = 511
DU_MIN = 1063283884


def fields(ev):
    """zf, Zs and the start offsets -fx, -fz of one event."""
    zf = (ev["focus"] * ev["scale"] + (1 << 15)) >> 16
    zs = (ev["zone"] * ev["scale"] + (1 << 15)) >> 16
    fx = (zf * ev["sin"] + (1 << 14)) >> 15
    fz = (zf * ev["cos"] + (1 << 14)) >> 15
    return zf, zs, -fx, -fz


def tiles_of(zs, base, du, tiles):
    """Kin and Kfar held to the tile count."""
    edge = zs << 15
    span = TILE * du
    near = min(max(0, (-edge - base) // span), tiles)
    far = min(max(0, -((base - edge) // span)), tiles)
    return near, far


def signed(rng, width):
    return rng.randint(-(1 << (width - 1)), (1 << (width - 1)) - 1)


def probe(rng, zs, tiles):
    """w(n0) and du of one unit, mostly placed near a tile edge of the search."""
    choice = rng.random()
    if choice < 0.15:
        du = rng.randint(1, (1 << 32) - 1)
    else:
        du = rng.randint(DU_MIN, 1 << 30)
    span = TILE * du
    edge = zs << 15
    pick = rng.random()
    if pick < 0.1:
        return signed(rng, 52), du
    k = rng.choice([0, 1, 2, rng.randint(0, tiles + 2), tiles - 1, tiles, tiles + 1,
                    rng.randint(0, K_MAX + 40)])
    rest = rng.choice([0, 1, span - 1, span, rng.randint(0, span)])
    side = -edge if rng.random() < 0.5 else edge
    base = side - k * span - rest if side < 0 else side - k * span + rest
    if not -(1 << 51) <= base < (1 << 51):
        base = signed(rng, 52)
    return base, du


def event(rng):
    ev = {
        "scale": rng.choice([rng.randint(1, (1 << 26) - 1),
                             round(rng.uniform(10e6, 60e6) / (rng.uniform(1350.0, 1700.0) * 1000.0) * (1 << 20))]),
        "focus": rng.choice([rng.randint(1, (1 << 20) - 1), rng.randint(10 << 12, 60 << 12), (1 << 20) - 1]),
        "zone": rng.choice([rng.randint(1, (1 << 20) - 1), rng.randint(1 << 11, 20 << 12), 1]),
        "sin": rng.choice([signed(rng, 16), -32768, 32767, 0, rng.randint(-4600, 4600)]),
        "cos": rng.choice([signed(rng, 16), -32768, 32767, rng.randint(32400, 32767)]),
        "tiles_m1": rng.choice([rng.randint(0, 255), 0, 255]),
    }
    return ev


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--events", type=int, default=400)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    lines = []
    for _ in range(args.events):
        ev = event(rng)
        zf, zs, start_x, start_z = fields(ev)
        tiles = ev["tiles_m1"] + 1
        words = [ev["focus"], ev["zone"], ev["scale"], ev["sin"] & 0xFFFF, ev["cos"] & 0xFFFF,
                 ev["tiles_m1"], zf, start_x & 0xFFFFFFFF, start_z & 0xFFFFFFFF]
        for _pass in range(PASSES):
            for _unit in range(UNITS_MAX):
                base, du = probe(rng, zs, tiles)
                near, far = tiles_of(zs, base, du, tiles)
                words += [base & ((1 << 52) - 1), du, near, far]
        lines.append(" ".join(f"{w:x}" for w in words))
    (args.out / "events.hex").write_text("\n".join(lines) + "\n")
    print(f"{len(lines)} events in {args.out}")


if __name__ == "__main__":
    main()
