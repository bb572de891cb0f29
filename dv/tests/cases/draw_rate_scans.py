#!/usr/bin/env python3
"""Write the dense-anchor scan cases: start holds, pass spreads and lag bounds from the geometry."""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import dwd_geometry as geo  # noqa: E402

HERE = Path(__file__).resolve().parent

SCALE_MM = 38.961
F_NUMBER = 0.5
APERTURE_MIN_MM = 1.0
CYCLES = 8
UNITS = {"large": 8, "small": 4}
LANES = {"large": 16, "small": 8}

# Tap offset limit of a pass, less a margin for the one-step delay error
PASS_SPREAD_LIMIT = 20
LAG_LIMIT = 1984
APEX_MM = 10.0

# Phased sector from the array centre: the sector's two edges and its middle, one event each,
# with a fan narrow enough that the beams of a pass stay within the tap offset
SECTOR = dict(array="phased", pitch=0.2, tx="focused", angles=(-45.0, 0.0, 45.0))

# Linear scan from a virtual apex behind the array: lines at -30, 0 and 30 degrees, one event each,
# every event starting at the skin on its middle line
APEX = dict(array="linear", pitch=0.3, tx="diverging", angles=(-30.0, 0.0, 30.0))

CASES = {
    "top_rate_sector_64x16_60": dict(SECTOR, build="large", seed=81, channels=64, beams=16, spread=8.0,
                                     count=1024),
    "top_rate_sector_64x4_60_small": dict(SECTOR, build="small", seed=82, channels=64, beams=4, spread=4.0,
                                          count=1024),
    "top_rate_apex_128x8_60": dict(APEX, build="large", seed=83, channels=128, beams=8, spread=1.0, count=1024),
    "top_rate_apex_64x4_60_small": dict(APEX, build="small", seed=84, channels=64, beams=4, spread=1.4,
                                        count=1024),
}

# Short versions for make test: the same scans with lines of 256 outputs
SHORT_COUNT = 256
SHORT_SEED = 10


def with_short_versions(cases):
    every = dict(cases)
    for name, case in cases.items():
        family, point = name.split("_", 3)[2:]
        every[f"top_rate_{family}_short_{point}"] = dict(case, seed=case["seed"] + SHORT_SEED, count=SHORT_COUNT,
                                                        short=True)
    return every


CASES = with_short_versions(CASES)

# Apex scans with one start for every event, at the skin on the middle event's line. The lines at -30
# and 30 degrees start behind the array and cross it in their second tile, so their near pairs have
# centres inside the block. Lines of 512 outputs keep the growth of the crossing tile inside the lag bound.
CASES.update({
    "top_rate_apex_crossing_128x8_60": dict(CASES["top_rate_apex_128x8_60"], seed=87, count=512, crossing=True),
    "top_rate_apex_crossing_64x4_60_small": dict(CASES["top_rate_apex_64x4_60_small"], seed=88, count=512,
                                                 crossing=True),
})


def event_angle(case, angle):
    """Middle of an event's fan, kept inside 45 degrees at the sector's edges."""
    limit = 45.0 - case["spread"] / 2.0
    return max(-limit, min(limit, angle))


def apex_start(case, angle):
    """n0 and capture offset that put the first output of the middle line at the skin."""
    if case["array"] != "linear":
        return 0, 0
    if case.get("crossing", False):
        angle = 0.0
    distance = APEX_MM / math.cos(math.radians(angle)) * SCALE_MM
    start = int(round(2 * distance))
    return start, start // 2


def build_event(case, angle, count):
    channels = case["channels"]
    pitch = case["pitch"]
    x = (np.arange(channels) - (channels - 1) / 2.0) * pitch
    z = APEX_MM if case["array"] == "linear" else 0.0
    beams = case["beams"]
    place = np.arange(beams) - (beams - 1) / 2.0
    fan = np.radians(angle + (case["spread"] * place / (beams - 1) if beams > 1 else 0.0))
    drift = np.sin(fan) if case["array"] == "linear" else np.zeros(beams)
    start, offset = apex_start(case, angle)
    steer = math.radians(angle)
    fields = dict(
        scale=int(round(SCALE_MM * (1 << geo.SCALE_FRAC))),
        n0=start,
        offset=offset,
        count=count,
        slope=int(round(32768 / (2 * F_NUMBER))),
        ap_min=geo.to_pos(APERTURE_MIN_MM),
        element_x=np.array([geo.to_pos(v) for v in x], dtype=np.int64),
        element_z=np.full(channels, geo.to_pos(z), dtype=np.int64),
        element_ap=np.array([geo.to_pos(v) for v in x], dtype=np.int64),
        element_sin=np.zeros(channels, dtype=np.int64),
        element_cos=np.full(channels, 32767, dtype=np.int64),
        beam_x=np.zeros(beams, dtype=np.int64),
        beam_z=np.zeros(beams, dtype=np.int64),
        beam_sin=np.array([geo.to_dir(v) for v in np.sin(fan)], dtype=np.int64),
        beam_cos=np.array([geo.to_dir(v) for v in np.cos(fan)], dtype=np.int64),
        beam_ap=np.zeros(beams, dtype=np.int64),
        beam_drift=np.array([geo.to_dir(v) for v in drift], dtype=np.int64),
    )
    if case["tx"] == "focused":
        fields.update(tx_model=geo.TX_FOCUSED, tx_sin=geo.to_dir(math.sin(steer)),
                      tx_cos=geo.to_dir(math.cos(steer)))
    else:
        fields.update(tx_model=geo.TX_DIVERGING)
    return geo.Event(**fields)


def tile_active(ev, beam, outputs):
    """Activity per tile: a pair counts over its whole tile once the aperture reaches it."""
    active = geo.active(ev, beam, outputs)
    for first in range(0, len(outputs), 64):
        active[:, first:first + 64] = active[:, first:first + 64].any(axis=1, keepdims=True)
    return active


def figures(case, angle, count):
    """Start hold, largest tap offset within a pass, and the lag bound of one event."""
    ev = build_event(case, angle, count)
    outputs = np.arange(count)
    units = UNITS[case["build"]]
    delays = []
    actives = []
    for beam in range(ev.beams):
        delays.append(geo.reference(ev, beam, outputs))
        actives.append(tile_active(ev, beam, outputs))
    delays = np.array(delays)
    actives = np.array(actives)
    samples = delays >> 4

    lead = int((np.where(actives, samples, 0) - outputs[None, None, :]).max())
    hold = 8 * math.ceil((lead + 64) / 8)

    pass_spread = 0
    for first in range(0, ev.beams, units):
        part = slice(first, first + units)
        high = np.where(actives[part], samples[part], -1).max(axis=0)
        low = np.where(actives[part], samples[part], 1 << 30).min(axis=0)
        used = actives[part].sum(axis=0) > 1
        if used.any():
            pass_spread = max(pass_spread, int((high - low)[used].max()))

    high = np.where(actives, samples, -1).max(axis=(0, 1))
    low = np.where(actives, delays, 1 << 40).min(axis=(0, 1))
    covered = high >= 0
    spread = int(((high - (low >> 4))[covered]).max())
    slowest = 1.0
    for first in range(0, count, 64):
        last = min(count, first + 64) - 1
        if last - first < 8 or not covered[first] or not covered[last]:
            continue
        slowest = min(slowest, (low[last] - low[first]) / 16.0 / (last - first))
    groups = case["channels"] // LANES[case["build"]]
    passes = -(-case["beams"] // units)
    engine = groups * passes / CYCLES
    start, offset = apex_start(case, angle)
    length = math.ceil((start + count) * 1.15) + 96 - offset
    first_tile_need = int(samples[:, :, :64].max()) + 6
    growth = max(0.0, (1.0 - slowest / engine) * (length - max(hold, first_tile_need))) if engine > slowest else 0.0
    lag = hold + spread + 64 + growth
    return dict(hold=hold, pass_spread=pass_spread, spread=spread, slowest=slowest, growth=growth, lag=lag,
                start=start, offset=offset, groups=groups, passes=passes)


def case_text(name, case, rows):
    build = case["build"]
    short = case.get("short", False)
    groups, passes = rows[0]["groups"], rows[0]["passes"]
    bytes_per_cycle = case["beams"] * 4 / CYCLES
    worst = max(row["lag"] for row in rows)
    fan = f"{case['spread']:g} degree{'' if case['spread'] == 1 else 's'}"
    if case["array"] == "phased":
        what = (f"Phased sector scan of -45 to 45 degrees from the array centre, {case['channels']} channels x "
                f"{case['beams']} beams at 60 MSPS")
        how = [f"# on the {build} build: three events back to back, the sector's two edges and its middle,",
               f"# each a fan of {fan} under a focused transmit."]
    else:
        what = (f"Linear scan from a virtual apex {APEX_MM:g} mm behind the array, {case['channels']} channels x "
                f"{case['beams']} beams at 60 MSPS")
        how = [f"# on the {build} build: three events back to back with lines at -30, 0 and 30 degrees,",
               f"# each a fan of {fan} under a diverging wave from the apex."]
        if case.get("crossing", False):
            how += ["# Every event starts at the skin depth of the middle line, so the outer lines start",
                    "# behind the array and cross it in their second tile."]
    lines = [f"# {what}",
             *how,
             f"# {'At' if case.get('crossing', False) else 'From the skin at'} f-number 0.5, {case['count']:,} outputs, "
             "bus latency up to 480 cycles."
             + (" Short version for make test." if short else ""),
             f"# Rated: G x P = {groups} x {passes} = C = {CYCLES}, {bytes_per_cycle:g} bytes per cycle, "
             f"lag bound under {10 * math.ceil(worst / 10 + 1):,} samples.",
             "# Written by dv/tests/cases/draw_rate_scans.py, start holds from the geometry: the start lag",
             "# of the lines plus one tile, rounded up to 8.",
             f"name = {name}",
             f"builds = {build}",
             f"seed = {case['seed']}",
             "events = 3",
             f"array = {case['array']}",
             f"pitch = {case['pitch']}",
             f"channels = {case['channels']}",
             f"beams = {case['beams']}",
             f"tx = {case['tx']}",
             f"beam_spread = {case['spread']:g}",
             f"scale_mm = {SCALE_MM}",
             "f_number = 0.5",
             f"cycles = {CYCLES}",
             f"count = {case['count']}"]
    if case["array"] == "linear":
        lines += [f"element_z = {APEX_MM:g}", "source_depth = 0"]
    for k, (angle, row) in enumerate(zip(case["angles"], rows)):
        middle = event_angle(case, angle)
        lines.append(f"e{k}.steer = {middle:g}")
        if case["array"] == "linear":
            lines.append(f"e{k}.start = {row['start']}")
            lines.append(f"e{k}.capture_offset = {row['offset']}")
        lines.append(f"e{k}.hold = {row['hold']}")
    lines += ["fire_gap = 4",
              "axi_latency = 480",
              "rated = 1",
              "min_active = 90",
              "min_utilization = 98"]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true", help="print the figures without writing cases")
    args = parser.parse_args()
    status = 0
    for name, case in CASES.items():
        rows = [figures(case, event_angle(case, angle), case["count"]) for angle in case["angles"]]
        for angle, row in zip(case["angles"], rows):
            print(f"{name} {angle:+.0f}: hold {row['hold']}, pass spread {row['pass_spread']}, spread "
                  f"{row['spread']}, slowest {row['slowest']:.3f}, growth {row['growth']:.0f}, lag {row['lag']:.0f}")
            if row["pass_spread"] > PASS_SPREAD_LIMIT or row["lag"] > LAG_LIMIT:
                print(f"{name}: not a rated point")
                status = 1
        if not args.check and not status:
            (HERE / f"{name}.case").write_text(case_text(name, case, rows))
    return status


if __name__ == "__main__":
    sys.exit(main())
