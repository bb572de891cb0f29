#!/usr/bin/env python3
"""Bit-exact focusing model and its accuracy study against the exact geometry.

The integer arithmetic below follows doc/focusing.rst step by step. It is
imported by the focusing testbench to produce expected delays.
"""

import argparse
import math
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dwd_geometry as geo  # noqa: E402

TILE = 64
NORMAL_ANCHORS = (0, 32, 64)
FAR = -1
NEAR_LIMIT = 16
NEAR_AHEAD = 96
DIR_SQUARE_SHIFT = 30

VALUE_FRAC = 27
SLOPE_FRAC = 24
STEP_FRAC = 36
EXACT_FRAC = 52
D0_W = 54
DN_W = 44
R1_MAX = (1 << 25) - 1
R2_MAX = (1 << 27) - 1
DELAY_MAX = (1 << 20) - 1
HOLD_MARGIN = 6

MASK64 = (1 << 64) - 1


def dense_spacing(distance):
    """Largest anchor spacing allowed at this many outputs from the centre."""
    if distance < 4:
        return 1
    return 1 << (distance.bit_length() - 2)


def dense_anchors(centre):
    """Anchors of a near pair whose closest approach lies at block index centre."""
    return tuple(i for i in range(TILE + 1) if i % dense_spacing(abs(i - centre)) == 0)


def anchors_for(code):
    return NORMAL_ANCHORS if code == FAR else dense_anchors(code)


def wrap(value, width):
    """Two's complement wrap of an int64 or uint64 array to width bits."""
    v = np.asarray(value).astype(np.uint64) & np.uint64((1 << width) - 1)
    sign = np.uint64(1 << (width - 1))
    return (v ^ sign).astype(np.int64) - np.int64(1 << (width - 1))


def isqrt(q):
    q = np.asarray(q, dtype=np.int64)
    if np.any(q < 0) or np.any(q >= (1 << 62)):
        raise ValueError("square-root argument outside the study's int64 range")
    r = np.floor(np.sqrt(q.astype(np.float64))).astype(np.int64)
    for _ in range(2):
        r = np.where(r * r > q, r - 1, r)
        r = np.where((r + 1) * (r + 1) <= q, r + 1, r)
    return r


def to_samples(delta, scale):
    """Q7.12 millimetres times Q6.20 scale, rounded half up to 16 fraction bits."""
    return (np.asarray(delta, dtype=np.int64) * np.int64(scale) + (1 << 15)) >> 16


def evaluate(dx, dz, m, dsin, dcos, ksin, kcos, scale):
    """One square-root unit evaluation: R (16 frac), g (31 frac), R1, R2 (24 frac)."""
    return evaluate_from(to_samples(dx, scale), to_samples(dz, scale), m, dsin, dcos, ksin, kcos)


def evaluate_from(sx, sz, m, dsin, dcos, ksin, kcos):
    """The same evaluation from a start offset already in samples (16 frac)."""
    vx = sx + m * dsin
    vz = sz + m * dcos
    q = vx * vx + vz * vz
    g = vx * ksin + vz * kcos
    r = isqrt(q)
    w = dsin * dsin + dcos * dcos
    safe = np.where(r == 0, 1, r)
    r1 = np.minimum((np.abs(g) << 9) // safe, R1_MAX)
    r1 = np.where(r == 0, 0, np.where(g < 0, -r1, r1))
    k = np.maximum((w >> 6) - ((r1 * r1) >> 24), 0)
    r2 = np.minimum((k << 16) // safe, R2_MAX)
    r2 = np.where(r == 0, 0, r2)
    return r, g, r1, r2


def approach(dx, dz, m, dsin, dcos, scale):
    """Distance R, projection g on the beam and cross term X of the pair at m."""
    vx = to_samples(dx, scale) + m * dsin
    vz = to_samples(dz, scale) + m * dcos
    r = isqrt(vx * vx + vz * vz)
    return r, vx * dsin + vz * dcos, vx * dcos - vz * dsin


def block_code(r, g, x):
    """FAR, or the block index of the closest approach of a near pair."""
    r, g, x = (np.asarray(v, dtype=np.int64) for v in (r, g, x))
    ahead = (-g) >> DIR_SQUARE_SHIFT
    behind_near = (g >= 0) & (r < (NEAR_LIMIT << 16))
    ahead_near = (g < 0) & (ahead < NEAR_AHEAD) & (np.abs(x) < (NEAR_LIMIT << 31))
    centre = np.where(g >= 0, 0, np.minimum(ahead, TILE))
    return np.where(behind_near | ahead_near, centre, FAR)


class Plan:
    """Per-event constants of the generator."""

    def __init__(self, ev):
        self.ev = ev
        self.const = (np.int64(ev.adjust) << 23) - (np.int64(ev.offset) << 27)
        self.kdiv = 0
        if ev.tx_model == geo.TX_DIVERGING:
            r, _, _, _ = evaluate(
                np.int64(ev.tx_x - ev.src_x), np.int64(ev.tx_z - ev.src_z), np.int64(0),
                np.int64(0), np.int64(0), np.int64(0), np.int64(0), ev.scale)
            self.kdiv = int(r)

    def beam_terms(self, beam, m):
        """Transmit part of the anchor data for one beam at depth indices m."""
        ev = self.ev
        m = np.asarray(m, dtype=np.int64)
        ds = np.int64(ev.beam_sin[beam])
        dc = np.int64(ev.beam_cos[beam])
        if ev.tx_model == geo.TX_DIVERGING:
            r, _, r1, r2 = evaluate(
                np.int64(ev.beam_x[beam] - ev.src_x), np.int64(ev.beam_z[beam] - ev.src_z), m,
                ds, dc, ds, dc, ev.scale)
            return (r - self.kdiv) << 11, r1, r2
        _, g, _, _ = evaluate(
            np.int64(ev.beam_x[beam] - ev.tx_x), np.int64(ev.beam_z[beam] - ev.tx_z), m,
            ds, dc, np.int64(ev.tx_sin), np.int64(ev.tx_cos), ev.scale)
        slope = (ds * ev.tx_sin + dc * ev.tx_cos) >> 6
        return g >> 4, np.full_like(m, slope), np.zeros_like(m)

    def anchor(self, beam, elements, m):
        """Anchor data (V, F1, F2) of pairs, shape (elements, anchors)."""
        ev = self.ev
        m = np.asarray(m, dtype=np.int64)[None, :]
        elements = np.asarray(elements)
        ds = np.int64(ev.beam_sin[beam])
        dc = np.int64(ev.beam_cos[beam])
        dx = (np.int64(ev.beam_x[beam]) - ev.element_x[elements].astype(np.int64))[:, None]
        dz = (np.int64(ev.beam_z[beam]) - ev.element_z[elements].astype(np.int64))[:, None]
        r, _, r1, r2 = evaluate(dx, dz, m, ds, dc, ds, dc, ev.scale)
        tv, t1, t2 = self.beam_terms(beam, m[0])
        value = (r << 11) + tv[None, :] + self.const
        return value, r1 + t1[None, :], r2 + t2[None, :]

    def anchor_at(self, beam, elements, m):
        """Anchor data of pairs at depth indices m, elements and m of one shape."""
        ev = self.ev
        m = np.asarray(m, dtype=np.int64)
        elements = np.asarray(elements)
        ds = np.int64(ev.beam_sin[beam])
        dc = np.int64(ev.beam_cos[beam])
        dx = np.int64(ev.beam_x[beam]) - ev.element_x[elements].astype(np.int64)
        dz = np.int64(ev.beam_z[beam]) - ev.element_z[elements].astype(np.int64)
        r, _, r1, r2 = evaluate(dx, dz, m, ds, dc, ds, dc, ev.scale)
        tv, t1, t2 = self.beam_terms(beam, m)
        return (r << 11) + tv + self.const, r1 + t1, r2 + t2

    def block_codes(self, beam, elements, tiles):
        """Anchor code of every pair and tile, shape (elements, tiles)."""
        ev = self.ev
        elements = np.asarray(elements)
        m = (ev.n0 + TILE * np.arange(tiles, dtype=np.int64))[None, :]
        dx = (np.int64(ev.beam_x[beam]) - ev.element_x[elements].astype(np.int64))[:, None]
        dz = (np.int64(ev.beam_z[beam]) - ev.element_z[elements].astype(np.int64))[:, None]
        r, g, x = approach(dx, dz, m, np.int64(ev.beam_sin[beam]), np.int64(ev.beam_cos[beam]),
                           ev.scale)
        return block_code(r, g, x)


def convert(a, b, h):
    """Forward differences of the quintic between anchors a and b, span 2^h."""
    v0, f10, f20 = (x.astype(np.int64) for x in a)
    v1, f11, f21 = (x.astype(np.int64) for x in b)
    a0 = v0
    a1 = f10 << (h + 2)
    a2 = f20 << (2 * h)
    b1 = f11 << (h + 2)
    b2 = f21 << (2 * h)
    d0 = v1 - a0 - a1 - a2
    d1 = b1 - a1 - 2 * a2
    e = b2 - a2
    a3 = 10 * d0 - 4 * d1 + e
    a4 = -15 * d0 + 7 * d1 - 2 * e
    a5 = 6 * d0 - 3 * d1 + e
    c = [None]
    for k, ak in enumerate((a1, a2, a3, a4, a5), start=1):
        c.append(ak.astype(np.uint64) << np.uint64(25 - k * h))
    u = np.uint64
    x1 = c[1] + c[2] + c[3] + c[4] + c[5]
    x2 = u(2) * c[2] + u(6) * c[3] + u(14) * c[4] + u(30) * c[5]
    x3 = u(6) * c[3] + u(36) * c[4] + u(150) * c[5]
    x4 = u(24) * c[4] + u(240) * c[5]
    x5 = u(120) * c[5]
    diffs = [wrap(a0.astype(np.uint64) << u(9), D0_W)]
    for x in (x1, x2, x3, x4, x5):
        diffs.append(wrap(wrap(x, 60) >> 16, DN_W))
    return diffs


def step(diffs):
    d = diffs
    return [wrap(d[0] + d[1], D0_W)] + [wrap(d[j] + d[j + 1], DN_W) for j in range(1, 5)] + [d[5]]


def round_delay(d0):
    return np.clip((d0 + (1 << 31)) >> 32, 0, DELAY_MAX)


def _spans(raw, data, starts, lengths, firsts, rows=None):
    """Step spans into raw. Without rows, data has one column per anchor and
    every element steps each span; with rows, data has one entry per anchor
    and a span belongs to raw row rows[i]."""
    for length in np.unique(lengths):
        pick = lengths == length
        h = int(length).bit_length() - 1
        a = firsts[pick]
        if rows is None:
            diffs = convert([x[:, a] for x in data], [x[:, a + 1] for x in data], h)
        else:
            diffs = convert([x[a] for x in data], [x[a + 1] for x in data], h)
        for i in range(int(length)):
            if rows is None:
                raw[:, starts[pick] + i] = round_delay(diffs[0])
            else:
                raw[rows[pick], starts[pick] + i] = round_delay(diffs[0])
            diffs = step(diffs)


def line_raw(plan, beam, elements, dense=True):
    """Rounded, unclamped delays of a whole line, shape (elements, count)."""
    ev = plan.ev
    elements = np.asarray(elements)
    tiles = (ev.count + TILE - 1) // TILE
    raw = np.zeros((len(elements), tiles * TILE), dtype=np.int64)

    # Every block with the normal anchors first
    m = ev.n0 + np.array([TILE * k + a for k in range(tiles) for a in NORMAL_ANCHORS],
                         dtype=np.int64)
    data = plan.anchor(beam, elements, m)
    spans = len(NORMAL_ANCHORS) - 1
    starts = np.array([TILE * k + NORMAL_ANCHORS[s] for k in range(tiles) for s in range(spans)])
    lengths = np.array([NORMAL_ANCHORS[s + 1] - NORMAL_ANCHORS[s]
                        for k in range(tiles) for s in range(spans)])
    firsts = np.array([len(NORMAL_ANCHORS) * k + s for k in range(tiles) for s in range(spans)])
    _spans(raw, data, starts, lengths, firsts)

    # Then the blocks of near pairs again with their dense anchors
    codes = plan.block_codes(beam, elements, tiles)
    rows, blocks = np.nonzero(codes != FAR)
    if dense and len(rows):
        sets = [(row, tile, anchors_for(int(codes[row, tile]))) for row, tile in zip(rows, blocks)]
        m, which, _, starts, lengths, firsts, pair_rows = block_spans(ev.n0, sets)
        data = plan.anchor_at(beam, elements[which], m)
        _spans(raw, data, starts, lengths, firsts, pair_rows)
    return raw[:, :ev.count]


def block_spans(n0, sets):
    """Anchors and spans of blocks given as (row, tile, anchors): depth index, row and
    tile of every anchor, then start, length, first anchor and row of every span."""
    m, which, tiles, starts, lengths, firsts, rows = ([] for _ in range(7))
    for row, tile, local in sets:
        for s in range(len(local) - 1):
            starts.append(TILE * tile + local[s])
            lengths.append(local[s + 1] - local[s])
            firsts.append(len(m) + s)
            rows.append(row)
        m.extend(n0 + TILE * tile + a for a in local)
        which.extend([row] * len(local))
        tiles.extend([tile] * len(local))
    return (np.array(m, dtype=np.int64), np.array(which), np.array(tiles), np.array(starts),
            np.array(lengths), np.array(firsts), np.array(rows))


def near_blocks(plan, beam, elements):
    """Blocks of the line in which each pair has dense anchors."""
    ev = plan.ev
    tiles = (ev.count + TILE - 1) // TILE
    return plan.block_codes(beam, np.asarray(elements), tiles) != FAR


def clamp_line(raw):
    """Monotone clamp along the line, the first output taken as it is."""
    out = np.empty_like(raw)
    last = raw[:, 0].copy()
    out[:, 0] = last
    for n in range(1, raw.shape[1]):
        last = last + np.clip(raw[:, n] - last, 0, 16)
        out[:, n] = last
    return out


def line_delays(plan, beam, elements):
    return clamp_line(line_raw(plan, beam, elements))


def first_tile_hold(plan, lanes, units, groups):
    """Samples that must have landed before the event's first block starts."""
    ev = plan.ev
    count0 = min(ev.count, TILE)
    m = np.array([ev.n0, ev.n0 + count0 - 1], dtype=np.int64)
    best = None
    for beam in range(ev.beams):
        value, _, _ = plan.anchor(beam, np.arange(groups * lanes), m)
        top = int(value.max())
        best = top if best is None else max(best, top)
    need = max(0, best >> VALUE_FRAC) + HOLD_MARGIN
    return min(65535, max(ev.hold, need))


# Study geometries


def _event(fs, c, tx_model, n0, count, array, beams, **extra):
    fields = dict(tx_model=tx_model, scale=geo.to_scale(fs, c), n0=n0, count=count)
    fields.update(array)
    fields.update(beams)
    fields.update(extra)
    return geo.Event(**fields)


def _tx(angle_deg):
    a = math.radians(angle_deg)
    return dict(tx_sin=geo.to_dir(math.sin(a)), tx_cos=geo.to_dir(math.cos(a)))


def _aperture(fnumber, accept_deg, ap_min_mm):
    return dict(slope=int(round(32768 / (2 * fnumber))) if fnumber > 0.5 else 32767,
                accept_cos=geo.to_dir(math.cos(math.radians(accept_deg))) if accept_deg else 0,
                ap_min=geo.to_pos(ap_min_mm))


def geometries(quick=False):
    rng = np.random.default_rng(7)
    lin = geo.linear_array(128, 0.3)
    pha = geo.linear_array(64, 0.2)
    cvx = geo.convex_array(128, 0.5, 40.0)
    short = 1024 if quick else 4096
    long = 2048 if quick else 16384
    cases = []

    x = rng.uniform(-12, 12, 8)
    cases.append(("linear plane 0, 10 MSPS, c 1540", _event(
        10e6, 1540, geo.TX_PLANE, 0, short, lin, geo.beams_linear(x), **_tx(0),
        **_aperture(1.0, 45, 0.6), adjust=37, offset=12)))

    x = rng.uniform(-10, 10, 8)
    cases.append(("linear plane 20, beams 20, 60 MSPS, c 1350", _event(
        60e6, 1350, geo.TX_PLANE, 0, long, lin, geo.beams_linear(x, 20.0), **_tx(20),
        **_aperture(2.0, 40, 1.0), offset=40)))

    x = rng.uniform(-10, 10, 8)
    cases.append(("linear plane -45, beams 0, 40 MSPS, c 1700", _event(
        40e6, 1700, geo.TX_PLANE, 10, short, lin, geo.beams_linear(x), **_tx(-45),
        **_aperture(1.5, 45, 0.8), adjust=-20)))

    xf = 2.0
    beams = geo.beams_linear(xf + np.array([-1.2, -0.75, -0.45, -0.15, 0.15, 0.45, 0.75, 1.2]))
    cases.append(("linear focused 30 mm, 8 lines off axis, 20 MSPS", _event(
        20e6, 1540, geo.TX_FOCUSED, 0, short, lin, beams, **_tx(0),
        tx_x=geo.to_pos(xf), **_aperture(1.0, 45, 0.5), adjust=80, offset=100)))

    beams = geo.beams_sector(np.linspace(36, 44, 8))
    cases.append(("phased focused 40, lines 36..44, 60 MSPS, c 1480", _event(
        60e6, 1480, geo.TX_FOCUSED, 0, long, pha, beams, **_tx(40),
        **_aperture(0.5, 50, 0.3), offset=8)))

    beams = geo.beams_sector(np.linspace(-45, -39, 8))
    cases.append(("phased focused -45, lines -45..-39, 50 MSPS", _event(
        50e6, 1540, geo.TX_FOCUSED, 0, short, pha, beams, **_tx(-45),
        **_aperture(0.7, 45, 0.3))))

    beams = geo.beams_sector(np.linspace(-45, 45, 8))
    cases.append(("phased diverging, source 8 mm, 10 MSPS, c 1700", _event(
        10e6, 1700, geo.TX_DIVERGING, 0, short, pha, beams, **_tx(0),
        src_z=geo.to_pos(-8.0), **_aperture(0.5, 50, 0.2))))

    beams = geo.beams_sector(np.linspace(-30, 30, 8))
    cases.append(("linear diverging, source 20 mm, 30 MSPS", _event(
        30e6, 1540, geo.TX_DIVERGING, 6, short, lin, beams, **_tx(0),
        src_z=geo.to_pos(-20.0), src_x=geo.to_pos(1.5), **_aperture(1.0, 45, 1.0), adjust=12)))

    beams = geo.beams_convex(np.linspace(-28, 28, 8), 40.0)
    cases.append(("convex focused along normals, 60 MSPS, f# 4", _event(
        60e6, 1540, geo.TX_FOCUSED, 0, long, cvx, beams, **_tx(0),
        **_aperture(4.0, 45, 2.0))))

    beams = geo.beams_convex(np.linspace(-28, 28, 8), 40.0)
    cases.append(("convex diverging from centre, 10 MSPS", _event(
        10e6, 1400, geo.TX_DIVERGING, 0, short, cvx, beams, **_tx(0),
        src_z=geo.to_pos(-40.0), **_aperture(2.0, 45, 1.0))))

    # Near the skin: every beam origin two sample lengths from an element
    s = 10e6 / 1.54e6
    elems = dict(lin)
    x = np.asarray(lin["element_x"][40:48], dtype=np.float64) / 4096 + 2.0 / s
    cases.append(("skin, origins 2 samples off elements, 10 MSPS", _event(
        10e6, 1540, geo.TX_PLANE, 0, 256, elems, geo.beams_linear(x), **_tx(0),
        **_aperture(0.5, 0, 0.5))))

    x = rng.uniform(-2, 2, 8)
    cases.append(("short lines n0 = 0, random origins, 60 MSPS", _event(
        60e6, 1600, geo.TX_PLANE, 0, 256, pha, geo.beams_sector(np.linspace(-40, 40, 8), 0.0),
        **_tx(10), **_aperture(0.5, 60, 0.4))))

    # Lines steered far from the skin pass close to the elements ahead of them
    x = rng.uniform(-6, 6, 8)
    cases.append(("linear plane 45, beams 45 from the skin, 10 MSPS", _event(
        10e6, 1540, geo.TX_PLANE, 0, short, lin, geo.beams_linear(x, 45.0), **_tx(45),
        **_aperture(1.0, 60, 0.5))))

    x = rng.uniform(-6, 6, 8)
    cases.append(("linear plane -45, beams -45 from the skin, 60 MSPS", _event(
        60e6, 1540, geo.TX_PLANE, 0, short, lin, geo.beams_linear(x, -45.0), **_tx(-45),
        **_aperture(1.0, 60, 0.3), offset=20)))

    # Virtual apex 10 mm behind a linear array, the first output at the skin
    # on the centre line, so the outer lines cross the array later
    fs = 40e6
    apex = 10.0
    angles = np.radians(np.linspace(-30, 30, 8))
    beams = dict(
        beam_x=np.zeros(8, dtype=np.int64),
        beam_z=np.full(8, geo.to_pos(-apex), dtype=np.int64),
        beam_sin=np.array([geo.to_dir(v) for v in np.sin(angles)], dtype=np.int64),
        beam_cos=np.array([geo.to_dir(v) for v in np.cos(angles)], dtype=np.int64),
        beam_ap=np.zeros(8, dtype=np.int64),
        beam_drift=np.array([geo.to_dir(v) for v in np.sin(angles)], dtype=np.int64))
    n0 = int(2 * apex * fs / 1.54e6)
    cases.append(("virtual apex 10 mm behind, lines -30..30, 40 MSPS", _event(
        fs, 1540, geo.TX_DIVERGING, n0, short, lin, beams, **_tx(0),
        src_z=geo.to_pos(-apex), **_aperture(1.0, 60, 0.5))))

    # Element table in front of the line origins
    fs = 60e6
    front = dict(lin)
    front["element_z"] = np.full(128, geo.to_pos(31.5 * 1.54e6 / fs), dtype=np.int64)
    x = rng.uniform(-6, 6, 8)
    cases.append(("array 31.5 samples in front of origins, 60 MSPS", _event(
        fs, 1540, geo.TX_PLANE, 0, short, front, geo.beams_linear(x), **_tx(0),
        **_aperture(1.0, 45, 0.5))))

    fs = 20e6
    front = dict(lin)
    front["element_z"] = np.full(128, geo.to_pos(1.5), dtype=np.int64)
    angles = np.radians(rng.uniform(-20, 20, 8))
    x = rng.uniform(-6, 6, 8)
    beams = dict(
        beam_x=np.array([geo.to_pos(v) for v in x], dtype=np.int64),
        beam_z=np.zeros(8, dtype=np.int64),
        beam_sin=np.array([geo.to_dir(v) for v in np.sin(angles)], dtype=np.int64),
        beam_cos=np.array([geo.to_dir(v) for v in np.cos(angles)], dtype=np.int64),
        beam_ap=np.array([geo.to_pos(v) for v in x], dtype=np.int64),
        beam_drift=np.array([geo.to_dir(v) for v in np.sin(angles)], dtype=np.int64))
    cases.append(("array 1.5 mm in front, lines -20..20, 20 MSPS", _event(
        fs, 1480, geo.TX_PLANE, 0, short, front, beams, **_tx(0),
        **_aperture(1.0, 50, 0.5), adjust=-40)))
    return cases


def study(quick=False, lanes=16, units=8):
    rows = []
    worst_skin = None
    for name, ev in geometries(quick):
        plan = Plan(ev)
        elements = np.arange(ev.elements)
        outputs = np.arange(ev.count)
        total = dict(count=0, equal=0, over=0, pairs=0, pairs_equal=0, pairs_over=0, near=0)
        worst = 0
        for beam in range(ev.beams):
            total["near"] += int(np.count_nonzero(near_blocks(plan, beam, elements)))
            got = line_delays(plan, beam, elements)
            ref = geo.reference(ev, beam, outputs)
            weight = geo.active(ev, beam, outputs)
            diff = np.abs(got - ref)
            total["pairs"] += diff.size
            total["pairs_equal"] += int(np.count_nonzero(diff == 0))
            total["pairs_over"] += int(np.count_nonzero(diff > 1))
            total["count"] += int(np.count_nonzero(weight))
            total["equal"] += int(np.count_nonzero((diff == 0) & weight))
            total["over"] += int(np.count_nonzero((diff > 1) & weight))
            if np.any(weight):
                worst = max(worst, int(diff[weight].max()))
        rows.append((name, total, worst))
    return rows


def skin_sweep():
    """Near-skin geometries again with lines starting at n0 = 1 to 130."""
    picks = ("skin", "short", "phased diverging", "phased focused -45", "linear plane 45",
             "array 31.5")
    rows = []
    for n0 in (1, 2, 3, 5, 8, 13, 20, 31, 40, 50, 63, 64, 70, 100, 130):
        for name, ev in geometries(quick=True):
            if not name.startswith(picks):
                continue
            ev.n0 = n0
            ev.count = min(ev.count, 512)
            plan = Plan(ev)
            outputs = np.arange(ev.count)
            count = equal = over = 0
            for beam in range(ev.beams):
                got = line_delays(plan, beam, np.arange(ev.elements))
                diff = np.abs(got - geo.reference(ev, beam, outputs))
                weight = geo.active(ev, beam, outputs)
                count += int(np.count_nonzero(weight))
                equal += int(np.count_nonzero((diff == 0) & weight))
                over += int(np.count_nonzero((diff > 1) & weight))
            rows.append((n0, name, count, equal, over))
    return rows


def skin_example():
    """Delay of the near-skin line of the requirement at output 16, both schemes."""
    s = 10e6 / 1.54e6
    lin = geo.linear_array(16, 0.3)
    x0 = float(lin["element_x"][8]) / 4096 + 2.0 / s
    ev = geo.Event(tx_model=geo.TX_PLANE, scale=geo.to_scale(10e6, 1540), n0=0, count=64,
                   **lin, **geo.beams_linear([x0]))
    plan = Plan(ev)
    exact = geo.receive_distance(ev, 0, np.array([16]), np.array([8]))[0, 0]
    coarse = line_raw(plan, 0, np.array([8]), dense=False)[0, 16] / 16.0
    fine = line_raw(plan, 0, np.array([8]))[0, 16] / 16.0
    t16 = geo.transmit_distance(ev, 0, np.array([16]))[0]
    return exact, coarse - t16, fine - t16


def anchor_include():
    """Verilog functions of the dense anchor sets, for rtl/include."""
    # Rows of 32 entries, so that every 5-bit rank selects inside the row
    ranks = 32
    lines = [
        "// Generated by dv/scripts/focus_study.py --anchor-include, do not edit.",
        "// Anchor sets A(c) of near pairs, code 0 to 64, and the normal anchors for",
        "// every other code.",
        "",
        "function [4:0] anchor_count;",
        "  input [6:0] code;",
        "  begin",
        "    case (code)",
    ]
    for c in range(TILE + 1):
        lines.append(f"      7'd{c}: anchor_count = 5'd{len(dense_anchors(c))};")
    lines += [f"      default: anchor_count = 5'd{len(NORMAL_ANCHORS)};", "    endcase", "  end",
              "endfunction", "",
              "// Position of the anchor of a rank, 64 past the last",
              "function [6:0] anchor_position;", "  input [6:0] code;", "  input [4:0] rank;",
              f"  reg [{7 * ranks - 1}:0] row;", "  begin", "    case (code)"]

    def row(anchors):
        full = list(anchors) + [TILE] * (ranks - len(anchors))
        value = 0
        for k, a in enumerate(full):
            value |= a << (7 * k)
        return f"{7 * ranks}'h{value:x}"

    for c in range(TILE + 1):
        lines.append(f"      7'd{c}: row = {row(dense_anchors(c))};")
    lines += [f"      default: row = {row(NORMAL_ANCHORS)};", "    endcase",
              "    anchor_position = row[7*rank+:7];",
              "  end", "endfunction"]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--quick", action="store_true", help="shorter lines")
    parser.add_argument("--anchor-include", action="store_true",
                        help="print the Verilog anchor tables and stop")
    parser.add_argument("--sweep", action="store_true",
                        help="near-skin geometries with lines from n0 = 1 to 130")
    args = parser.parse_args()
    if args.anchor_include:
        sys.stdout.write(anchor_include())
        return 0
    start = time.time()
    if args.sweep:
        worst = 100.0
        total_over = 0
        for n0, name, count, equal, over in skin_sweep():
            eq = 100.0 * equal / max(count, 1)
            worst = min(worst, eq)
            total_over += over
            print(f"n0 {n0:4d}  {name:52s} {count:8d} {eq:8.3f} {over:7d}")
        print(f"worst {worst:.3f} %, {total_over} off by more than one step")
        ok = worst >= 99.9 and total_over == 0
        print("PASS" if ok else "FAIL")
        return 0 if ok else 1
    rows = study(args.quick)
    print(f"near blocks: pair within {NEAR_LIMIT} samples of its element over the block")
    print(f"{'geometry':52s} {'counted':>10s} {'equal %':>8s} {'>1 step':>7s} {'worst':>5s}"
          f" {'all pairs':>10s} {'equal %':>8s} {'>1 step':>7s} {'near':>6s}")
    ok = True
    grand = dict(count=0, equal=0, over=0)
    for name, t, worst in rows:
        eq = 100.0 * t["equal"] / max(t["count"], 1)
        eqa = 100.0 * t["pairs_equal"] / t["pairs"]
        print(f"{name:52s} {t['count']:10d} {eq:8.3f} {t['over']:7d} {worst:5d}"
              f" {t['pairs']:10d} {eqa:8.3f} {t['pairs_over']:7d} {t['near']:6d}")
        if eq < 99.9 or t["over"]:
            ok = False
        for key in grand:
            grand[key] += t[key]
    eq = 100.0 * grand["equal"] / grand["count"]
    print(f"{'all geometries (counted pairs)':52s} {grand['count']:10d} {eq:8.3f} {grand['over']:7d}")
    if eq < 99.9 or grand["over"]:
        ok = False
    exact, coarse, fine = skin_example()
    print(f"near-skin line, output 16: exact R {exact:.3f}, anchors 32 apart {coarse:.3f},"
          f" skin anchors {fine:.3f} samples")
    if abs(fine - exact) > 1.0 / 16:
        ok = False
    print(f"elapsed {time.time() - start:.1f} s")
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
