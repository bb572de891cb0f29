#!/usr/bin/env python3
"""Operands and expected results for the evaluation pipeline testbench."""

import argparse
import math
import random
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
EDGE_CASES = ROOT / "dv" / "tests" / "cases" / "focus_eval_edges.txt"

INFO_W = 10
FIELDS = ("scale", "kind", "info", "dx", "dz", "m", "ds", "dc", "ks", "kc", "start_x", "start_z")
WIDTHS = {"scale": 26, "kind": 2, "info": INFO_W, "dx": 21, "dz": 21, "m": 17,
          "ds": 16, "dc": 16, "ks": 16, "kc": 16, "start_x": 32, "start_z": 32}
SIGNED = {"dx", "dz", "ds", "dc", "ks", "kc", "start_x", "start_z"}
SLOPE_MAX = (1 << 25) - 1
CURVE_MAX = (1 << 27) - 1


def evaluate(op):
    """One evaluation as the focusing chapter defines it, on Python integers."""
    scale = op["scale"]
    sx = (op["dx"] * scale + (1 << 15)) >> 16
    sz = (op["dz"] * scale + (1 << 15)) >> 16
    vx = sx + op["start_x"] + op["m"] * op["ds"]
    vz = sz + op["start_z"] + op["m"] * op["dc"]
    radicand = vx * vx + vz * vz
    proj = vx * op["ks"] + vz * op["kc"]
    root = math.isqrt(radicand)
    weight = op["ds"] * op["ds"] + op["dc"] * op["dc"]
    if root == 0:
        slope = 0
        curve = 0
    else:
        magnitude = min((abs(proj) << 9) // root, SLOPE_MAX)
        slope = -magnitude if proj < 0 else magnitude
        numerator = max((weight >> 6) - ((slope * slope) >> 24), 0)
        curve = min((numerator << 16) // root, CURVE_MAX)
    tx_slope = (op["ds"] * op["ks"] + op["dc"] * op["kc"]) >> 6
    cross = vx * op["kc"] - vz * op["ks"]
    cross_near = int(abs(cross) < (1 << 35))
    return {"root": root, "proj": proj, "slope": slope, "curve": curve, "tx_slope": tx_slope,
            "cross_near": cross_near}


RESULT_WIDTHS = {"root": 34, "proj": 52, "slope": 26, "curve": 27, "tx_slope": 27,
                 "cross_near": 1}


def field_range(name):
    width = WIDTHS[name]
    if name in SIGNED:
        return -(1 << (width - 1)), (1 << (width - 1)) - 1
    return 0, (1 << width) - 1


def random_full(rng):
    """Every operand anywhere in its range."""
    return {name: rng.randint(*field_range(name)) for name in FIELDS}


def random_extreme(rng):
    """Operands at or next to the ends of their ranges."""
    op = {}
    for name in FIELDS:
        low, high = field_range(name)
        op[name] = rng.choice([low, low + 1, high - 1, high, 0, 1, -1 if low < 0 else 2])
    return op


def random_geometry(rng):
    """Positions within 60 mm, unit directions, sound speeds and rates of a scan."""
    rate = rng.uniform(10.0, 60.0)
    speed = rng.uniform(1350.0, 1700.0)
    op = {
        "scale": round(rate / speed * 1000.0 * (1 << 20)),
        "dx": rng.randint(-60 << 12, 60 << 12),
        "dz": rng.randint(-60 << 12, 60 << 12),
        "m": rng.randint(0, 32768),
    }
    beam = rng.uniform(-math.pi / 4, math.pi / 4)
    transmit = rng.uniform(-math.pi / 4, math.pi / 4)
    op["ds"] = round(math.sin(beam) * 32767)
    op["dc"] = round(math.cos(beam) * 32767)
    op["ks"] = round(math.sin(transmit) * 32767)
    op["kc"] = round(math.cos(transmit) * 32767)
    # Transmit model 3 starts from P - F, with F up to 60 mm from A
    op["start_x"], op["start_z"] = 0, 0
    if rng.random() < 0.5:
        reach = round(60.0 * op["scale"] / 16.0)
        op["start_x"] = rng.randint(-reach, reach)
        op["start_z"] = rng.randint(-reach, reach)
    return op


def random_near(rng):
    """Points close to the element, where R is small and the quotients saturate."""
    op = random_geometry(rng)
    op["dx"] = rng.randint(-8, 8)
    op["dz"] = rng.randint(-8, 8)
    op["m"] = rng.choice([0, 0, 1, 2, 3])
    op["start_x"] = rng.choice([0, rng.randint(-1 << 18, 1 << 18)])
    op["start_z"] = rng.choice([0, rng.randint(-1 << 18, 1 << 18)])
    if rng.random() < 0.3:
        op["ds"] = rng.randint(-40, 40)
        op["dc"] = rng.randint(-40, 40)
    return op


def random_far(rng):
    """The longest vectors, where the radicand reaches its top two bits."""
    op = random_full(rng)
    op["scale"] = rng.randint(1 << 25, (1 << 26) - 1)
    op["m"] = rng.randint((1 << 17) - (1 << 13), (1 << 17) - 1)
    for position, direction in (("dx", "ds"), ("dz", "dc")):
        sign = rng.choice((-1, 1))
        op[direction] = sign * rng.randint(1 << 14, (1 << 15) - 1)
        op[position] = sign * rng.randint(1 << 19, (1 << 20) - 1)
    return op


def read_edges(path):
    edges = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = dict(word.split("=", 1) for word in line.split())
        op = {name: 0 for name in FIELDS}
        for name, value in words.items():
            if name not in FIELDS:
                raise SystemExit(f"{path}: unknown operand '{name}'")
            op[name] = int(value, 0)
            low, high = field_range(name)
            if not low <= op[name] <= high:
                raise SystemExit(f"{path}: {name}={value} out of range")
        edges.append(op)
    return edges


DIVIDERS = ((61, 25), (42, 27))
DIVISOR_W = 34
RADICAND_W = 68


def random_bits(rng, width):
    """A value of random length, so that small and large operands both occur."""
    return rng.getrandbits(rng.randint(1, width))


def root_operands(rng, count):
    radicands = [0, 1, 2, 3, 4, (1 << RADICAND_W) - 1, ((1 << 34) - 1) ** 2,
                 ((1 << 34) - 1) ** 2 - 1, 1 << (RADICAND_W - 2)]
    while len(radicands) < count:
        if rng.random() < 0.3:
            root = random_bits(rng, RADICAND_W // 2)
            radicands.append(max(0, min(root * root + rng.randint(-1, 1), (1 << RADICAND_W) - 1)))
        else:
            radicands.append(random_bits(rng, RADICAND_W))
    return radicands


def divide(numerator, divisor, quotient_w):
    if divisor == 0:
        return 0
    return min(numerator // divisor, (1 << quotient_w) - 1)


def divider_operands(rng, numerator_w, quotient_w, count):
    top = (1 << numerator_w) - 1
    pairs = [(0, 0), (top, 0), (top, 1), (0, 1), (top, (1 << DIVISOR_W) - 1), (1, (1 << DIVISOR_W) - 1)]
    while len(pairs) < count:
        divisor = random_bits(rng, DIVISOR_W)
        choice = rng.random()
        if choice < 0.4:
            numerator = random_bits(rng, numerator_w)
        else:
            # Near a quotient step or the saturation point
            quotient = rng.choice((rng.getrandbits(quotient_w), (1 << quotient_w) - 1, 1 << quotient_w))
            numerator = quotient * divisor + rng.choice((-1, 0, 1, divisor - 1, divisor))
        pairs.append((max(0, min(numerator, top)), divisor))
    return pairs


def to_hex(value, width):
    return format(value & ((1 << width) - 1), "x")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=20000)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    operands = read_edges(EDGE_CASES)
    makers = (random_full, random_extreme, random_geometry, random_near, random_far)
    while len(operands) < args.count:
        operands.append(rng.choice(makers)(rng))
    for op in operands:
        op["kind"] = rng.randint(0, 3)
        op["info"] = rng.randint(0, (1 << INFO_W) - 1)

    args.out.mkdir(parents=True, exist_ok=True)
    with open(args.out / "vectors.hex", "w") as handle:
        for op in operands:
            result = evaluate(op)
            words = [to_hex(op[name], WIDTHS[name]) for name in FIELDS]
            words += [to_hex(result[name], RESULT_WIDTHS[name]) for name in RESULT_WIDTHS]
            handle.write(" ".join(words) + "\n")
    with open(args.out / "roots.hex", "w") as handle:
        for radicand in root_operands(rng, args.count):
            handle.write(f"{radicand:x} {math.isqrt(radicand):x}\n")
    for numerator_w, quotient_w in DIVIDERS:
        with open(args.out / f"quotients_{numerator_w}.hex", "w") as handle:
            for numerator, divisor in divider_operands(rng, numerator_w, quotient_w, args.count):
                quotient = divide(numerator, divisor, quotient_w)
                handle.write(f"{numerator:x} {divisor:x} {quotient:x}\n")
    print(f"{len(operands)} vectors in {args.out}")


if __name__ == "__main__":
    main()
