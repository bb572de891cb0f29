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

int64_t window_weight(int64_t d, int64_t h, const std::vector<uint32_t> &window) {
    const int64_t hr = std::max<int64_t>(h, 1);
    const int e = bit_length(hr);
    int64_t mh, dn;
    if (e >= 18) {
        mh = hr >> (e - 18);
        dn = d >> (e - 18);
    } else {
        mh = hr << (18 - e);
        dn = d * (int64_t(1) << (18 - e));
    }
    const int64_t y = ((int64_t(1) << 35) - 1) / mh;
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

}  // namespace

int64_t to_samples(int64_t mm_q12, uint32_t scale) { return (mm_q12 * int64_t(scale)) >> 20; }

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
            active[size_t(tile) * channels + ch] = in_span && may_accept && any_weight;

            for (int i = 0; i < count; ++i) {
                const int64_t r = r0 + i;
                const bool inside = std::llabs(a16 - centre16(r)) <= half16(r);
                const bool accepted = c == 0 || (g1 + i * dd1 >= 0 && g2 + i * dd2 >= 0);
                if (!inside || !accepted)
                    continue;
                const int64_t w = i <= 32 ? (32 * anchor[0] + (anchor[1] - anchor[0]) * i + 16) >> 5
                                          : (32 * anchor[1] + (anchor[2] - anchor[1]) * (i - 32) + 16) >> 5;
                weight[size_t(64 * tile + i) * channels + ch] = uint16_t(w);
            }
        }
    }
}

}  // namespace dwd
