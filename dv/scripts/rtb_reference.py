"""Transmit model 3 and the transmit weight in double precision, on quantized inputs."""

import math

import numpy as np

import dwd_geometry as geo

TX_VIRTUAL = 3
TILE = 64


class Focus:
    """The model 3 fields of one event, in their descriptor formats."""

    def __init__(self, focus=0, zone=0, slope=0, lines=1, focal_width=0, spacing=0, growth=0):
        self.focus = focus
        self.zone = zone
        self.slope = slope
        self.lines = lines
        self.focal_width = focal_width
        self.spacing = spacing
        self.growth = growth

    @classmethod
    def from_header(cls, words):
        return cls(focus=words[15] & 0xFFFFF, zone=words[16] & 0xFFFFF, slope=words[17] & 0xFFFF,
                   lines=(words[17] >> 16) & 0x3F, focal_width=words[18] & 0xFFFFF,
                   spacing=words[19] & 0xFFFFF, growth=words[20] & 0xFFFFF)

    def header(self):
        return {15: self.focus, 16: self.zone, 17: self.slope | self.lines << 16, 18: self.focal_width,
                19: self.spacing, 20: self.growth}


def _mm(value):
    return np.asarray(value, dtype=np.float64) / (1 << geo.POS_FRAC)


def _unit(value):
    return np.asarray(value, dtype=np.float64) / (1 << geo.DIR_FRAC)


def axis(ev, fields):
    """Focal point F and transmit direction u in samples, u as given (slightly short)."""
    s = ev.samples_per_mm()
    u = np.array([_unit(ev.tx_sin), _unit(ev.tx_cos)])
    zf = _mm(fields.focus) * s
    focal = np.array([_mm(ev.tx_x) * s, _mm(ev.tx_z) * s]) + zf * u
    return focal, u, zf


def offsets(ev, fields, px, pz):
    """Axial offset w from the focal plane and signed lateral offset h from the axis, in samples."""
    focal, u, _ = axis(ev, fields)
    dx = np.asarray(px) - focal[0]
    dz = np.asarray(pz) - focal[1]
    return dx * u[0] + dz * u[1], dx * u[1] - dz * u[0]


def line_transmit(ev, fields, beam, outputs):
    """T of model 3 along one line, each output on the branch of its tile (zone edges on tile edges)."""
    s = ev.samples_per_mm()
    _, _, zf = axis(ev, fields)
    zone = _mm(fields.zone) * s
    outputs = np.asarray(outputs)
    px, pz = geo.points(ev, beam, outputs)
    w, h = offsets(ev, fields, px, pz)
    distance = np.hypot(w, h)

    # Tiles of the whole line: w at every tile start, from output 0
    tiles = (ev.count + TILE - 1) // TILE + 1
    starts = np.arange(tiles) * TILE
    sx, sz = geo.points(ev, beam, starts)
    ws, hs = offsets(ev, fields, sx, sz)
    near_tiles = np.flatnonzero(ws[1:] <= -zone)
    far_tiles = np.flatnonzero(ws >= zone)
    k_in = int(near_tiles[-1]) + 1 if len(near_tiles) else 0
    k_far = int(far_tiles[0]) if len(far_tiles) else tiles + 1

    # Offsets from |P - F| at the first zone tile and the first far tile
    def edge(k):
        ex, ez = geo.points(ev, beam, [TILE * k])
        ew, eh = offsets(ev, fields, ex, ez)
        return float(np.hypot(ew, eh)[0]), float(ew[0])

    radius, axial = edge(k_in)
    e_near = radius + axial
    radius, axial = edge(k_far)
    e_far = radius - axial

    tile = outputs // TILE
    return np.where(tile < k_in, zf - distance + e_near,
                    np.where(tile >= k_far, zf + distance - e_far, zf + w))


def point_transmit(ev, fields, px, pz):
    """T of model 3 at arbitrary points with the zone edges at exactly +-Z, continuous across them."""
    s = ev.samples_per_mm()
    _, _, zf = axis(ev, fields)
    zone = _mm(fields.zone) * s
    w, h = offsets(ev, fields, px, pz)
    distance = np.hypot(w, h)
    edge = np.hypot(zone, h) - zone
    return np.where(w < -zone, zf - distance + edge, np.where(w > zone, zf + distance - edge, zf + w))


def line_delay(ev, fields, beam, outputs):
    """Exact delay in input samples of a model 3 line, shape (elements, outputs)."""
    r = geo.receive_distance(ev, beam, outputs)
    t = line_transmit(ev, fields, beam, outputs)
    return r + t[None, :] + ev.adjust / 16.0 - ev.offset


def window(kind, u):
    """Transmit window over |u|, zero from 1 on."""
    u = np.abs(np.asarray(u, dtype=np.float64))
    if kind == "hann":
        value = np.cos(0.5 * math.pi * u) ** 2
    elif kind == "rect":
        value = np.ones_like(u)
    elif kind == "tukey":
        value = np.where(u <= 0.5, 1.0, np.cos(math.pi * (u - 0.5)) ** 2)
    else:
        raise ValueError(f"unknown transmit window {kind}")
    return np.where(u < 1.0, value, 0.0)


def window_table(kind):
    return np.round(65535 * window(kind, np.arange(256) / 256.0)).astype(np.int64)


def weight_at(ev, fields, px, pz, kind="hann"):
    """Transmit weight at points, without quantization or stepping between anchors."""
    s = ev.samples_per_mm()
    _, _, zf = axis(ev, fields)
    w, h = offsets(ev, fields, px, pz)
    lines = max(fields.lines, 1)
    half = np.maximum(_mm(fields.focal_width) * s, fields.slope / 32768.0 * np.abs(w))
    depth = np.maximum(zf + w, 0.0)
    spacing = _mm(fields.spacing) * s + fields.growth / float(1 << 20) * depth
    width = np.maximum(np.minimum(half, lines * spacing / 2.0), 1e-9)
    factor = np.minimum(np.maximum(spacing / width, 2.0 / lines), 1.0)
    return window(kind, h / width) * factor


def line_weight(ev, fields, beam, outputs, kind="hann"):
    px, pz = geo.points(ev, beam, outputs)
    return weight_at(ev, fields, px, pz, kind)


def ripple(sums):
    """Largest over smallest of positive weight sums."""
    sums = np.asarray(sums, dtype=np.float64)
    if sums.size == 0 or np.min(sums) <= 0:
        return math.inf
    return float(np.max(sums) / np.min(sums))
