#!/usr/bin/env python3
"""Point and speckle phantoms: AFE channel data, tables and descriptors for one case."""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dwd_geometry as geo  # noqa: E402
import rtb_reference as rtb  # noqa: E402

BUILDS = {"large": (16, 8), "small": (8, 4)}
CORE_MHZ = 480
ADC_MAX = 8191
TABLE_ELEMENT, TABLE_WINDOW, TABLE_FIR, TABLE_IQ_FIR, TABLE_TRIM, TABLE_MUTE, TABLE_TX_WINDOW = range(7)
CONTROL_PER_BEAM = 1 << 19
HEADER_WORDS = 32
BEAM_WORDS = 8
LINE_BASE = 0x2_0000_0000
FIRST_FIRE = 32
FIRE_GAP = 16

DEFAULTS = {
    "name": "phantom",
    "seed": 1,
    "build": "large",
    "array": "linear",
    "elements": 64,
    "pitch": 0.3,
    "radius": 40.0,
    "fs": 10.0,
    "sound_speed": 1540.0,
    "centre": 2.5,
    "bandwidth": 0.6,
    "tx": "plane",
    "tx_angle": 0.0,
    "tx_x": 0.0,
    "tx_step": 0.0,
    "focus_depth": 30.0,
    "source_depth": 10.0,
    "events": 1,
    "beams": 8,
    "beam_layout": "parallel",
    "beam_pitch": 0.15,
    "beam_angle": 0.0,
    "sector": 20.0,
    "start": 0,
    "count": 1024,
    "capture_offset": 0,
    "f_number": 1.5,
    "accept": 0.0,
    "aperture_min": 1.0,
    "window": "hann",
    "fir_band": 0.0,
    "rf_gain": 256,
    "points": 6,
    "point_amplitude": 5000.0,
    "clear": 2.0,
    "speckle": 0,
    "level": -20.0,
    "noise": 0.0,
    "zone": 0.0,
    "tx_slope": 0.333,
    "focal_width": 0.0,
    "line_spacing": 0.3,
    "line_angle": 0.5,
    "lines_per_event": 8,
    "image_lines": 0,
    "tx_window": "hann",
}


# Case files


def read_case(path):
    """Parse a phantom case: key = value lines, # comments, unknown keys refused."""
    values = dict(DEFAULTS)
    seen = set()
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        key, equals, text = line.partition("=")
        key, text = key.strip(), text.strip()
        if not equals or key not in DEFAULTS:
            raise ValueError(f"{path}:{number}: unknown or malformed line '{line}'")
        if key in seen:
            raise ValueError(f"{path}:{number}: {key} given twice")
        seen.add(key)
        default = DEFAULTS[key]
        if isinstance(default, str):
            values[key] = text
        elif isinstance(default, int):
            values[key] = int(text, 0)
        else:
            values[key] = float(text)
    if values["build"] not in BUILDS:
        raise ValueError(f"{path}: build must be large or small")
    if values["tx"] == "rtb":
        lines = values["lines_per_event"]
        if values["array"] not in ("linear", "phased") or not 1 <= lines <= 32 or values["image_lines"] < lines:
            raise ValueError(f"{path}: an RTB frame needs a linear or phased array, 1 to 32 lines per event "
                             "and at least as many image lines")
        values["events"] = values["image_lines"] - lines + 1
        values["beams"] = lines
    return values


# Geometry of the array, transmits and beams


def array_elements(case):
    if case["array"] in ("linear", "phased"):
        return geo.linear_array(case["elements"], case["pitch"])
    if case["array"] == "convex":
        return geo.convex_array(case["elements"], case["pitch"], case["radius"])
    raise ValueError(f"unknown array {case['array']}")


def spread_values(centre, span, count):
    if count == 1:
        return np.array([centre])
    return centre + span * (np.arange(count) - (count - 1) / 2.0) / (count - 1)


def image_positions(case):
    """Lateral position in mm (linear) or angle in degrees (phased) of every image line."""
    lines = case["image_lines"]
    step = case["line_spacing"] if case["array"] == "linear" else case["line_angle"]
    return (np.arange(lines) - (lines - 1) / 2.0) * step


def frame_lines(case, event):
    return np.arange(event, event + case["lines_per_event"])


def transmit(case, event):
    """Transmit origin, direction and virtual source in mm and radians for one event."""
    if case["tx"] == "rtb":
        # The transmit axis runs through the middle of the event's own lines
        middle = float(np.mean(image_positions(case)[frame_lines(case, event)]))
        if case["array"] == "linear":
            return np.array([middle, 0.0]), 0.0, np.zeros(2)
        return np.array([case["tx_x"], 0.0]), math.radians(middle), np.zeros(2)
    step = case["tx_step"] * (event - (case["events"] - 1) / 2.0)
    angle = math.radians(case["tx_angle"])
    origin = np.array([case["tx_x"], 0.0])
    source = np.array([0.0, -case["source_depth"]])
    if case["array"] == "convex":
        angle += math.radians(step)
        radius = case["radius"]
        origin = np.array([radius * math.sin(angle), radius * (math.cos(angle) - 1.0)])
        source = np.array([0.0, -radius])
    elif case["array"] == "phased":
        angle += math.radians(step)
    else:
        origin[0] += step
        source[0] += step
    if case["tx"] == "plane" and case["array"] != "convex" and angle != 0.0:
        # A steered plane wave leaves from the element that fires first, so no delay goes negative
        half = case["pitch"] * (case["elements"] - 1) / 2.0
        origin[0] = -math.copysign(half, angle)
    return origin, angle, source


def beam_fields(case, tx_origin, tx_angle, event):
    count = case["beams"]
    if case["tx"] == "rtb":
        place = image_positions(case)[frame_lines(case, event)]
        if case["array"] == "linear":
            return geo.beams_linear(place, 0.0)
        fields = geo.beams_sector(place, case["tx_x"])
        fields["beam_drift"] = np.zeros(count, dtype=np.int64)
        return fields
    layout = case["beam_layout"]
    if layout == "parallel":
        angle = case["beam_angle"] if case["tx"] == "plane" else math.degrees(tx_angle)
        offset = tx_origin[0] if case["tx"] != "plane" else case["tx_x"]
        x = spread_values(offset, case["beam_pitch"] * (count - 1), count)
        return geo.beams_linear(x, angle)
    centre = math.degrees(tx_angle)
    angles = spread_values(centre, case["sector"], count)
    if layout == "sector":
        # A phased array keeps its aperture centred on the array rather than under the steered line
        fields = geo.beams_sector(angles, case["tx_x"])
        fields["beam_drift"] = np.zeros(count, dtype=np.int64)
        return fields
    if layout == "normals":
        return geo.beams_convex(angles, case["radius"])
    raise ValueError(f"unknown beam_layout {layout}")


def pulse_sigma(case):
    """Gaussian envelope width in samples for the centre frequency and -6 dB bandwidth."""
    f0 = case["centre"] / case["fs"]
    sigma_f = case["bandwidth"] * f0 / (2.0 * math.sqrt(2.0 * math.log(2.0)))
    return 1.0 / (2.0 * math.pi * sigma_f)


def short_direction(sine, cosine):
    """Sine and cosine in Q1.15 with the larger one rounded down until the length is at most one.

    Validation of a model 3 event refuses a direction whose sin^2 + cos^2 exceeds 2^30.
    """
    s, c = int(sine), int(cosine)
    while s * s + c * c > 1 << 30:
        if abs(s) > abs(c):
            s -= 1 if s > 0 else -1
        else:
            c -= 1 if c > 0 else -1
    return s, c


def focus_fields(case):
    """Transmit model 3 fields of every event of a frame."""
    lines = case["lines_per_event"]
    focus = case["focus_depth"]
    if case["array"] == "linear":
        spacing, growth = case["line_spacing"], 0.0
    else:
        spacing, growth = 0.0, math.radians(case["line_angle"])
    at_focus = spacing + growth * focus
    zone = case["zone"] or min(lines * at_focus / (2 * case["tx_slope"]), focus)
    width = case["focal_width"] or 1.5 * at_focus
    return rtb.Focus(focus=geo.to_pos(focus), zone=geo.to_pos(zone), slope=int(round(case["tx_slope"] * 32768)),
                     lines=lines, focal_width=geo.to_pos(width), spacing=geo.to_pos(spacing),
                     growth=int(round(growth * (1 << 20))))


def geometry_event(case, event):
    """The event's quantized geometry as dwd_geometry sees it."""
    tx_origin, tx_angle, source = transmit(case, event)
    tx_model = {"plane": geo.TX_PLANE, "focused": geo.TX_FOCUSED, "diverging": geo.TX_DIVERGING,
                "rtb": rtb.TX_VIRTUAL}[case["tx"]]
    # The pulse peak sits three envelope widths after the fire, rounded to 1/16 sample
    adjust = int(math.ceil(16 * 3 * pulse_sigma(case)))
    fields = dict(array_elements(case))
    fields.update(beam_fields(case, tx_origin, tx_angle, event))
    accept = case["accept"]
    tx_sin, tx_cos = geo.to_dir(math.sin(tx_angle)), geo.to_dir(math.cos(tx_angle))
    if case["tx"] == "rtb":
        tx_sin, tx_cos = short_direction(tx_sin, tx_cos)
        pairs = [short_direction(s, c) for s, c in zip(fields["beam_sin"], fields["beam_cos"])]
        fields["beam_sin"] = np.array([s for s, _ in pairs], dtype=np.int64)
        fields["beam_cos"] = np.array([c for _, c in pairs], dtype=np.int64)
    return geo.Event(
        tx_model=tx_model,
        scale=geo.to_scale(case["fs"] * 1e6, case["sound_speed"]),
        tx_sin=tx_sin,
        tx_cos=tx_cos,
        tx_x=geo.to_pos(tx_origin[0]),
        tx_z=geo.to_pos(tx_origin[1]),
        src_x=geo.to_pos(source[0]),
        src_z=geo.to_pos(source[1]),
        adjust=adjust,
        offset=case["capture_offset"],
        n0=case["start"],
        count=case["count"],
        slope=min(65535, int(round(32768 / (2 * case["f_number"])))),
        accept_cos=min(32767, int(round(32768 * math.cos(math.radians(accept))))) if accept > 0 else 0,
        ap_min=geo.to_pos(case["aperture_min"]),
        **fields,
    )


# Tables and descriptors


def fir_band(case):
    """Upper edge of the FIR's band: the echo's -20 dB edge, held to 0.2 to 0.35 cycles per sample.

    Past 0.35 the eight taps lose more inside the band than they gain at its edge.
    """
    if case["fir_band"] > 0:
        return case["fir_band"]
    f0 = case["centre"] / case["fs"]
    sigma_f = case["bandwidth"] * f0 / (2.0 * math.sqrt(2.0 * math.log(2.0)))
    return min(0.35, max(0.2, f0 + sigma_f * math.sqrt(2.0 * math.log(10.0))))


def fir_table(band):
    """Least-squares 8-tap fractional-delay filters over 0..band cycles per sample, Q1.15."""
    omega = np.linspace(0.0, 2.0 * math.pi * band, 400)
    rows = []
    for phase in range(16):
        position = np.arange(8) - 3 - phase / 16.0
        system = np.vstack([np.cos(np.outer(omega, position)), np.sin(np.outer(omega, position))])
        target = np.concatenate([np.ones(len(omega)), np.zeros(len(omega))])
        taps = np.linalg.lstsq(system, target, rcond=None)[0]
        rows.append(np.clip(np.round(taps * 32768), -32768, 32767))
    return np.array(rows, dtype=np.int64)


def iq_fir_table():
    k = np.arange(16)
    x = k - 7.5
    taps = np.sin(2 * math.pi * 0.2 * x) / (math.pi * x) * (0.54 - 0.46 * np.cos(2 * math.pi * k / 15))
    return np.clip(np.round(taps / taps.sum() * 0.999 * 32768), -32768, 32767).astype(np.int64)


def window_table(kind):
    k = np.arange(256)
    if kind == "hann":
        w = (1 - np.cos(2 * math.pi * k / 255)) / 2
    elif kind == "hamming":
        w = 0.54 - 0.46 * np.cos(2 * math.pi * k / 255)
    elif kind == "rect":
        w = np.ones(256)
    else:
        raise ValueError(f"unknown window {kind}")
    return np.round(65535 * w).astype(np.int64)


def tables(case, ev, channels_max):
    element = np.zeros(4 * channels_max, dtype=np.int64)
    count = ev.elements
    element[0:4 * count:4] = ev.element_x & 0xFFFFF
    element[1:4 * count:4] = ev.element_z & 0xFFFFF
    element[2:4 * count:4] = ev.element_ap & 0xFFFFF
    element[3:4 * count:4] = (ev.element_sin & 0xFFFF) | ((ev.element_cos & 0xFFFF) << 16)
    return {
        TABLE_ELEMENT: element,
        TABLE_WINDOW: window_table(case["window"]),
        TABLE_FIR: fir_table(fir_band(case)).reshape(-1) & 0xFFFF,
        TABLE_IQ_FIR: iq_fir_table() & 0xFFFF,
        TABLE_TRIM: np.full(channels_max, 4096 << 16, dtype=np.int64),
        TABLE_MUTE: np.zeros(channels_max // 32, dtype=np.int64),
        **({TABLE_TX_WINDOW: rtb.window_table(case["tx_window"])} if case["tx"] == "rtb" else {}),
    }


def line_address(event, beam):
    return LINE_BASE + 0x100000 * event + 0x10000 * beam


def descriptor(case, ev, event, lanes, capture_length):
    """Slot words of one event. A frame event writes the lines it forms first and accumulates the rest."""
    groups = ev.elements // lanes
    cycles = CORE_MHZ // int(round(case["fs"]))
    words = [0] * (HEADER_WORDS + BEAM_WORDS * ev.beams)
    words[0] = ev.beams | groups << 6 | ev.tx_model << 11 | 1 << 15
    words[1] = ev.offset | capture_length << 16
    words[2] = (ev.count - 1) | ev.n0 << 16
    words[3] = cycles | ev.hold << 16
    words[4] = ev.scale
    words[5] = (ev.tx_sin & 0xFFFF) | (ev.tx_cos & 0xFFFF) << 16
    words[6] = ev.tx_x & 0xFFFFF
    words[7] = ev.tx_z & 0xFFFFF
    words[8] = ev.src_x & 0xFFFFF
    words[9] = ev.src_z & 0xFFFFF
    words[10] = ev.adjust & 0xFFFF
    words[11] = ev.slope | ev.accept_cos << 16
    words[12] = ev.ap_min & 0xFFFFF
    words[14] = case["rf_gain"] | 256 << 16
    frame = case["tx"] == "rtb"
    if frame:
        words[0] |= CONTROL_PER_BEAM | (1 if event else 0) << 24
        for index, value in focus_fields(case).header().items():
            words[index] = value
    for b in range(ev.beams):
        base = HEADER_WORDS + BEAM_WORDS * b
        line = line_address(event, b)
        if frame:
            image_line = event + b
            line = LINE_BASE + 0x10000 * image_line
            words[base + 7] = 0 if event == max(0, image_line - case["lines_per_event"] + 1) else 1
        words[base + 0] = int(ev.beam_x[b]) & 0xFFFFF
        words[base + 1] = int(ev.beam_z[b]) & 0xFFFFF
        words[base + 2] = (int(ev.beam_sin[b]) & 0xFFFF) | (int(ev.beam_cos[b]) & 0xFFFF) << 16
        words[base + 3] = int(ev.beam_ap[b]) & 0xFFFFF
        words[base + 4] = int(ev.beam_drift[b]) & 0xFFFF
        words[base + 5] = line & 0xFFFFFFFF
        words[base + 6] = line >> 32
    return words


def decode_event(words, element_table, lanes):
    """Rebuild the quantized geometry of an event from its descriptor and element table."""

    def signed(value, bits):
        value &= (1 << bits) - 1
        return value - (1 << bits) if value >> (bits - 1) else value

    beams = words[0] & 0x3F
    groups = (words[0] >> 6) & 0x1F
    element = np.asarray(element_table, dtype=np.int64)
    channels = groups * lanes
    beam = np.array([words[HEADER_WORDS + BEAM_WORDS * b:HEADER_WORDS + BEAM_WORDS * (b + 1)]
                     for b in range(beams)], dtype=np.int64).reshape(beams, BEAM_WORDS)
    sign20 = np.vectorize(lambda v: signed(int(v), 20), otypes=[np.int64])
    sign16 = np.vectorize(lambda v: signed(int(v), 16), otypes=[np.int64])
    return geo.Event(
        tx_model=(words[0] >> 11) & 3,
        scale=words[4] & 0x3FFFFFF,
        tx_sin=signed(words[5], 16),
        tx_cos=signed(words[5] >> 16, 16),
        tx_x=signed(words[6], 20),
        tx_z=signed(words[7], 20),
        src_x=signed(words[8], 20),
        src_z=signed(words[9], 20),
        adjust=signed(words[10], 16),
        offset=words[1] & 0xFFFF,
        n0=words[2] >> 16,
        count=(words[2] & 0x3FFF) + 1,
        hold=words[3] >> 16,
        slope=words[11] & 0xFFFF,
        accept_cos=words[11] >> 16,
        ap_min=words[12] & 0xFFFFF,
        element_x=sign20(element[0:4 * channels:4]),
        element_z=sign20(element[1:4 * channels:4]),
        element_ap=sign20(element[2:4 * channels:4]),
        element_sin=sign16(element[3:4 * channels:4]),
        element_cos=sign16(element[3:4 * channels:4] >> 16),
        beam_x=sign20(beam[:, 0]),
        beam_z=sign20(beam[:, 1]),
        beam_sin=sign16(beam[:, 2]),
        beam_cos=sign16(beam[:, 2] >> 16),
        beam_ap=sign20(beam[:, 3]),
        beam_drift=sign16(beam[:, 4]),
    )


# Scatterers and channel data


def transmit_profile(case, ev, x_mm, z_mm):
    """Relative insonification of a focused transmit, 1 elsewhere."""
    if case["tx"] != "focused":
        return np.ones_like(x_mm)
    ux, uz = ev.tx_sin / 32768.0, ev.tx_cos / 32768.0
    ax, az = ev.tx_x / 4096.0, ev.tx_z / 4096.0
    along = (x_mm - ax) * ux + (z_mm - az) * uz
    across = (x_mm - ax) * uz - (z_mm - az) * ux
    aperture = case["pitch"] * case["elements"] / 2.0
    wavelength = case["sound_speed"] / (case["centre"] * 1e3)
    focus = case["focus_depth"]
    width = np.maximum(wavelength * focus / aperture, aperture * np.abs(along - focus) / focus / 2.0)
    return np.exp(-0.5 * (across / width) ** 2)


def arrivals_at(ev, x_q12, z_q12):
    """Transmit plus receive path in samples from every element to points given in Q7.12 mm."""
    probe = geo.Event(**{k: getattr(ev, k) for k in vars(ev) if not k.startswith("beam_")})
    probe.beam_x = np.asarray(x_q12, dtype=np.int64)
    probe.beam_z = np.asarray(z_q12, dtype=np.int64)
    probe.beam_sin = np.zeros(len(probe.beam_x), dtype=np.int64)
    probe.beam_cos = np.full(len(probe.beam_x), 32767, dtype=np.int64)
    probe.n0 = 0
    times = np.empty((len(probe.beam_x), ev.elements))
    for k in range(len(probe.beam_x)):
        times[k] = geo.receive_distance(probe, k, [0])[:, 0] + geo.transmit_distance(probe, k, [0])[0]
    return times


def point_targets(case, ev, rng):
    """Targets on the lines, staggered in depth so no two share a depth on neighbouring lines."""
    targets = []
    count = case["points"]
    if count == 0:
        return targets
    first = 0.15 * ev.count
    spacing = 0.8 * ev.count / count
    for k in range(count):
        beam = (k * 3) % ev.beams
        output = first + spacing * k + rng.uniform(0.0, 1.0)
        targets.append((beam, float(output)))
    return targets


def speckle(case, ev, rng):
    """Uniform scatterers over the region the lines of the event cover."""
    count = case["speckle"]
    if count == 0:
        return np.zeros(0), np.zeros(0), np.zeros(0)
    s = ev.samples_per_mm()
    xs, zs = [], []
    for b in range(ev.beams):
        for n in (0, ev.count - 1):
            px, pz = geo.points(ev, b, [n])
            xs.append(px[0] / s)
            zs.append(pz[0] / s)
    margin = 1.0
    x = rng.uniform(min(xs) - margin, max(xs) + margin, count)
    z = rng.uniform(max(min(zs), 0.5), max(zs), count)
    return x, z, rng.normal(0.0, 1.0, count)


def echoes(times, amplitude, length, sigma, f0):
    """Gaussian-modulated pulses arriving at times[scatterer, element], in samples."""
    data = np.zeros((length, times.shape[1]))
    reach = int(math.ceil(5 * sigma))
    taps = np.arange(-reach, reach + 1)
    for e in range(times.shape[1]):
        arrival = times[:, e]
        index = np.floor(arrival).astype(np.int64)[:, None] + taps[None, :]
        offset = index - arrival[:, None]
        value = amplitude[:, None] * np.exp(-0.5 * (offset / sigma) ** 2) * np.cos(2 * math.pi * f0 * offset)
        keep = (index >= 0) & (index < length)
        np.add.at(data[:, e], index[keep], value[keep])
    return data


def synthesize(case, ev, length, rng):
    """Channel data of one event, sample time k after its fire at row k, floats before the ADC."""
    sigma = pulse_sigma(case)
    f0 = case["centre"] / case["fs"]
    centre = ev.adjust / 16.0

    points = point_targets(case, ev, rng)
    s = ev.samples_per_mm()
    px = np.array([geo.points(ev, b, [n])[0][0] for b, n in points]) / s
    pz = np.array([geo.points(ev, b, [n])[1][0] for b, n in points]) / s
    point_times = np.array([geo.receive_distance(ev, b, [n])[:, 0] + geo.transmit_distance(ev, b, [n])[0]
                            for b, n in points]).reshape(len(points), ev.elements)
    sx, sz, samp = speckle(case, ev, rng)

    # Speckle is cleared around each point so its envelope peak is not pulled aside
    if len(points) and len(sx):
        near = np.hypot(sx[:, None] - px[None, :], sz[:, None] - pz[None, :]).min(axis=1) < case["clear"]
        sx, sz, samp = sx[~near], sz[~near], samp[~near]
    sx_q = np.array([geo.to_pos(v) for v in sx], dtype=np.int64)
    sz_q = np.array([geo.to_pos(v) for v in sz], dtype=np.int64)
    speckle_times = arrivals_at(ev, sx_q, sz_q)

    point_data = echoes(point_times + centre, case["point_amplitude"] * transmit_profile(case, ev, px, pz),
                        length, sigma, f0)
    speckle_data = echoes(speckle_times + centre,
                          samp * transmit_profile(case, ev, sx_q / 4096.0, sz_q / 4096.0), length, sigma, f0)
    rms = math.sqrt(np.mean(speckle_data ** 2)) if speckle_data.size else 0.0
    data = point_data
    if rms > 0:
        # Speckle is set to a fixed level of full scale, as a front end with TGC would deliver it
        data = data + speckle_data * (ADC_MAX + 1) * 10 ** (case["level"] / 20) / rms

    if case["noise"] > 0:
        data += rng.normal(0.0, case["noise"], data.shape)
    return data, points


# Frames of retrospective transmit focusing


def frame_first_event(case, line):
    return max(0, line - case["lines_per_event"] + 1)


def frame_targets(case, events):
    """Point targets as (image line, output) on interior lines, one of them at twice the focal depth."""
    lines, per_event = case["image_lines"], case["lines_per_event"]
    interior = list(range(per_event - 1, lines - per_event + 1)) or [lines // 2]
    ev = events[0]
    outputs_per_mm = 2 * ev.samples_per_mm()
    deep = 2 * case["focus_depth"] * outputs_per_mm - ev.n0
    targets = []
    if 0 <= deep < ev.count - 16:
        targets.append((lines // 2, float(deep)))
    count = case["points"]
    spacing = 0.8 * ev.count / max(count, 1)
    for k in range(count):
        output = 0.15 * ev.count + spacing * k + 0.37
        # Nothing within 3 mm of the deep target, whose lateral width is measured
        if targets and abs(output - deep) < 3 * outputs_per_mm:
            continue
        targets.append((interior[(3 * k) % len(interior)], output))
    return targets


def beam_profile(ev, fields, px, pz):
    """Relative insonification: half amplitude at the transmit beam's half-width."""
    s = ev.samples_per_mm()
    w, h = rtb.offsets(ev, fields, px, pz)
    width = np.maximum(fields.focal_width / 4096.0 * s, fields.slope / 32768.0 * np.abs(w))
    return np.exp(-math.log(2.0) * (h / width) ** 2)


def receive_at(ev, px, pz):
    s = ev.samples_per_mm()
    ex = s * ev.element_x / 4096.0
    ez = s * ev.element_z / 4096.0
    return np.hypot(np.asarray(px)[:, None] - ex[None, :], np.asarray(pz)[:, None] - ez[None, :])


def synthesize_frame(case, events, fields, spans, rng):
    """Channel data of every event of a frame over one set of scatterers, and the targets as (event, beam, output).

    A target on a line arrives, in an event that forms that line, after the exact model 3 delay of the line,
    so it is in focus there. Every other arrival uses model 3 with the zone edges at exactly -Z and +Z.
    """
    sigma = pulse_sigma(case)
    f0 = case["centre"] / case["fs"]
    s = events[0].samples_per_mm()

    targets = frame_targets(case, events)
    place = []
    for line, output in targets:
        first = frame_first_event(case, line)
        px, pz = geo.points(events[first], line - first, [output])
        place.append((px[0], pz[0]))
    place = np.array(place).reshape(-1, 2)

    # Speckle over the whole image, cleared around each target
    corners = [geo.points(ev, b, [0, ev.count - 1]) for ev in events for b in range(ev.beams)]
    xs = np.concatenate([c[0] for c in corners]) / s
    zs = np.concatenate([c[1] for c in corners]) / s
    count = case["speckle"]
    sx = rng.uniform(xs.min() - 1.0, xs.max() + 1.0, count)
    sz = rng.uniform(max(zs.min(), 0.5), zs.max(), count)
    amplitude = rng.normal(0.0, 1.0, count)
    if len(place) and count:
        near = np.hypot(sx[:, None] - place[None, :, 0] / s, sz[:, None] - place[None, :, 1] / s).min(axis=1)
        keep = near >= case["clear"]
        sx, sz, amplitude = sx[keep], sz[keep], amplitude[keep]
    sx = np.array([geo.to_pos(v) for v in sx], dtype=np.int64) * s / 4096.0
    sz = np.array([geo.to_pos(v) for v in sz], dtype=np.int64) * s / 4096.0

    point_data, speckle_data = [], []
    centre = events[0].adjust / 16.0
    for e, (ev, span) in enumerate(zip(events, spans)):
        transmit = np.empty(len(targets))
        for k, (line, output) in enumerate(targets):
            if e <= line < e + ev.beams:
                transmit[k] = rtb.line_transmit(ev, fields, line - e, np.array([output]))[0]
            else:
                transmit[k] = rtb.point_transmit(ev, fields, place[k, 0], place[k, 1])
        times = receive_at(ev, place[:, 0], place[:, 1]) + transmit[:, None] + centre
        strength = case["point_amplitude"] * beam_profile(ev, fields, place[:, 0], place[:, 1])
        point_data.append(echoes(times, strength, span, sigma, f0))
        times = receive_at(ev, sx, sz) + rtb.point_transmit(ev, fields, sx, sz)[:, None] + centre
        speckle_data.append(echoes(times, amplitude * beam_profile(ev, fields, sx, sz), span, sigma, f0))

    # One speckle level for the whole frame, as the medium is the same for every event
    power = np.mean(np.concatenate([d.reshape(-1) for d in speckle_data]) ** 2) if count else 0.0
    gain = (ADC_MAX + 1) * 10 ** (case["level"] / 20) / math.sqrt(power) if power > 0 else 0.0
    data = []
    for points_part, speckle_part in zip(point_data, speckle_data):
        part = points_part + gain * speckle_part
        if case["noise"] > 0:
            part = part + rng.normal(0.0, case["noise"], part.shape)
        data.append(part)
    found = [(frame_first_event(case, line), line - frame_first_event(case, line), output) for line, output in targets]
    return data, found


def capture_length(ev, fields=None):
    """Samples up to the last tap of the deepest pair, plus the interpolator's reach."""
    outputs = np.arange(ev.count)
    if fields is None:
        deepest = max(float(np.max(geo.delay(ev, b, outputs))) for b in range(ev.beams))
    else:
        deepest = max(float(np.max(rtb.line_delay(ev, fields, b, outputs))) for b in range(ev.beams))
    return int(min(65535, math.ceil(deepest) + 8))


# Output folder


def write_case(case, folder):
    lanes, units = BUILDS[case["build"]]
    channels_max = lanes * (16 if lanes == 16 else 8)
    if case["elements"] % lanes or case["elements"] > channels_max:
        raise ValueError(f"elements must be a multiple of {lanes} up to {channels_max}")
    groups = case["elements"] // lanes
    passes = -(-case["beams"] // units)
    cycles = CORE_MHZ // int(round(case["fs"]))
    if groups * passes > cycles:
        raise ValueError(f"cost rule broken: {groups} groups x {passes} passes > {cycles} cycles")
    if case["centre"] > case["fs"] / 4:
        print(f"{case['name']}: centre frequency above fs/4, outside the accuracy targets")

    rng = np.random.default_rng(case["seed"])
    folder.mkdir(parents=True, exist_ok=True)
    events = [geometry_event(case, e) for e in range(case["events"])]
    fields = focus_fields(case) if case["tx"] == "rtb" else None
    lengths = [capture_length(ev, fields) for ev in events]

    fires = []
    total = FIRST_FIRE
    for ev, length in zip(events, lengths):
        fires.append(total)
        total += ev.offset + length + FIRE_GAP
    stream = np.zeros((total, case["elements"]))
    spans = [ev.offset + length + FIRE_GAP for ev, length in zip(events, lengths)]
    targets = []
    if fields is not None:
        frame, targets = synthesize_frame(case, events, fields, spans, rng)
        for e, data in enumerate(frame):
            stream[fires[e]:fires[e] + spans[e]] = data
    for e, ev in enumerate(events if fields is None else []):
        data, points = synthesize(case, ev, spans[e], rng)
        stream[fires[e]:fires[e] + spans[e]] = data
        targets += [(e, b, n) for b, n in points]

    adc = np.round(stream)
    clipped = int(np.count_nonzero(np.abs(adc) > ADC_MAX))
    adc = np.clip(adc, -ADC_MAX - 1, ADC_MAX).astype(np.int64)

    table = tables(case, events[0], channels_max)
    with open(folder / "setup.txt", "w") as out:
        out.write(f"name = {case['name']}\nbuild = {case['build']}\nlanes = {lanes}\nunits = {units}\n")
        out.write(f"array = {case['array']}\ntx = {case['tx']}\nfs = {case['fs']:g}\n")
        out.write(f"centre = {case['centre']:g}\nevents = {case['events']}\nchannels = {case['elements']}\n")
        out.write(f"clipped = {clipped}\n")
        if fields is not None:
            out.write(f"image_lines = {case['image_lines']}\nlines_per_event = {case['lines_per_event']}\n")
            out.write(f"tx_window = {case['tx_window']}\n")
    with open(folder / "tables.txt", "w") as out:
        for bank in (0, 1):
            for code in sorted(table):
                for word, value in enumerate(table[code]):
                    out.write(f"{code} {bank} {word} 0x{int(value) & 0xFFFFFFFF:08x}\n")
    with open(folder / "descriptors.txt", "w") as out:
        for e, (ev, length) in enumerate(zip(events, lengths)):
            for index, value in enumerate(descriptor(case, ev, e, lanes, length)):
                out.write(f"{e} {index} 0x{value & 0xFFFFFFFF:08x}\n")
    with open(folder / "targets.txt", "w") as out:
        for e, b, n in targets:
            out.write(f"{e} {b} {n:.4f}\n")
    with open(folder / "afe.txt", "w") as out:
        out.write(f"channels {case['elements']} samples {total} fires {' '.join(map(str, fires))}\n")
        np.savetxt(out, adc, fmt="%d")

    print(f"{case['name']}: {case['elements']} channels, {case['events']} events x {case['beams']} beams x "
          f"{case['count']} outputs, {total} sample times, captures {lengths}, {clipped} clipped samples")
    return clipped


# Readers shared with the scoring scripts


def read_setup(folder):
    setup = {}
    for line in (Path(folder) / "setup.txt").read_text().splitlines():
        key, _, value = line.partition("=")
        setup[key.strip()] = value.strip()
    return setup


def read_tables(folder, bank=0):
    words = np.loadtxt(Path(folder) / "tables.txt", dtype=str, ndmin=2)
    table = {}
    for code, b, word, value in words:
        if int(b) == bank:
            table.setdefault(int(code), {})[int(word)] = int(value, 16)
    return {code: np.array([entries[w] for w in sorted(entries)], dtype=np.int64) for code, entries in table.items()}


def read_descriptors(folder):
    words = {}
    for line in (Path(folder) / "descriptors.txt").read_text().splitlines():
        event, index, value = line.split()
        words.setdefault(int(event), {})[int(index)] = int(value, 16)
    return [[entries[i] for i in sorted(entries)] for _, entries in sorted(words.items())]


def read_events(folder):
    """Quantized geometry of every event of a phantom folder, in ring order."""
    setup = read_setup(folder)
    lanes = int(setup["lanes"])
    element = read_tables(folder)[TABLE_ELEMENT]
    return [decode_event(words, element, lanes) for words in read_descriptors(folder)]


def read_afe(folder):
    path = Path(folder) / "afe.txt"
    with open(path) as text:
        header = text.readline().split()
    channels = int(header[header.index("channels") + 1])
    samples = int(header[header.index("samples") + 1])
    fires = [int(v) for v in header[header.index("fires") + 1:]]
    data = np.loadtxt(path, dtype=np.int64, skiprows=1, ndmin=2)
    if data.shape != (samples, channels):
        raise ValueError(f"{path}: expected {samples} x {channels} samples, found {data.shape}")
    return data, fires


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="+", type=Path, help="phantom case files")
    parser.add_argument("--out", type=Path, default=Path("build/phantom"), help="build folder")
    args = parser.parse_args()
    for path in args.cases:
        case = read_case(path)
        write_case(case, args.out / case["name"])
    return 0


if __name__ == "__main__":
    sys.exit(main())
