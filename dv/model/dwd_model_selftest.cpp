// Worked examples and a double-precision check of the delays

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <string>
#include <vector>

#include "dwd_model.h"

using namespace dwd;

static int failures = 0;

static void expect(const char *what, long long seen, long long wanted) {
    if (seen != wanted) {
        std::printf("FAIL %s: got %lld, expected %lld\n", what, seen, wanted);
        ++failures;
    }
}

static void apodization_example() {
    Build build;
    Descriptor d;
    d.beams = 1;
    d.groups = 1;
    d.count = 320;
    d.start = 0;
    d.scale = 27262976;
    d.ap_slope = 10923;
    d.ap_min = 4096;
    d.ap_accept_cos = 23170;
    Beam beam;
    beam.dir_sin = 0;
    beam.dir_cos = 32767;
    d.beam.push_back(beam);

    TableBank tables;
    tables.word[kElement].assign(4 * build.channels_max(), 0);
    tables.word[kWindow].resize(256);
    for (int k = 0; k < 256; ++k)
        tables.word[kWindow][k] = uint32_t(std::lround(65535 * (1 - std::cos(2 * M_PI * k / 255)) / 2));
    for (int e = 0; e < build.channels_max(); ++e) {
        tables.word[kElement][4 * e + 0] = uint32_t(2048 + 4096 * e) & 0xFFFFF;
        tables.word[kElement][4 * e + 2] = uint32_t(2048 + 4096 * e) & 0xFFFFF;
        tables.word[kElement][4 * e + 3] = 32767u << 16;
    }

    std::vector<uint16_t> weight;
    std::vector<uint8_t> active;
    apod_weights(d, 0, tables, build, weight, active);
    const int channels = build.lanes;
    const int wanted[] = {51635, 51721, 51806, 51892};
    for (int i = 0; i < 4; ++i)
        expect("apodization weight", weight[size_t(256 + i) * channels], wanted[i]);
    expect("apodization weight at 32", weight[size_t(288) * channels], 54374);
    expect("apodization weight at 63", weight[size_t(319) * channels], 56324);
    expect("apodization mask", active[size_t(4) * channels], 1);
}

// Lane, ingest, output and accumulate examples of the arithmetic chapter
static void arithmetic_examples() {
    const int64_t row[8] = {-1000, 3000, -7000, 21000, 21000, -7000, 3000, -1000};
    const int64_t taps[8] = {0, 100, 400, 1200, 1600, 900, 200, -100};
    int64_t s = 0;
    for (int k = 0; k < 8; ++k)
        s += row[k] * taps[k];
    expect("FIR sum", s, 50700000);
    const int64_t f = (s + (1 << 12)) >> 13;
    expect("FIR output", f, 6189);
    expect("apodized product", (f * 49152 + 32768) >> 16, 4642);
    expect("ingest", ((-8000 - 100) * 0x1800 + 2048) >> 12, -12150);
    expect("ingest before saturation", ((8191 + 8192) * 0x2400 + 2048) >> 12, 36862);
    expect("RF output", (1000000LL * 0x180 + 128) >> 8, 1500000);
}

static void nco_example() {
    expect("cos table 0", Model::nco_cos(0), 32767);
    expect("sin table 256", Model::nco_sin(256), 32767);
    const int64_t a = 1000;
    const int64_t q = (-(a * Model::nco_sin(256)) + (1 << 14)) >> 15;
    const int64_t i = (a * Model::nco_cos(256) + (1 << 14)) >> 15;
    expect("q[1]", q, -1000);
    expect("i[1]", i, 0);
}

static void focusing_example() {
    Build build;
    Descriptor d;
    d.beams = 1;
    d.groups = 1;
    d.count = 64;
    d.start = 0;
    d.scale = 6808935;
    d.tx_model = 0;
    d.tx_sin = 0;
    d.tx_cos = 32767;
    Beam beam;
    beam.origin_x = 4096;
    beam.dir_sin = 0;
    beam.dir_cos = 32767;
    d.beam.push_back(beam);
    TableBank tables;
    tables.word[kElement].assign(4 * build.channels_max(), 0);
    std::vector<uint32_t> delay;
    focus_delays(d, 0, tables, build, delay);
    const int channels = build.lanes;
    const int wanted[] = {265, 279, 293, 307};
    for (int i = 0; i < 4; ++i)
        expect("focusing delay", delay[size_t(14 + i) * channels], wanted[i]);
}

// Transmit model 3 example of the focusing chapter, and a transmit weight worked out by hand on it
static Descriptor virtual_source_event() {
    Descriptor d;
    d.beams = 2;
    d.groups = 1;
    d.tx_model = 3;
    d.count = 64 * 60;
    d.scale = 46603378;
    d.tx_sin = 0;
    d.tx_cos = 32767;
    d.tx_origin_x = 5530;
    d.focus = 122880;
    d.zone = 29491;
    d.tx_slope = 10923;
    d.tx_lines = 16;
    d.focal_width = 1884;
    d.line_spacing = 1229;
    for (int32_t x : {-3686, 4301}) {
        Beam beam;
        beam.origin_x = x;
        beam.dir_sin = 0;
        beam.dir_cos = 32767;
        d.beam.push_back(beam);
    }
    return d;
}

static void virtual_source_example() {
    const Descriptor d = virtual_source_event();
    const VirtualBeam v = virtual_beam(d, 0);
    expect("model 3 zf", v.zf, 87381334);
    expect("model 3 Zs", v.zs, 20971378);
    expect("model 3 sx", v.sx, -6553600);
    expect("model 3 du", v.du, 1073676289);
    expect("model 3 Kin", v.near_tiles, 31);
    expect("model 3 Kfar", v.far_tile, 52);
    expect("model 3 e-", v.near_offset, 940950);
    expect("model 3 e+", v.far_offset, 969980);
    expect("model 3 near VT", virtual_term(v, d.beam[0], 30, 1984).value, 133146783744LL);
    expect("model 3 zone VT", virtual_term(v, d.beam[0], 31, 1984).value, 133146783018LL);

    // Hann over |u|, 16 lines 0.3 mm apart, k = 1/3, hw_min = 0.46 mm. The second beam is one line off the axis.
    TableBank tables;
    tables.word[kTxWindow].resize(256);
    for (int j = 0; j < 256; ++j)
        tables.word[kTxWindow][j] = uint32_t(std::lround(65535 * std::pow(std::cos(M_PI * j / 512), 2)));
    std::vector<uint32_t> weight;
    std::vector<uint8_t> silent;
    transmit_weights(d, 1, tables, weight, silent);
    expect("transmit weight at 1984", weight[1984], 7880);
    expect("transmit weight at 2016", weight[2016], 7880);
    expect("transmit weight at 2024", weight[2024], 7943);
    expect("transmit weight at 2048", weight[2048], 8131);

    // The beam 2.25 mm off the axis keeps a weight near the skin and has none around the focus
    transmit_weights(d, 0, tables, weight, silent);
    expect("transmit weight near the skin", weight[10], 79);
    expect("beam silent in tile 0", silent[0], 0);
    expect("beam silent in tile 41", silent[41], 1);
    expect("transmit weight at the focus", weight[41 * 64 + 5], 0);

    // Validation of model 3 fields
    Build build;
    Descriptor valid = virtual_source_event();
    valid.cycles = 16;
    valid.capture_length = 100;
    valid.ap_slope = 10923;
    expect("model 3 event valid", validate_descriptor(valid, build, nullptr), 1);
    Descriptor broken = valid;
    broken.tx_lines = 0;
    expect("model 3 with M = 0", validate_descriptor(broken, build, nullptr), 0);
    broken.tx_lines = 33;
    expect("model 3 with M = 33", validate_descriptor(broken, build, nullptr), 0);
    broken = valid;
    broken.zone = 0;
    expect("model 3 with Z = 0", validate_descriptor(broken, build, nullptr), 0);
    broken = valid;
    broken.focus = 0;
    expect("model 3 with z_f = 0", validate_descriptor(broken, build, nullptr), 0);
    broken = valid;
    broken.beam[1].dir_sin = 8917;
    broken.beam[1].dir_cos = 31532;
    expect("model 3 beam longer than one", validate_descriptor(broken, build, nullptr), 0);
    broken = valid;
    broken.tx_sin = 8917;
    broken.tx_cos = 31532;
    expect("model 3 transmit longer than one", validate_descriptor(broken, build, nullptr), 0);
    broken = valid;
    broken.beam[1].dir_sin = 4554;
    broken.beam[1].dir_cos = 32450;
    expect("model 3 beam 8 degrees off the axis", validate_descriptor(broken, build, nullptr), 1);
    broken.beam[1].dir_cos = 32449;
    expect("model 3 beam just past 8 degrees", validate_descriptor(broken, build, nullptr), 0);
    broken = valid;
    broken.tx_model = 2;
    broken.tx_lines = 0;
    broken.focus = 0;
    expect("model 2 ignores the model 3 fields", validate_descriptor(broken, build, nullptr), 1);

    expect("drain multiply", drain_weight(-1000001, 40000), -610352);
    expect("drain bypass", drain_weight(-1000001, 65536), -1000001);
}

// Stepped delays against round(16 * delay) in double precision, ties up and clamped to 20 bits
struct ExactTally {
    long equal = 0, total = 0, worst = 0;

    void add(double value, uint32_t delay) {
        const long exact = std::min(std::max(long(std::floor(16 * value + 0.5)), 0L), (1L << 20) - 1);
        const long diff = std::labs(exact - long(delay));
        worst = std::max(worst, diff);
        equal += diff == 0;
        ++total;
    }

    void check(const char *what) const {
        std::printf("%s against double precision: %ld of %ld delays equal, worst %ld step\n", what, equal, total,
                    worst);
        if (worst > 1 || equal < total * 999 / 1000) {
            std::printf("FAIL %s against double precision\n", what);
            ++failures;
        }
    }
};

// Plane wave, every pair
static void focusing_reference() {
    Build build;
    Descriptor d;
    d.beams = 1;
    d.groups = 4;
    d.count = 2048;
    d.start = 40;
    d.scale = 27235000;
    d.tx_model = 0;
    d.tx_sin = 5690;
    d.tx_cos = 32270;
    d.capture_offset = 3;
    d.delay_adjust = 21;
    Beam beam;
    beam.origin_x = 2 * 4096;
    beam.dir_sin = 5690;
    beam.dir_cos = 32270;
    d.beam.push_back(beam);
    TableBank tables;
    const int channels = d.groups * build.lanes;
    tables.word[kElement].assign(4 * build.channels_max(), 0);
    for (int e = 0; e < channels; ++e)
        tables.word[kElement][4 * e] = uint32_t(std::lround((e - 31.5) * 0.3 * 4096)) & 0xFFFFF;
    std::vector<uint32_t> delay;
    focus_delays(d, 0, tables, build, delay);

    ExactTally tally;
    const double s = d.scale / 1048576.0;
    for (int n = 0; n < d.count; ++n)
        for (int c = 0; c < channels; ++c) {
            const double t = (d.start + n) / 2.0;
            const double px = s * beam.origin_x / 4096.0 + t * beam.dir_sin / 32768.0;
            const double pz = s * beam.origin_z / 4096.0 + t * beam.dir_cos / 32768.0;
            const double ex = s * sign_extend(tables.word[kElement][4 * c], 20) / 4096.0;
            const double r = std::hypot(px - ex, pz);
            const double tx = px * d.tx_sin / 32768.0 + pz * d.tx_cos / 32768.0;
            tally.add(tx + r + d.delay_adjust / 16.0 - d.capture_offset, delay[size_t(n) * channels + c]);
        }
    tally.check("plane wave");
}

// Sum of the transmit weights that the 16 events of a frame give one interior line, from 3 mm to
// 2 z_f + 20 mm: a Hann window with hw_min of 1.5 line spacings keeps the ripple within 1.1
static void transmit_weight_sum() {
    Descriptor d = virtual_source_event();
    d.count = 7168;
    d.beam.clear();
    for (int line = 0; line < 16; ++line) {
        Beam beam;
        beam.origin_x = int32_t(std::lround((1.35 + (line - 7.5) * 0.3) * 4096));
        beam.dir_sin = 0;
        beam.dir_cos = 32767;
        d.beam.push_back(beam);
    }
    d.beams = 16;
    d.focal_width = 1843;
    TableBank tables;
    tables.word[kTxWindow].resize(256);
    for (int j = 0; j < 256; ++j)
        tables.word[kTxWindow][j] = uint32_t(std::lround(65535 * std::pow(std::cos(M_PI * j / 512), 2)));
    std::vector<double> sum(size_t(d.count), 0.0);
    for (int b = 0; b < d.beams; ++b) {
        std::vector<uint32_t> weight;
        std::vector<uint8_t> silent;
        transmit_weights(d, b, tables, weight, silent);
        for (int n = 0; n < d.count; ++n)
            sum[size_t(n)] += weight[size_t(n)] / 65536.0;
    }
    const int first = int(std::ceil(2 * 3.0 * d.scale / 1048576.0));
    const auto range = std::minmax_element(sum.begin() + first, sum.end());
    std::printf("transmit weight sum from 3 mm: %.3f to %.3f\n", *range.first, *range.second);
    if (*range.second > 1.1 * *range.first) {
        std::printf("FAIL transmit weight sum ripple %.3f\n", *range.second / *range.first);
        ++failures;
    }
}

// Model 3 delays against the exact reference of the focusing chapter: branch per tile, with the
// zone tiles and offsets in double precision on the quantized inputs
static void virtual_source_reference() {
    Build build;
    Descriptor d = virtual_source_event();
    d.groups = 4;
    d.count = 4096;
    d.start = 20;
    d.capture_offset = 5;
    d.delay_adjust = -13;
    d.beam.clear();
    for (double x : {-2.25, -0.45, 1.05}) {
        Beam beam;
        beam.origin_x = int32_t(std::lround((1.35 + x) * 4096));
        beam.dir_sin = 0;
        beam.dir_cos = 32767;
        d.beam.push_back(beam);
    }
    d.beams = int(d.beam.size());
    TableBank tables;
    const int channels = d.groups * build.lanes;
    tables.word[kElement].assign(4 * build.channels_max(), 0);
    for (int e = 0; e < channels; ++e)
        tables.word[kElement][4 * e] = uint32_t(std::lround((e - 31.5) * 0.3 * 4096)) & 0xFFFFF;

    const double s = d.scale / 1048576.0;
    const double us = d.tx_sin / 32768.0, uc = d.tx_cos / 32768.0;
    const double zf = s * d.focus / 4096.0, zone = s * d.zone / 4096.0;
    const double fx = s * d.tx_origin_x / 4096.0 + zf * us, fz = s * d.tx_origin_z / 4096.0 + zf * uc;
    const int tiles = (d.count + 63) / 64;
    ExactTally tally;
    for (int b = 0; b < d.beams; ++b) {
        const Beam &beam = d.beam[size_t(b)];
        std::vector<uint32_t> delay;
        focus_delays(d, b, tables, build, delay);
        auto point = [&](int n, double *px, double *pz) {
            const double t = (d.start + n) / 2.0;
            *px = s * beam.origin_x / 4096.0 + t * beam.dir_sin / 32768.0;
            *pz = s * beam.origin_z / 4096.0 + t * beam.dir_cos / 32768.0;
        };
        auto along = [&](int n) {
            double px, pz;
            point(n, &px, &pz);
            return (px - fx) * us + (pz - fz) * uc;
        };
        auto distance = [&](int n) {
            double px, pz;
            point(n, &px, &pz);
            return std::hypot(px - fx, pz - fz);
        };
        int near_tiles = 0, far_tile = 0;
        while (near_tiles < tiles && along(64 * (near_tiles + 1)) <= -zone)
            ++near_tiles;
        far_tile = near_tiles;
        while (far_tile < tiles && along(64 * far_tile) < zone)
            ++far_tile;
        const double near_offset = distance(64 * near_tiles) + along(64 * near_tiles);
        const double far_offset = distance(64 * far_tile) - along(64 * far_tile);
        for (int n = 0; n < d.count; ++n) {
            const int tile = n / 64;
            const double tx = tile < near_tiles ? zf - distance(n) + near_offset
                              : tile >= far_tile ? zf + distance(n) - far_offset
                                                 : zf + along(n);
            double px, pz;
            point(n, &px, &pz);
            for (int c = 0; c < channels; ++c) {
                const double ex = s * sign_extend(tables.word[kElement][4 * c], 20) / 4096.0;
                tally.add(tx + std::hypot(px - ex, pz) + d.delay_adjust / 16.0 - d.capture_offset,
                          delay[size_t(n) * channels + c]);
            }
        }
    }
    tally.check("model 3");
}

// Near-skin geometries: stepped delays against round(16 * delay) in double precision

struct Geometry {
    const char *name = "";
    Descriptor d;
    std::vector<int32_t> ex, ez, ea, es, ec;  // element x, z, aperture coordinate, normal
    std::vector<int32_t> beam_ap, beam_drift;
    int32_t slope = 16384;
    int32_t accept_cos = 0;
    int32_t ap_min = 0;
};

static int32_t to_pos(double mm) {
    return int32_t(std::min(std::max(std::lround(mm * 4096), -(1L << 19)), (1L << 19) - 1));
}

static int32_t to_dir(double value) {
    return int32_t(std::min(std::max(std::lround(value * 32768), -32768L), 32767L));
}

static Geometry geometry(const char *name, double fs, double c, int tx_model, int start, int count) {
    Geometry g;
    g.name = name;
    g.d.scale = uint32_t(std::lround(fs / (c * 1000.0) * 1048576.0));
    g.d.tx_model = tx_model;
    g.d.tx_sin = 0;
    g.d.tx_cos = 32767;
    g.d.start = start;
    g.d.count = count;
    return g;
}

static void linear_array(Geometry &g, int count, double pitch) {
    for (int e = 0; e < count; ++e) {
        const double x = (e - (count - 1) / 2.0) * pitch;
        g.ex.push_back(to_pos(x));
        g.ez.push_back(0);
        g.ea.push_back(to_pos(x));
        g.es.push_back(0);
        g.ec.push_back(32767);
    }
}

static void convex_array(Geometry &g, int count, double pitch, double radius) {
    for (int e = 0; e < count; ++e) {
        const double a = (e - (count - 1) / 2.0) * pitch / radius;
        g.ex.push_back(to_pos(radius * std::sin(a)));
        g.ez.push_back(to_pos(radius * (std::cos(a) - 1)));
        g.ea.push_back(to_pos(radius * a));
        g.es.push_back(to_dir(std::sin(a)));
        g.ec.push_back(to_dir(std::cos(a)));
    }
}

static void add_beam(Geometry &g, double x, double z, double angle, double ap, double drift) {
    const double a = angle * M_PI / 180;
    Beam beam;
    beam.origin_x = to_pos(x);
    beam.origin_z = to_pos(z);
    beam.dir_sin = to_dir(std::sin(a));
    beam.dir_cos = to_dir(std::cos(a));
    g.d.beam.push_back(beam);
    g.beam_ap.push_back(to_pos(ap));
    g.beam_drift.push_back(to_dir(drift));
}

static void transmit(Geometry &g, double angle) {
    g.d.tx_sin = to_dir(std::sin(angle * M_PI / 180));
    g.d.tx_cos = to_dir(std::cos(angle * M_PI / 180));
}

static void aperture(Geometry &g, double f_number, double accept_deg, double ap_min) {
    g.slope = f_number > 0.5 ? int32_t(std::lround(32768 / (2 * f_number))) : 32767;
    g.accept_cos = accept_deg > 0 ? to_dir(std::cos(accept_deg * M_PI / 180)) : 0;
    g.ap_min = to_pos(ap_min);
}

// Element position in mm of a sample offset from element e along x
static double beside(const Geometry &g, int e, double samples) {
    return g.ex[size_t(e)] / 4096.0 + samples / (g.d.scale / 1048576.0);
}

static std::vector<Geometry> near_skin_geometries() {
    std::vector<Geometry> list;
    const double offsets[8] = {0, 0.25, 0.5, 1, 1.5, 2, 3, 5};

    // Linear plane wave, origins on and beside elements
    for (const double fs : {10e6, 60e6}) {
        const double c = fs < 30e6 ? 1350 : 1700;
        Geometry g = geometry(fs < 30e6 ? "linear plane, origins on/beside elements, 10 MSPS, c 1350"
                                        : "linear plane, origins on/beside elements, 60 MSPS, c 1700",
                              fs, c, 0, 0, 512);
        linear_array(g, 64, 0.3);
        for (int b = 0; b < 8; ++b) {
            const double x = beside(g, 20 + 3 * b, offsets[b]);
            add_beam(g, x, 0, 0, x, 0);
        }
        aperture(g, 1.0, 0, 0.5);
        g.d.delay_adjust = 5;
        list.push_back(g);
    }

    // Phased array, sector from an element, plane and focused transmits at +-45 degrees
    for (const int side : {-1, 1}) {
        const double fs = side < 0 ? 10e6 : 60e6;
        const double c = side < 0 ? 1700 : 1350;
        Geometry g = geometry(side < 0 ? "phased plane -45, lines -45..-38 from an element, 10 MSPS, c 1700"
                                       : "phased focused 45, lines 38..45 from an element, 60 MSPS, c 1350",
                              fs, c, side < 0 ? 0 : 1, 0, 512);
        linear_array(g, 64, 0.2);
        const double x = g.ex[32] / 4096.0;
        for (int b = 0; b < 8; ++b) {
            const double a = side * (38 + b);
            add_beam(g, x, 0, a, x, std::sin(a * M_PI / 180));
        }
        transmit(g, side * 45.0);
        g.d.tx_origin_x = to_pos(x);
        aperture(g, 0.5, 50, 0.2);
        list.push_back(g);
    }

    // Phased array, full sector from between two elements, diverging wave
    {
        Geometry g = geometry("phased diverging, sector -45..45, source 6 mm, 60 MSPS, c 1700", 60e6, 1700, 2, 0,
                              512);
        linear_array(g, 64, 0.2);
        for (int b = 0; b < 8; ++b) {
            const double a = -45 + 90.0 * b / 7;
            add_beam(g, 0, 0, a, 0, std::sin(a * M_PI / 180));
        }
        g.d.tx_source_z = to_pos(-6);
        aperture(g, 0.5, 50, 0.2);
        list.push_back(g);
    }

    // Convex array, lines along the normals from elements
    for (const int tx_model : {1, 2}) {
        Geometry g = geometry(tx_model == 1 ? "convex focused, normals from elements, 10 MSPS, c 1350"
                                            : "convex diverging from centre, normals, 60 MSPS, c 1700",
                              tx_model == 1 ? 10e6 : 60e6, tx_model == 1 ? 1350 : 1700, tx_model, 0, 512);
        const double radius = 40;
        convex_array(g, 128, 0.5, radius);
        for (int b = 0; b < 8; ++b) {
            const int e = 8 + 16 * b;
            const double a = (e - 63.5) * 0.5 / radius;
            add_beam(g, g.ex[size_t(e)] / 4096.0, g.ez[size_t(e)] / 4096.0, a * 180 / M_PI, radius * a, 0);
        }
        g.d.tx_source_z = to_pos(-radius);
        aperture(g, 1.0, 45, 1.0);
        list.push_back(g);
    }

    // Linear focused and diverging, lines off axis beside elements
    {
        Geometry g = geometry("linear focused, lines beside elements, 60 MSPS, c 1350", 60e6, 1350, 1, 0, 512);
        linear_array(g, 64, 0.3);
        for (int b = 0; b < 8; ++b) {
            const double x = beside(g, 24 + 2 * b, offsets[7 - b]);
            add_beam(g, x, 0, 0, x, 0);
        }
        g.d.tx_origin_x = to_pos(1.0);
        g.d.capture_offset = 3;
        aperture(g, 0.7, 0, 0.4);
        list.push_back(g);
    }
    {
        Geometry g = geometry("linear diverging, source 5 mm, beside elements, 10 MSPS, c 1700", 10e6, 1700, 2, 0,
                              512);
        linear_array(g, 64, 0.3);
        for (int b = 0; b < 8; ++b) {
            const double x = beside(g, 16 + 4 * b, offsets[b]);
            add_beam(g, x, 0, 0, x, 0);
        }
        g.d.tx_source_z = to_pos(-5);
        g.d.tx_source_x = to_pos(0.7);
        aperture(g, 0.5, 0, 0.3);
        list.push_back(g);
    }

    // Small n0 on either side of the near-skin limit, steered plane waves
    const struct {
        const char *name;
        int start;
        double fs, c, angle;
    } starts[] = {
        {"linear plane 20, n0 1, 10 MSPS, c 1700", 1, 10e6, 1700, 20},
        {"linear plane -30, n0 7, 60 MSPS, c 1350", 7, 60e6, 1350, -30},
        {"linear plane 10, n0 31, 10 MSPS, c 1350", 31, 10e6, 1350, 10},
        {"linear plane 0, n0 63, 60 MSPS, c 1700", 63, 60e6, 1700, 0},
        {"linear plane 0, n0 64, 10 MSPS, c 1350", 64, 10e6, 1350, 0},
        {"linear plane -10, n0 65, 60 MSPS, c 1700", 65, 60e6, 1700, -10},
    };
    for (const auto &s : starts) {
        Geometry g = geometry(s.name, s.fs, s.c, 0, s.start, 320);
        linear_array(g, 64, 0.3);
        for (int b = 0; b < 8; ++b) {
            const double x = beside(g, 18 + 4 * b, offsets[b]);
            add_beam(g, x, 0, s.angle, x, std::sin(s.angle * M_PI / 180));
        }
        transmit(g, s.angle);
        aperture(g, 1.0, 45, 0.5);
        g.d.delay_adjust = -7;
        list.push_back(g);
    }

    // Lines that pass elements after their first output
    {
        Geometry g = geometry("virtual apex 8 mm behind, lines -30..30, diverging, 20 MSPS", 20e6, 1540, 2, 0, 512);
        linear_array(g, 128, 0.3);
        for (int b = 0; b < 8; ++b) {
            const double a = -30 + 60.0 * b / 7;
            add_beam(g, 0, -8, a, 0, std::sin(a * M_PI / 180));
        }
        g.d.start = int(2 * 8 * g.d.scale / 1048576.0);
        g.d.tx_source_z = to_pos(-8);
        aperture(g, 1.0, 60, 0.5);
        list.push_back(g);
    }
    {
        Geometry g = geometry("array 1 mm in front of origins, lines -15..15, 60 MSPS", 60e6, 1540, 0, 0, 512);
        linear_array(g, 64, 0.3);
        for (size_t e = 0; e < g.ez.size(); ++e)
            g.ez[e] = to_pos(1.0);
        for (int b = 0; b < 8; ++b) {
            const double a = -15 + 30.0 * b / 7;
            const double x = beside(g, 18 + 4 * b, offsets[b]);
            add_beam(g, x, 0, a, x, std::sin(a * M_PI / 180));
        }
        aperture(g, 1.0, 50, 0.5);
        g.d.capture_offset = 20;
        list.push_back(g);
    }
    {
        Geometry g = geometry("linear plane 45, lines 45 beside elements, 30 MSPS", 30e6, 1540, 0, 0, 512);
        linear_array(g, 64, 0.3);
        for (int b = 0; b < 8; ++b) {
            const double x = beside(g, 8 + 4 * b, offsets[b]);
            add_beam(g, x, 0, 45, x, std::sin(M_PI / 4));
        }
        transmit(g, 45);
        aperture(g, 1.0, 60, 0.5);
        list.push_back(g);
    }
    return list;
}

struct Score {
    long counted = 0, equal = 0, pairs = 0, pairs_equal = 0, step_faults = 0;
    long first = 0, first_equal = 0, near = 0;
    long worst = 0, worst_all = 0, worst_first = 0;
};

static Score score(const Geometry &g, const Build &build) {
    Descriptor d = g.d;
    const int elements = int(g.ex.size());
    d.groups = elements / build.lanes;
    d.beams = int(d.beam.size());
    TableBank tables;
    tables.word[kElement].assign(4 * build.channels_max(), 0);
    for (int e = 0; e < elements; ++e) {
        tables.word[kElement][4 * e] = uint32_t(g.ex[size_t(e)]) & 0xFFFFF;
        tables.word[kElement][4 * e + 1] = uint32_t(g.ez[size_t(e)]) & 0xFFFFF;
    }

    Score total;
    const double s = d.scale / 1048576.0;
    const double us = d.tx_sin / 32768.0, uc = d.tx_cos / 32768.0;
    const double ax = s * d.tx_origin_x / 4096.0, az = s * d.tx_origin_z / 4096.0;
    const double vx = s * d.tx_source_x / 4096.0, vz = s * d.tx_source_z / 4096.0;
    for (int b = 0; b < d.beams; ++b) {
        std::vector<uint32_t> delay;
        focus_delays(d, b, tables, build, delay);
        const Beam &beam = d.beam[size_t(b)];
        const double bs = beam.dir_sin / 32768.0, bc = beam.dir_cos / 32768.0;
        std::vector<char> near(size_t(elements) * size_t((d.count + 63) / 64), 0);
        for (int n = 0; n < d.count; ++n) {
            const double t = (d.start + n) / 2.0;
            const double px = s * beam.origin_x / 4096.0 + t * bs;
            const double pz = s * beam.origin_z / 4096.0 + t * bc;
            const double tx = d.tx_model == 2 ? std::hypot(px - vx, pz - vz) - std::hypot(ax - vx, az - vz)
                                              : (px - ax) * us + (pz - az) * uc;
            const double depth = t / s;
            const double centre = g.beam_ap[size_t(b)] / 4096.0 + g.beam_drift[size_t(b)] / 32768.0 * depth;
            const double half = std::max(g.ap_min / 4096.0, g.slope / 32768.0 * depth);
            for (int c = 0; c < elements; ++c) {
                const double ex = s * g.ex[size_t(c)] / 4096.0, ez = s * g.ez[size_t(c)] / 4096.0;
                const double r = std::hypot(px - ex, pz - ez);
                const double value = tx + r + d.delay_adjust / 16.0 - d.capture_offset;
                const long exact = std::min(std::max(long(std::floor(16 * value + 0.5)), 0L), (1L << 20) - 1);
                const long got = long(delay[size_t(n) * elements + c]);
                const long diff = std::labs(exact - got);

                // Pairs with a non-zero weight: inside the aperture and the acceptance angle
                bool counted = std::fabs(g.ea[size_t(c)] / 4096.0 - centre) <= half;
                if (g.accept_cos && r > 0) {
                    const double cosine = ((px - ex) * g.es[size_t(c)] + (pz - ez) * g.ec[size_t(c)]) / 32768.0 / r;
                    counted = counted && cosine >= g.accept_cos / 32768.0;
                }
                ++total.pairs;
                total.pairs_equal += diff == 0;
                total.worst_all = std::max(total.worst_all, diff);
                if (r < 16 && !near[size_t(n / 64) * elements + c]) {
                    near[size_t(n / 64) * elements + c] = 1;
                    ++total.near;
                }
                if (n < 64) {
                    ++total.first;
                    total.first_equal += diff == 0;
                    total.worst_first = std::max(total.worst_first, diff);
                }
                if (counted) {
                    ++total.counted;
                    total.equal += diff == 0;
                    total.worst = std::max(total.worst, diff);
                }
                if (n > 0) {
                    const long step = got - long(delay[size_t(n - 1) * elements + c]);
                    total.step_faults += step < 0 || step > 16;
                }
            }
        }
    }
    return total;
}

static void near_skin_accuracy() {
    Build build;
    Score all;
    std::printf("%-66s %5s %8s %8s %5s %8s %8s %5s %8s %5s %5s\n", "geometry", "near", "counted", "equal %", "worst",
                "pairs", "equal %", "worst", "tile 0 %", "worst", "steps");
    for (const Geometry &g : near_skin_geometries()) {
        const Score t = score(g, build);
        const double equal = 100.0 * t.equal / std::max(t.counted, 1L);
        std::printf("%-66s %5ld %8ld %8.3f %5ld %8ld %8.3f %5ld %8.3f %5ld %5ld\n", g.name, t.near, t.counted, equal,
                    t.worst, t.pairs, 100.0 * t.pairs_equal / t.pairs, t.worst_all, 100.0 * t.first_equal / t.first,
                    t.worst_first, t.step_faults);
        if (t.counted == 0 || t.worst > 1 || t.step_faults || t.equal * 1000 < t.counted * 999) {
            std::printf("FAIL near-skin delays: %s\n", g.name);
            ++failures;
        }
        all.counted += t.counted;
        all.equal += t.equal;
        all.worst = std::max(all.worst, t.worst);
    }
    std::printf("%-72s %8ld %8.3f %5ld\n", "all near-skin geometries (counted pairs)", all.counted,
                100.0 * all.equal / std::max(all.counted, 1L), all.worst);
}

// Every delay of the focusing study's output, written by dv/scripts/focus_study_dump.py
static void study_delays(const std::string &path) {
    std::ifstream in(path);
    if (!in) {
        std::printf("FAIL study delays: cannot read %s\n", path.c_str());
        ++failures;
        return;
    }
    auto broken = [&](const std::string &why) {
        std::printf("FAIL study delays: %s: %s\n", path.c_str(), why.c_str());
        ++failures;
    };

    Build build;
    long geometries = 0, compared = 0;
    std::string line;
    std::getline(in, line);
    while (std::getline(in, line)) {
        if (line.compare(0, 9, "geometry ") != 0)
            return broken("expected a geometry, got: " + line.substr(0, 60));
        const std::string name = line.substr(9);

        Descriptor d;
        int elements = 0, beams = 0;
        std::string word;
        in >> word >> d.scale >> d.tx_model >> d.tx_sin >> d.tx_cos >> d.tx_origin_x >> d.tx_origin_z >>
            d.tx_source_x >> d.tx_source_z >> d.delay_adjust >> d.capture_offset >> d.start >> d.count;
        if (!in || word != "event")
            return broken(name + ": bad event line");
        in >> word >> elements;
        if (!in || word != "elements" || elements <= 0 || elements % build.lanes)
            return broken(name + ": bad element count");
        TableBank tables;
        tables.word[kElement].assign(4 * size_t(elements), 0);
        for (int e = 0; e < elements; ++e) {
            int32_t x = 0, z = 0;
            in >> x >> z;
            tables.word[kElement][4 * e] = uint32_t(x) & 0xFFFFF;
            tables.word[kElement][4 * e + 1] = uint32_t(z) & 0xFFFFF;
        }
        in >> word >> beams;
        if (!in || word != "beams" || beams <= 0)
            return broken(name + ": bad beam count");
        for (int b = 0; b < beams; ++b) {
            Beam beam;
            in >> beam.origin_x >> beam.origin_z >> beam.dir_sin >> beam.dir_cos;
            d.beam.push_back(beam);
        }
        d.beams = beams;
        d.groups = elements / build.lanes;
        if (!in || d.count <= 0)
            return broken(name + ": bad beams or count");

        long mismatches = 0;
        std::vector<uint32_t> delay;
        for (int b = 0; b < beams; ++b) {
            focus_delays(d, b, tables, build, delay);
            for (int e = 0; e < elements; ++e) {
                int beam = -1, element = -1;
                long wanted = -1;
                std::string steps;
                in >> word >> beam >> element >> wanted >> steps;
                if (!in || word != "line" || beam != b || element != e || int(steps.size()) != d.count - 1)
                    return broken(name + ": bad line of beam " + std::to_string(b) + " element " +
                                  std::to_string(e));
                for (int n = 0; n < d.count; ++n) {
                    if (n > 0) {
                        const char c = steps[size_t(n - 1)];
                        const char *at = std::strchr("0123456789abcdefg", c);
                        if (!c || !at)
                            return broken(name + ": bad step character");
                        wanted += at - "0123456789abcdefg";
                    }
                    const long seen = long(delay[size_t(n) * elements + e]);
                    if (seen != wanted && mismatches++ < 5)
                        std::printf("FAIL study delay: %s, beam %d, element %d, output %d: got %ld, study %ld\n",
                                    name.c_str(), b, e, n, seen, wanted);
                    ++compared;
                }
            }
        }
        std::getline(in, line);
        if (mismatches) {
            std::printf("FAIL study delays: %s: %ld mismatches\n", name.c_str(), mismatches);
            ++failures;
        }
        ++geometries;
    }
    if (!geometries)
        return broken("no geometry");
    std::printf("study delays: %ld geometries, %ld delays compared\n", geometries, compared);
}

// An abort leaves alone an event whose status write first showed AWVALID by the cycle in
// which the abort takes effect. The event is an invalid descriptor, so it has no lines.
static void abort_status_issue() {
    struct Silent : StreamSource {
        int adc(int, uint64_t) const override { return 0; }
    } silent;
    const uint64_t ring = 0x100000000ull;
    auto txn = [](Op op, uint64_t cycle, uint64_t address = 0, uint32_t data = 0) {
        Txn t;
        t.op = op;
        t.cycle = cycle;
        t.address = address;
        t.data = data;
        return t;
    };
    // AWVALID cycle against the abort's log entry (the cycle after the write completes)
    const struct {
        const char *what;
        int awvalid;
        bool aborted;
    } steps[] = {
        {"status write issued before the abort", -2, false},
        {"status write issued as the abort takes effect", 0, false},
        {"status write issued after the abort", 1, true},
    };
    for (const auto &step : steps) {
        const uint64_t abort_at = 100;
        const uint64_t awvalid = uint64_t(int64_t(abort_at) + step.awvalid);
        std::vector<Txn> log;
        log.push_back(txn(Op::Reset, 0));
        log.push_back(txn(Op::ApbWrite, 2, reg::kRingBaseLo, uint32_t(ring)));
        log.push_back(txn(Op::ApbWrite, 4, reg::kRingBaseHi, uint32_t(ring >> 32)));
        log.push_back(txn(Op::ApbWrite, 6, reg::kRingSize, 4));
        log.push_back(txn(Op::ApbWrite, 8, reg::kRingTail, 1));
        log.push_back(txn(Op::ApbWrite, 10, reg::kCtrl, 1));
        log.push_back(txn(Op::FetchStart, 12, ring));
        log.push_back(txn(Op::FetchDone, 30, ring));
        log.push_back(txn(Op::Fire, 40));
        if (awvalid < abort_at)
            log.push_back(txn(Op::StatusIssued, awvalid, ring + 0x70));
        log.push_back(txn(Op::ApbWrite, abort_at, reg::kCtrl, 2));
        if (awvalid >= abort_at)
            log.push_back(txn(Op::StatusIssued, awvalid, ring + 0x70));
        log.push_back(txn(Op::StatusSeen, abort_at + 30, ring + 0x70));
        Model model(Build(), silent);
        const Results results = model.run(log);
        if (results.statuses.size() != 1) {
            expect(step.what, (long long)results.statuses.size(), 1);
            continue;
        }
        const uint32_t flags = results.statuses[0].word[0];
        expect(step.what, (flags & kAborted) != 0, step.aborted);
        expect(step.what, flags & (kDone | kInvalid), kDone | kInvalid);
        for (const std::string &note : results.notes)
            if (note.rfind("reset at", 0) != 0) {
                std::printf("FAIL %s: %s\n", step.what, note.c_str());
                ++failures;
            }
    }
}

// Two compounding sets interleaved, with a failure in set 1, and an index-0 event whose first beam
// accumulates by its MODE word while its twin beam writes
static void sets_and_modes() {
    struct Ramp : StreamSource {
        int adc(int channel, uint64_t t) const override { return int((channel * 37 + t * 101) % 2001) - 1000; }
    } ramp;
    const uint64_t ring = 0x100000000ull;
    const uint64_t line_a = 0x200000000ull, line_b = 0x200001000ull, line_c = 0x200002000ull, line_d = 0x200003000ull;
    const uint32_t initial = 0x01000000;
    std::vector<Txn> log;
    uint64_t cycle = 0, sample = 0;
    auto add = [&](Op op, uint64_t address = 0, uint32_t data = 0) {
        Txn t;
        t.op = op;
        t.cycle = cycle;
        t.sample_time = sample;
        t.samples_before = sample;
        t.address = address;
        t.data = data;
        log.push_back(t);
        cycle += 2;
    };
    auto table = [&](int code, int word, uint32_t value) {
        add(Op::ApbWrite, reg::kTableBase + 0x4000u * uint32_t(code) + 4u * uint32_t(word), value);
    };

    // Tables of bank 0: eight elements 0.3 mm apart, flat window, a FIR that passes tap 3
    const Build build;
    for (int e = 0; e < build.lanes; ++e) {
        const uint32_t x = uint32_t(std::lround((e - 3.5) * 0.3 * 4096)) & 0xFFFFF;
        table(kElement, 4 * e, x);
        table(kElement, 4 * e + 2, x);
        table(kElement, 4 * e + 3, 32767u << 16);
        table(kTrim, e, 4096u << 16);
    }
    for (int k = 0; k < 256; ++k)
        table(kWindow, k, 65535);
    for (int phase = 0; phase < 16; ++phase)
        table(kFir, 8 * phase + 3, 32767);

    // Set, index, per-beam bit and the lines of each beam with its MODE word
    struct Plan {
        int set, index;
        bool valid, per_beam;
        std::vector<std::pair<uint64_t, uint32_t>> beams;
    };
    const Plan plans[] = {
        {1, 0, false, false, {}},
        {0, 0, true, true, {{line_a, 1}, {line_b, 0}}},
        {1, 1, true, false, {{line_c, 0}}},
        {0, 1, true, false, {{line_d, 0}}},
        {1, 0, true, false, {{line_c, 0}}},
        {1, 1, true, false, {{line_c, 0}}},
    };
    const int events = int(sizeof plans / sizeof plans[0]);
    add(Op::ApbWrite, reg::kRingBaseLo, uint32_t(ring));
    add(Op::ApbWrite, reg::kRingBaseHi, uint32_t(ring >> 32));
    add(Op::ApbWrite, reg::kRingSize, uint32_t(events + 1));
    for (int n = 0; n < 16; ++n)
        add(Op::MemWrite, line_a + 4 * n, initial);
    for (int i = 0; i < events; ++i) {
        const Plan &plan = plans[i];
        const uint64_t slot = ring + 2048ull * i;
        const uint32_t beams = uint32_t(plan.beams.size());
        const uint32_t words[] = {beams | 1u << 6 | uint32_t(plan.per_beam) << 19 | uint32_t(plan.set) << 20 |
                                      uint32_t(plan.index) << 24,
                                  64u << 16, 15, 16, 27262976, 32767u << 16, 0, 0, 0, 0, 0, 16384, 4096, 0, 256};
        for (int w = 0; w < 15; ++w)
            add(Op::MemWrite, slot + 4 * w, words[w]);
        for (uint32_t b = 0; b < beams; ++b) {
            add(Op::MemWrite, slot + 0x80 + 32 * b + 8, 32767u << 16);
            add(Op::MemWrite, slot + 0x80 + 32 * b + 20, uint32_t(plan.beams[b].first));
            add(Op::MemWrite, slot + 0x80 + 32 * b + 24, uint32_t(plan.beams[b].first >> 32));
            add(Op::MemWrite, slot + 0x80 + 32 * b + 28, plan.beams[b].second);
        }
    }
    add(Op::ApbWrite, reg::kRingTail, uint32_t(events));
    add(Op::ApbWrite, reg::kCtrl, 1);
    for (int i = 0; i < events; ++i) {
        const uint64_t slot = ring + 2048ull * i;
        add(Op::FetchStart, slot);
        add(Op::FetchDone, slot);
        cycle += 10;
        add(Op::Fire);
        sample += 100;
        add(Op::StatusIssued, slot + 0x70);
        add(Op::StatusSeen, slot + 0x70);
    }
    add(Op::Quiesce);

    Model model(build, ramp);
    const Results results = model.run(log);
    if (results.events.size() != size_t(events)) {
        expect("events of the set test", (long long)results.events.size(), events);
        return;
    }
    const uint32_t broken[] = {0, 0, kCompoundBroken, 0, 0, 0};
    for (int i = 0; i < events; ++i) {
        expect("INVALID of the set test", (results.events[i].flags & kInvalid) != 0, !plans[i].valid);
        expect("COMPOUND_BROKEN by set", results.events[i].flags & kCompoundBroken, broken[i]);
    }

    // Line A took the initial word plus the value that its twin wrote on line B
    bool any = false;
    for (int n = 0; n < 16; ++n) {
        const int32_t twin = int32_t(results.memory.read32(line_b + 4 * n));
        any |= twin != 0;
        expect("accumulated MODE word", int32_t(results.memory.read32(line_a + 4 * n)), int32_t(initial) + twin);
    }
    expect("set test lines not zero", any, 1);
}

// Framing rules of the sample stream on four groups, with the fire before sample time 0 and the
// fault in sample time 5, inside the wait for a capture offset of 20
static void framing_examples() {
    const struct {
        const char *what;
        uint64_t time;
        Op op;
        int group;
        uint64_t errors;
        long long stored;  // groups stored in the faulty sample time, -1 for none
    } cases[] = {
        {"groups 0, 2, 1, 3", 5, Op::SwapBeat, 1, 3, 0x3},
        {"group 2 missing", 5, Op::DropBeat, 2, 2, 0x3},
        {"group 2 repeated", 5, Op::DupBeat, 2, 1, 0xF},
        {"group 3 with a group beyond G", 5, Op::SwapBeat, 3, 0, 0xF},
        {"group 0 repeated", 5, Op::DupBeat, 0, 1, 0x1},
        {"group 0 missing", 5, Op::DropBeat, 0, 3, -1},
        {"group 0 missing before the first group-0 beat", 0, Op::DropBeat, 0, 0, -1},
        {"groups 1, 0, 2, 3 in sample time 0", 0, Op::SwapBeat, 0, 3, 0x1},
    };
    for (const auto &c : cases) {
        const Framing framing = replay_framing(4, 0, {{c.time, c.op, c.group}}, UINT64_MAX);
        expect(c.what, (long long)framing.errors, (long long)c.errors);
        const auto kept = framing.stored.find(c.time);
        expect(c.what, kept == framing.stored.end() ? -1 : (long long)kept->second, c.stored);
    }

    // Two faulty sample times in a row, and a missing last group that a fire cuts short
    const Framing twice = replay_framing(4, 0, {{5, Op::DropBeat, 3}, {6, Op::DropBeat, 0}}, UINT64_MAX);
    expect("group 3 in the period after its own", (long long)twice.errors, 2);
    expect("group 3 in the period after its own", (long long)twice.stored.at(5), 0xF);
    const Framing cut = replay_framing(4, 0, {{9, Op::DropBeat, 3}}, 10);
    expect("group 3 cut by a fire", (long long)cut.errors, 0);
}

int main(int argc, char **argv) {
    std::string study = std::string(__FILE__).substr(0, std::string(__FILE__).rfind('/') + 1) +
                        "../tests/cases/focus_study_delays.txt";
    for (int i = 1; i < argc; ++i) {
        if (!std::strcmp(argv[i], "--study") && i + 1 < argc) {
            study = argv[++i];
        } else {
            std::printf("usage: %s [--study FILE]\n", argv[0]);
            return 2;
        }
    }
    study_delays(study);
    focusing_example();
    virtual_source_example();
    virtual_source_reference();
    transmit_weight_sum();
    focusing_reference();
    near_skin_accuracy();
    apodization_example();
    arithmetic_examples();
    nco_example();
    abort_status_issue();
    sets_and_modes();
    framing_examples();
    std::printf("%s\n", failures ? "model self-test failed" : "model self-test passed");
    return failures ? 1 : 0;
}
