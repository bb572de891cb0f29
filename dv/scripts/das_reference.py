#!/usr/bin/env python3
"""Double-precision delay-and-sum of phantom data and the score of beamformed RF lines against it.

Lines that several events form, as in a frame of retrospective transmit focusing, are scored as the sum of
every event's contribution, each weighted by its transmit weight.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import dwd_geometry as geo  # noqa: E402
import phantom  # noqa: E402
import rtb_reference as rtb  # noqa: E402

TARGET_SAME = -70.0
TARGET_EXACT = -36.0
MIN_CHANNELS = 32
SINC_HALF = 32
SINC_BETA = 10.0
KERNEL_STEPS = 4096
PEAK_WINDOW = 12
LINE_MARGIN = 10 ** (-1 / 20)
ROUNDING_SEED = 1
WIDTH_MARGIN = 0.10
RIPPLE_LIMIT = 1.1
RIPPLE_WIDTH_MIN = 1.25
RIPPLE_DEPTH_MM = 3.0
UNIT_WEIGHT = 65536


def signed(values, bits):
    values = np.asarray(values, dtype=np.int64) & ((1 << bits) - 1)
    return np.where(values >> (bits - 1), values - (1 << bits), values)


def read_dump(path):
    """Model dump: ring index, beam, output, channel, delay, weight, activity of the tile and transmit weight.

    A dump without the transmit weight column gets the unit weight.
    """
    with open(path) as text:
        columns = len(text.readline().split())
    flat = np.fromfile(path, dtype=np.int64, sep=" ")
    if columns not in (7, 8) or flat.size == 0 or flat.size % columns:
        raise ValueError(f"{path}: expected 7 or 8 integers per line")
    rows = flat.reshape(-1, columns)
    if columns == 7:
        rows = np.hstack([rows, np.full((len(rows), 1), UNIT_WEIGHT, dtype=np.int64)])
    return rows


def read_words(path):
    words = {}
    for line in Path(path).read_text().splitlines():
        address, value = line.split()
        words[int(address, 16)] = int(value, 16)
    return words


def stored_samples(afe, fire, ev, captured, table, channels):
    """Capture samples after trims and mute, zero where nothing was captured."""
    start = fire + ev.offset
    x = np.zeros((captured, channels), dtype=np.int64)
    available = max(0, min(captured, afe.shape[0] - start))
    x[:available] = signed(afe[start:start + available, :channels], 14)
    trim = table[phantom.TABLE_TRIM][:channels]
    offset = signed(trim, 16)
    gain = trim >> 16
    y = np.clip(((x - offset) * gain + 2048) >> 12, -32768, 32767)
    mute = table[phantom.TABLE_MUTE]
    muted = np.array([(mute[c // 32] >> (c % 32)) & 1 for c in range(channels)], dtype=bool)
    y[:, muted] = 0
    return y.T.astype(np.float64)


def fir_interpolate(samples, delay, coef):
    """The lanes' taps and polyphase FIR in double precision, without intermediate rounding."""
    channels, captured = samples.shape
    whole = delay >> 4
    phase = delay & 15
    padded = np.concatenate([np.zeros((channels, 3)), samples, np.zeros((channels, 5))], axis=1)
    result = np.zeros(delay.shape)
    for tap in range(8):
        index = np.clip(whole - 3 + tap, -3, captured + 4) + 3
        result += coef[phase, tap] * np.take_along_axis(padded, index, axis=1)
    return result


def sinc_kernel():
    """Kaiser-windowed sinc tabulated at 4096 points per sample, one row per tap."""
    fraction = np.arange(KERNEL_STEPS + 1) / KERNEL_STEPS
    taps = np.arange(-SINC_HALF + 1, SINC_HALF + 1)
    distance = fraction[None, :] - taps[:, None]
    taper = np.i0(SINC_BETA * np.sqrt(np.clip(1 - (distance / SINC_HALF) ** 2, 0, None))) / np.i0(SINC_BETA)
    return np.sinc(distance) * taper


def ideal_interpolate(samples, delay, kernel):
    """Band-limited interpolation at real delays with a Kaiser-windowed sinc of 64 taps."""
    channels, captured = samples.shape
    padded = np.concatenate([np.zeros((channels, SINC_HALF)), samples, np.zeros((channels, SINC_HALF + 1))],
                            axis=1)
    whole = np.floor(delay).astype(np.int64)
    inside = (whole > -SINC_HALF) & (whole < captured + SINC_HALF)
    whole = np.clip(whole, -SINC_HALF, captured + SINC_HALF - 1)
    position = (delay - np.floor(delay)) * KERNEL_STEPS
    step = np.minimum(position.astype(np.int64), KERNEL_STEPS - 1)
    blend = position - step
    result = np.zeros(delay.shape)
    for row, tap in enumerate(range(-SINC_HALF + 1, SINC_HALF + 1)):
        weight = kernel[row, step] * (1 - blend) + kernel[row, step + 1] * blend
        result += weight * np.take_along_axis(padded, whole + tap + SINC_HALF, axis=1)
    return np.where(inside, result, 0.0)


def envelope(line):
    spectrum = np.fft.fft(line)
    size = len(line)
    gain = np.zeros(size)
    gain[0] = 1
    gain[1:(size + 1) // 2] = 2
    if size % 2 == 0:
        gain[size // 2] = 1
    return np.abs(np.fft.ifft(spectrum * gain))


def peak_position(env, centre):
    low = max(0, int(round(centre)) - PEAK_WINDOW)
    high = min(len(env), int(round(centre)) + PEAK_WINDOW + 1)
    k = low + int(np.argmax(env[low:high]))
    if 0 < k < len(env) - 1:
        left, mid, right = env[k - 1], env[k], env[k + 1]
        bend = left - 2 * mid + right
        if bend < 0:
            return k + 0.5 * (left - right) / bend, mid
    return float(k), env[k]


def error_db(design, reference):
    power = np.mean(reference ** 2)
    if power == 0:
        return math.nan
    return 10 * math.log10(max(np.mean((design - reference) ** 2), 1e-300) / power)


class Score:
    def __init__(self, name):
        self.name = name
        self.design, self.same, self.exact = [], [], []
        self.design_all, self.same_all, self.exact_all = [], [], []
        self.points = []
        self.removed = 0
        self.quantized = []
        self.independent = []
        self.pair_product = 0.0
        self.pair_power = 0.0
        self.above_quarter = math.nan
        self.tx_weight = {}
        self.widths = []
        self.ripple = None
        self.ripple_applies = False

    def add(self, design, same, exact, scored):
        self.design.append(design[scored])
        self.same.append(same[scored])
        self.exact.append(exact[scored])
        self.design_all.append(design)
        self.same_all.append(same)
        self.exact_all.append(exact)

    def split(self):
        """Exact-reference error of the FIR alone and of the delay rounding alone, in dB."""
        if not self.quantized:
            return math.nan, math.nan
        cat = np.concatenate
        return (error_db(cat(self.same), cat(self.quantized)), error_db(cat(self.quantized), cat(self.exact)))

    def rounding(self):
        """Error of independent random rounding of the same size, and the neighbour correlation of the real one."""
        if not self.independent:
            return math.nan, math.nan
        cat = np.concatenate
        correlation = self.pair_product / self.pair_power if self.pair_power else math.nan
        return error_db(cat(self.independent), cat(self.exact)), correlation

    def lsb(self):
        cat = np.concatenate
        error = cat(self.design) - cat(self.same)
        return math.sqrt(np.mean(error ** 2)) if error.size else math.nan

    def figures(self):
        cat = np.concatenate
        scored = sum(len(v) for v in self.design)
        if scored == 0:
            return 0, math.nan, math.nan, math.nan, math.nan
        return (scored, error_db(cat(self.design), cat(self.same)), error_db(cat(self.design), cat(self.exact)),
                error_db(cat(self.design_all), cat(self.same_all)),
                error_db(cat(self.design_all), cat(self.exact_all)))


class Line:
    """Sums of the contributions of every event to one line address, reset where an event writes it."""

    KINDS = ("same", "exact", "quantized", "independent")

    def __init__(self, count):
        self.sums = {kind: np.zeros(count) for kind in self.KINDS}
        self.scored = np.zeros(count, dtype=bool)
        self.weight = np.zeros(count)
        self.events = 0

    def add(self, parts, scored, weight, accumulate):
        if not accumulate:
            self.__init__(len(self.scored))
        for kind, value in parts.items():
            self.sums[kind] += value
        self.scored |= scored
        self.weight += weight
        self.events += 1


def beam_word(head, beam, word):
    return head[phantom.HEADER_WORDS + phantom.BEAM_WORDS * beam + word]


def line_of(head, beam):
    return beam_word(head, beam, 5) | (beam_word(head, beam, 6) & 0xFF) << 32


def accumulates(head, beam):
    if (head[0] >> 19) & 1:
        return bool(beam_word(head, beam, 7) & 1)
    return (head[0] >> 24) & 0xFF != 0


def exact_delay(ev, head, beam, outputs):
    if ev.tx_model == rtb.TX_VIRTUAL:
        return rtb.line_delay(ev, rtb.Focus.from_header(head), beam, outputs)
    return geo.delay(ev, beam, outputs)


def lateral_width(lines, output):
    """-6 dB width in lines across neighbouring lines of the envelope peak near an output."""
    low, high = max(0, int(output) - 2), int(output) + 3
    profile = np.array([envelope(line)[low:high].max() for line in lines])
    top = int(np.argmax(profile))
    half = 0.5 * profile[top]

    def edge(direction):
        k = top
        while 0 <= k + direction < len(profile) and profile[k + direction] >= half:
            k += direction
        if not 0 <= k + direction < len(profile):
            return math.nan
        inner, outer = profile[k], profile[k + direction]
        return k + direction * (inner - half) / (inner - outer)

    return edge(1) - edge(-1)


class Frame:
    """What the RTB checks need besides the line sums: events, their data and their weights."""

    def __init__(self, setup):
        self.lines_per_event = int(setup["lines_per_event"])
        self.window = setup["tx_window"]
        self.events = []

    def add(self, ev, head, samples, weight, active, gain):
        self.events.append((ev, head, samples, weight, active, gain))


def frame_checks(score, frame, lines_exact, design_lines, targets, kernel):
    """Lateral width at twice the focal depth and the transmit weight sum of the interior lines."""
    ev0, head0 = frame.events[0][:2]
    fields = rtb.Focus.from_header(head0)
    s = ev0.samples_per_mm()
    spacing = fields.spacing / 4096.0 + fields.growth / float(1 << 20) * fields.focus / 4096.0
    addresses = sorted(lines_exact)
    per_event = frame.lines_per_event
    events = len(frame.events)

    # One line per transmit: each image line from the event whose axis lies nearest to it, without weighting
    def single(line, output):
        e = min(max(line - per_event // 2, 0), events - 1)
        ev, head, samples, weight, active, gain = frame.events[e]
        b = line - e
        outputs = np.arange(ev.count)
        values = ideal_interpolate(samples, exact_delay(ev, head, b, outputs), kernel)
        return gain * np.sum(np.where(weight[b] != 0, values * weight[b], 0.0), axis=0)

    for e, b, n in targets:
        depth_mm = (ev0.n0 + n) / 2.0 / s
        if abs(depth_mm - 2 * fields.focus / 4096.0) > 0.1 * 2 * fields.focus / 4096.0:
            continue
        line = e + b
        near = range(max(0, line - 8), min(len(addresses), line + 9))
        widths = {
            "design": lateral_width([design_lines[addresses[k]] for k in near], n),
            "numpy": lateral_width([lines_exact[addresses[k]] for k in near], n),
            "single": lateral_width([single(k, n) for k in near], n),
        }
        passed = (abs(widths["design"] - widths["numpy"]) <= WIDTH_MARGIN * widths["numpy"]
                  and widths["design"] < widths["single"])
        score.widths.append((line, n, widths, passed))

    # Sums over the events that form each interior line, from the model's weights and in double precision
    interior = range(per_event - 1, len(addresses) - per_event + 1)
    dumped, exact = [], []
    for line in interior:
        total = np.zeros(ev0.count)
        ideal = np.zeros(ev0.count)
        for e in range(max(0, line - per_event + 1), min(events, line + 1)):
            ev, head, *_ = frame.events[e]
            total += score.tx_weight[(e, line - e)]
            ideal += rtb.line_weight(ev, rtb.Focus.from_header(head), line - e, np.arange(ev.count), frame.window)
        deep = (ev0.n0 + np.arange(ev0.count)) / 2.0 / s >= RIPPLE_DEPTH_MM
        dumped.append(total[deep])
        exact.append(ideal[deep])
    if dumped:
        score.ripple = (rtb.ripple(np.concatenate(dumped)), rtb.ripple(np.concatenate(exact)))
    score.ripple_applies = frame.window == "hann" and fields.focal_width / 4096.0 >= RIPPLE_WIDTH_MIN * spacing


def score_folder(folder, lines_name, delays_name, split=False):
    setup = phantom.read_setup(folder)
    lanes, units = int(setup["lanes"]), int(setup["units"])
    events = phantom.read_events(folder)
    descriptors = phantom.read_descriptors(folder)
    afe, fires = phantom.read_afe(folder)
    dump = read_dump(folder / delays_name)
    words = read_words(folder / lines_name)
    score = Score(setup["name"])
    rings = sorted(set(dump[:, 0].tolist()))
    if len(rings) != len(events):
        raise ValueError(f"{folder}: dump holds {len(rings)} events, descriptors {len(events)}")
    frame = Frame(setup) if "image_lines" in setup else None

    kernel = sinc_kernel()
    rng = np.random.default_rng(ROUNDING_SEED)
    if split:
        power = np.abs(np.fft.rfft(afe.astype(np.float64), axis=0)) ** 2
        frequency = np.fft.rfftfreq(afe.shape[0])
        score.above_quarter = 100.0 * power[frequency > 0.25].sum() / power[1:].sum()
    lines = {}
    for e, ev in enumerate(events):
        head = descriptors[e]
        table = phantom.read_tables(folder, (head[0] >> 14) & 1)
        # The lane keeps two fraction bits more than the Q1.15 coefficients,
        # so a unit-gain FIR row and an ideal interpolator both scale by 4
        coef = signed(table[phantom.TABLE_FIR], 16).reshape(16, 8) / 32768.0
        gain = 4.0 * (head[14] & 0xFFFF) / 256.0
        channels = ev.elements
        captured = head[1] >> 16
        samples = stored_samples(afe, fires[e], ev, captured, table, channels)
        rows = dump[dump[:, 0] == rings[e]]
        count = ev.count
        outputs = np.arange(count)

        delay = np.zeros((ev.beams, channels, count), dtype=np.int64)
        weight = np.zeros((ev.beams, channels, count))
        active = np.zeros((ev.beams, channels, count), dtype=bool)
        tx_weight = np.zeros((ev.beams, count))
        beam, output, channel = rows[:, 1], rows[:, 2], rows[:, 3]
        delay[beam, channel, output] = rows[:, 4]
        weight[beam, channel, output] = rows[:, 5] / 65536.0
        active[beam, channel, output] = rows[:, 6] != 0
        tx_weight[beam, output] = rows[:, 7] / float(UNIT_WEIGHT)
        if len(rows) != ev.beams * channels * count:
            raise ValueError(f"{folder}: event {e} dump has {len(rows)} rows, expected {ev.beams * channels * count}")

        # Window base over the active beams of each pass
        removed = np.zeros(delay.shape, dtype=bool)
        for first in range(0, ev.beams, units):
            group = slice(first, min(first + units, ev.beams))
            low = np.where(active[group], (delay[group] >> 4) - 3, np.iinfo(np.int64).max).min(axis=0)
            removed[group] = active[group] & ((delay[group] >> 4) - 3 - low[None] > 24)
        contributing = weight != 0
        score.removed += int(np.count_nonzero(removed & contributing))
        if frame is not None:
            frame.add(ev, head, samples, weight, active, gain)

        for b in range(ev.beams):
            parts = {}
            same = fir_interpolate(samples, delay[b], coef)
            parts["same"] = gain * tx_weight[b] * np.sum(np.where(contributing[b] & ~removed[b], same * weight[b], 0.0),
                                                         axis=0)
            exact_delays = exact_delay(ev, head, b, outputs)
            exact = ideal_interpolate(samples, exact_delays, kernel)
            parts["exact"] = gain * tx_weight[b] * np.sum(np.where(contributing[b], exact * weight[b], 0.0), axis=0)
            if split:
                quantized = ideal_interpolate(samples, delay[b] / 16.0, kernel)
                parts["quantized"] = gain * tx_weight[b] * np.sum(np.where(contributing[b], quantized * weight[b], 0.0),
                                                                  axis=0)

                # The same rounding error drawn independently for every pair, and how alike
                # the real error is between neighbouring channels
                independent = exact_delays + rng.uniform(-1 / 32, 1 / 32, exact_delays.shape)
                independent = ideal_interpolate(samples, independent, kernel)
                parts["independent"] = gain * tx_weight[b] * np.sum(
                    np.where(contributing[b], independent * weight[b], 0.0), axis=0)
                error = np.where(contributing[b], delay[b] / 16.0 - exact_delays, 0.0)
                pair = weight[b][1:] * weight[b][:-1]
                score.pair_product += float(np.sum(pair * error[1:] * error[:-1]))
                score.pair_power += float(np.sum(pair * (error[1:] ** 2 + error[:-1] ** 2) / 2))
            score.tx_weight[(e, b)] = tx_weight[b]
            scored = (np.count_nonzero(contributing[b], axis=0) >= MIN_CHANNELS) & (tx_weight[b] != 0)
            address = line_of(head, b)
            lines.setdefault(address, Line(count)).add(parts, scored, tx_weight[b], accumulates(head, b))

    design_lines = {}
    lines_exact = {}
    for address, line in sorted(lines.items()):
        count = len(line.scored)
        missing = [n for n in range(count) if address + 4 * n not in words]
        if missing:
            raise ValueError(f"{folder}: line at 0x{address:x} lacks {len(missing)} words")
        raw = np.array([words[address + 4 * n] for n in range(count)], dtype=np.int64)
        design = signed(raw, 32)
        if line.events == 1 and np.any(design != signed(raw, 24)):
            raise ValueError(f"{folder}: line at 0x{address:x} holds words that are not sign-extended 24-bit")
        design = design.astype(np.float64)
        score.add(design, line.sums["same"], line.sums["exact"], line.scored)
        if split:
            score.quantized.append(line.sums["quantized"][line.scored])
            score.independent.append(line.sums["independent"][line.scored])
        lines_exact[address] = line.sums["exact"]
        design_lines[address] = design

    # Point targets on the design's lines, and on the exact reference as a check of the phantom.
    # Lines closer than the lateral resolution see nearly the same peak, so the target's line only
    # has to come within 1 dB of the strongest line at that depth. A frame's neighbours are its
    # image lines, any other event's are its own beams.
    targets = []
    for line in (Path(folder) / "targets.txt").read_text().splitlines():
        e, b, n = line.split()
        targets.append((int(e), int(b), float(n)))
    for e, b, n in targets:
        own = line_of(descriptors[e], b)
        group = sorted(lines) if frame is not None else [line_of(descriptors[e], k) for k in range(events[e].beams)]
        found = {}
        for kind, values in (("design", design_lines), ("exact", lines_exact)):
            peaks = {address: peak_position(envelope(values[address]), n) for address in group}
            position, height = peaks[own]
            strongest = max(peak for _, peak in peaks.values())
            found[kind] = (position, abs(position - n) <= 1.0 and height >= LINE_MARGIN * strongest)
        score.points.append((e, b, n, found))

    if frame is not None:
        frame_checks(score, frame, lines_exact, design_lines, targets, kernel)
    return score


def frame_report(score):
    """Print the frame checks of a folder and tell whether they pass. A check that cannot run fails."""
    passed = True
    if not score.widths:
        print("  no point target at twice the focal depth, the width check cannot run")
        passed = False
    for line, n, widths, ok in score.widths:
        print(f"  width at line {line} output {n:.1f}: design {widths['design']:.2f}, double precision "
              f"{widths['numpy']:.2f}, one line per transmit {widths['single']:.2f} lines" + ("" if ok else "  FAIL"))
        passed &= ok
    if score.ripple is None or not score.ripple_applies:
        print("  the transmit weight sum check does not apply to this frame (window, focal width or interior lines)")
        return False
    model, exact = score.ripple
    ok = model <= RIPPLE_LIMIT and exact <= RIPPLE_LIMIT
    print(f"  transmit weight sum ripple: model {model:.3f}, double precision {exact:.3f}" + ("" if ok else "  FAIL"))
    return passed and ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=Path, help="phantom folders written by phantom.py")
    parser.add_argument("--lines", default="lines.txt", help="memory dump of the lines in each folder")
    parser.add_argument("--delays", default="delays.txt", help="delay and weight dump in each folder")
    parser.add_argument("--split", action="store_true",
                        help="also split the exact-reference error into FIR and delay rounding, and "
                        "give the share of energy above fs/4 and the rounding error's neighbour correlation")
    args = parser.parse_args()

    failed = False
    frames = False
    print(f"{'case':32} {'scored':>7} {'same dB':>8} {'LSB':>5} {'exact dB':>9} {'all same':>9} {'all exact':>10} "
          f"{'removed':>8} {'points':>7}" +
          (f" {'FIR dB':>7} {'delay dB':>9} {'indep dB':>9} {'corr':>6} {'>fs/4 %':>8}" if args.split else ""))
    for folder in args.folders:
        try:
            score = score_folder(folder, args.lines, args.delays, args.split)
        except (OSError, ValueError, KeyError, IndexError) as problem:
            print(f"{folder.name:32} cannot score: {problem}")
            failed = True
            continue
        setup = phantom.read_setup(folder)
        scored, same, exact, same_all, exact_all = score.figures()
        points_ok = sum(1 for *_, found in score.points if found["design"][1])
        phantom_ok = all(found["exact"][1] for *_, found in score.points)
        in_band = float(setup["centre"]) <= float(setup["fs"]) / 4
        parts = (" {:7.1f} {:9.1f} {:9.1f} {:6.3f} {:8.1f}".format(*score.split(), *score.rounding(), score.above_quarter)
                 if args.split else "")
        print(f"{score.name:32} {scored:7d} {same:8.1f} {score.lsb():5.2f} {exact:9.1f} {same_all:9.1f} "
              f"{exact_all:10.1f} {score.removed:8d} {points_ok:3d}/{len(score.points):<3d}{parts}")
        for e, b, n, found in score.points:
            if not found["design"][1] or not found["exact"][1]:
                print(f"  target event {e} line {b} at {n:.2f}: design peak {found['design'][0]:.2f}, "
                      f"exact reference peak {found['exact'][0]:.2f}")
        if scored == 0 or not same <= TARGET_SAME:
            failed = True
        if not in_band:
            print(f"  echoes above fs/4, the {TARGET_EXACT:g} dB target does not apply")
        elif not exact <= TARGET_EXACT:
            failed = True
        if points_ok != len(score.points) or not phantom_ok:
            failed = True
        if "image_lines" in setup:
            frames = True
            failed |= not frame_report(score)
    print(f"targets: same arithmetic <= {TARGET_SAME:g} dB, exact delays <= {TARGET_EXACT:g} dB over outputs "
          f"with at least {MIN_CHANNELS} contributing channels, every point target within one output")
    if frames:
        print(f"frames: -6 dB width at twice the focal depth within {100 * WIDTH_MARGIN:g} % of the double-precision "
              f"image and below one line per transmit, transmit weight sum ripple at most {RIPPLE_LIMIT:g} (Hann, "
              f"focal half-width at least {RIPPLE_WIDTH_MIN:g} line spacings)")
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
