"""Exact receive geometry of Dwight-DAS in double precision, on quantized inputs."""

import math

import numpy as np

TX_PLANE = 0
TX_FOCUSED = 1
TX_DIVERGING = 2

POS_FRAC = 12
DIR_FRAC = 15
SCALE_FRAC = 20
DELAY_MAX = (1 << 20) - 1


def to_pos(mm):
    """Millimetres to signed Q7.12, as written into descriptors and tables."""
    return int(np.clip(np.round(np.asarray(mm) * (1 << POS_FRAC)), -(1 << 19), (1 << 19) - 1))


def to_dir(value):
    return int(np.clip(np.round(value * (1 << DIR_FRAC)), -32768, 32767))


def to_scale(fs_hz, c_m_s):
    """fs/c in samples per millimetre, unsigned Q6.20."""
    return int(round(fs_hz / (c_m_s * 1000.0) * (1 << SCALE_FRAC)))


class Event:
    """One event with every geometry input already quantized.

    Positions are integers in Q7.12 mm, directions integers in Q1.15, the
    scale an integer in Q6.20. Element arrays are indexed by channel, beam
    arrays by beam.
    """

    def __init__(self, **fields):
        self.tx_model = TX_PLANE
        self.scale = 0
        self.tx_sin = 0
        self.tx_cos = 32767
        self.tx_x = 0
        self.tx_z = 0
        self.src_x = 0
        self.src_z = 0
        self.adjust = 0
        self.offset = 0
        self.n0 = 0
        self.count = 64
        self.hold = 0
        self.slope = 16384
        self.accept_cos = 0
        self.ap_min = 0
        self.element_x = np.zeros(0, dtype=np.int64)
        self.element_z = np.zeros(0, dtype=np.int64)
        self.element_ap = np.zeros(0, dtype=np.int64)
        self.element_sin = np.zeros(0, dtype=np.int64)
        self.element_cos = np.zeros(0, dtype=np.int64)
        self.beam_x = np.zeros(0, dtype=np.int64)
        self.beam_z = np.zeros(0, dtype=np.int64)
        self.beam_sin = np.zeros(0, dtype=np.int64)
        self.beam_cos = np.zeros(0, dtype=np.int64)
        self.beam_ap = np.zeros(0, dtype=np.int64)
        self.beam_drift = np.zeros(0, dtype=np.int64)
        for key, value in fields.items():
            if not hasattr(self, key):
                raise KeyError(key)
            setattr(self, key, value)

    @property
    def elements(self):
        return len(self.element_x)

    @property
    def beams(self):
        return len(self.beam_x)

    def samples_per_mm(self):
        return self.scale / float(1 << SCALE_FRAC)


def _mm(value):
    return np.asarray(value, dtype=np.float64) / (1 << POS_FRAC)


def _unit(value):
    return np.asarray(value, dtype=np.float64) / (1 << DIR_FRAC)


def radial(ev, outputs):
    """Radial distance t, in samples, of output n of a line."""
    return (ev.n0 + np.asarray(outputs, dtype=np.float64)) / 2.0


def points(ev, beam, outputs):
    """Sample-unit position (x, z) of the outputs of one beam: P = S*O + t*dir."""
    s = ev.samples_per_mm()
    t = radial(ev, outputs)
    px = s * _mm(ev.beam_x[beam]) + t * _unit(ev.beam_sin[beam])
    pz = s * _mm(ev.beam_z[beam]) + t * _unit(ev.beam_cos[beam])
    return px, pz


def receive_distance(ev, beam, outputs, elements=None):
    """R = |P - S*E| in samples, shape (elements, outputs)."""
    s = ev.samples_per_mm()
    if elements is None:
        elements = np.arange(ev.elements)
    px, pz = points(ev, beam, outputs)
    ex = s * _mm(ev.element_x[elements])[:, None]
    ez = s * _mm(ev.element_z[elements])[:, None]
    return np.hypot(px[None, :] - ex, pz[None, :] - ez)


def transmit_distance(ev, beam, outputs):
    """T in samples for every output of one beam."""
    s = ev.samples_per_mm()
    px, pz = points(ev, beam, outputs)
    ax = s * _mm(ev.tx_x)
    az = s * _mm(ev.tx_z)
    if ev.tx_model in (TX_PLANE, TX_FOCUSED):
        return (px - ax) * _unit(ev.tx_sin) + (pz - az) * _unit(ev.tx_cos)
    vx = s * _mm(ev.src_x)
    vz = s * _mm(ev.src_z)
    return np.hypot(px - vx, pz - vz) - math.hypot(ax - vx, az - vz)


def delay(ev, beam, outputs, elements=None):
    """Exact delay in input samples, shape (elements, outputs)."""
    r = receive_distance(ev, beam, outputs, elements)
    t = transmit_distance(ev, beam, outputs)
    return r + t[None, :] + ev.adjust / 16.0 - ev.offset


def reference(ev, beam, outputs, elements=None):
    """Reference delay in sixteenths: round half up, clamped to 20 bits."""
    d = delay(ev, beam, outputs, elements)
    q = np.floor(d * 16.0 + 0.5)
    return np.clip(q, 0, DELAY_MAX).astype(np.int64)


def active(ev, beam, outputs, elements=None):
    """Pairs inside the aperture and the acceptance angle.

    This follows the aperture rule of the apodization unit: the element's
    aperture coordinate lies within max(minimum, slope * depth) of the beam's
    aperture centre, which drifts with depth, and the element sees the point
    within the acceptance angle (cosine 0 accepts every angle).
    """
    s = ev.samples_per_mm()
    if elements is None:
        elements = np.arange(ev.elements)
    depth_mm = radial(ev, outputs) / s
    centre = _mm(ev.beam_ap[beam]) + _unit(ev.beam_drift[beam]) * depth_mm
    half = np.maximum(_mm(ev.ap_min), ev.slope / 32768.0 * depth_mm)
    ap = _mm(ev.element_ap[elements])[:, None]
    inside = np.abs(ap - centre[None, :]) <= half[None, :]
    if ev.accept_cos:
        px, pz = points(ev, beam, outputs)
        ex = s * _mm(ev.element_x[elements])[:, None]
        ez = s * _mm(ev.element_z[elements])[:, None]
        dx = px[None, :] - ex
        dz = pz[None, :] - ez
        dist = np.hypot(dx, dz)
        nx = _unit(ev.element_sin[elements])[:, None]
        nz = _unit(ev.element_cos[elements])[:, None]
        cosine = np.where(dist > 0, (dx * nx + dz * nz) / np.maximum(dist, 1e-30), 1.0)
        inside &= cosine >= ev.accept_cos / 32768.0
    return inside


# Array and event builders shared by the studies and the phantoms


def linear_array(count, pitch_mm):
    x = (np.arange(count) - (count - 1) / 2.0) * pitch_mm
    return dict(
        element_x=np.array([to_pos(v) for v in x], dtype=np.int64),
        element_z=np.zeros(count, dtype=np.int64),
        element_ap=np.array([to_pos(v) for v in x], dtype=np.int64),
        element_sin=np.zeros(count, dtype=np.int64),
        element_cos=np.full(count, 32767, dtype=np.int64),
    )


def convex_array(count, pitch_mm, radius_mm):
    step = pitch_mm / radius_mm
    angle = (np.arange(count) - (count - 1) / 2.0) * step
    x = radius_mm * np.sin(angle)
    z = radius_mm * (np.cos(angle) - 1.0)
    return dict(
        element_x=np.array([to_pos(v) for v in x], dtype=np.int64),
        element_z=np.array([to_pos(v) for v in z], dtype=np.int64),
        element_ap=np.array([to_pos(v) for v in angle * radius_mm], dtype=np.int64),
        element_sin=np.array([to_dir(v) for v in np.sin(angle)], dtype=np.int64),
        element_cos=np.array([to_dir(v) for v in np.cos(angle)], dtype=np.int64),
    )


def beams_linear(x_mm, angle_deg=0.0):
    x_mm = np.asarray(x_mm, dtype=np.float64)
    a = math.radians(angle_deg)
    n = len(x_mm)
    return dict(
        beam_x=np.array([to_pos(v) for v in x_mm], dtype=np.int64),
        beam_z=np.zeros(n, dtype=np.int64),
        beam_sin=np.full(n, to_dir(math.sin(a)), dtype=np.int64),
        beam_cos=np.full(n, to_dir(math.cos(a)), dtype=np.int64),
        beam_ap=np.array([to_pos(v) for v in x_mm], dtype=np.int64),
        beam_drift=np.full(n, to_dir(math.sin(a)), dtype=np.int64),
    )


def beams_sector(angles_deg, x_mm=0.0):
    a = np.radians(np.asarray(angles_deg, dtype=np.float64))
    n = len(a)
    return dict(
        beam_x=np.full(n, to_pos(x_mm), dtype=np.int64),
        beam_z=np.zeros(n, dtype=np.int64),
        beam_sin=np.array([to_dir(v) for v in np.sin(a)], dtype=np.int64),
        beam_cos=np.array([to_dir(v) for v in np.cos(a)], dtype=np.int64),
        beam_ap=np.full(n, to_pos(x_mm), dtype=np.int64),
        beam_drift=np.array([to_dir(v) for v in np.sin(a)], dtype=np.int64),
    )


def beams_convex(angles_deg, radius_mm):
    a = np.radians(np.asarray(angles_deg, dtype=np.float64))
    n = len(a)
    return dict(
        beam_x=np.array([to_pos(radius_mm * v) for v in np.sin(a)], dtype=np.int64),
        beam_z=np.array([to_pos(radius_mm * (v - 1.0)) for v in np.cos(a)], dtype=np.int64),
        beam_sin=np.array([to_dir(v) for v in np.sin(a)], dtype=np.int64),
        beam_cos=np.array([to_dir(v) for v in np.cos(a)], dtype=np.int64),
        beam_ap=np.array([to_pos(radius_mm * v) for v in a], dtype=np.int64),
        beam_drift=np.zeros(n, dtype=np.int64),
    )
