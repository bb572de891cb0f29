#!/usr/bin/env python3
"""Retrospective transmit focusing: transmit model 3 and transmit weight against exact geometry."""

import argparse
import math
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import apod_study as apod  # noqa: E402
import dwd_geometry as geo  # noqa: E402
import focus_study as focus  # noqa: E402

TX_VIRTUAL = 3
TILE = focus.TILE
WINDOW_SPREAD = 24
CENTRE_HZ = 5e6
ACCURACY = 99.9
RIPPLE_BOUND = 1.1

# Transmit weight formats
WEIGHT_ONE = 1 << 16
GROWTH_FRAC = 20


class Event(geo.Event):
    """An event with the model 3 and transmit weight fields of the header."""

    def __init__(self, **fields):
        self.focal = 0          # z_f, mm, unsigned Q7.12
        self.zone = 0           # Z, mm, unsigned Q7.12
        self.tx_slope = 0       # k, unsigned Q1.15
        self.tx_min = 0         # hw_min, mm, unsigned Q7.12
        self.spacing = 0        # line spacing at depth 0, mm, unsigned Q7.12
        self.growth = 0         # spacing growth per unit depth, unsigned, 2^-20
        self.lines = 16         # M, lines per event
        self.sound = 1540.0     # m/s, for the wavelength only
        self.edges = "tile"     # zone edges on tile edges, or "exact"
        super().__init__(**fields)

    def wavelength(self):
        """Samples in one wavelength at the centre frequency."""
        return self.samples_per_mm() * self.sound * 1000.0 / CENTRE_HZ


# Exact model 3 in double precision on the quantized inputs


def _axis(ev):
    s = ev.samples_per_mm()
    us, uc = ev.tx_sin / 32768.0, ev.tx_cos / 32768.0
    zf = s * ev.focal / 4096.0
    ax, az = s * ev.tx_x / 4096.0, s * ev.tx_z / 4096.0
    return s, us, uc, zf, ax + zf * us, az + zf * uc


def exact_frame(ev, beam, outputs):
    """Axial offset w, lateral offset h and distance |P - F| of outputs, in samples."""
    _, us, uc, _, fx, fz = _axis(ev)
    px, pz = geo.points(ev, beam, outputs)
    vx, vz = px - fx, pz - fz
    return vx * us + vz * uc, vx * uc - vz * us, np.hypot(vx, vz)


def exact_edges(ev, beam):
    """Zone edges of a beam: output indices where the branches meet, and e-, e+ there.

    With exact edges the branches meet where w = -Z and +Z, between outputs.
    With tile edges they meet on the first output of a tile: the near branch
    ends with the last tile whose next tile starts at w <= -Z, the far branch
    starts with the first tile that starts at w >= Z.
    """
    s, us, uc, _, fx, fz = _axis(ev)
    ox, oz = s * ev.beam_x[beam] / 4096.0 - fx, s * ev.beam_z[beam] / 4096.0 - fz
    ds, dc = ev.beam_sin[beam] / 32768.0, ev.beam_cos[beam] / 32768.0
    w0, du = ox * us + oz * uc, ds * us + dc * uc
    zone = s * ev.zone / 4096.0
    edges, offsets = [], []
    for side in (-1, 1):
        t = (side * zone - w0) / du
        m = 2.0 * t - ev.n0
        if ev.edges == "tile":
            m = TILE * max(0.0, math.floor(m / TILE) if side < 0 else math.ceil(m / TILE))
            t = (ev.n0 + m) / 2.0
        w = w0 + t * du
        edges.append(m)
        offsets.append(math.hypot(ox + t * ds, oz + t * dc) - abs(w))
    return edges, offsets


def exact_branches(ev, beam, outputs, w):
    """Outputs on the near branch and on the far branch."""
    (near_edge, far_edge), _ = exact_edges(ev, beam)
    if ev.edges == "tile":
        return outputs < near_edge, outputs >= far_edge
    zone = ev.samples_per_mm() * ev.zone / 4096.0
    return w < -zone, w > zone


def exact_transmit(ev, beam, outputs, ideal=False):
    """T of model 3, or of the ideal virtual source, in samples."""
    _, _, _, zf, _, _ = _axis(ev)
    outputs = np.asarray(outputs)
    w, _, dist = exact_frame(ev, beam, outputs)
    if ideal:
        return zf + np.where(w >= 0, dist, -dist)
    near, far = exact_branches(ev, beam, outputs, w)
    _, (e_near, e_far) = exact_edges(ev, beam)
    return np.where(far, zf + dist - e_far, np.where(near, zf - dist + e_near, zf + w))


def exact_delay(ev, beam, outputs):
    r = geo.receive_distance(ev, beam, outputs)
    return r + exact_transmit(ev, beam, outputs)[None, :] + ev.adjust / 16.0 - ev.offset


def reference(ev, beam, outputs):
    q = np.floor(exact_delay(ev, beam, outputs) * 16.0 + 0.5)
    return np.clip(q, 0, geo.DELAY_MAX).astype(np.int64)


def exact_weight(ev, beam, outputs):
    """Window position |u| and sum factor of the transmit weight, in double precision."""
    s = ev.samples_per_mm()
    w, h, _ = exact_frame(ev, beam, outputs)
    half = np.maximum(s * ev.tx_min / 4096.0, ev.tx_slope / 32768.0 * np.abs(w))
    depth = np.maximum(s * ev.focal / 4096.0 + w, 0.0)
    spacing = s * ev.spacing / 4096.0 + ev.growth / float(1 << GROWTH_FRAC) * depth
    limit = ev.lines * spacing / 2.0
    width = np.maximum(np.minimum(half, limit), 2.0 ** -16)
    factor = np.clip(spacing / width, 2.0 / ev.lines, 1.0)
    return np.abs(h) / width, factor


def transmit_active(ev, beam, outputs):
    u, _ = exact_weight(ev, beam, outputs)
    return u < 1.0


# Bit-exact model 3


NEAR, INSIDE, FAR_SIDE = -1, 0, 1


class Plan(focus.Plan):
    """Focusing plan with the transmit terms of model 3."""

    def __init__(self, ev):
        super().__init__(ev)
        s = ev.scale
        us, uc = int(ev.tx_sin), int(ev.tx_cos)
        self.zf = int(focus.to_samples(ev.focal, s))
        self.zone = int(focus.to_samples(ev.zone, s))
        fx = (self.zf * us + (1 << 14)) >> 15
        fz = (self.zf * uc + (1 << 14)) >> 15
        self.start, self.w0, self.du, self.edges, self.offsets = [], [], [], [], []
        self.c0, self.dv = [], []
        self.side = None
        for b in range(ev.beams):
            sx = int(focus.to_samples(ev.beam_x[b] - ev.tx_x, s)) - fx
            sz = int(focus.to_samples(ev.beam_z[b] - ev.tx_z, s)) - fz
            ds, dc = int(ev.beam_sin[b]), int(ev.beam_cos[b])
            w0 = sx * us + sz * uc
            du = ds * us + dc * uc
            if du <= 0:
                raise ValueError("model 3 needs every line within 90 degrees of the transmit axis")
            self.start.append((sx, sz))
            self.w0.append(w0)
            self.du.append(du)
            self.c0.append(sx * uc - sz * us)
            self.dv.append(ds * uc - dc * us)
            if ev.edges == "tile":
                edges, offsets = self._tile_edges(b)
            else:
                edges, offsets = (None, None), self._exact_offsets(b)
            self.edges.append(edges)
            self.offsets.append(offsets)

    def _exact_offsets(self, beam):
        """e at w = -Z and +Z, 16 fraction bits, through a division for the crossing point."""
        sx, sz = self.start[beam]
        ds, dc = int(self.ev.beam_sin[beam]), int(self.ev.beam_cos[beam])
        out = []
        for side in (-1, 1):
            reach = side * (self.zone << 15) - self.w0[beam]
            t = (abs(reach) << 19) // self.du[beam]
            t = t if reach >= 0 else -t
            vx, vz = sx + ((t * ds) >> 19), sz + ((t * dc) >> 19)
            out.append(math.isqrt(vx * vx + vz * vz) - self.zone)
        return tuple(out)

    def _tile_edges(self, beam):
        """First tile of the zone and of the far branch, and e-, e+ at their first outputs.

        Both tiles are held to the line's tile count, so a line that ends
        before its zone or before its far branch takes that offset one tile
        past its end.
        """
        ev = self.ev
        span = TILE * self.du[beam]
        base = self.w0[beam] + ev.n0 * self.du[beam]
        edge = self.zone << 15
        tiles = (ev.count + TILE - 1) // TILE
        first_inside = min(max(0, (-edge - base) // span), tiles)
        first_far = min(max(0, -((base - edge) // span)), tiles)
        sx, sz = self.start[beam]
        ds, dc = np.int64(ev.beam_sin[beam]), np.int64(ev.beam_cos[beam])
        offsets = []
        for tile in (first_inside, first_far):
            m = np.int64(ev.n0 + TILE * tile)
            r, _, _, _ = focus.evaluate_from(np.int64(sx), np.int64(sz), m, ds, dc, ds, dc)
            w = self.w0[beam] + int(m) * self.du[beam]
            offsets.append(int(r) - (abs(w) >> 15))
        return (first_inside, first_far), tuple(offsets)

    def branch(self, beam, m, tile=None):
        """Branch of anchors at depth indices m, in blocks of tile when the edges are tile edges.

        Without tile, each anchor takes the tile of its own output (the
        first-tile hold evaluates tile 0 only).
        """
        if self.ev.edges == "tile":
            first_inside, first_far = self.edges[beam]
            if tile is None:
                tile = np.maximum(np.asarray(m, dtype=np.int64) - self.ev.n0, 0) // TILE
            tile = np.asarray(tile)
            inside = np.where(tile < first_inside, NEAR, INSIDE)
            return np.where(tile >= first_far, FAR_SIDE, inside)
        w = self.w0[beam] + np.asarray(m, dtype=np.int64) * self.du[beam]
        edge = self.zone << 15
        return np.where(w > edge, FAR_SIDE, np.where(w < -edge, NEAR, INSIDE))

    def beam_terms(self, beam, m):
        ev = self.ev
        m = np.asarray(m, dtype=np.int64)
        side = self.branch(beam, m) if self.side is None else self.side
        ds, dc = np.int64(ev.beam_sin[beam]), np.int64(ev.beam_cos[beam])
        sx, sz = self.start[beam]
        r, _, r1, r2 = focus.evaluate_from(np.int64(sx), np.int64(sz), m, ds, dc, ds, dc)
        w = self.w0[beam] + m * self.du[beam]
        e_near, e_far = self.offsets[beam]
        inside = ((np.int64(self.zf) << 15) + w) >> 4
        far = (self.zf + r - e_far) << 11
        near = (self.zf - r + e_near) << 11
        value = np.where(side > 0, far, np.where(side < 0, near, inside))
        slope = np.where(side > 0, r1, np.where(side < 0, -r1, self.du[beam] >> 6))
        bend = np.where(side > 0, r2, np.where(side < 0, -r2, 0))
        return value, slope, bend


def split_anchors(c):
    """Anchors that put a span boundary at index c, every span an aligned power of two."""
    points = {0, TILE}
    for j in range(7):
        points.add((c >> j) << j)
        points.add(min(-((-c) >> j) << j, TILE))
    return points


def zone_anchors(crossings):
    """Anchors of a block whose beam changes branch between index c - 1 and c."""
    points = set(focus.NORMAL_ANCHORS)
    for c in crossings:
        points |= split_anchors(c - 1) | split_anchors(c)
    return tuple(sorted(points))


def zone_crossings(plan, beam, tiles):
    """Local indices c in 1..64 of every tile where output c has another branch than c - 1."""
    if plan.ev.edges == "tile":
        return {}
    m = plan.ev.n0 + np.arange(tiles * TILE + 1, dtype=np.int64)
    side = plan.branch(beam, m)
    change = np.nonzero(side[1:] != side[:-1])[0] + 1
    out = {}
    for n in change:
        tile = min((n - 1) // TILE, tiles - 1)
        out.setdefault(int(tile), []).append(int(n - TILE * tile))
    return out


def line_raw(plan, beam, elements, split=True):
    """Rounded, unclamped delays of a line, and the blocks that took zone anchors.

    Every anchor is evaluated with the branch of its own block, so an anchor
    at index 64 continues the branch of the block that ends there. With split
    set, a block in which the beam changes branch between outputs gets anchors
    on both sides of the change.
    """
    ev = plan.ev
    elements = np.asarray(elements)
    tiles = (ev.count + TILE - 1) // TILE
    raw = np.zeros((len(elements), tiles * TILE), dtype=np.int64)

    # Normal anchors of every block
    tile_of = np.repeat(np.arange(tiles), len(focus.NORMAL_ANCHORS))
    m = ev.n0 + TILE * tile_of + np.tile(np.array(focus.NORMAL_ANCHORS), tiles)
    plan.side = plan.branch(beam, m, tile_of)
    data = plan.anchor(beam, elements, m)
    spans = len(focus.NORMAL_ANCHORS) - 1
    count = len(focus.NORMAL_ANCHORS)
    starts = np.array([TILE * k + focus.NORMAL_ANCHORS[j]
                       for k in range(tiles) for j in range(spans)])
    lengths = np.tile(np.diff(focus.NORMAL_ANCHORS), tiles)
    firsts = np.array([count * k + j for k in range(tiles) for j in range(spans)])
    focus._spans(raw, data, starts, lengths, firsts)

    # Blocks of near pairs, and with split every pair of a zone block
    codes = plan.block_codes(beam, elements, tiles)
    crossings = zone_crossings(plan, beam, tiles) if split else {}
    special = {(int(r), int(k)) for r, k in zip(*np.nonzero(codes != focus.FAR))}
    special |= {(r, k) for k in crossings for r in range(len(elements))}
    if special:
        sets = []
        for row, tile in sorted(special):
            local = set(zone_anchors(crossings[tile])) if tile in crossings else set()
            if codes[row, tile] != focus.FAR:
                local |= set(focus.anchors_for(int(codes[row, tile])))
            sets.append((row, tile, sorted(local)))
        m, which, tile_of, starts, lengths, firsts, rows = focus.block_spans(ev.n0, sets)
        plan.side = plan.branch(beam, m, tile_of)
        data = plan.anchor_at(beam, elements[which], m)
        focus._spans(raw, data, starts, lengths, firsts, rows)
    plan.side = None
    return raw[:, :ev.count], crossings


def clamp_actions(raw, keep):
    """Outputs of counted pairs where the step clamp changes the delay."""
    y = focus.clamp_line(raw)
    step = raw[:, 1:] - y[:, :-1]
    return int(np.count_nonzero(((step < 0) | (step > 16)) & keep[:, 1:]))


# Bit-exact transmit weight


def transmit_window(kind):
    """256 entries over |u| from 0 to 1, falling to zero at |u| = 1."""
    x = np.arange(256) / 256.0
    if kind == "hann":
        v = 0.5 * (1.0 + np.cos(np.pi * x))
    else:
        v = np.where(x < 0.5, 1.0, 0.5 * (1.0 + np.cos(np.pi * (x - 0.5) / 0.5)))
    return np.round(65535 * v).astype(np.int64)


def window_exact(kind, u):
    u = np.minimum(np.abs(u), 1.0)
    if kind == "hann":
        return 0.5 * (1.0 + np.cos(np.pi * u))
    return np.where(u < 0.5, 1.0, 0.5 * (1.0 + np.cos(np.pi * (u - 0.5) / 0.5)))


def normalize(value, scaled):
    """Shift both so that value has 18 significant bits, as the aperture reciprocal does."""
    e = max(value, 1).bit_length()
    if e >= 18:
        return max(value, 1) >> (e - 18), [v >> (e - 18) for v in scaled]
    return max(value, 1) << (18 - e), [v << (18 - e) for v in scaled]


def weight_anchor(plan, beam, m, table):
    """Transmit weight of a beam at depth index m, 16 bits."""
    ev = plan.ev
    s = ev.scale
    w = plan.w0[beam] + m * plan.du[beam]
    h = plan.c0[beam] + m * plan.dv[beam]
    half = max(16 * int(apod.conv(ev.tx_min, s)), (int(ev.tx_slope) * (abs(w) >> 15)) >> 15)
    depth = max(((plan.zf << 15) + w) >> 15, 0)
    spacing = 16 * int(apod.conv(ev.spacing, s)) + ((int(ev.growth) * depth) >> GROWTH_FRAC)
    width = min(half, (ev.lines * spacing) >> 1)
    mw, (hn, sn) = normalize(width, [abs(h) >> 15, spacing])
    y = apod.DIVIDEND // mw

    # Window over |u|, zero from |u| = 1 on
    p = (hn * y) >> 11
    if p >= 1 << 24:
        window = 0
    else:
        k, f = p >> 16, p & 0xFFFF
        nxt = int(table[k + 1]) if k < 255 else 0
        window = int(table[k]) + (((nxt - int(table[k])) * f + (1 << 15)) >> 16)

    # Sum factor Delta / width, between 2/M and one
    factor = min(max((sn * y) >> 19, (2 * WEIGHT_ONE) // ev.lines), WEIGHT_ONE)
    return (window * factor + (1 << 15)) >> 16


def weight_line(plan, beam, table):
    """Stepped transmit weight at every output of a line, and the per-block beam mask."""
    ev = plan.ev
    tiles = (ev.count + TILE - 1) // TILE
    out = np.zeros(tiles * TILE, dtype=np.int64)
    live = np.zeros(tiles, dtype=bool)
    for tile in range(tiles):
        r0 = ev.n0 + TILE * tile
        anchors = [weight_anchor(plan, beam, r0 + a, table) for a in (0, 32, 64)]
        live[tile] = any(anchors)
        for i in range(TILE):
            out[TILE * tile + i] = apod.stepped(anchors, i)
    return out[:ev.count], live


# Study geometries


def _tx_axis(angle_deg, x_mm=0.0, z_mm=0.0):
    a = math.radians(angle_deg)
    return dict(tx_sin=geo.to_dir(math.sin(a)), tx_cos=geo.to_dir(math.cos(a)),
                tx_x=geo.to_pos(x_mm), tx_z=geo.to_pos(z_mm))


def _unsigned(mm):
    return int(round(mm * 4096))


def zone_rule(lines, spacing_mm, slope, focal_mm):
    """Z = M Delta / (2 k), at most z_f: the zone ends where the cone covers the event."""
    return min(lines * spacing_mm / (2.0 * slope), focal_mm)


def _rtb(name, fs, c, array, beams, focal, fnumber_tx, spacing, lines, zone=None,
         growth=0.0, rx_fnumber=1.5, **extra):
    slope = 1.0 / (2.0 * fnumber_tx)
    wavelength = c / CENTRE_HZ * 1000.0
    spacing_focal = spacing + growth * focal
    z = zone_rule(lines, spacing_focal, slope, focal) if zone is None else zone
    scale = geo.to_scale(fs, c)
    depth = max(2.0 * focal, focal + 20.0)
    count = min(16384, int(2 * depth * fs / (c * 1000.0)))
    fields = dict(tx_model=TX_VIRTUAL, scale=scale, n0=0, count=count, focal=_unsigned(focal),
                  zone=_unsigned(z), tx_slope=int(round(slope * 32768)),
                  tx_min=_unsigned(wavelength * fnumber_tx), spacing=_unsigned(spacing),
                  growth=int(round(growth * (1 << GROWTH_FRAC))), lines=lines,
                  slope=int(round(32768 / (2 * rx_fnumber))),
                  accept_cos=geo.to_dir(math.cos(math.radians(45))), ap_min=geo.to_pos(1.0),
                  sound=float(c))
    fields.update(array)
    fields.update(beams)
    fields.update(extra)
    return name, Event(**fields)


def _linear_lines(axis_mm, picks, spacing, angle_deg=0.0):
    a = math.cos(math.radians(angle_deg))
    return geo.beams_linear(axis_mm + np.asarray(picks) * spacing / a, angle_deg)


def _phased_lines(axis_deg, picks, step_deg):
    return geo.beams_sector(axis_deg + np.asarray(picks) * step_deg)


def _convex_lines(axis_deg, picks, step_deg, radius):
    return geo.beams_convex(axis_deg + np.asarray(picks) * step_deg, radius)


# Line offsets in units of the line spacing, out to the edge of an event of 32 lines
OUTER = np.array([-15.5, -11.5, -7.5, -3.5, -0.5, 2.5, 6.5, 15.5])
INNER = np.array([-7.5, -5.5, -3.5, -1.5, 0.5, 2.5, 4.5, 7.5])


def geometries(quick=False):
    lin = geo.linear_array(128, 0.3)
    pha = geo.linear_array(64, 0.2)
    radius = 40.0
    cvx = geo.convex_array(128, 0.5, radius)
    step_cvx = math.degrees(0.25 / radius)
    cases = []

    def linear(name, fs, c, focal, fnum, lines, picks, angle=0.0, **kw):
        x0 = 1.35
        beams = _linear_lines(x0, picks, 0.3, angle)
        cases.append(_rtb(name, fs, c, lin, beams, focal, fnum, 0.3, lines,
                          **_tx_axis(angle, x0), **kw))

    def phased(name, fs, c, focal, fnum, lines, picks, angle=0.0, **kw):
        step = 0.5
        beams = _phased_lines(angle, picks, step)
        cases.append(_rtb(name, fs, c, pha, beams, focal, fnum, 0.0, lines,
                          growth=math.radians(step), **_tx_axis(angle), **kw))

    def convex(name, fs, c, focal, fnum, lines, picks, angle=0.0, **kw):
        beams = _convex_lines(angle, picks, step_cvx, radius)
        a = math.radians(angle)
        axis = _tx_axis(angle, radius * math.sin(a), radius * (math.cos(a) - 1.0))
        cases.append(_rtb(name, fs, c, cvx, beams, focal, fnum, 0.25, lines,
                          growth=math.radians(step_cvx), **axis, **kw))

    table = (
        (linear, "linear, focus 10, 32 lines, 60 MSPS, c 1350", 60e6, 1350, 10.0, 1.0, 32, {}),
        (linear, "linear, focus 30, 32 lines, 40 MSPS, c 1540", 40e6, 1540, 30.0, 1.5, 32, {}),
        (linear, "linear, focus 60, 32 lines, 10 MSPS, c 1700", 10e6, 1700, 60.0, 2.0, 32, {}),
        (linear, "linear, focus 30, 16 lines, 60 MSPS, c 1350", 60e6, 1350, 30.0, 1.5, 16, {}),
        (linear, "linear 15 deg, focus 30, 16 lines, 20 MSPS", 20e6, 1700, 30.0, 1.5, 16,
         dict(angle=15.0)),
        (linear, "linear, focus 30, Z 0.5 mm, 60 MSPS, c 1350", 60e6, 1350, 30.0, 1.5, 32,
         dict(zone=0.5)),
        (phased, "phased, focus 10, 32 lines, 10 MSPS, c 1350", 10e6, 1350, 10.0, 0.8, 32, {}),
        (phased, "phased 30 deg, focus 30, 32 lines, 60 MSPS", 60e6, 1700, 30.0, 2.3, 32,
         dict(angle=30.0)),
        (phased, "phased -20 deg, focus 60, 16 lines, 30 MSPS", 30e6, 1540, 60.0, 4.0, 16,
         dict(angle=-20.0)),
        (phased, "phased, focus 30, Z = z_f, 40 MSPS, c 1350", 40e6, 1350, 30.0, 2.3, 32,
         dict(zone=30.0)),
        (convex, "convex, focus 10, 32 lines, 20 MSPS, c 1540", 20e6, 1540, 10.0, 1.0, 32, {}),
        (convex, "convex, focus 30, 32 lines, 60 MSPS, c 1350", 60e6, 1350, 30.0, 1.5, 32, {}),
        (convex, "convex 10 deg, focus 60, 16 lines, 40 MSPS", 40e6, 1700, 60.0, 2.0, 16,
         dict(angle=10.0)),
        (convex, "convex, focus 30, Z 1 mm, 10 MSPS, c 1700", 10e6, 1700, 30.0, 1.5, 16,
         dict(zone=1.0)))
    for make, name, fs, c, focal, fnum, lines, extra in table:
        make(name, fs, c, focal, fnum, lines, OUTER if lines == 32 else INNER, **extra)
    if quick:
        for _, ev in cases:
            ev.count = min(ev.count, 4096)
    return cases


# Study parts


MODES = (("tile", "tile", False), ("exact", "exact", False), ("split", "exact", True))


def accuracy(cases):
    """Delay accuracy with zone edges on tile edges, and with exact edges with and without split."""
    rows = []
    for name, ev in cases:
        elements = np.arange(ev.elements)
        outputs = np.arange(ev.count)
        keeps = [geo.active(ev, beam, outputs) & transmit_active(ev, beam, outputs)[None, :]
                 for beam in range(ev.beams)]
        result = {}
        for mode, edges, split in MODES:
            ev.edges = edges
            plan = Plan(ev)
            t = dict(count=0, equal=0, over=0, worst=0, clamp=0, ref_clamp=0, slope=0.0,
                     zone_blocks=0, zone_anchors=0, hold=0.0)
            for beam in range(ev.beams):
                keep = keeps[beam]
                ref = reference(ev, beam, outputs)
                raw, crossings = line_raw(plan, beam, elements, split)
                diff = np.abs(focus.clamp_line(raw) - ref)
                t["count"] += int(np.count_nonzero(keep))
                t["equal"] += int(np.count_nonzero((diff == 0) & keep))
                t["over"] += int(np.count_nonzero((diff > 1) & keep))
                if np.any(keep):
                    t["worst"] = max(t["worst"], int(diff[keep].max()))
                t["clamp"] += clamp_actions(raw, keep)
                step = ref[:, 1:] - ref[:, :-1]
                t["ref_clamp"] += int(np.count_nonzero(((step < 0) | (step > 16)) & keep[:, 1:]))
                tx = exact_transmit(ev, beam, outputs)
                t["slope"] = max(t["slope"], float(np.max(np.diff(tx)) / 0.5))
                first = ref[:, :min(ev.count, TILE)] / 16.0
                ends = np.maximum(first[:, 0], first[:, -1])
                t["hold"] = max(t["hold"], float(np.max(first.max(axis=1) - ends)))
                t["zone_blocks"] += len(crossings)
                for cs in crossings.values():
                    t["zone_anchors"] = max(t["zone_anchors"], len(zone_anchors(cs)))
            t["percent"] = 100.0 * t["equal"] / max(t["count"], 1)
            result[mode] = t
        ev.edges = "tile"
        rows.append((name, ev, result))
    return rows


def departure(cases):
    """Largest e of the lines with transmit weight outside the zone, and the in-zone departure."""
    rows = []
    for name, ev in cases:
        outputs = np.arange(ev.count)
        e_max = inside_max = 0.0
        for beam in range(ev.beams):
            live = transmit_active(ev, beam, outputs)
            w, _, _ = exact_frame(ev, beam, outputs)
            near, far = exact_branches(ev, beam, outputs, w)
            _, (e_near, e_far) = exact_edges(ev, beam)
            if np.any(live & near):
                e_max = max(e_max, e_near)
            if np.any(live & far):
                e_max = max(e_max, e_far)
            ideal = exact_transmit(ev, beam, outputs, True)
            dev = np.abs(exact_transmit(ev, beam, outputs) - ideal)
            pick = live & ~near & ~far
            if np.any(pick):
                inside_max = max(inside_max, float(dev[pick].max()))
        rows.append((name, ev, e_max, inside_max))
    return rows


def spread_event(ev, units=8):
    """Largest window spread of each pass, in and out of the focal zone.

    Returns the spread over the beams with transmit weight in the block, the
    same over every beam, and the spread of the receive distances alone.
    """
    outputs = np.arange(ev.count)
    tiles = (ev.count + TILE - 1) // TILE
    zone = ev.samples_per_mm() * ev.zone / 4096.0
    worst = dict()
    for first in range(0, ev.beams, units):
        beams = range(first, min(first + units, ev.beams))
        w, _, _ = exact_frame(ev, first, outputs)
        inside = np.abs(w) <= zone
        big = np.iinfo(np.int64).max
        lo = {k: np.full((ev.elements, ev.count), big) for k in ("masked", "all", "receive")}
        hi = {k: np.full((ev.elements, ev.count), -big) for k in lo}
        for beam in beams:
            whole = np.floor(exact_delay(ev, beam, outputs)).astype(np.int64)
            receive = np.floor(geo.receive_distance(ev, beam, outputs)).astype(np.int64)
            act = geo.active(ev, beam, np.arange(tiles * TILE + 1))
            pair = np.zeros((ev.elements, tiles), dtype=bool)
            for tile in range(tiles):
                pair[:, tile] = act[:, TILE * tile:TILE * tile + TILE + 1].any(axis=1)
            anchors = TILE * np.arange(tiles)[:, None] + np.array([0, 32, 64])[None, :]
            live = transmit_active(ev, beam, anchors.ravel()).reshape(tiles, 3).any(axis=1)
            for key, on, value in (("masked", pair & live[None, :], whole), ("all", pair, whole),
                                   ("receive", pair & live[None, :], receive)):
                on = np.repeat(on, TILE, axis=1)[:, :ev.count]
                lo[key] = np.where(on, np.minimum(lo[key], value), lo[key])
                hi[key] = np.where(on, np.maximum(hi[key], value), hi[key])
        for key in lo:
            some = hi[key] >= lo[key]
            spread = np.where(some, hi[key] - lo[key], 0).max(axis=0)
            for region, pick in (("zone", inside), ("outside", ~inside)):
                if np.any(pick):
                    name = (key, region)
                    worst[name] = max(worst.get(name, 0), int(spread[pick].max()))
    return worst


def spread_cases():
    """Events over the transmit beam, lines on a 0.3 mm or 0.5 degree grid."""
    lin = geo.linear_array(128, 0.3)
    pha = geo.linear_array(64, 0.2)
    cases = []
    for lines, units, fs, c, focal, rx, zone in ((16, 8, 60e6, 1540, 30.0, 1.5, None),
                                                 (16, 8, 60e6, 1540, 30.0, 1.5, 3.0),
                                                 (16, 8, 60e6, 1350, 30.0, 1.0, None),
                                                 (16, 8, 30e6, 1540, 30.0, 1.5, None),
                                                 (16, 8, 30e6, 1540, 30.0, 1.5, 3.0),
                                                 (32, 8, 60e6, 1350, 30.0, 2.0, None),
                                                 (16, 8, 60e6, 1350, 10.0, 1.5, None),
                                                 (16, 4, 60e6, 1540, 30.0, 1.5, None),
                                                 (16, 4, 60e6, 1350, 10.0, 1.0, None)):
        picks = np.arange(lines) - (lines - 1) / 2.0
        beams = _linear_lines(0.0, picks, 0.3)
        label = (f"linear, {lines} lines, P {lines // units}, focus {focal:.0f},"
                 f" {fs / 1e6:.0f} MSPS, c {c}, f# {rx}")
        if zone:
            label += f", Z {zone:.0f}"
        cases.append((units, _rtb(label, fs, c, lin, beams, focal, 1.5, 0.3, lines, zone=zone,
                                  rx_fnumber=rx, **_tx_axis(0.0))))
    picks = np.arange(16) - 7.5
    cases.append((8, _rtb("phased, 16 lines at 0.5 deg, P 2, focus 30, 60 MSPS, c 1350, f# 1.5",
                          60e6, 1350, pha, _phased_lines(0.0, picks, 0.5), 30.0, 2.3, 0.0, 16,
                          growth=math.radians(0.5), **_tx_axis(0.0))))
    return cases


# Spread at the rated channel counts


CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"
RATED_FRAMES = ("top_rate_rtb_*.case", "top_rtb_rate_short_*.case")
BUILDS = dict(large=(16, 8), small=(8, 4))
AFE_HZ = 480e6

# Case keys that set no geometry, and the keys read here
FRAME_ONLY = {"name", "seed", "builds", "rtb_frame", "rtb_frames", "rated", "hold", "fire_gap",
              "axi_latency", "axi_latency_min", "capture_length", "min_active", "min_utilization"}
GEOMETRY = {"channels", "lines_per_event", "rtb_lines", "rtb_step", "array", "pitch", "line_angle",
            "line_spacing", "spacing_growth", "focus", "zone", "tx_slope", "focal_width",
            "f_number", "aperture_min", "sound_speed", "cycles", "start", "count"}


def example_cases():
    """16 lines at 0.3 mm, focus 30 mm, 60 MSPS, at 64 channels (large) and 16 (small)."""
    beams = _linear_lines(0.0, np.arange(16) - 7.5, 0.3)
    cases = []
    for build, channels, c, zone in (("large", 64, 1540, None), ("large", 64, 1350, None),
                                     ("large", 64, 1540, 30.0), ("small", 16, 1540, None)):
        units = BUILDS[build][1]
        label = f"{build}, {channels} x 16, P {16 // units}, focus 30, 60 MSPS, c {c}, f# 1.5"
        if zone:
            label += ", Z = z_f"
        cases.append((units, _rtb(label, 60e6, c, geo.linear_array(channels, 0.3), beams, 30.0, 1.5,
                                  0.3, 16, zone=zone, **_tx_axis(0.0))))
    return cases


def read_frame(path, build):
    """Keys of a case file as the harness reads them on one build, None if it skips the build."""
    keys = dict()
    for line in path.read_text().splitlines():
        key, equals, value = line.split("#", 1)[0].partition("=")
        if equals:
            keys[key.strip()] = value.strip()
        elif key.strip():
            raise ValueError(f"{path.name}: no key in '{key.strip()}'")
    if keys.get("builds", "both") not in ("both", build):
        return None
    chosen = {k: v for k, v in keys.items() if not k.startswith(("large.", "small."))}
    chosen.update((k[len(build) + 1:], v) for k, v in keys.items() if k.startswith(build + "."))
    unknown = sorted(set(chosen) - FRAME_ONLY - GEOMETRY)
    missing = [k for k in ("rtb_frame", "sound_speed") if chosen.get(k, "0") == "0"]
    if unknown or missing:
        raise ValueError(f"{path.name}: keys not modelled {', '.join(unknown) or 'none'},"
                         f" missing {', '.join(missing) or 'none'}")
    return chosen


def _unit_direction(angle):
    """Rounded to nearest, then the larger part moved toward zero until the length is at most one."""
    part = [geo.to_dir(math.sin(angle)), geo.to_dir(math.cos(angle))]
    while part[0] ** 2 + part[1] ** 2 > 1 << 30:
        larger = 0 if abs(part[0]) > abs(part[1]) else 1
        part[larger] -= 1 if part[larger] > 0 else -1
    return part


def frame_events(keys, build):
    """Events of an RTB frame with the header and line fields that the harness writes."""
    lanes, units = BUILDS[build]

    def number(key, default):
        return float(keys.get(key, default))

    def integer(key, default):
        return int(keys.get(key, str(default)), 0)

    kind = keys.get("array", "linear")
    if kind not in ("linear", "phased"):
        raise ValueError(f"{kind} array")
    phased = kind == "phased"
    channels = max(1, integer("channels", 16) // lanes) * lanes
    width = integer("lines_per_event", 16)
    total = integer("rtb_lines", 32)
    step = integer("rtb_step", 1)
    fs = AFE_HZ / integer("cycles", 16)
    c = float(keys["sound_speed"])
    angle_step = math.radians(number("line_angle", 0.5))
    spacing = number("line_spacing", 0.0 if phased else 0.3)
    growth = number("spacing_growth", angle_step if phased else 0.0)
    focal = number("focus", 30.0)
    slope = number("tx_slope", 1 / 3)
    focal_spacing = spacing + growth * focal
    zone = number("zone", zone_rule(width, focal_spacing, slope, focal))
    fields = dict(tx_model=TX_VIRTUAL, scale=geo.to_scale(fs, c), n0=integer("start", 0),
                  count=integer("count", 256), focal=_unsigned(focal), zone=_unsigned(zone),
                  tx_slope=int(round(slope * 32768)),
                  tx_min=_unsigned(number("focal_width", 1.5 * focal_spacing)),
                  spacing=_unsigned(spacing), growth=int(round(growth * (1 << GROWTH_FRAC))),
                  lines=width, slope=int(round(32768 / (2 * number("f_number", 1.5)))),
                  ap_min=geo.to_pos(number("aperture_min", 1.0)), sound=c,
                  **geo.linear_array(channels, number("pitch", 0.2 if phased else 0.3)))

    def line_at(place):
        angle = place * angle_step if phased else 0.0
        return (*_unit_direction(angle), geo.to_pos(0.0 if phased else place * spacing))

    events = []
    middle = (total - 1) / 2.0
    zero = np.zeros(width, dtype=np.int64)
    for first in range(0, total - width + 1, step):
        lines = np.array([line_at(first + b - middle) for b in range(width)], dtype=np.int64)
        tx_sin, tx_cos, tx_x = line_at(first + (width - 1) / 2.0 - middle)
        events.append(Event(tx_sin=tx_sin, tx_cos=tx_cos, tx_x=tx_x, beam_x=lines[:, 2], beam_z=zero,
                            beam_sin=lines[:, 0], beam_cos=lines[:, 1], beam_ap=lines[:, 2],
                            beam_drift=zero, **fields))
    return channels, width, units, fs, zone, events


def rated_rows():
    """Worst spread over the events of every rated RTB frame, on each build that runs it."""
    rows = []
    paths = sorted(p for pattern in RATED_FRAMES for p in CASES.glob(pattern))
    for path in paths:
        for build in BUILDS:
            try:
                keys = read_frame(path, build)
                if keys is None:
                    continue
                channels, width, units, fs, zone, events = frame_events(keys, build)
            except (ValueError, KeyError) as error:
                rows.append((path.stem, build, None, str(error)))
                continue
            worst, at = dict(), dict()
            for index, ev in enumerate(events):
                for key, value in spread_event(ev, units).items():
                    if value > worst.get(key, -1):
                        worst[key], at[key] = value, index
            shape = (channels, width, -(-width // units), fs, zone, len(events))
            rows.append((path.stem, build, shape, (worst, at)))
    return rows


def _columns(spread):
    keys = [(kind, region) for region in ("zone", "outside") for kind in ("masked", "all", "receive")]
    return " ".join(f"{spread[k]:5d}" if k in spread else f"{'-':>5s}" for k in keys)


# Transmit weight sum over a frame


def frame_sum(lines, spacing, growth, focal, slope, tx_min, kind, cap, depths, sector=False):
    """Sum of the weights of the M events that form one interior image line, per depth.

    Events step by one line, so every interior line sees the same offsets from
    the transmit axes and the sum varies with depth only.
    """
    total = np.zeros_like(depths)
    for n in range(lines):
        shift = n - (lines - 1) / 2.0
        if sector:
            axial = depths * np.cos(shift * growth)
            lateral = depths * np.sin(shift * growth)
        else:
            axial = depths
            lateral = shift * spacing
        half = np.maximum(tx_min, slope * np.abs(axial - focal))
        delta = spacing + growth * axial
        limit = lines * delta / 2.0
        factor = delta / np.minimum(np.maximum(half, delta), limit)
        width = np.minimum(half, limit) if cap == "capped" else half
        if cap == "uncapped":
            factor = np.minimum(1.0, delta / half)
        total += window_exact(kind, lateral / width) * factor
    return total


SCANS = (dict(spacing=0.3, growth=0.0, focal=30.0, slope=1 / 3.0, tx_min=0.46),
         dict(spacing=0.3, growth=0.0, focal=10.0, slope=0.5, tx_min=0.31),
         dict(spacing=0.0, growth=math.radians(0.5), focal=60.0, slope=0.16, tx_min=0.96,
              sector=True))


def _depths(focal):
    return np.linspace(3.0, 2.0 * focal + 20.0, 3000)


def ripple_rows():
    """Smallest and largest sum over the scans, per build, M, window and factor."""
    rows = []
    for build, lines in (("large", 16), ("large", 32), ("small", 8), ("small", 16)):
        for kind in ("hann", "tukey"):
            for cap in ("plan", "capped"):
                sums = np.concatenate([frame_sum(lines, kind=kind, cap=cap,
                                                 depths=_depths(g["focal"]), **g) for g in SCANS])
                rows.append((build, lines, kind, cap, float(sums.min()), float(sums.max())))
    return rows


def ripple_sweep():
    """Hann with the capped width, focal widths of 1.25 to 3 line spacings, k of 0.15 to 0.6."""
    lo, hi = np.inf, 0.0
    for lines in (8, 16, 32):
        for focal in (10.0, 30.0, 60.0):
            for slope in (0.15, 0.25, 0.35, 0.5, 0.6):
                for ratio in (1.25, 1.5, 2.0, 3.0):
                    for sector in (False, True):
                        spacing, growth = (0.0, math.radians(0.5)) if sector else (0.3, 0.0)
                        width = ratio * (spacing + growth * focal)
                        v = frame_sum(lines, spacing, growth, focal, slope, width, "hann",
                                      "capped", _depths(focal), sector)
                        lo, hi = min(lo, float(v.min())), max(hi, float(v.max()))
    return lo, hi


def weight_error(cases):
    """Bit-exact stepped transmit weight against double precision, stepped and at every output."""
    same = every = 0.0
    mask_miss = 0
    for name, ev in cases:
        plan = Plan(ev)
        outputs = np.arange(ev.count)
        tiles = (ev.count + TILE - 1) // TILE
        block = outputs // TILE
        local = outputs % TILE
        anchors = TILE * np.arange(tiles)[:, None] + np.array([0, 32, 64])[None, :]
        for kind in ("hann", "tukey"):
            table = transmit_window(kind)
            for beam in range(ev.beams):
                got, live = weight_line(plan, beam, table)
                u, factor = exact_weight(ev, beam, outputs)
                want = 65535.0 * window_exact(kind, u) * factor
                ua, fa = exact_weight(ev, beam, anchors.ravel())
                wa = (65535.0 * window_exact(kind, ua) * fa).reshape(tiles, 3)[block]
                first = np.where(local <= 32, wa[:, 0], wa[:, 1])
                second = np.where(local <= 32, wa[:, 1], wa[:, 2])
                frac = np.where(local <= 32, local, local - 32) / 32.0
                stepped = first + (second - first) * frac
                same = max(same, float(np.max(np.abs(got - stepped))))
                every = max(every, float(np.max(np.abs(got - want))))
                mask_miss += int(np.count_nonzero((got > 0) & ~live[block]))
    return same, every, mask_miss


def uncapped_sum():
    """Sum with the factor min(1, Delta/hw) and no cap, 16 lines, at a half-width of 12.5 mm."""
    depths = np.array([30.0 + 12.5 * 3.0])
    return float(frame_sum(16, 0.3, 0.0, 30.0, 1 / 3.0, 0.46, "hann", "uncapped", depths)[0])


def pool_budget(lanes=16, units=8):
    pairs = lanes * units
    base = 3 * pairs + units * 3
    return base, units * 64


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--quick", action="store_true", help="lines of at most 4,096 outputs")
    args = parser.parse_args()
    start = time.time()
    ok = True

    cases = geometries(args.quick)
    print("delay accuracy of model 3 over the pairs with receive and transmit weight")
    print(f"{'':56s} {'zone edges on tile edges':>38s}  {'exact edges':>10s} {'zone anchors':>17s}")
    print(f"{'geometry':48s} {'Z mm':>5s} {'counted':>9s} {'equal %':>8s} {'>1':>3s} {'clamp':>5s}"
          f" {'ref':>3s} {'slope':>6s} {'equal %':>8s} {'>1':>5s} {'equal %':>8s} {'>1':>3s}"
          f" {'blk':>3s} {'anc':>3s} {'hold':>5s}")
    grand = dict(count=0, equal=0, over=0)
    extra = 0
    for name, ev, result in accuracy(cases):
        t, plain, split = result["tile"], result["exact"], result["split"]
        print(f"{name:48s} {ev.zone / 4096:5.2f} {t['count']:9d} {t['percent']:8.3f} {t['over']:3d}"
              f" {t['clamp']:5d} {t['ref_clamp']:3d} {t['slope']:6.4f} {plain['percent']:8.3f}"
              f" {plain['over']:5d} {split['percent']:8.3f} {split['over']:3d}"
              f" {split['zone_blocks']:3d} {split['zone_anchors']:3d} {t['hold']:5.2f}")
        for r in (t, split):
            if r["percent"] < ACCURACY or r["over"] or r["clamp"] or r["ref_clamp"]:
                ok = False
            if r["slope"] > 1.0 or r["hold"] > 0:
                ok = False
        for key in grand:
            grand[key] += t[key]
        extra = max(extra, split["zone_anchors"] - len(focus.NORMAL_ANCHORS))
    eq = 100.0 * grand["equal"] / max(grand["count"], 1)
    print(f"{'all geometries, zone edges on tile edges':54s} {grand['count']:9d} {eq:8.3f}"
          f" {grand['over']:3d}")
    if eq < ACCURACY or grand["over"]:
        ok = False

    print()
    print("departure from an ideal virtual source, lines with transmit weight")
    print(f"{'geometry':48s} {'e max':>8s} {'e/lambda':>8s} {'in zone':>8s} {'/lambda':>8s}")
    for name, ev, e_max, inside in departure(cases):
        lam = ev.wavelength()
        print(f"{name:48s} {e_max:8.2f} {e_max / lam:8.2f} {inside:8.2f} {inside / lam:8.2f}")

    print()
    print(f"window spread of a pass, samples, limit {WINDOW_SPREAD}")
    print(f"{'geometry':68s} {'zone':>5s} {'all':>5s} {'out':>5s} {'all':>5s} {'rx':>5s}")
    for units, (name, ev) in spread_cases():
        if args.quick:
            ev.count = min(ev.count, 4096)
        sp = spread_event(ev, units)
        print(f"{name:68s} {sp[('masked', 'zone')]:5d} {sp[('all', 'zone')]:5d}"
              f" {sp[('masked', 'outside')]:5d} {sp[('all', 'outside')]:5d}"
              f" {sp[('receive', 'outside')]:5d}")

    print()
    print(f"window spread of a pass at the rated channel counts, samples, limit {WINDOW_SPREAD},"
          f" reported only")
    print(f"{'geometry':68s} {'zone':>5s} {'all':>5s} {'rx':>5s} {'out':>5s} {'all':>5s} {'rx':>5s}")
    for units, (name, ev) in example_cases():
        if args.quick:
            ev.count = min(ev.count, 4096)
        print(f"{name:68s} {_columns(spread_event(ev, units))}")

    print()
    print(f"rated RTB frames, worst pass over the frame's events (at: the first event to reach it),"
          f" fails above {WINDOW_SPREAD} in a masked column")
    print(f"{'frame':34s} {'build':5s} {'ch':>3s} {'M':>2s} {'P':>2s} {'MSPS':>4s} {'Z mm':>5s}"
          f" {'events':>6s} {'zone':>5s} {'all':>5s} {'rx':>5s} {'out':>5s} {'all':>5s} {'rx':>5s}"
          f" {'at':>3s}")
    rated = rated_rows()
    if not rated:
        print(f"no case matches {' or '.join(RATED_FRAMES)}")
        ok = False
    for name, build, shape, result in rated:
        if shape is None:
            print(f"{name:34s} {build:5s} cannot be modelled: {result}")
            ok = False
            continue
        channels, width, passes, fs, zone, events = shape
        worst, at = result
        masked = [k for k in (("masked", "zone"), ("masked", "outside")) if k in worst]
        if not masked:
            print(f"{name:34s} {build:5s} no pair in the mask")
            ok = False
            continue
        top = max(masked, key=lambda k: worst[k])
        over = worst[top] > WINDOW_SPREAD
        ok = ok and not over
        print(f"{name:34s} {build:5s} {channels:3d} {width:2d} {passes:2d} {fs / 1e6:4.0f} {zone:5.2f}"
              f" {events:6d} {_columns(worst)} {at[top]:3d} {'over' if over else 'ok'}")

    print()
    print("transmit weight sum at an interior image line over depth, worst of the three scans")
    print(f"{'build':6s} {'M':>3s} {'window':6s} {'width':7s} {'min':>6s} {'max':>6s}"
          f" {'ripple':>6s}")
    for build, lines, kind, cap, lo, hi in ripple_rows():
        print(f"{build:6s} {lines:3d} {kind:6s} {cap:7s} {lo:6.3f} {hi:6.3f} {hi / lo:6.3f}")
    lo, hi = ripple_sweep()
    print(f"Hann, capped width, focal width 1.25 to 3 spacings, k 0.15 to 0.6: min {lo:.3f},"
          f" max {hi:.3f}, ripple {hi / lo:.3f} (bound {RIPPLE_BOUND})")
    if hi / lo > RIPPLE_BOUND:
        ok = False
    print(f"factor min(1, Delta/hw) without the cap, 16 lines, hw 12.5 mm:"
          f" sum {uncapped_sum():.3f}")

    same, every, miss = weight_error(cases[:3] if args.quick else cases)
    print(f"bit-exact transmit weight against double precision: {same:.1f} LSB with the same"
          f" stepping, {every:.0f} LSB at every output, outputs with weight outside the beam mask"
          f" {miss}")
    if miss:
        ok = False

    base, capacity = pool_budget()
    lanes = 16
    print(f"pool per block, large build: {base} of {capacity} evaluations, two per beam and event"
          f" for the branch offsets")
    print(f"zone anchors instead of tile edges: up to {extra} more anchors per pair, so"
          f" {(lanes + 1) * extra} more evaluations per pool unit in a block where its beam"
          f" changes branch, against {capacity // 8 - base // 8} spare")

    print(f"elapsed {time.time() - start:.1f} s")
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1



if __name__ == "__main__":
    sys.exit(main())
