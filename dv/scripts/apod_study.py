#!/usr/bin/env python3
"""Apodization weights: bit-exact NumPy model and error study against double precision."""
import argparse
import math
from pathlib import Path

import numpy as np

TILE = 64
HEADER_WORDS = 24
TX_VIRTUAL = 3
LINES_MAX = 32
ANCHORS = (0, 32, 64)
CENTRE = 8355840  # 127.5 * 2^16
TOP = 255 << 16
DIVIDEND = (1 << 35) - 1


def field(word, msb, lsb, signed=False):
    width = msb - lsb + 1
    value = (int(word) >> lsb) & ((1 << width) - 1)
    if signed and value >> (width - 1):
        value -= 1 << width
    return value


def conv(value, scale):
    """Millimetres (Q7.12) to Q.12 sample units, floor."""
    return (np.asarray(value, dtype=np.int64) * scale) >> 20


# Event, beam and element decode

class Event:
    def __init__(self, header, beam_words, element_words, window, lanes, units, tx_window=None):
        self.lanes, self.units = lanes, units
        header = list(header) + [0] * (HEADER_WORDS - len(header))
        self.beams = field(header[0], 5, 0)
        self.groups = field(header[0], 10, 6)
        self.count = field(header[2], 13, 0) + 1
        self.n0 = field(header[2], 31, 16)
        self.scale = field(header[4], 25, 0)
        self.slope = field(header[11], 15, 0)
        self.cos_accept = field(header[11], 31, 16)
        self.h_min = field(header[12], 19, 0)
        self.window = np.asarray(window, dtype=np.int64)
        self.hmin16 = 16 * int(conv(self.h_min, self.scale))
        self.accept_on = self.cos_accept != 0
        c = min(self.cos_accept, 32767)
        self.cos_q = c
        self.sin_q = math.isqrt((1 << 30) - c * c)

        s = self.scale
        bw = np.asarray(beam_words, dtype=np.int64)
        sx = lambda col, m, l: np.array([field(v, m, l, True) for v in bw[:, col]], dtype=np.int64)
        self.ox, self.oz = sx(0, 19, 0), sx(1, 19, 0)
        self.ds, self.dc = sx(2, 15, 0), sx(2, 31, 16)
        self.cb, self.drift = sx(3, 19, 0), sx(4, 15, 0)
        self.ox12, self.oz12, self.cb12 = conv(self.ox, s), conv(self.oz, s), conv(self.cb, s)

        ew = np.asarray(element_words, dtype=np.int64)
        ex = lambda col, m, l: np.array([field(v, m, l, True) for v in ew[:, col]], dtype=np.int64)
        self.ex, self.ez, self.ea = ex(0, 19, 0), ex(1, 19, 0), ex(2, 19, 0)
        self.ns, self.nc = ex(3, 15, 0), ex(3, 31, 16)
        self.a12 = conv(self.ea, s)
        self.ehx, self.ehz = conv(self.ex, s) >> 11, conv(self.ez, s) >> 11
        sa, cq = self.sin_q, self.cos_q
        self.w1x = (sa * self.ns - cq * self.nc) >> 15
        self.w1z = (sa * self.nc + cq * self.ns) >> 15
        self.w2x = (sa * self.ns + cq * self.nc) >> 15
        self.w2z = (sa * self.nc - cq * self.ns) >> 15
        self.tx = TxEvent(header, bw, tx_window) if field(header[0], 12, 11) == TX_VIRTUAL else None

    def blocks(self):
        tiles = (self.count + TILE - 1) // TILE
        passes = (self.beams + self.units - 1) // self.units
        for tile in range(tiles):
            for pas in range(passes):
                for group in range(self.groups):
                    yield tile, pas, group, min(TILE, self.count - TILE * tile)


# Window lookup at one anchor

def window_weight(d, h, table):
    """Weight for offset d and half-width h (both 2^-16 sample units)."""
    hr = max(h, 1)
    e = hr.bit_length()
    if e >= 18:
        mh, dn = hr >> (e - 18), d >> (e - 18)
    else:
        mh, dn = hr << (18 - e), d << (18 - e)
    y = DIVIDEND // mh
    if dn >= 1 << 18:
        p = TOP
    elif dn < -(1 << 18):
        p = 0
    else:
        p = min(max(CENTRE + ((255 * dn * y) >> 20), 0), TOP)
    k, f = p >> 16, p & 0xFFFF
    if k == 255:
        return int(table[255])
    lo, hi = int(table[k]), int(table[k + 1])
    return lo + (((hi - lo) * f + (1 << 15)) >> 16)


# Transmit weight of transmit model 3, one per beam and anchor

class TxEvent:
    def __init__(self, header, beam_words, tx_window):
        s = field(header[4], 25, 0)
        us, uc = field(header[5], 15, 0, True), field(header[5], 31, 16, True)
        ax, az = field(header[6], 19, 0, True), field(header[7], 19, 0, True)
        self.us, self.uc = us, uc
        self.zf = (field(header[15], 19, 0) * s + (1 << 15)) >> 16
        self.slope = field(header[17], 15, 0)
        self.lines = min(max(field(header[17], 21, 16), 1), LINES_MAX)
        self.half_min = 16 * int(conv(field(header[18], 19, 0), s))
        self.spacing0 = 16 * int(conv(field(header[19], 19, 0), s))
        self.growth = field(header[20], 19, 0)
        self.window = [int(v) for v in tx_window]
        fx = (self.zf * us + (1 << 14)) >> 15
        fz = (self.zf * uc + (1 << 14)) >> 15
        self.beams = []
        for row in beam_words:
            ox, oz = field(row[0], 19, 0, True), field(row[1], 19, 0, True)
            ds, dc = field(row[2], 15, 0, True), field(row[2], 31, 16, True)
            sx = (((ox - ax) * s + (1 << 15)) >> 16) - fx
            sz = (((oz - az) * s + (1 << 15)) >> 16) - fz
            self.beams.append((sx * us + sz * uc, ds * us + dc * uc, sx * uc - sz * us, ds * uc - dc * us))

    def weight(self, b, ra):
        """Transmit weight of beam b at radial index ra."""
        w0, du, c0, dv = self.beams[b]
        w = w0 + ra * du
        h = c0 + ra * dv
        half = max(self.half_min, (self.slope * (abs(w) >> 15)) >> 15)
        depth = max(((self.zf << 15) + w) >> 15, 0)
        spacing = self.spacing0 + ((self.growth * depth) >> 20)
        width = min(half, (self.lines * spacing) >> 1)
        wr = max(width, 1)
        e = wr.bit_length()
        x = abs(h) >> 15
        if e >= 18:
            mw, hn, sn = wr >> (e - 18), x >> (e - 18), spacing >> (e - 18)
        else:
            mw, hn, sn = wr << (18 - e), x << (18 - e), spacing << (18 - e)
        y = DIVIDEND // mw
        p = (hn * y) >> 11
        if p >= 1 << 24:
            win = 0
        else:
            j, f = p >> 16, p & 0xFFFF
            low = self.window[j]
            high = self.window[j + 1] if j < 255 else 0
            win = low + (((high - low) * f + (1 << 15)) >> 16)
        factor = min(max((sn * y) >> 19, (1 << 17) // self.lines), 1 << 16)
        return (win * factor + (1 << 15)) >> 16

    def anchors(self, b, r0):
        return tuple(self.weight(b, r0 + a) for a in ANCHORS)


def beam_terms(ev, b, r):
    c16 = 16 * int(ev.cb12[b]) + int(ev.drift[b]) * r
    h16 = max(ev.hmin16, ev.slope * r)
    return c16, h16


def ceil16(v):
    return -((-v) >> 4)


def plan_block(ev, tile, pas, group):
    """Per-pair plan of one block: anchor weights, acceptance terms, activity bit."""
    lanes, units = ev.lanes, ev.units
    r0 = ev.n0 + TILE * tile
    plan = {}
    for u in range(units):
        b = pas * units + u
        present = b < ev.beams
        # A model 3 beam without transmit weight at any anchor leaves the block
        if present and ev.tx and not any(ev.tx.anchors(b, r0)):
            present = False
        if present:
            terms = [beam_terms(ev, b, r0 + a) for a in ANCHORS]
            lo = [ceil16(c - h) for c, h in (terms[0], terms[2])]
            hi = [(c + h) >> 4 for c, h in (terms[0], terms[2])]
            phx = (16 * int(ev.ox12[b]) + r0 * int(ev.ds[b])) >> 15
            phz = (16 * int(ev.oz12[b]) + r0 * int(ev.dc[b])) >> 15
        for j in range(lanes):
            e = group * lanes + j
            if not present:
                plan[(j, u)] = dict(present=False, active=False, w=(0, 0, 0), g=(0, 0), dd=(0, 0))
                continue
            a16 = 16 * int(ev.a12[e])
            w = tuple(window_weight(a16 - c, h, ev.window) for c, h in terms)
            vx, vz = phx - int(ev.ehx[e]), phz - int(ev.ehz[e])
            g, dd = [], []
            for wx, wz in ((ev.w1x[e], ev.w1z[e]), (ev.w2x[e], ev.w2z[e])):
                wx, wz = int(wx), int(wz)
                g.append(vx * wx + vz * wz)
                dd.append((int(ev.ds[b]) * wx + int(ev.dc[b]) * wz) >> 15)
            a12 = int(ev.a12[e])
            aperture_possible = min(lo) <= a12 <= max(hi)
            accept_possible = (not ev.accept_on) or all(max(gk, gk + 64 * dk) >= 0 for gk, dk in zip(g, dd))
            active = aperture_possible and accept_possible and (w[0] | w[1] | w[2]) != 0
            plan[(j, u)] = dict(present=True, active=active, w=w, g=tuple(g), dd=tuple(dd))
    return plan


def stepped(w, i):
    if i <= 32:
        return (32 * w[0] + (w[1] - w[0]) * i + 16) >> 5
    return (32 * w[1] + (w[2] - w[1]) * (i - 32) + 16) >> 5


def block_weights(ev, tile, pas, group, count, plan=None):
    """Weights [count][lanes*units] (pair j*U+u) and activity bits of one block."""
    lanes, units = ev.lanes, ev.units
    plan = plan or plan_block(ev, tile, pas, group)
    r0 = ev.n0 + TILE * tile
    weights = np.zeros((count, lanes * units), dtype=np.int64)
    active = np.zeros(lanes * units, dtype=bool)
    for u in range(units):
        b = pas * units + u
        for j in range(lanes):
            p = plan[(j, u)]
            active[j * units + u] = p["active"]
            if not p["present"]:
                continue
            a16 = 16 * int(ev.a12[group * lanes + j])
            for i in range(count):
                c16, h16 = beam_terms(ev, b, r0 + i)
                inside = abs(a16 - c16) <= h16
                accepted = (not ev.accept_on) or all(gk + i * dk >= 0 for gk, dk in zip(p["g"], p["dd"]))
                if inside and accepted:
                    weights[i, j * units + u] = stepped(p["w"], i)
    return weights, active


def block_tx_weights(ev, tile, pas, count):
    """Stepped transmit weights [count][units] of one block, zero unless model 3."""
    weights = np.zeros((count, ev.units), dtype=np.int64)
    if not ev.tx:
        return weights
    r0 = ev.n0 + TILE * tile
    for u in range(ev.units):
        b = pas * ev.units + u
        if b >= ev.beams:
            continue
        anchors = ev.tx.anchors(b, r0)
        for i in range(count):
            weights[i, u] = stepped(anchors, i)
    return weights


# Double-precision reference

def ideal_weights(ev, tile, pas, group, count, anchored):
    """Double-precision weights, with anchor stepping (anchored) or per output."""
    lanes, units = ev.lanes, ev.units
    s = ev.scale / 2**20
    win = ev.window.astype(float)
    cosa = min(ev.cos_accept, 32768) / 32768

    def lookup(u):
        p = (min(max(u, -1.0), 1.0) + 1.0) * 127.5
        k = min(int(p), 254)
        return win[k] + (win[k + 1] - win[k]) * (p - k)

    out = np.zeros((count, lanes * units))
    keep = np.zeros((count, lanes * units), dtype=bool)
    for u in range(units):
        b = pas * units + u
        if b >= ev.beams:
            continue
        ox, oz = ev.ox[b] / 4096 * s, ev.oz[b] / 4096 * s
        ds, dc = ev.ds[b] / 32768, ev.dc[b] / 32768
        for j in range(lanes):
            e = group * lanes + j
            a = ev.ea[e] / 4096 * s
            ex, ez = ev.ex[e] / 4096 * s, ev.ez[e] / 4096 * s
            ns, nc = ev.ns[e] / 32768, ev.nc[e] / 32768

            def geometry(i):
                r = (ev.n0 + TILE * tile + i) / 2
                c = ev.cb[b] / 4096 * s + ev.drift[b] / 32768 * r
                h = max(ev.h_min / 4096 * s, ev.slope / 32768 * r)
                return (a - c) / max(h, 1e-12), abs(a - c) <= h, r

            anchors = [lookup(geometry(k)[0]) for k in ANCHORS]
            for i in range(count):
                uu, inside, r = geometry(i)
                vx, vz = ox + r * ds - ex, oz + r * dc - ez
                accepted = (not ev.accept_on) or (vx * ns + vz * nc >= cosa * math.hypot(vx, vz))
                if anchored:
                    lo, hi, t = (anchors[0], anchors[1], i / 32) if i <= 32 else (anchors[1], anchors[2], (i - 32) / 32)
                    value = lo + (hi - lo) * t
                else:
                    value = lookup(uu)
                out[i, j * units + u] = value
                keep[i, j * units + u] = inside and accepted
    return out, keep


# Geometries

def q(value, frac, bits):
    v = int(round(value * (1 << frac)))
    lim = 1 << (bits - 1)
    v = max(-lim, min(lim - 1, v))
    return v & ((1 << bits) - 1)


def windows():
    k = np.arange(256)
    hann = np.round(65535 * 0.5 * (1 - np.cos(2 * np.pi * k / 255))).astype(np.int64)
    hann = np.where(hann > 0, hann, 0)
    tukey = np.ones(256)
    edge = k < 64
    tukey[edge] = 0.5 * (1 - np.cos(np.pi * k[edge] / 64))
    tukey[255 - k[edge]] = tukey[edge]
    tukey = np.round(65535 * tukey).astype(np.int64)
    hamming = np.round(65535 * (0.54 - 0.46 * np.cos(2 * np.pi * k / 255))).astype(np.int64)
    rect = np.full(256, 65535, dtype=np.int64)
    ramp = 257 * k
    return {"hann": hann, "tukey": tukey, "hamming": hamming, "rect": rect, "ramp": ramp}


def make_event(kind, rng, lanes, units, window, beams=None, groups=None):
    fs, c_sound = 40e6, 1540.0
    scale = fs / (c_sound * 1000)
    channels = lanes * (groups or (16 if lanes == 16 else 8))
    if kind == "linear":
        pitch = 0.3
        pos = (np.arange(channels) - (channels - 1) / 2) * pitch
        elems = [(x, 0.0, x, 0.0) for x in pos]
    elif kind == "phased":
        pitch = 0.2
        pos = (np.arange(channels) - (channels - 1) / 2) * pitch
        elems = [(x, 0.0, x, 0.0) for x in pos]
    else:
        radius = 40.0
        span = np.deg2rad(60)
        ang = (np.arange(channels) - (channels - 1) / 2) * span / channels
        elems = [(radius * math.sin(t), radius * (math.cos(t) - 1), radius * t, t) for t in ang]
    element_words = []
    for x, z, a, t in elems:
        element_words.append([q(x, 12, 20), q(z, 12, 20), q(a, 12, 20),
                              q(math.sin(t), 15, 16) | (q(math.cos(t), 15, 16) << 16)])
    nbeams = beams or units * 2
    beam_words = []
    for b in range(nbeams):
        if kind == "linear":
            theta = np.deg2rad(rng.uniform(-10, 10))
            ox = rng.uniform(-0.4, 0.4) * channels * 0.3
            oz, cb, drift = 0.0, ox, math.sin(theta)
        elif kind == "phased":
            theta = np.deg2rad(-40 + 80 * b / max(nbeams - 1, 1))
            ox, oz, cb, drift = 0.0, 0.0, 0.0, math.sin(theta)
        else:
            t = rng.uniform(-0.4, 0.4) * np.deg2rad(60)
            theta = t
            ox, oz = 40 * math.sin(t), 40 * (math.cos(t) - 1)
            cb, drift = 40 * t, 0.0
        beam_words.append([q(ox, 12, 20), q(oz, 12, 20),
                           q(math.sin(theta), 15, 16) | (q(math.cos(theta), 15, 16) << 16),
                           q(cb, 12, 20), q(drift, 15, 16), 0, 0, 0])
    header = [0] * 16
    header[0] = nbeams | ((groups or (16 if lanes == 16 else 8)) << 6)
    count = 512
    n0 = int(rng.integers(0, 400))
    header[2] = (count - 1) | (n0 << 16)
    header[4] = int(round(scale * 2**20))
    fnum = rng.uniform(1.0, 2.5)
    cos_accept = math.cos(np.deg2rad(rng.uniform(25, 60)))
    header[11] = int(round(32768 / (2 * fnum))) | (int(round(cos_accept * 32768)) << 16)
    header[12] = int(round(rng.uniform(0.5, 2.0) * 4096))
    return header, beam_words, element_words, window


# Study

STUDY_WINDOWS = ("hann", "tukey", "hamming", "rect")


def study(seed, lanes, units):
    rng = np.random.default_rng(seed)
    rows = []
    for kind in ("linear", "phased", "convex"):
        for name in STUDY_WINDOWS:
            win = windows()[name]
            header, bw, ew, w = make_event(kind, rng, lanes, units, win, beams=units, groups=2)
            ev = Event(header, bw, ew, w, lanes, units)
            err_same, err_ideal, n_out = [], [], 0
            gate_miss = 0
            for tile, pas, group, count in list(ev.blocks())[::3]:
                fixed, active = block_weights(ev, tile, pas, group, count)
                anchored, keep = ideal_weights(ev, tile, pas, group, count, True)
                direct, _ = ideal_weights(ev, tile, pas, group, count, False)
                fixed_gate = fixed > 0
                gate_miss += int(np.sum(fixed_gate != (keep & (np.round(anchored) > 0))))
                both = keep & fixed_gate
                err_same.append((fixed - anchored)[both])
                err_ideal.append((fixed - direct)[both])
                n_out += fixed.size
                assert not np.any(fixed_gate.any(axis=0) & ~active), "mask misses a pair"
            es, ei = np.concatenate(err_same), np.concatenate(err_ideal)
            rows.append((kind, name, n_out, np.max(np.abs(es)), np.sqrt(np.mean(es**2)),
                         np.max(np.abs(ei)), np.sqrt(np.mean(ei**2)), gate_miss / n_out))
    print(f"{'array':8s} {'window':8s} {'outputs':>8s} {'max':>7s} {'rms':>7s} "
          f"{'max/out':>8s} {'rms/out':>8s} {'gates':>8s}")
    for r in rows:
        print(f"{r[0]:8s} {r[1]:8s} {r[2]:8d} {r[3]:7.2f} {r[4]:7.3f} {r[5]:8.1f} {r[6]:8.2f} {r[7]:8.5f}")


# Test vectors for the RTL

def variant(name):
    """Header and beam changes for the corner cases of the tests."""
    def apply(header, beam_words, element_words, rng):
        if name == "noaccept":
            header[11] &= 0xFFFF
        elif name == "zeromin":
            header[12] = 0
            header[2] &= 0xFFFF
        elif name == "wide":
            header[11] = 0xFFFFFFFF
        elif name == "oddbeams":
            header[0] = (header[0] & ~0x3F) | (len(beam_words) - 3)
        elif name == "steep":
            for row in beam_words:
                row[4] = 0x8000 if rng.integers(2) else 0x7FFF
            header[11] = (header[11] & 0xFFFF0000) | 0x0400
        elif name == "shallow":
            # Lines from near the skin with a small minimum aperture, so that
            # the aperture more than doubles within a block and elements enter
            # it from well beyond its left edge
            fnum = rng.uniform(1.0, 2.0)
            header[11] = (header[11] & 0xFFFF0000) | int(round(32768 / (2 * fnum)))
            header[12] = int(round(0.3 * 4096))
            header[2] = (header[2] & 0xFFFF) | (int(rng.integers(0, 101)) << 16)
        elif name == "junk":
            header[0] = (header[0] & ~(3 << 11)) | (int(rng.integers(3)) << 11)
            for word in range(15, HEADER_WORDS):
                header[word] = int(rng.integers(1 << 32))
        elif name.startswith("rtb"):
            return transmit_event(name, header, beam_words, rng)
        return None
    return apply


def tx_windows(rng):
    """Transmit windows over |u| = j/256."""
    u = np.arange(256) / 256
    hann = np.round(65535 * np.cos(np.pi * u / 2) ** 2).astype(np.int64)
    tukey = np.where(u < 0.5, 1.0, np.cos(np.pi * (u - 0.5)) ** 2)
    tukey = np.round(65535 * tukey).astype(np.int64)
    return {"hann": hann, "tukey": tukey, "random": rng.integers(0, 1 << 16, 256)}


# Transmit model 3 events: name, focus (mm), k, M, hw_min (mm), line spacing
# (mm, or degrees in a sector), transmit window
RTB_EVENTS = {
    "rtb": (10.0, 0.5, 16, 0.46, 0.3, "hann"),
    "rtb_tukey": (10.0, 0.5, 16, 0.46, 0.3, "tukey"),
    "rtb_m1": (10.0, 0.5, 1, 0.46, 0.3, "hann"),
    "rtb_m32": (10.0, 0.3, 32, 0.46, 0.3, "hann"),
    "rtb_sector": (10.0, 0.16, 16, 0.15, 0.5, "hann"),
    # Widths below two samples near the focus, and a width and spacing of 0
    "rtb_narrow": (10.0, 0.01, 4, 0.02, 0.05, "hann"),
    "rtb_zero": (10.0, 0.0, 8, 0.0, 0.0, "hann"),
}


def transmit_event(name, header, beam_words, rng):
    """Model 3 header fields and beams as the lines of one transmit beam."""
    header[0] |= TX_VIRTUAL << 11
    lines = len(beam_words)
    count = field(header[2], 13, 0) + 1
    if name == "rtb_random":
        for word in (5, 6, 7, 15, 17, 18, 19, 20):
            header[word] = int(rng.integers(1 << 32))
        return tx_windows(rng)["random"]
    focus, slope, per_event, half_min, spacing, window = RTB_EVENTS[name]
    sector = name == "rtb_sector"
    steer = np.deg2rad(5.0) if sector else 0.0
    step = np.deg2rad(spacing) if sector else 0.0
    header[5] = q(math.sin(steer), 15, 16) | (q(math.cos(steer), 15, 16) << 16)
    header[6] = header[7] = 0
    header[15] = q(focus, 12, 21)
    header[16] = q(focus / 2, 12, 21)
    header[17] = q(slope, 15, 17) | (per_event << 16)
    header[18] = q(half_min, 12, 21)
    header[19] = 0 if sector else q(spacing, 12, 21)
    header[20] = int(round(step * (1 << 20)))
    # Outputs around the focus, where the outer lines lose their weight
    focal_index = int(2 * focus * header[4] / (1 << 20))
    header[2] = (header[2] & 0xFFFF) | (max(focal_index - count // 2, 0) << 16)
    # With one line per event, line 1 lies on the transmit axis
    centre = 1 if per_event == 1 else (lines - 1) / 2
    for b, row in enumerate(beam_words):
        offset = b - centre
        theta = steer + offset * step
        ox = 0.0 if sector else offset * spacing
        row[0], row[1] = q(ox, 12, 20), 0
        row[2] = q(math.sin(theta), 15, 16) | (q(math.cos(theta), 15, 16) << 16)
        row[3], row[4] = q(ox, 12, 20), q(math.sin(theta) if sector else 0.0, 15, 16)
    return tx_windows(rng)[window]


def block_context(ev, tile, pas, group, count, last):
    """Block context as on ab_context, with the tag field left at 0."""
    mask = sum(1 << u for u in range(ev.units) if pas * ev.units + u < ev.beams)
    return ((tile << 2) | (pas << 10) | (group << 12) | (count << 16) | ((group == 0) << 23)
            | ((group == ev.groups - 1) << 24) | (last << 25) | (mask << 26))


def export(directory, seed, lanes, units, count=200, groups=2, kind="linear", window="hann", extra=None,
           bank=0):
    rng = np.random.default_rng(seed)
    header, bw, ew, win = make_event(kind, rng, lanes, units, windows()[window], beams=units * 2, groups=groups)
    header[2] = (count - 1) | (header[2] & 0xFFFF0000)
    header[0] = (header[0] & ~(0x1F << 6)) | (groups << 6)
    header += [0] * (HEADER_WORDS - len(header))
    tx_window = extra(header, bw, ew, rng) if extra else None
    header[0] = (header[0] & ~(1 << 14)) | (bank << 14)
    ev = Event(header, bw, ew, win, lanes, units, tx_window)
    out = Path(directory)
    out.mkdir(parents=True, exist_ok=True)
    (out / "header.hex").write_text("".join(f"{v & 0xFFFFFFFF:08x}\n" for v in header))
    (out / "beams.hex").write_text("".join(f"{v & 0xFFFFFFFF:08x}\n" for row in bw for v in row))
    elem = list(ew) + [[0, 0, 0, 0]] * (lanes * (16 if lanes == 16 else 8) - len(ew))
    (out / "elements.hex").write_text("".join(f"{v & 0xFFFFFFFF:08x}\n" for row in elem for v in row))
    (out / "window.hex").write_text("".join(f"{int(v):04x}\n" for v in win))
    if tx_window is not None:
        (out / "tx_window.hex").write_text("".join(f"{int(v):04x}\n" for v in tx_window))
    blocks, contexts, masks, outputs, tx_outputs = [], [], [], [], []
    walk = list(ev.blocks())
    removed = 0
    for number, (tile, pas, group, cnt) in enumerate(walk):
        if ev.tx and group == 0:
            r0 = ev.n0 + TILE * tile
            removed += sum(1 for u in range(units) if pas * units + u < ev.beams
                           and not any(ev.tx.anchors(pas * units + u, r0)))
        weights, active = block_weights(ev, tile, pas, group, cnt)
        mask = sum(1 << k for k in range(lanes * units) if active[k])
        blocks.append(f"{(tile << 24) | (pas << 20) | (group << 16) | cnt:08x}\n")
        contexts.append(f"{block_context(ev, tile, pas, group, cnt, number == len(walk) - 1):09x}\n")
        masks.append(f"{mask:0{lanes * units // 4}x}\n")
        for i in range(cnt):
            word = sum(int(weights[i, k]) << (16 * k) for k in range(lanes * units))
            outputs.append(f"{word:0{lanes * units * 4}x}\n")
        for row in block_tx_weights(ev, tile, pas, cnt):
            word = sum(int(row[u]) << (16 * u) for u in range(units))
            tx_outputs.append(f"{word:0{units * 4}x}\n")
    (out / "blocks.hex").write_text("".join(blocks))
    (out / "contexts.hex").write_text("".join(contexts))
    (out / "masks.hex").write_text("".join(masks))
    (out / "weights.hex").write_text("".join(outputs))
    (out / "tx_weights.hex").write_text("".join(tx_outputs))
    (out / "sizes.txt").write_text(f"{len(blocks)} {len(outputs)}\n")
    return len(blocks), len(outputs), removed


# Testbench cases: one event per line, with the action the testbench takes

ACTIONS = {"run": 0, "drop": 1, "reset": 2, "stray": 3, "reuse": 4, "reuse_header": 5,
           "reuse_walk": 6, "reuse_walk_end": 7, "drop_walk_held": 8,
           "reset_walk": 9}
VARIANTS = ("", "noaccept", "zeromin", "wide", "oddbeams", "steep", "shallow", "junk",
            "rtb_random") + tuple(RTB_EVENTS)


def export_case(case_file, directory, lanes, units):
    """Vectors of every event of a case file, and the plan the testbench reads."""
    out = Path(directory)
    out.mkdir(parents=True, exist_ok=True)
    plan = []
    for line in Path(case_file).read_text().splitlines():
        line = line.split("#", 1)[0].split()
        if not line:
            continue
        if len(line) != 12:
            raise SystemExit(f"{case_file}: expected 12 fields, got {' '.join(line)}")
        name, kind, window, seed, count, groups, var, bank, header_ready, weight_ready, action, at = line
        if action not in ACTIONS:
            raise SystemExit(f"{case_file}: unknown action {action} in {name}")
        var = "" if var == "-" else var
        if var not in VARIANTS:
            raise SystemExit(f"{case_file}: unknown variant {var} in {name}")
        event_dir = out / f"event{len(plan)}"
        nb, no, removed = export(event_dir, int(seed), lanes, units, int(count), int(groups), kind, window,
                                 variant(var), int(bank))
        plan.append(f"{ACTIONS[action]:x} {int(at):04x} {int(header_ready):02x} {int(weight_ready):02x}\n")
        print(f"event{len(plan) - 1} {name}: {nb} blocks, {no} outputs, {removed} beams out of a "
              f"block for lack of transmit weight, {action} at {at}")
    (out / "plan.hex").write_text("".join(plan))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=16)
    parser.add_argument("--units", type=int, default=8)
    parser.add_argument("--vectors", help="write test vectors to this folder")
    parser.add_argument("--kind", default="linear")
    parser.add_argument("--window", default="hann")
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--groups", type=int, default=2)
    parser.add_argument("--variant", default="")
    parser.add_argument("--case", help="with --vectors, write every event of this case file")
    args = parser.parse_args()
    if args.case and args.vectors:
        export_case(args.case, args.vectors, args.lanes, args.units)
    elif args.vectors:
        nb, no, _ = export(args.vectors, args.seed, args.lanes, args.units, args.count,
                           args.groups, args.kind, args.window, variant(args.variant))
        print(f"{nb} blocks, {no} outputs written to {args.vectors}")
    else:
        study(args.seed, args.lanes, args.units)


if __name__ == "__main__":
    main()
