// Worked examples and a double-precision check of the delays

#include <cmath>
#include <cstdio>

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

// Stepped delays against round(16 * delay) in double precision, plane wave, every pair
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

    long equal = 0, total = 0, worst = 0;
    const double s = d.scale / 1048576.0;
    for (int n = 0; n < d.count; ++n)
        for (int c = 0; c < channels; ++c) {
            const double t = (d.start + n) / 2.0;
            const double px = s * beam.origin_x / 4096.0 + t * beam.dir_sin / 32768.0;
            const double pz = s * beam.origin_z / 4096.0 + t * beam.dir_cos / 32768.0;
            const double ex = s * sign_extend(tables.word[kElement][4 * c], 20) / 4096.0;
            const double r = std::hypot(px - ex, pz);
            const double tx = px * d.tx_sin / 32768.0 + pz * d.tx_cos / 32768.0;
            const double value = tx + r + d.delay_adjust / 16.0 - d.capture_offset;
            const long exact = std::min(std::max(long(std::floor(16 * value + 0.5)), 0L), (1L << 20) - 1);
            const long diff = std::labs(exact - long(delay[size_t(n) * channels + c]));
            worst = std::max(worst, diff);
            equal += diff == 0;
            ++total;
        }
    if (worst > 1 || equal < total * 999 / 1000) {
        std::printf("FAIL focusing against double precision: %ld of %ld equal, worst %ld\n", equal, total, worst);
        ++failures;
    }
}

int main() {
    focusing_example();
    focusing_reference();
    apodization_example();
    arithmetic_examples();
    nco_example();
    std::printf("%s\n", failures ? "model self-test failed" : "model self-test passed");
    return failures ? 1 : 0;
}
