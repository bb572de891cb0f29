// Apodization weights of one beam

#include <algorithm>
#include <cmath>
#include <cstdlib>

#include "dwd_model.h"

namespace dwd {

namespace {

int64_t floor_div(int64_t a, int64_t b) {
    int64_t q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0)))
        --q;
    return q;
}

int64_t ceil_div(int64_t a, int64_t b) { return -floor_div(-a, b); }

int64_t isqrt(int64_t v) {
    int64_t r = int64_t(std::sqrt(double(v)));
    while (r * r > v)
        --r;
    while ((r + 1) * (r + 1) <= v)
        ++r;
    return r;
}

int bit_length(int64_t v) {
    int bits = 0;
    while (v > 0) {
        ++bits;
        v >>= 1;
    }
    return bits;
}

// Shift that brings max(h, 1) to 18 significant bits, applied to another value
int64_t normalize(int64_t value, int64_t h) {
    const int e = bit_length(std::max<int64_t>(h, 1));
    return e >= 18 ? value >> (e - 18) : value * (int64_t(1) << (18 - e));
}

int64_t reciprocal(int64_t h) { return ((int64_t(1) << 35) - 1) / normalize(std::max<int64_t>(h, 1), h); }

int64_t window_weight(int64_t d, int64_t h, const std::vector<uint32_t> &window) {
    const int64_t dn = normalize(d, h);
    const int64_t y = reciprocal(h);
    const int64_t top = 255 * 65536;
    int64_t p;
    if (dn >= (1 << 18))
        p = top;
    else if (dn < -(1 << 18))
        p = 0;
    else
        p = std::min<int64_t>(std::max<int64_t>(8355840 + ((255 * dn * y) >> 20), 0), top);
    const int k = int(p >> 16);
    const int64_t f = p & 0xFFFF;
    const int64_t low = window[k] & 0xFFFF;
    if (k == 255)
        return low;
    const int64_t high = window[k + 1] & 0xFFFF;
    return low + (((high - low) * f + 32768) >> 16);
}

// Linear steps between the anchors at 0, 32 and 64, with five fraction bits
int64_t stepped_weight(const int64_t anchor[3], int i) {
    return i <= 32 ? (32 * anchor[0] + (anchor[1] - anchor[0]) * i + 16) >> 5
                   : (32 * anchor[1] + (anchor[2] - anchor[1]) * (i - 32) + 16) >> 5;
}

}  // namespace

int64_t to_samples(int64_t mm_q12, uint32_t scale) { return (mm_q12 * int64_t(scale)) >> 20; }

int64_t drain_weight(int64_t sum, uint32_t weight) { return (sum * int64_t(weight) + (1 << 15)) >> 16; }

void transmit_weights(const Descriptor &d, int beam_index, const TableBank &tables, std::vector<uint32_t> &weight,
                      std::vector<uint8_t> &silent) {
    const int tiles = (d.count + 63) / 64;
    silent.assign(size_t(tiles), 0);
    if (!d.virtual_source() || beam_index >= d.beams) {
        weight.assign(size_t(d.count), 65536);
        return;
    }
    weight.assign(size_t(d.count), 0);

    const Beam &beam = d.beam[beam_index];
    const VirtualBeam v = virtual_beam(d, beam_index);
    const std::vector<uint32_t> &window = tables.word[kTxWindow];
    const int64_t us = d.tx_sin, uc = d.tx_cos;
    const int64_t ds = beam.dir_sin, dc = beam.dir_cos;
    const int64_t c0 = v.sx * uc - v.sz * us;
    const int64_t dv = ds * uc - dc * us;
    const int64_t half_min = 16 * to_samples(d.focal_width, d.scale);
    const int64_t spacing0 = 16 * to_samples(d.line_spacing, d.scale);
    const int64_t lines = std::max(d.tx_lines, 1);

    // Weight at depth index m, from its offsets w along and h across the transmit axis
    auto anchor_weight = [&](int64_t m) -> int64_t {
        const int64_t w = v.w0 + m * v.du;
        const int64_t h = c0 + m * dv;
        const int64_t half = std::max(half_min, (int64_t(d.tx_slope) * ((w < 0 ? -w : w) >> 15)) >> 15);
        const int64_t depth = std::max<int64_t>(((v.zf * (int64_t(1) << 15)) + w) >> 15, 0);
        const int64_t spacing = spacing0 + ((int64_t(d.spacing_growth) * depth) >> 20);
        const int64_t width = std::min(half, (lines * spacing) >> 1);
        const int64_t across = normalize((h < 0 ? -h : h) >> 15, width);
        const int64_t step = normalize(spacing, width);
        const __int128 y = reciprocal(width);

        const __int128 p = (__int128(across) * y) >> 11;
        int64_t value = 0;
        if (p < (__int128(1) << 24)) {
            const int j = int(p >> 16);
            const int64_t f = int64_t(p & 0xFFFF);
            const int64_t low = window[j] & 0xFFFF;
            const int64_t next = j == 255 ? 0 : (window[j + 1] & 0xFFFF);
            value = low + (((next - low) * f + (1 << 15)) >> 16);
        }
        const __int128 ratio = (__int128(step) * y) >> 19;
        const int64_t factor =
            int64_t(std::min<__int128>(std::max<__int128>(ratio, (int64_t(1) << 17) / lines), int64_t(1) << 16));
        return (value * factor + (1 << 15)) >> 16;
    };

    for (int tile = 0; tile < tiles; ++tile) {
        const int64_t r0 = int64_t(d.start) + 64 * tile;
        const int count = std::min(64, d.count - 64 * tile);
        int64_t anchor[3];
        for (int k = 0; k < 3; ++k)
            anchor[k] = anchor_weight(r0 + 32 * k);
        silent[size_t(tile)] = anchor[0] == 0 && anchor[1] == 0 && anchor[2] == 0;
        for (int i = 0; i < count; ++i)
            weight[size_t(64 * tile + i)] = uint32_t(stepped_weight(anchor, i));
    }
}

void apod_weights(const Descriptor &d, int beam_index, const TableBank &tables, const Build &build,
                  std::vector<uint16_t> &weight, std::vector<uint8_t> &active) {
    const int channels = d.groups * build.lanes;
    const int tiles = (d.count + 63) / 64;
    weight.assign(size_t(d.count) * channels, 0);
    active.assign(size_t(tiles) * channels, 0);
    if (beam_index >= d.beams)
        return;

    const Beam &beam = d.beam[beam_index];
    const std::vector<uint32_t> &element = tables.word[kElement];
    const std::vector<uint32_t> &window = tables.word[kWindow];

    // Event constants
    const int64_t hm16 = 16 * to_samples(int64_t(d.ap_min), d.scale);
    const int64_t c = std::min<int64_t>(d.ap_accept_cos, 32767);
    const int64_t s = isqrt((int64_t(1) << 30) - c * c);
    const int64_t slope = d.ap_slope;
    const int64_t ds = beam.dir_sin, dc = beam.dir_cos;

    auto centre16 = [&](int64_t r) { return 16 * to_samples(beam.ap_centre, d.scale) + int64_t(beam.ap_drift) * r; };
    auto half16 = [&](int64_t r) { return std::max(hm16, slope * r); };
    auto lo = [&](int64_t r) { return ceil_div(centre16(r) - half16(r), 16); };

    // A model 3 beam without transmit weight at the three anchors of a block takes no part in it
    std::vector<uint32_t> transmit;
    std::vector<uint8_t> silent;
    transmit_weights(d, beam_index, tables, transmit, silent);
    auto hi = [&](int64_t r) { return floor_div(centre16(r) + half16(r), 16); };

    for (int ch = 0; ch < channels; ++ch) {
        // Element terms
        const int64_t a12 = to_samples(sign_extend(element[4 * ch + 2], 20), d.scale);
        const int64_t a16 = 16 * a12;
        const int64_t ehx = to_samples(sign_extend(element[4 * ch], 20), d.scale) >> 11;
        const int64_t ehz = to_samples(sign_extend(element[4 * ch + 1], 20), d.scale) >> 11;
        const int64_t ns = sign_extend(element[4 * ch + 3], 16);
        const int64_t nc = sign_extend(element[4 * ch + 3] >> 16, 16);
        const int64_t w1x = (s * ns - c * nc) >> 15;
        const int64_t w1z = (s * nc + c * ns) >> 15;
        const int64_t w2x = (s * ns + c * nc) >> 15;
        const int64_t w2z = (s * nc - c * ns) >> 15;

        for (int tile = 0; tile < tiles; ++tile) {
            const int64_t r0 = int64_t(d.start) + 64 * tile;
            const int count = std::min(64, d.count - 64 * tile);

            // Acceptance at output 0 of the block, stepped along the beam
            const int64_t phx = (16 * to_samples(beam.origin_x, d.scale) + r0 * ds) >> 15;
            const int64_t phz = (16 * to_samples(beam.origin_z, d.scale) + r0 * dc) >> 15;
            const int64_t vx = phx - ehx, vz = phz - ehz;
            const int64_t g1 = vx * w1x + vz * w1z;
            const int64_t g2 = vx * w2x + vz * w2z;
            const int64_t dd1 = (ds * w1x + dc * w1z) >> 15;
            const int64_t dd2 = (ds * w2x + dc * w2z) >> 15;

            // Anchor weights
            int64_t anchor[3];
            for (int k = 0; k < 3; ++k) {
                const int64_t ra = r0 + 32 * k;
                anchor[k] = window_weight(a16 - centre16(ra), half16(ra), window);
            }

            // Activity mask
            const bool in_span = std::min(lo(r0), lo(r0 + 64)) <= a12 && a12 <= std::max(hi(r0), hi(r0 + 64));
            const bool may_accept = c == 0 || (std::max(g1, g1 + 64 * dd1) >= 0 && std::max(g2, g2 + 64 * dd2) >= 0);
            const bool any_weight = anchor[0] != 0 || anchor[1] != 0 || anchor[2] != 0;
            active[size_t(tile) * channels + ch] = in_span && may_accept && any_weight && !silent[size_t(tile)];
            if (silent[size_t(tile)])
                continue;

            for (int i = 0; i < count; ++i) {
                const int64_t r = r0 + i;
                const bool inside = std::llabs(a16 - centre16(r)) <= half16(r);
                const bool accepted = c == 0 || (g1 + i * dd1 >= 0 && g2 + i * dd2 >= 0);
                if (!inside || !accepted)
                    continue;
                weight[size_t(64 * tile + i) * channels + ch] = uint16_t(stepped_weight(anchor, i));
            }
        }
    }
}

}  // namespace dwd
