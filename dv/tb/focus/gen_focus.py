#!/usr/bin/env python3
"""Stimulus and expected block stream for the focusing testbench."""

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
import dwd_geometry as geo  # noqa: E402
import focus_near_pairs as near_pairs  # noqa: E402
import focus_study as model  # noqa: E402
import rtb_study as rtb  # noqa: E402

HEADER_WORDS = 24
FOCUS_WORD = 15
ZONE_WORD = 16
BEAM_WORDS = 5

# Drop points of an event, in the order of drops.hex. The testbench drops
# the event once that many outputs were taken or cycles have passed since it
# was accepted, and sends a drop of another tag at the stray point.
DROP_KEYS = ("drop_after_outputs", "drop_after_cycles", "stray_drop_after_cycles")
NEVER = 0xFFFFFFFF

# An event right behind a longer one can bound how many cycles after the
# last output of the event ahead its first header may come, and how many
# idle cycles its own outputs may have after that. An event with its own
# backpressure holds the consumer's ready back by that many percent while its
# outputs stream, in place of the testbench's setting.
TIMING_KEYS = ("first_header_after", "idle_cycles", "backpressure")

# Sequencer and consumer controls of an event, in the word order of
# control.hex (stalls take two words):
#   tag                      its tag, the event's index modulo 4 unless given
#   offer_after_drop         offer it this many cycles after a drop
#   drop_after_first_header  drop it this many cycles after its first header
#   stall_after_taken        [delay, length] of a consumer stall after its take
#   stall_after_outputs      [outputs, length] of a stall after its outputs
#   drop_in_stall            drop it this many cycles into that stall
#   drop_in_hold             fail the run unless the drop precedes its first header
#   keep_table               its bank already holds its table, which is not
#                            written again, so it can start beside an event on it
#   offer_alone              offer it once every earlier event is out or dropped
#   taken_in_stall           fail the run unless it is taken while the consumer stalls
#   offer_after_drop_of      the event of that drop, this many places back (1)
CONTROL_WORDS = 13


def per_build(spec, lanes):
    """Resolve the values given per build ({"large": .., "small": ..})."""
    build = "large" if lanes == 16 else "small"
    return {key: value[build] if isinstance(value, dict) and build in value else value
            for key, value in spec.items()}


def control_words(spec, k, table_loaded):
    """Control words of one event, NEVER where a control is not used."""
    words = [spec.get("tag", k % 4), spec.get("offer_after_drop", NEVER),
             spec.get("drop_after_first_header", NEVER)]
    for key in ("stall_after_taken", "stall_after_outputs"):
        words += spec.get(key, [NEVER, NEVER])
    words += [spec.get("drop_in_stall", NEVER), int(spec.get("drop_in_hold", False)),
              int(table_loaded), int(spec.get("offer_alone", False)),
              int(spec.get("taken_in_stall", False)), spec.get("offer_after_drop_of", 1)]
    if "offer_after_drop" in spec and not 0 < words[-1] <= k:
        raise ValueError(f"{spec['name']}: an offer after a drop needs that event ahead")
    if not 0 <= words[0] < 4:
        raise ValueError(f"{spec['name']}: tag {words[0]}")
    assert len(words) == CONTROL_WORDS
    return words


def most_near_pairs(ev, lanes):
    """Most near pairs of one beam unit in a block of this event."""
    counts, _ = near_pairs.near_counts(ev, lanes)
    return int(counts.max()) if counts.size else 0


def build_event(spec, lanes):
    elements = spec["groups"] * lanes
    kind = spec["array"][0]
    if kind == "linear":
        array = geo.linear_array(elements, spec["array"][2])
    else:
        array = geo.convex_array(elements, spec["array"][2], spec["array"][3])
    # An element table in front of the line origins
    if "array_z" in spec:
        array["element_z"] = array["element_z"] + geo.to_pos(spec["array_z"])
    beam_kind = spec["beams"][0]
    if beam_kind == "linear":
        beams = geo.beams_linear(spec["beams"][1], spec["beams"][2])
    elif beam_kind == "sector":
        beams = geo.beams_sector(spec["beams"][1], spec["beams"][2])
    elif beam_kind == "apex":
        # Lines from a virtual apex behind the array
        beams = geo.beams_sector(spec["beams"][1], 0.0)
        beams["beam_z"] = np.full(len(spec["beams"][1]), geo.to_pos(-spec["beams"][2]),
                                  dtype=np.int64)
    else:
        beams = geo.beams_convex(spec["beams"][1], spec["array"][3])
    # Line origins at their own depths
    if "beam_z" in spec:
        beams["beam_z"] = np.array([geo.to_pos(z) for z in spec["beam_z"]], dtype=np.int64)
    # Direction gains scale the Q1.15 words as given, for lines whose
    # direction is longer than 1 (the generator does not renormalize it)
    for b, gain in enumerate(spec.get("beam_gain", [])):
        for key in ("beam_sin", "beam_cos"):
            beams[key][b] = int(np.clip(round(int(beams[key][b]) * gain), -32768, 32767))
    model_code = {"plane": geo.TX_PLANE, "focused": geo.TX_FOCUSED, "diverging": geo.TX_DIVERGING,
                  "virtual": rtb.TX_VIRTUAL}
    angle = math.radians(spec.get("tx_angle", 0))
    # Transmit model 3 takes the focal distance and the zone half-length in
    # mm (z_f and Z)
    extra = {}
    event_class = geo.Event
    if spec["tx"] == "virtual":
        event_class = rtb.Event
        extra = dict(focal=geo.to_pos(spec["focus"]), zone=geo.to_pos(spec["zone"]))
        if extra["focal"] <= 0 or extra["zone"] <= 0:
            raise ValueError(f"{spec['name']}: model 3 needs z_f and Z above 0")
    return event_class(
        tx_model=model_code[spec["tx"]], scale=geo.to_scale(spec["fs"], spec["c"]),
        tx_sin=geo.to_dir(math.sin(angle)), tx_cos=geo.to_dir(math.cos(angle)),
        tx_x=geo.to_pos(spec.get("tx_x", 0.0)), tx_z=geo.to_pos(spec.get("tx_z", 0.0)),
        src_x=geo.to_pos(spec.get("src_x", 0.0)), src_z=geo.to_pos(spec.get("src_z", 0.0)),
        adjust=spec.get("adjust", 0), offset=spec.get("offset", 0), n0=spec["n0"],
        count=spec["count"], hold=spec.get("hold", 0), **extra, **array, **beams)


def header_words(ev, spec):
    w = [0] * HEADER_WORDS
    w[0] = ev.beams | (spec["groups"] << 6) | (ev.tx_model << 11) | (spec["bank"] << 14)
    w[1] = ev.offset & 0xFFFF
    w[2] = (ev.count - 1) | (ev.n0 << 16)
    w[3] = (ev.hold & 0xFFFF) << 16 | 20
    w[4] = ev.scale
    w[5] = (ev.tx_sin & 0xFFFF) | (ev.tx_cos & 0xFFFF) << 16
    w[6] = ev.tx_x & 0xFFFFF
    w[7] = ev.tx_z & 0xFFFFF
    w[8] = ev.src_x & 0xFFFFF
    w[9] = ev.src_z & 0xFFFFF
    w[10] = ev.adjust & 0xFFFF
    if ev.tx_model == rtb.TX_VIRTUAL:
        w[FOCUS_WORD] = ev.focal & 0xFFFFF
        w[ZONE_WORD] = ev.zone & 0xFFFFF
    else:
        # Words the other models must ignore
        w[FOCUS_WORD:] = [(0x9E3779B9 * (j + 1)) & 0xFFFFFFFF for j in range(HEADER_WORDS - FOCUS_WORD)]
    return w


def beam_words(ev, beams_max):
    words = []
    for b in range(beams_max):
        if b < ev.beams:
            words += [int(ev.beam_x[b]) & 0xFFFFF, int(ev.beam_z[b]) & 0xFFFFF,
                      (int(ev.beam_sin[b]) & 0xFFFF) | (int(ev.beam_cos[b]) & 0xFFFF) << 16, 0, 0]
        else:
            words += [0x5A5A5, 0xA5A5A, 0x12345678, 0, 0]
    return words


def block_stream(ev, spec, lanes, units):
    """Headers and outputs in the engine's walk order, from the model."""
    groups = spec["groups"]
    plan = rtb.Plan(ev) if ev.tx_model == rtb.TX_VIRTUAL else model.Plan(ev)
    elements = np.arange(groups * lanes)
    if ev.tx_model == rtb.TX_VIRTUAL:
        lines = [model.clamp_line(rtb.line_raw(plan, b, elements)[0]) for b in range(ev.beams)]
    else:
        lines = [model.line_delays(plan, b, elements) for b in range(ev.beams)]
    hold = model.first_tile_hold(plan, lanes, units, groups)
    passes = (ev.beams + units - 1) // units
    tiles = (ev.count + 63) // 64
    headers = []
    outputs = []
    for tile in range(tiles):
        count = min(64, ev.count - 64 * tile)
        for pas in range(passes):
            mask = sum(1 << u for u in range(units) if pas * units + u < ev.beams)
            for group in range(groups):
                last = tile == tiles - 1 and pas == passes - 1 and group == groups - 1
                ctx = (spec["tag"] | tile << 2 | pas << 10 | group << 12 | count << 16
                       | (group == 0) << 23 | (group == groups - 1) << 24 | last << 25
                       | mask << 26)
                rows = []
                for index in range(count):
                    value = 0
                    for j in range(lanes):
                        for u in range(units):
                            b = pas * units + u
                            d = int(lines[b][group * lanes + j, 64 * tile + index]) if b < ev.beams else 0
                            value |= d << (20 * (j * units + u))
                    rows.append(value)
                first_hold = hold if tile == 0 and pas == 0 and group == 0 else 0
                headers.append((first_hold, rows[0], ctx))
                for index, value in enumerate(rows):
                    outputs.append((index == count - 1, value))
    return headers, outputs, lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--units", type=int, default=4)
    parser.add_argument("--cases", default=str(ROOT / "dv" / "tests" / "cases" / "focus_cases.json"))
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    lanes, units = args.lanes, args.units
    pairs = lanes * units
    groups_max = 16 if lanes == 16 else 8
    beams_max = 4 * units
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    specs = json.loads(Path(args.cases).read_text())["events"]
    # The testbench holds this many events at most
    if len(specs) > 32:
        raise SystemExit(f"{len(specs)} events, the testbench takes 32")

    element_words = []
    stim = []
    headers = []
    outputs = []
    block_counts = []
    output_counts = []
    drops = []
    timing = []
    control = []
    bank_tables = {}
    study_most = None
    for k, spec in enumerate(specs):
        spec = per_build(spec, lanes)
        spec.setdefault("tag", k % 4)
        ev = build_event(spec, lanes)
        if ev.elements > groups_max * lanes or ev.beams > beams_max:
            raise ValueError(f"{spec['name']}: too large for this build")
        table = [0] * (2 * groups_max * lanes)
        for e in range(ev.elements):
            table[2 * e] = int(ev.element_x[e]) & 0xFFFFF
            table[2 * e + 1] = int(ev.element_z[e]) & 0xFFFFF
        element_words += table
        # An event can keep the table that its bank already holds
        keep = spec.get("keep_table", False)
        if keep and bank_tables.get(spec["bank"]) != table:
            raise ValueError(f"{spec['name']}: bank {spec['bank']} holds another table")
        control += control_words(spec, k, keep)
        bank_tables[spec["bank"]] = table
        if "stray_drop_after_cycles" in spec and any("tag" in s for s in specs):
            raise ValueError(f"{spec['name']}: a stray drop needs the default tags")
        # An event meant to carry the most near pairs that the study's
        # geometries give must reach that count on this build
        if spec.get("most_near_pairs"):
            if study_most is None:
                study_most = max(most_near_pairs(e, lanes) for _, e in model.geometries())
            if most_near_pairs(ev, lanes) != study_most:
                raise ValueError(f"{spec['name']}: {most_near_pairs(ev, lanes)} near pairs"
                                 f" in a beam unit, the study's most is {study_most}")
            print(f"event {k}: {study_most} near pairs in one beam unit of a block")
        stim += header_words(ev, spec) + beam_words(ev, beams_max)
        h, o, _ = block_stream(ev, spec, lanes, units)
        headers += h
        outputs += o
        block_counts.append(len(h))
        output_counts.append(len(o))
        drops += [spec.get(key, NEVER) for key in DROP_KEYS]
        if TIMING_KEYS[0] in spec and k == 0:
            raise ValueError(f"{spec['name']}: a header bound needs an event ahead")
        timing += [spec.get(key, NEVER) for key in TIMING_KEYS]
        print(f"event {k}: {spec['name']}: {len(h)} blocks, {len(o)} outputs")

    width = 20 * pairs
    (out / "stim.hex").write_text("".join(f"{w:08x}\n" for w in stim))
    (out / "elements.hex").write_text(
        "".join(f"{w:05x}\n" for w in element_words))
    (out / "headers.hex").write_text("".join(
        f"{(hold << (width + 34)) | (first << 34) | ctx:0{(width + 50 + 3) // 4}x}\n"
        for hold, first, ctx in headers))
    (out / "outputs.hex").write_text("".join(
        f"{(int(last) << width) | value:0{(width + 4) // 4}x}\n" for last, value in outputs))
    counts = [len(specs), len(headers), len(outputs)] + block_counts + output_counts
    (out / "counts.hex").write_text("".join(f"{c:08x}\n" for c in counts))
    (out / "drops.hex").write_text("".join(f"{d:08x}\n" for d in drops))
    (out / "timing.hex").write_text("".join(f"{d:08x}\n" for d in timing))
    (out / "control.hex").write_text("".join(f"{d:08x}\n" for d in control))
    return 0


if __name__ == "__main__":
    sys.exit(main())
