// Receive delays of one beam

#include <algorithm>
#include <cmath>

#include "dwd_model.h"

namespace dwd {

namespace {

using u128 = unsigned __int128;

uint64_t isqrt128(u128 value) {
    uint64_t root = uint64_t(std::sqrt(double(value)));
    while (u128(root) * root > value)
        --root;
    while (u128(root + 1) * (root + 1) <= value)
        ++root;
    return root;
}

int64_t wrap(uint64_t value, int bits) {
    const uint64_t mask = (bits == 64) ? ~0ull : ((1ull << bits) - 1);
    value &= mask;
    if (bits < 64 && (value >> (bits - 1)) & 1)
        value |= ~mask;
    return int64_t(value);
}

struct Evaluation {
    int64_t r = 0;   // 16 fraction bits
    int64_t g = 0;   // 31 fraction bits
    int64_t r1 = 0;  // 24 fraction bits
    int64_t r2 = 0;  // 24 fraction bits
};

int64_t scaled(int64_t mm, int64_t scale) { return (mm * scale + (1 << 15)) >> 16; }

// Evaluation from a scaled difference (sx, sz) at 16 fraction bits
Evaluation evaluate_scaled(int64_t sx, int64_t sz, int64_t m, int64_t ds, int64_t dc, int64_t ks, int64_t kc) {
    Evaluation e;
    const int64_t vx = sx + m * ds;
    const int64_t vz = sz + m * dc;
    const u128 q = u128(__int128(vx) * vx) + u128(__int128(vz) * vz);
    e.g = vx * ks + vz * kc;
    e.r = int64_t(isqrt128(q));
    if (e.r == 0)
        return e;
    const int64_t w = ds * ds + dc * dc;
    const uint64_t magnitude = uint64_t(e.g < 0 ? -e.g : e.g);
    int64_t r1 = int64_t(std::min<u128>((u128(magnitude) << 9) / u128(e.r), (u128(1) << 25) - 1));
    e.r1 = e.g < 0 ? -r1 : r1;
    const int64_t k = std::max<int64_t>((w >> 6) - ((e.r1 * e.r1) >> 24), 0);
    e.r2 = std::min<int64_t>((k << 16) / e.r, (int64_t(1) << 27) - 1);
    return e;
}

Evaluation evaluate(int64_t dx, int64_t dz, int64_t m, int64_t ds, int64_t dc, int64_t ks, int64_t kc, int64_t scale) {
    return evaluate_scaled(scaled(dx, scale), scaled(dz, scale), m, ds, dc, ks, kc);
}

int64_t floor_div(int64_t a, int64_t b) {
    int64_t q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0)))
        --q;
    return q;
}

struct Anchor {
    int64_t value = 0;  // 27 fraction bits
    int64_t slope = 0;  // 24 fraction bits
    int64_t curve = 0;  // 24 fraction bits
};

// Closest approach of a pair over the block from m: its centre in the block, or -1 when the pair is far
int near_centre(int64_t dx, int64_t dz, int64_t m, int64_t ds, int64_t dc, int64_t scale) {
    const int64_t sx = (dx * scale + (1 << 15)) >> 16;
    const int64_t sz = (dz * scale + (1 << 15)) >> 16;
    const int64_t vx = sx + m * ds;
    const int64_t vz = sz + m * dc;
    const int64_t g = vx * ds + vz * dc;
    const int64_t cross = vx * dc - vz * ds;
    if (g >= 0) {
        const uint64_t r = isqrt128(u128(__int128(vx) * vx) + u128(__int128(vz) * vz));
        return r < (uint64_t(1) << 20) ? 0 : -1;
    }
    const int64_t ahead = (-g) >> 30;
    const int64_t distance = cross < 0 ? -cross : cross;
    if (ahead < 96 && distance < (int64_t(1) << 35))
        return int(std::min<int64_t>(ahead, 64));
    return -1;
}

// Widest anchor spacing of a near pair at k outputs from its centre
int dense_spacing(int k) {
    if (k < 4)
        return 1;
    int log = 0;
    while ((2 << log) <= k)
        ++log;
    return 1 << (log - 1);
}

}  // namespace

VirtualBeam virtual_beam(const Descriptor &d, int beam_index) {
    VirtualBeam v;
    const Beam &beam = d.beam[beam_index];
    const int64_t scale = d.scale;
    const int64_t us = d.tx_sin, uc = d.tx_cos;
    const int64_t ds = beam.dir_sin, dc = beam.dir_cos;

    // Per event
    v.zf = scaled(d.focus, scale);
    v.zs = scaled(d.zone, scale);
    const int64_t fx = (v.zf * us + (1 << 14)) >> 15;
    const int64_t fz = (v.zf * uc + (1 << 14)) >> 15;

    // Per beam
    v.sx = scaled(int64_t(beam.origin_x) - d.tx_origin_x, scale) - fx;
    v.sz = scaled(int64_t(beam.origin_z) - d.tx_origin_z, scale) - fz;
    v.w0 = v.sx * us + v.sz * uc;
    v.du = ds * us + dc * uc;
    if (v.du <= 0)
        return v;

    // Zone tiles, clamped to the line's tile count
    const int64_t tiles = (d.count + 63) / 64;
    const int64_t base = v.w0 + int64_t(d.start) * v.du;
    const int64_t edge = v.zs << 15;
    v.near_tiles = std::min(tiles, std::max<int64_t>(0, floor_div(-edge - base, 64 * v.du)));
    v.far_tile = std::min(tiles, std::max<int64_t>(0, -floor_div(base - edge, 64 * v.du)));

    // Branch offsets from |P - F| at the first zone tile and the first far tile
    auto offset = [&](int64_t tile) {
        const int64_t m = int64_t(d.start) + 64 * tile;
        const int64_t w = v.w0 + m * v.du;
        const Evaluation e = evaluate_scaled(v.sx, v.sz, m, ds, dc, ds, dc);
        return e.r - ((w < 0 ? -w : w) >> 15);
    };
    v.near_offset = offset(v.near_tiles);
    v.far_offset = offset(v.far_tile);
    return v;
}

BeamTerm virtual_term(const VirtualBeam &v, const Beam &beam, int tile, int64_t m) {
    BeamTerm t;
    const Evaluation e = evaluate_scaled(v.sx, v.sz, m, beam.dir_sin, beam.dir_cos, beam.dir_sin, beam.dir_cos);
    if (tile < v.near_tiles) {
        t.value = (v.zf - e.r + v.near_offset) * (int64_t(1) << 11);
        t.slope = -e.r1;
        t.curve = -e.r2;
    } else if (tile >= v.far_tile) {
        t.value = (v.zf + e.r - v.far_offset) * (int64_t(1) << 11);
        t.slope = e.r1;
        t.curve = e.r2;
    } else {
        t.value = ((v.zf * (int64_t(1) << 15)) + v.w0 + m * v.du) >> 4;
        t.slope = v.du >> 6;
    }
    return t;
}

void focus_delays(const Descriptor &d, int beam_index, const TableBank &tables, const Build &build,
                  std::vector<uint32_t> &delay, std::vector<uint8_t> *clamp) {
    const int channels = d.groups * build.lanes;
    const Beam &beam = d.beam[beam_index];
    const int64_t scale = d.scale;
    const int64_t ds = beam.dir_sin, dc = beam.dir_cos;
    const int64_t us = d.tx_sin, uc = d.tx_cos;
    const int64_t constant = (int64_t(d.delay_adjust) * (int64_t(1) << 23)) - (int64_t(d.capture_offset) << 27);
    delay.assign(size_t(d.count) * channels, 0);
    if (clamp)
        clamp->assign(size_t(d.count) * channels, 0);
    const VirtualBeam virt = d.virtual_source() ? virtual_beam(d, beam_index) : VirtualBeam();

    int64_t k_div = 0;
    if (d.tx_model == 2)
        k_div = evaluate(int64_t(d.tx_origin_x) - d.tx_source_x, int64_t(d.tx_origin_z) - d.tx_source_z, 0, ds, dc, ds,
                         dc, scale)
                    .r;

    // Beam term at depth index m of a block in the given tile
    auto transmit = [&](int tile, int64_t m, int64_t *vt, int64_t *ft1, int64_t *ft2) {
        if (d.virtual_source()) {
            const BeamTerm t = virtual_term(virt, beam, tile, m);
            *vt = t.value;
            *ft1 = t.slope;
            *ft2 = t.curve;
        } else if (d.tx_model == 2) {
            const Evaluation e = evaluate(int64_t(beam.origin_x) - d.tx_source_x,
                                          int64_t(beam.origin_z) - d.tx_source_z, m, ds, dc, ds, dc, scale);
            *vt = (e.r - k_div) * (int64_t(1) << 11);
            *ft1 = e.r1;
            *ft2 = e.r2;
        } else {
            const Evaluation e = evaluate(int64_t(beam.origin_x) - d.tx_origin_x,
                                          int64_t(beam.origin_z) - d.tx_origin_z, m, ds, dc, us, uc, scale);
            *vt = e.g >> 4;
            *ft1 = (ds * us + dc * uc) >> 6;
            *ft2 = 0;
        }
    };

    const int tiles = (d.count + 63) / 64;
    std::vector<uint32_t> last(channels, 0);
    for (int tile = 0; tile < tiles; ++tile) {
        const int64_t first_m = int64_t(d.start) + 64 * tile;
        const int count = std::min(64, d.count - 64 * tile);

        // Beam terms, evaluated once per anchor index that some pair uses
        Anchor term[65];
        bool have_term[65] = {};
        auto term_at = [&](int index) -> const Anchor & {
            if (!have_term[index]) {
                transmit(tile, first_m + index, &term[index].value, &term[index].slope, &term[index].curve);
                have_term[index] = true;
            }
            return term[index];
        };

        for (int c = 0; c < channels; ++c) {
            const int64_t ex = sign_extend(tables.word[kElement][4 * c], 20);
            const int64_t ez = sign_extend(tables.word[kElement][4 * c + 1], 20);
            const int64_t dx = int64_t(beam.origin_x) - ex;
            const int64_t dz = int64_t(beam.origin_z) - ez;

            int places[65];
            int anchors = 0;
            const int centre = near_centre(dx, dz, first_m, ds, dc, scale);
            if (centre < 0) {
                places[anchors++] = 0;
                places[anchors++] = 32;
                places[anchors++] = 64;
            } else {
                for (int i = 0; i <= 64; ++i)
                    if (i % dense_spacing(std::abs(i - centre)) == 0)
                        places[anchors++] = i;
            }

            Anchor anchor[65];
            for (int a = 0; a < anchors; ++a) {
                const Evaluation e = evaluate(dx, dz, first_m + places[a], ds, dc, ds, dc, scale);
                const Anchor &t = term_at(places[a]);
                anchor[a].value = e.r * (int64_t(1) << 11) + t.value + constant;
                anchor[a].slope = e.r1 + t.slope;
                anchor[a].curve = e.r2 + t.curve;
            }

            for (int span = 0; span + 1 < anchors; ++span) {
                const int first = places[span];
                const int next = places[span + 1];
                if (first >= count)
                    break;
                int h = 0;
                while ((1 << h) < next - first)
                    ++h;

                // Quintic through both anchors, then forward differences per output
                const Anchor &pa = anchor[span], &pb = anchor[span + 1];
                const int64_t a0 = pa.value;
                const int64_t a1 = pa.slope * (int64_t(1) << (h + 2));
                const int64_t a2 = pa.curve * (int64_t(1) << (2 * h));
                const int64_t b1 = pb.slope * (int64_t(1) << (h + 2));
                const int64_t b2 = pb.curve * (int64_t(1) << (2 * h));
                const int64_t e0 = pb.value - a0 - a1 - a2;
                const int64_t e1 = b1 - a1 - 2 * a2;
                const int64_t e2 = b2 - a2;
                const int64_t coefficient[6] = {a0, a1, a2, 10 * e0 - 4 * e1 + e2, -15 * e0 + 7 * e1 - 2 * e2,
                                                6 * e0 - 3 * e1 + e2};
                uint64_t ck[6];
                for (int k = 1; k <= 5; ++k)
                    ck[k] = uint64_t(coefficient[k]) << (25 - k * h);
                const uint64_t x1 = ck[1] + ck[2] + ck[3] + ck[4] + ck[5];
                const uint64_t x2 = 2 * ck[2] + 6 * ck[3] + 14 * ck[4] + 30 * ck[5];
                const uint64_t x3 = 6 * ck[3] + 36 * ck[4] + 150 * ck[5];
                const uint64_t x4 = 24 * ck[4] + 240 * ck[5];
                const uint64_t x5 = 120 * ck[5];

                int64_t reg[6];
                reg[0] = wrap(uint64_t(a0) << 9, 54);
                const uint64_t xs[6] = {0, x1, x2, x3, x4, x5};
                for (int j = 1; j <= 5; ++j)
                    reg[j] = wrap(uint64_t(int64_t(xs[j]) >> 16), 44);

                for (int n = first; n < next && n < count; ++n) {
                    const int64_t rounded = std::min<int64_t>(std::max<int64_t>((reg[0] + (int64_t(1) << 31)) >> 32, 0),
                                                              (1 << 20) - 1);
                    const int output = 64 * tile + n;
                    uint32_t y;
                    if (output == 0)
                        y = uint32_t(rounded);
                    else
                        y = last[c] + uint32_t(std::min<int64_t>(std::max<int64_t>(rounded - last[c], 0), 16));
                    delay[size_t(output) * channels + c] = y;
                    if (clamp)
                        (*clamp)[size_t(output) * channels + c] = int64_t(y) != rounded;
                    last[c] = y;

                    reg[0] = wrap(uint64_t(reg[0]) + uint64_t(reg[1]), 54);
                    reg[1] = wrap(uint64_t(reg[1]) + uint64_t(reg[2]), 44);
                    reg[2] = wrap(uint64_t(reg[2]) + uint64_t(reg[3]), 44);
                    reg[3] = wrap(uint64_t(reg[3]) + uint64_t(reg[4]), 44);
                    reg[4] = wrap(uint64_t(reg[4]) + uint64_t(reg[5]), 44);
                }
            }
        }
    }
}

}  // namespace dwd
