// Test case file and the scenario built from it

#include "dwd_case.h"

#include <algorithm>
#include <climits>
#include <cmath>
#include <fstream>
#include <iterator>
#include <optional>
#include <sstream>

namespace dwd {

namespace {

std::string trim(const std::string &text) {
    const size_t first = text.find_first_not_of(" \t\r");
    if (first == std::string::npos)
        return "";
    const size_t last = text.find_last_not_of(" \t\r");
    return text.substr(first, last - first + 1);
}

uint64_t mix(uint64_t x) {
    x += 0x9E3779B97F4A7C15ull;
    x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
    x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
    return x ^ (x >> 31);
}

uint32_t q12(double mm) { return uint32_t(int32_t(std::lround(mm * 4096.0))) & 0xFFFFF; }

int32_t q15(double value) { return int32_t(std::max(-32768.0, std::min(32767.0, std::round(value * 32768.0)))); }

uint32_t pack_direction(double radians) {
    return (uint32_t(q15(std::sin(radians))) & 0xFFFF) | (uint32_t(q15(std::cos(radians))) << 16);
}

// Rounded to nearest, then the larger component moves toward zero until sin^2 + cos^2 <= 2^30
uint32_t pack_unit_direction(double radians) {
    int64_t sine = q15(std::sin(radians));
    int64_t cosine = q15(std::cos(radians));
    while (sine * sine + cosine * cosine > (int64_t(1) << 30)) {
        int64_t &larger = std::llabs(sine) > std::llabs(cosine) ? sine : cosine;
        larger -= larger > 0 ? 1 : -1;
    }
    return (uint32_t(sine) & 0xFFFF) | (uint32_t(cosine) << 16);
}

}  // namespace

// Case file

bool CaseFile::load(const std::string &path, std::string *error) {
    std::ifstream in(path);
    if (!in) {
        *error = "cannot open " + path;
        return false;
    }
    std::string line;
    int number = 0;
    while (std::getline(in, line)) {
        ++number;
        const size_t hash = line.find('#');
        if (hash != std::string::npos)
            line.resize(hash);
        line = trim(line);
        if (line.empty())
            continue;
        const size_t equals = line.find('=');
        if (equals == std::string::npos) {
            *error = path + ":" + std::to_string(number) + ": expected key = value";
            return false;
        }
        const std::string key = trim(line.substr(0, equals));
        if (values_.count(key)) {
            *error = path + ":" + std::to_string(number) + ": " + key + " given twice";
            return false;
        }
        values_[key] = trim(line.substr(equals + 1));
    }
    return true;
}

std::string CaseFile::text(const std::string &key, const std::string &fallback) const {
    auto it = values_.find(key);
    if (it == values_.end())
        return fallback;
    used_.insert(key);
    return it->second;
}

void CaseFile::select_build(const std::string &build) {
    std::map<std::string, std::string> chosen;
    for (const auto &item : values_) {
        for (const std::string name : {"large", "small"}) {
            const std::string prefix = name + ".";
            if (item.first.compare(0, prefix.size(), prefix) != 0)
                continue;
            used_.insert(item.first);
            if (name == build)
                chosen[item.first.substr(prefix.size())] = item.second;
        }
    }
    for (const auto &item : chosen)
        values_[item.first] = item.second;
}

long long CaseFile::integer(const std::string &key, long long fallback) const {
    auto it = values_.find(key);
    if (it == values_.end())
        return fallback;
    used_.insert(key);
    return std::stoll(it->second, nullptr, 0);
}

double CaseFile::number(const std::string &key, double fallback) const {
    auto it = values_.find(key);
    if (it == values_.end())
        return fallback;
    used_.insert(key);
    return std::stod(it->second);
}

std::vector<long long> CaseFile::list(const std::string &key) const {
    std::vector<long long> result;
    auto it = values_.find(key);
    if (it == values_.end())
        return result;
    used_.insert(key);
    std::stringstream stream(it->second);
    std::string item;
    while (std::getline(stream, item, ','))
        if (!trim(item).empty())
            result.push_back(std::stoll(trim(item), nullptr, 0));
    return result;
}

long long CaseFile::event_integer(int event, const std::string &key, long long fallback) const {
    const std::string specific = "e" + std::to_string(event) + "." + key;
    return has(specific) ? integer(specific, fallback) : integer(key, fallback);
}

double CaseFile::event_number(int event, const std::string &key, double fallback) const {
    const std::string specific = "e" + std::to_string(event) + "." + key;
    return has(specific) ? number(specific, fallback) : number(key, fallback);
}

std::string CaseFile::event_text(int event, const std::string &key, const std::string &fallback) const {
    const std::string specific = "e" + std::to_string(event) + "." + key;
    return has(specific) ? text(specific, fallback) : text(key, fallback);
}

std::vector<std::string> CaseFile::unused() const {
    std::vector<std::string> keys;
    for (const auto &item : values_)
        if (!used_.count(item.first))
            keys.push_back(item.first);
    return keys;
}

// AFE data

int SyntheticStream::adc(int channel, uint64_t time) const {
    const uint64_t t = time + skipped_;
    const uint64_t h = mix(seed_ ^ mix(uint64_t(channel) * 0x10001ull + (t << 16)));
    int value = int(h % uint64_t(2 * amplitude_ + 1)) - amplitude_;
    if (tone_period_ > 0)
        value = value / 4 + int(std::lround(0.75 * amplitude_ *
                                            std::sin(2 * M_PI * double(t) / tone_period_ + 0.37 * channel)));
    return std::max(-8192, std::min(8191, value)) & 0x3FFF;
}

uint32_t lane_junk(uint64_t seed, int channel, uint64_t t) { return uint32_t(mix(seed + t * 977 + channel) >> 62); }

int PhantomStream::adc(int channel, uint64_t t) const {
    if (t < base || t - base >= samples.size() || channel >= channels)
        return 0;
    return samples[t - base][channel] & 0x3FFF;
}

// Scenario

namespace {

struct Element {
    double x = 0;
    double z = 0;
    double aperture = 0;
    double normal = 0;  // angle of the element normal, radians
};

// Element at a fractional index, so that the middle of a group of channels can be found too
Element element_at(const ArrayShape &array, double index) {
    const double offset = index - (array.elements - 1) / 2.0;
    Element element;
    if (array.kind == "convex") {
        const double angle = offset * array.pitch / array.radius;
        element.x = array.radius * std::sin(angle) + array.shift;
        element.z = array.radius * (std::cos(angle) - 1.0) + array.depth;
        element.aperture = array.radius * angle + array.shift;
        element.normal = angle;
    } else {
        element.x = offset * array.pitch + array.shift;
        element.z = array.depth;
        element.aperture = element.x;
    }
    return element;
}

const std::map<std::string, uint32_t> &flag_names() {
    static const std::map<std::string, uint32_t> names = {
        {"done", kDone},
        {"invalid", kInvalid},
        {"missed", kMissed},
        {"overrun", kOverrun},
        {"bus_error", kBusError},
        {"aborted", kAborted},
        {"fire_early", kFireEarly},
        {"range", kRange},
        {"spread", kSpread},
        {"compound_broken", kCompoundBroken},
        {"framing", kFraming},
    };
    return names;
}

}  // namespace

static bool build_tables(const CaseFile &file, const Build &build, Scenario &sc, std::mt19937_64 &rng,
                         std::string *error) {
    const int channels = build.channels_max();
    const bool distinct = file.text("tables1", "same") == "distinct";

    for (int bank = 0; bank < 2; ++bank) {
        // Bank 1 of a distinct set differs in every table, so that an event on the wrong bank cannot pass
        const bool other = distinct && bank == 1;

        auto &element = sc.table[kElement][bank];
        element.assign(4 * channels, 0);
        for (int e = 0; e < channels; ++e) {
            const Element at = element_at(sc.array[bank], e);
            element[4 * e + 0] = q12(at.x);
            element[4 * e + 1] = q12(at.z);
            element[4 * e + 2] = q12(at.aperture);
            element[4 * e + 3] = pack_direction(at.normal);
        }

        const std::string kind = file.text(bank ? "window1" : "window", other ? "tukey" : file.text("window", "hann"));
        if (kind != "hann" && kind != "rect" && kind != "tukey" && kind != "zero" && kind != "random" &&
            kind != "ramp" && kind != "ramp_down") {
            *error = "unknown window " + kind;
            return false;
        }
        auto &window = sc.table[kWindow][bank];
        window.assign(256, 0);
        for (int k = 0; k < 256; ++k) {
            double w = 0;
            if (kind == "hann")
                w = (1 - std::cos(2 * M_PI * k / 255)) / 2;
            else if (kind == "rect")
                w = 1;
            else if (kind == "tukey")
                w = (k < 64 || k > 191) ? (1 - std::cos(M_PI * std::min(k, 255 - k) / 64.0)) / 2 : 1;
            else if (kind == "random")
                w = double(rng() % 65536) / 65535.0;
            else if (kind == "ramp")
                w = k / 255.0;
            else if (kind == "ramp_down")
                w = (255 - k) / 255.0;
            window[k] = uint32_t(std::lround(65535 * w));
        }

        auto &fir = sc.table[kFir][bank];
        fir.assign(128, 0);
        const double taper = other ? 3.5 : 4.5;
        const double fir_gain = other ? 0.9 : 0.999;
        for (int phase = 0; phase < 16; ++phase) {
            double taps[8], sum = 0;
            for (int tap = 0; tap < 8; ++tap) {
                const double x = (tap - 3) - phase / 16.0;
                const double sinc = std::fabs(x) < 1e-9 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
                const double hann = 0.5 + 0.5 * std::cos(M_PI * x / taper);
                taps[tap] = sinc * hann;
                sum += taps[tap];
            }
            for (int tap = 0; tap < 8; ++tap)
                fir[8 * phase + tap] = uint32_t(q15(taps[tap] / sum * fir_gain)) & 0xFFFF;
        }

        auto &iq = sc.table[kIqFir][bank];
        iq.assign(16, 0);
        double taps[16], sum = 0;
        for (int k = 0; k < 16; ++k) {
            const double x = k - 7.5;
            const double cutoff = other ? 0.12 : 0.2;
            taps[k] = std::sin(2 * M_PI * cutoff * x) / (M_PI * x) * (0.54 - 0.46 * std::cos(2 * M_PI * k / 15));
            sum += taps[k];
        }
        for (int k = 0; k < 16; ++k)
            iq[k] = uint32_t(q15(taps[k] / sum * 0.999)) & 0xFFFF;

        auto &trim_table = sc.table[kTrim][bank];
        trim_table.assign(channels, 0);
        const std::string trims = file.text("trims", "unity");
        for (int c = 0; c < channels; ++c) {
            int offset = 0, gain = 4096;
            if (trims == "random") {
                offset = int(rng() % 401) - 200;
                gain = 3000 + int(rng() % 4000);
            } else if (trims == "hot") {
                offset = int(rng() % 401) - 200;
                gain = 12000 + int(rng() % 20000);
            } else if (other) {
                offset = (c * 37) % 41 - 20;
                gain = 4096 + (c * 53) % 257 - 128;
            }
            trim_table[c] = (uint32_t(offset) & 0xFFFF) | (uint32_t(gain) << 16);
        }

        auto &mute = sc.table[kMute][bank];
        mute.assign(channels / 32, 0);
        for (long long c : file.list(bank ? "mute1" : "mute"))
            if (c >= 0 && c < channels)
                mute[c / 32] |= 1u << (c % 32);
    }
    return true;
}

// Transmit window over |u| = j/256, both banks
static bool build_tx_window(const CaseFile &file, Scenario &sc, std::mt19937_64 &rng, std::string *error) {
    for (int bank = 0; bank < 2; ++bank) {
        const std::string kind = file.text(bank ? "tx_window1" : "tx_window", file.text("tx_window", "hann"));
        auto &window = sc.table[kTxWindow][bank];
        window.assign(256, 0);
        for (int j = 0; j < 256; ++j) {
            const double u = j / 256.0;
            double w = 0;
            if (kind == "hann")
                w = std::pow(std::cos(M_PI * u / 2), 2);
            else if (kind == "rect")
                w = 1;
            else if (kind == "tukey")
                w = u <= 0.5 ? 1 : (1 + std::cos(M_PI * (u - 0.5) / 0.5)) / 2;
            else if (kind == "random")
                w = double(rng() % 65536) / 65535.0;
            else if (kind == "ramp")
                w = j / 255.0;
            else if (kind == "ramp_down")
                w = (255 - j) / 255.0;
            else if (kind != "zero") {
                *error = "unknown transmit window " + kind;
                return false;
            }
            window[j] = uint32_t(std::lround(65535 * w));
        }
    }
    return true;
}

// Lag bound and output bandwidth of one event, from the model's own delays and activity masks
Rating rate_event(const Scenario &sc, const EventPlan &plan) {
    Rating rating;
    Memory scratch;
    for (int w = 0; w < 32; ++w)
        scratch.write32(4 * w, plan.header[w]);
    for (size_t b = 0; b < plan.beams.size(); ++b)
        for (int w = 0; w < 8; ++w)
            scratch.write32(0x80 + 32 * b + 4 * w, plan.beams[b][w]);
    const Descriptor d = decode_descriptor(scratch, 0, sc.build);
    const int passes = (d.beams + sc.build.units - 1) / sc.build.units;
    rating.bytes_per_cycle = double(d.beams) * (d.iq ? 8 : 4) / (d.iq ? d.decimation : 1) / sc.cycles;
    std::string why;
    if (!validate_descriptor(d, sc.build, &why) || d.beams < 1)
        return rating;

    TableBank tables;
    for (int t = 0; t < kTables; ++t)
        tables.word[t] = sc.table[t][d.bank];
    const int channels = d.groups * sc.build.lanes;
    const int count = d.count;
    std::vector<int64_t> low(count, INT64_MAX), high(count, INT64_MIN);
    int64_t first_tile_need = 0;
    for (int b = 0; b < d.beams; ++b) {
        std::vector<uint32_t> delay;
        std::vector<uint16_t> weight;
        std::vector<uint8_t> active;
        focus_delays(d, b, tables, sc.build, delay);
        apod_weights(d, b, tables, sc.build, weight, active);
        for (int n = 0; n < count; ++n)
            for (int c = 0; c < channels; ++c) {
                const size_t k = size_t(n) * channels + c;
                if (n < 64)
                    first_tile_need = std::max<int64_t>(first_tile_need, (delay[k] >> 4) + 6);
                if (!active[size_t(n / 64) * channels + c])
                    continue;
                low[n] = std::min<int64_t>(low[n], delay[k]);
                high[n] = std::max<int64_t>(high[n], delay[k]);
            }
    }

    // Spread at one output and the slowest advance of the oldest needed sample, tile by tile
    double slowest = 1.0;
    int covered = 0;
    for (int n = 0; n < count; ++n)
        if (low[n] != INT64_MAX) {
            rating.spread = std::max(rating.spread, double((high[n] >> 4) - (low[n] >> 4)));
            ++covered;
        }
    rating.covered = double(covered) / count;
    for (int first = 0; first < count; first += 64) {
        const int last = std::min(count, first + 64) - 1;
        if (last - first < 8 || low[first] == INT64_MAX || low[last] == INT64_MAX)
            continue;
        slowest = std::min(slowest, double(low[last] - low[first]) / 16.0 / (last - first));
    }
    rating.slowest = slowest;

    const double engine = double(d.groups * passes) / sc.cycles;
    const double after_start = std::max(0.0, double(d.capture_length) - double(std::max<int64_t>(d.hold, first_tile_need)));
    if (engine > slowest)
        rating.growth = (1.0 - slowest / engine) * after_start;
    rating.lag = d.hold + rating.spread + 64 + rating.growth;
    return rating;
}

bool build_scenario(const CaseFile &file, const Build &build, Scenario &sc, std::string *error) {
    sc.build = build;
    sc.name = file.text("name", "case");
    sc.seed = uint64_t(file.integer("seed", 1));
    std::mt19937_64 rng(sc.seed * 7919 + 17);

    // A frame of retrospective transmit focusing steps its events across a set of image lines
    const bool frame = file.integer("rtb_frame", 0) != 0;
    int frame_lines = 0, frame_step = 1, frame_width = 0, per_frame = 1;
    int events = 0;
    if (frame) {
        frame_lines = int(file.integer("rtb_lines", 32));
        frame_step = int(file.integer("rtb_step", 1));
        frame_width = int(file.integer("lines_per_event", std::min(16, build.beams_max())));
        if (frame_width < 1 || frame_width > build.beams_max() || frame_step < 1 || frame_lines < frame_width ||
            (frame_lines - frame_width) % frame_step) {
            *error = "rtb_frame needs lines_per_event of 1 to BEAMS_MAX, rtb_step of 1 or more and rtb_lines - "
                     "lines_per_event a multiple of rtb_step";
            return false;
        }
        per_frame = (frame_lines - frame_width) / frame_step + 1;
        events = int(file.integer("rtb_frames", 1)) * per_frame;
        if (file.has("events") && file.integer("events", 0) != events) {
            *error = "events must be left out of an rtb_frame or equal its " + std::to_string(events) + " events";
            return false;
        }
    } else {
        events = int(file.integer("events", 1));
    }
    sc.extra_fires = int(file.integer("extra_fires", 0));
    const int late_events = sc.extra_fires > 0 ? sc.extra_fires + 1 : 0;
    const int total = events + late_events;
    sc.cycles = int(file.integer("cycles", 16));

    // Randomized events draw their shape from the seed unless the case fixes it
    const bool randomize = file.integer("randomize", 0) != 0;
    const bool envelope = randomize && file.integer("envelope", 0) != 0;
    std::vector<std::map<std::string, double>> drawn(total);
    const int cycles_default = sc.cycles;
    for (int i = 0; i < total && randomize && !envelope; ++i) {
        auto &e = drawn[i];
        const int groups_limit = std::min(build.groups_max(), int(file.integer("max_groups", 4)));
        e["groups"] = 1 + int(rng() % groups_limit);
        const int passes_limit = std::max(1, std::min(4, cycles_default / int(e["groups"])));
        const int passes = 1 + int(rng() % passes_limit);
        e["beams"] = std::max(1, (passes - 1) * build.units + 1 + int(rng() % build.units));
        e["count"] = 16 + int(rng() % int(file.integer("max_count", 400)));
        e["start"] = int(rng() % 200);
        e["tx"] = int(rng() % 3);
        e["iq"] = int(rng() % 2);
        e["decimation"] = 1 + int(rng() % 4);
        e["capture_offset"] = int(rng() % 8);
        e["steer"] = int(rng() % 41) - 20;
        e["beam_spread"] = int(rng() % 11);
    }
    auto event_key = [](int i, const std::string &key) { return "e" + std::to_string(i) + "." + key; };
    auto pick = [&](int i, const std::string &key, long long fallback) {
        if (file.has(event_key(i, key)) || !drawn[i].count(key))
            return file.event_integer(i, key, fallback);
        return file.has(key) ? file.integer(key, fallback) : (long long)std::llround(drawn[i][key]);
    };
    auto pick_number = [&](int i, const std::string &key, double fallback) {
        if (file.has(event_key(i, key)) || !drawn[i].count(key))
            return file.event_number(i, key, fallback);
        return file.has(key) ? file.number(key, fallback) : drawn[i][key];
    };
    // "max" stands for the build's limit
    auto limit_or = [&](int i, const std::string &key, long long limit, long long fallback) {
        if (file.event_text(i, key, "") == "max")
            return limit;
        return pick(i, key, fallback);
    };
    auto groups_of = [&](int i) {
        if (file.has(event_key(i, "channels")) || (file.has("channels") && !file.has(event_key(i, "groups"))))
            return int(std::max(1LL, limit_or(i, "channels", build.channels_max(), 16) / build.lanes));
        return int(limit_or(i, "groups", build.groups_max(), 1));
    };

    int groups_used = 1;
    if (envelope) {
        groups_used = build.groups_max();
    } else {
        for (int i = 0; i < total; ++i)
            groups_used = std::max<int>(groups_used, groups_of(i));
        groups_used = std::min(groups_used, build.groups_max());
    }

    // Element tables: an envelope case spans the whole probe, other cases the channels they use
    for (int bank = 0; bank < 2; ++bank) {
        ArrayShape &array = sc.array[bank];
        array.kind = bank ? file.text("array1", file.text("array", "linear")) : file.text("array", "linear");
        if (array.kind != "linear" && array.kind != "phased" && array.kind != "convex") {
            *error = "unknown array " + array.kind;
            return false;
        }
        array.pitch = file.number("pitch", array.kind == "phased" ? 0.2 : 0.3);
        array.radius = file.number("radius", 60.0);
        array.depth = file.number("element_z", 0.0);
        array.shift = bank == 1 && file.text("tables1", "same") == "distinct" ? 0.07 : 0.0;
        array.elements = groups_used * build.lanes;
    }
    if (!build_tables(file, build, sc, rng, error))
        return false;

    // Model 3 events carry their own header fields once the case gives one of them
    static const char *const virtual_keys[] = {"focus",       "zone",         "tx_slope",    "lines_per_event",
                                               "focal_width", "line_spacing", "line_angle", "spacing_growth"};
    auto virtual_event = [&](int i) {
        if (frame)
            return true;
        if (!(file.has("tx_model") || file.has(event_key(i, "tx_model"))) || file.event_integer(i, "tx_model", 0) != 3)
            return false;
        for (const char *key : virtual_keys)
            if (file.has(key) || file.has(event_key(i, key)))
                return true;
        return false;
    };
    sc.tx_window = frame || file.has("tx_window") || file.has("tx_window1");
    for (int i = 0; i < total; ++i)
        sc.tx_window = sc.tx_window || virtual_event(i);
    if (sc.tx_window && !build_tx_window(file, sc, rng, error))
        return false;
    sc.clamp_free = file.integer("rtb_clamp_free", 0) != 0;
    sc.min_silent = file.integer("min_masked_out", 0);

    sc.afe_groups = int(file.integer("afe_groups", envelope ? std::min(groups_used, sc.cycles) : groups_used));
    sc.amplitude = int(file.integer("amplitude", 2000));
    sc.tone_period = int(file.integer("tone_period", 0));
    sc.axi_latency = int(file.integer("axi_latency", 64));
    sc.axi_latency_min = int(file.integer("axi_latency_min", 0));
    sc.backpressure = int(file.integer("backpressure", 20));
    sc.apb_idle = int(file.integer("apb_idle", 4));
    sc.fire_gap = int(file.integer("fire_gap", 16));
    sc.fetch_margin = int(file.integer("fetch_margin", 64));
    sc.serial = file.integer("serial", 0) != 0;
    sc.fires_before_enable = int(file.integer("fires_before_enable", 0));
    sc.stall_fetch_fires = int(file.integer("stall_fetch_fires", 0));
    for (long long event : file.list("abort_event"))
        sc.abort_events.insert(int(event));
    const std::vector<long long> missed_list = file.list("missed_event");
    const std::set<long long> missed_set(missed_list.begin(), missed_list.end());
    {
        const std::string restart = file.text("abort_restart", "quiet");
        if (restart != "quiet" && restart != "fast" && restart != "missed") {
            *error = "abort_restart must be quiet, fast or missed";
            return false;
        }
        sc.abort_fast = restart != "quiet";
        sc.abort_missed = restart == "missed";
        sc.abort_poll = int(file.integer("abort_poll", 16));
    }
    sc.abort_fetch = int(file.integer("abort_fetch", -1));
    {
        const std::string at = file.text("abort_fetch_at", "header");
        if (at == "beams")
            sc.abort_fetch_beams = true;
        else if (at != "header")
            sc.abort_fetch_after = int(std::stoi(at));
    }
    sc.abort_fetch_last = file.integer("abort_fetch_last", 0) != 0;
    sc.abort_fires = int(file.integer("abort_fires", 0));
    sc.stop_after = int(file.integer("stop_after", -1));
    sc.desc_error = int(file.integer("desc_error", -1));
    sc.status_error = int(file.integer("status_error", -1));
    {
        auto line_error = file.list("line_error");
        if (line_error.size() == 2) {
            sc.line_error_event = int(line_error[0]);
            sc.line_error_beam = int(line_error[1]);
        }
    }
    sc.fires_while_stopped = int(file.integer("fires_while_stopped", 0));
    sc.reset_at = file.integer("reset_at", -1);
    sc.reset_cycles = int(file.integer("reset_cycles", 0));
    if (sc.reset_cycles < 0) {
        *error = "reset_cycles takes 1 or more, or 0 for a drawn length";
        return false;
    }
    sc.apb_first_cycle = file.integer("apb_first_cycle", 0) != 0;
    sc.apb_errors = file.integer("apb_errors", 0) != 0;
    sc.busy_bank_check = file.integer("busy_bank_check", 0) != 0;
    sc.watchdog = file.integer("watchdog", 2000000);
    sc.dump = file.integer("dump", 0) != 0;
    sc.min_utilization = int(file.integer("min_utilization", 0));
    {
        // Landings in the drop monitor's bit order, one byte per landing that a
        // drop must meet, landings separated by commas
        static const char *const landings[] = {"pool",    "rows",       "own_hold", "other_hold",
                                               "current", "downstream", "idle"};
        std::istringstream wants(file.text("drop_landing", ""));
        std::string want;
        int shift = 0;
        while (std::getline(wants, want, ',')) {
            if (shift == 32) {
                *error = "drop_landing: at most four landings";
                return false;
            }
            std::istringstream names(want);
            std::string name;
            int mask = 0;
            while (names >> name) {
                const auto *found = std::find(std::begin(landings), std::end(landings), name);
                if (found == std::end(landings)) {
                    *error = "drop_landing: unknown landing " + name;
                    return false;
                }
                mask |= 1 << (found - std::begin(landings));
            }
            if (mask == 0) {
                *error = "drop_landing: empty landing";
                return false;
            }
            sc.drop_landing |= uint32_t(mask) << shift;
            shift += 8;
        }
    }
    sc.min_held_reads = int(file.integer("min_held_reads", 0));
    sc.min_active = int(file.integer("min_active", 0));
    sc.max_active = int(file.integer("max_active", 100));
    {
        auto dup = file.list("dup_beat");
        if (dup.size() == 3) {
            sc.dup_event = int(dup[0]);
            sc.dup_sample = int(dup[1]);
            sc.dup_group = int(dup[2]);
        }
        auto hold = file.list("write_hold");
        if (hold.size() == 2) {
            sc.write_hold_event = int(hold[0]);
            sc.write_hold_cycles = int(hold[1]);
        }
        auto drop = file.list("drop_beat");
        if (drop.size() == 3) {
            sc.drop_event = int(drop[0]);
            sc.drop_sample = int(drop[1]);
            sc.drop_group = int(drop[2]);
        }
        sc.framing_errors = file.integer("framing_errors", -1);
        auto swap = file.list("swap_beat");
        if (swap.size() == 3) {
            sc.swap_event = int(swap[0]);
            sc.swap_sample = int(swap[1]);
            sc.swap_group = int(swap[2]);
        }
        // The harness does not count a repeated group-0 beat, so the model can place the window
        // only when the repeat and the beats it takes lie in the wait
        if (sc.dup_event >= 0 && sc.dup_group == 0 && sc.dup_sample > -2) {
            *error = "dup_beat of group 0 must lie at least two sample times before the capture offset";
            return false;
        }
    }
    {
        auto align = file.list("line_align");
        if (align.size() == 2) {
            sc.line_modulo = uint64_t(align[0]);
            sc.line_remainder = uint64_t(align[1]);
        }
        if (sc.line_modulo < 16 || sc.line_modulo % 16 || sc.line_remainder % 16 ||
            sc.line_remainder >= sc.line_modulo) {
            *error = "line_align must be a multiple of 16 and a remainder below it, both multiples of 16";
            return false;
        }
    }
    if (sc.abort_fetch >= 0 && (!sc.abort_events.empty() || sc.abort_fires > sc.abort_fetch)) {
        *error = "abort_fetch takes no abort_event, and abort_fires must not pass it";
        return false;
    }
    if (sc.afe_groups < 1 || sc.afe_groups > build.groups_max() || sc.afe_groups > sc.cycles) {
        *error = "afe_groups must be 1..GROUPS_MAX and at most cycles";
        return false;
    }
    if (sc.swap_event >= 0 && (sc.swap_group < 0 || sc.swap_group + 1 >= sc.afe_groups)) {
        *error = "swap_beat needs a group that the AFE sends, with another after it";
        return false;
    }

    // Ring placement
    sc.ring_size = uint32_t(file.integer("ring_size", total + 1));
    sc.ring_base = 0x100000000ull + 2048ull * (rng() % 64);

    const std::set<long long> invalid_set = [&] {
        auto l = file.list("invalid");
        return std::set<long long>(l.begin(), l.end());
    }();
    const std::set<long long> early_set = [&] {
        auto l = file.list("early");
        return std::set<long long>(l.begin(), l.end());
    }();
    const int overrun_event = int(file.integer("overrun_event", -1));
    sc.overrun_release = int(file.integer("overrun_release", -1));
    sc.status_wait = int(file.integer("status_wait", 300));
    const int compound = int(file.integer("compound", 0));
    const std::string bank_mode = file.text("bank", "alternate");
    const bool rated = file.integer("rated", envelope ? 1 : 0) != 0;
    const bool centre_on_event = file.text("beam_centre", envelope ? "event" : "table") == "event";

    // Envelope draws: every parameter over its whole range, the shape once per compounding set
    const int max_groups = std::min({build.groups_max(), sc.cycles, int(file.integer("max_groups", build.groups_max()))});
    const int max_passes = int(file.integer("max_passes", 4));
    const int min_count = int(file.integer("min_count", 16));
    const int max_count = std::max(min_count, int(file.integer("max_count", 400)));
    const int max_start = int(file.integer("max_start", 400));
    const int invalid_percent = int(file.integer("invalid_percent", 8));
    auto uniform = [&](double low, double high) { return low + (high - low) * double(rng() % 1000001) / 1e6; };
    auto draw_event = [&](int i, bool shape) {
        auto &e = drawn[i];
        if (shape) {
            e["groups"] = 1 + int(rng() % max_groups);
            const int passes_limit = std::max(1, std::min(max_passes, sc.cycles / int(e["groups"])));
            const int passes = 1 + int(rng() % passes_limit);
            e["beams"] = (passes - 1) * build.units + 1 + int(rng() % build.units);
            e["count"] = min_count + int(rng() % (max_count - min_count + 1));
            e["tx"] = int(rng() % 3);
            e["iq"] = int(rng() % 2);
            e["decimation"] = 1 + int(rng() % 8);
        }
        e["bank"] = int(rng() % 2);
        e["start"] = rng() % 3 == 0 ? 0 : int(rng() % max_start);
        e["capture_offset"] = rng() % 4 == 0 ? int(rng() % 48) : 0;
        e["steer"] = uniform(-45, 45);
        e["beam_steer"] = std::max(-45.0, std::min(45.0, e["steer"] + uniform(-10, 10)));
        e["beam_spread"] = uniform(0, std::min(24.0, 2 * (45 - std::fabs(e["beam_steer"]))));
        e["beam_pitch"] = uniform(0.1, 0.6);
        e["f_number"] = std::exp(uniform(std::log(0.5), std::log(4.0)));
        e["accept_deg"] = rng() % 2 ? 0.0 : uniform(20, 70);
        e["aperture_min"] = uniform(0.5, 3.0);
        e["sound_speed"] = uniform(1350, 1700);
        e["nco"] = uniform(0, 1);
        e["rf_gain"] = 64 + int(rng() % 961);
        e["iq_gain"] = 64 + int(rng() % 961);
        e["delay_adjust"] = int(rng() % 97) - 32;
        e["source_depth"] = uniform(5, 40);
        e["source_x"] = uniform(-5, 5);
        e["cost_break"] = int(rng() % 100) < invalid_percent ? 1 : 0;
    };

    uint64_t cursor = 0x200000000ull + 16 * (rng() % 128);
    std::optional<std::vector<uint64_t>> set_lines[4];
    int latest_lines = 0;
    std::set<uint64_t> initialised;

    for (int i = 0; i < total; ++i) {
        EventPlan plan;
        const int set_index = compound > 1 ? i % compound : 0;
        const int leader = i - set_index;
        int beams = 0;
        uint32_t line_bytes = 0;

        for (int attempt = 0;; ++attempt) {
            if (attempt == 2000) {
                *error = "no rated point drawn for event " + std::to_string(i);
                return false;
            }
            if (envelope)
                draw_event(i, set_index == 0);
            plan = EventPlan();

            beams = frame ? frame_width : int(limit_or(leader, "beams", build.beams_max(), 8));
            const int groups = groups_of(leader);
            const std::string tx = file.event_text(leader, "tx", "");
            const bool iq = randomize && !file.has("mode") ? drawn[leader]["iq"] != 0
                                                          : file.event_text(leader, "mode", "rf") == "iq";
            const int decimation = int(pick(leader, "decimation", 1));
            const int count = int(pick(leader, "count", 256));
            const int start = int(pick(i, "start", 0));
            const int tx_model = tx == "focused" ? 1 : tx == "diverging" ? 2 : tx == "plane" ? 0
                                 : randomize ? int(drawn[leader]["tx"]) : 0;
            int bank = bank_mode == "alternate" ? i % 2 : bank_mode == "1" ? 1 : 0;
            if (envelope && !file.has("bank"))
                bank = int(drawn[i]["bank"]);
            if (file.has(event_key(i, "bank")))
                bank = int(file.event_integer(i, "bank", 0));
            const ArrayShape &array = sc.array[bank];
            const bool convex = array.kind == "convex";
            const bool phased = array.kind == "phased";
            const int cycles = int(file.event_integer(i, "cycles", sc.cycles));
            const double speed = pick_number(i, "sound_speed", 0.0);
            const double scale_mm = speed > 0 ? 480000.0 / (sc.cycles * speed) : file.event_number(i, "scale_mm", 25.974);
            // Drawn angles on a convex array are scaled to the arc that the event's channels cover, so that
            // its lines stay on normals of elements it uses
            const double arc_deg = (groups * build.lanes - 1) / 2.0 * array.pitch / array.radius * 180 / M_PI;
            const double angle_scale = convex && envelope ? std::min(1.0, arc_deg / 45) : 1.0;
            const double steer_deg = pick_number(i, "steer", 0.0) * angle_scale;
            const double steer = steer_deg * M_PI / 180;
            const double beam_steer = pick_number(i, "beam_steer", steer_deg / angle_scale) * angle_scale * M_PI / 180;
            const double spread = pick_number(i, "beam_spread", tx_model == 0 && !convex && !phased ? 0.0 : 10.0) *
                                  angle_scale * M_PI / 180;
            const double beam_pitch = pick_number(i, "beam_pitch", 0.6);
            const double f_number = pick_number(i, "f_number", 1.5);
            const double accept_deg = pick_number(i, "accept_deg", 0.0);
            const int offset = int(pick(i, "capture_offset", 0));
            const int default_length = int(std::min(65535.0, std::ceil((start + count) * 1.15) + 96 - offset));
            const int length = int(file.event_integer(i, "capture_length", std::max(1, default_length)));
            line_bytes = uint32_t(iq ? 8 * ((count + decimation - 1) / decimation) : 4 * count);

            // The middle of the event's own channels, or of the table
            const int event_channels = groups * build.lanes;
            const double middle = centre_on_event ? (event_channels - 1) / 2.0 : (array.elements - 1) / 2.0;
            const Element centre = element_at(array, middle);
            const double half_width = (event_channels - 1) / 2.0 * array.pitch;

            // Transmit origin and direction, and the virtual source of a diverging wave
            double origin_x = centre.x + pick_number(i, "tx_origin_x", 0.0);
            double origin_z = 0.0;
            double tx_angle = steer;
            if (convex) {
                tx_angle = centre.normal + steer;
                origin_x = array.radius * std::sin(tx_angle) + array.shift;
                origin_z = array.radius * (std::cos(tx_angle) - 1.0) + array.depth;
            } else if (file.event_text(i, "tx_origin", envelope ? "edge" : "centre") == "edge" && tx_model == 0) {
                // A steered plane wave leaves from the element that fires first
                origin_x -= std::copysign(half_width, steer_deg);
            }
            const double source_x = (convex ? array.shift : centre.x) + pick_number(i, "source_x", 0.0);
            const double source_z =
                convex ? array.depth - pick_number(i, "source_depth", array.radius) : -pick_number(i, "source_depth", 10.0);

            uint32_t *h = plan.header;
            h[0] = uint32_t(beams & 0x3F) | uint32_t(groups & 0x1F) << 6 | uint32_t(tx_model) << 11 |
                   uint32_t(iq) << 13 | uint32_t(bank) << 14 | uint32_t(file.event_integer(i, "irq", 1) & 1) << 15 |
                   uint32_t((decimation - 1) & 7) << 16 | uint32_t(set_index & 0xFF) << 24;
            h[1] = uint32_t(offset & 0xFFFF) | uint32_t(length & 0xFFFF) << 16;
            h[2] = uint32_t((count - 1) & 0x3FFF) | uint32_t(start & 0xFFFF) << 16;
            h[3] = uint32_t(cycles & 0x3F) | uint32_t(file.event_integer(i, "hold", 0) & 0xFFFF) << 16;
            h[4] = uint32_t(std::lround(scale_mm * (1 << 20))) & 0x3FFFFFF;
            h[5] = pack_direction(tx_angle);
            h[6] = q12(origin_x);
            h[7] = q12(origin_z);
            h[8] = q12(source_x);
            h[9] = q12(source_z);
            h[10] = uint32_t(pick(i, "delay_adjust", 0)) & 0xFFFF;
            h[11] = (uint32_t(std::min(65535.0, std::round(32768 / (2 * f_number)))) & 0xFFFF) |
                    uint32_t(accept_deg > 0 ? std::min(32767.0, std::round(32768 * std::cos(accept_deg * M_PI / 180)))
                                            : 0)
                        << 16;
            h[12] = q12(pick_number(i, "aperture_min", 1.0));
            h[13] = uint32_t(std::llround(pick_number(i, "nco", 0.125) * 4294967296.0) & 0xFFFFFFFFull);
            h[14] = uint32_t(pick(i, "rf_gain", 256) & 0xFFFF) | uint32_t(pick(i, "iq_gain", 256) & 0xFFFF) << 16;

            // Beams: parallel or fanned lines on a linear array, a sector from the middle of a phased
            // array, lines along the normals of a convex array
            const double ap_shift = pick_number(i, "ap_shift", 0.0);
            for (int b = 0; b < beams; ++b) {
                std::array<uint32_t, 8> w{};
                const double place = b - (beams - 1) / 2.0;
                const double fan = beams > 1 ? spread * place / (beams - 1) : 0.0;
                double angle = beam_steer + fan;
                double x = centre.x;
                double z = 0.0;
                double aperture = centre.x;
                double drift = 0.0;
                if (convex) {
                    angle = centre.normal + beam_steer + fan;
                    x = array.radius * std::sin(angle) + array.shift;
                    z = array.radius * (std::cos(angle) - 1.0) + array.depth;
                    aperture = array.radius * angle + array.shift;
                } else if (!phased) {
                    if (tx_model == 0)
                        x += place * beam_pitch;
                    aperture = x;
                    drift = std::sin(angle);
                }
                if (file.has("ap_drift") || file.has(event_key(i, "ap_drift")))
                    drift = file.event_number(i, "ap_drift", 0.0);
                w[0] = q12(x);
                w[1] = q12(z);
                w[2] = pack_direction(angle);
                w[3] = q12(aperture + ap_shift);
                w[4] = uint32_t(q15(drift)) & 0xFFFF;
                plan.beams.push_back(w);
            }

            // Model 3: the event's beams are lines of its transmit beam, and the transmit axis runs
            // through the middle of them
            if (virtual_event(i)) {
                plan.virtual_fields = true;
                const int line_count = frame ? frame_lines : beams;
                const int first = frame ? (i % per_frame) * frame_step : 0;
                const double angle_step = file.event_number(i, "line_angle", 0.5) * M_PI / 180;
                const double spacing =
                    file.event_number(i, "line_spacing", convex ? array.pitch / 2 : phased ? 0.0 : 0.3);
                struct Line {
                    double x, z, angle, aperture, drift;
                };
                auto line_at = [&](double place) {
                    Line line{centre.x, 0.0, beam_steer, centre.x, 0.0};
                    if (convex) {
                        const double arc = centre.normal + place * spacing / array.radius;
                        line.x = array.radius * std::sin(arc) + array.shift;
                        line.z = array.radius * (std::cos(arc) - 1.0) + array.depth;
                        line.aperture = array.radius * arc + array.shift;
                        line.angle = arc + beam_steer;
                    } else if (phased) {
                        line.angle = beam_steer + place * angle_step;
                    } else {
                        line.x = centre.x + pick_number(i, "tx_origin_x", 0.0) + place * spacing;
                        line.aperture = line.x;
                        line.drift = std::sin(beam_steer);
                    }
                    return line;
                };
                const double middle_line = (line_count - 1) / 2.0;
                for (int b = 0; b < beams; ++b) {
                    const Line line = line_at(first + b - middle_line);
                    const double drift = file.has("ap_drift") || file.has(event_key(i, "ap_drift"))
                                             ? file.event_number(i, "ap_drift", 0.0)
                                             : line.drift;
                    auto &w = plan.beams[size_t(b)];
                    w[0] = q12(line.x);
                    w[1] = q12(line.z);
                    w[2] = pack_unit_direction(line.angle);
                    w[3] = q12(line.aperture + ap_shift);
                    w[4] = uint32_t(q15(drift)) & 0xFFFF;
                }
                const Line axis = line_at(first + (beams - 1) / 2.0 - middle_line);
                h[5] = pack_unit_direction(axis.angle + steer - beam_steer);
                h[6] = q12(axis.x);
                h[7] = q12(axis.z);

                // Line spacing grows with depth on a sector or a convex array
                const double growth = file.event_number(i, "spacing_growth", convex   ? spacing / array.radius
                                                                              : phased ? angle_step
                                                                                       : 0.0);
                const double focus = file.event_number(i, "focus", 30.0);
                const double focal_spacing = spacing + growth * focus;
                const int lines = int(file.event_integer(i, "lines_per_event", beams));
                const double slope = file.event_number(i, "tx_slope", 1.0 / 3);
                const double zone = std::min(lines * focal_spacing / (2 * slope), focus);
                h[0] = (h[0] & ~(3u << 11)) | 3u << 11;
                h[15] = q12(focus);
                h[16] = q12(file.event_number(i, "zone", zone));
                h[17] = uint32_t(std::min(65535.0, std::round(slope * 32768))) | (uint32_t(lines) & 0x3F) << 16;
                h[18] = q12(file.event_number(i, "focal_width", 1.5 * focal_spacing));
                h[19] = q12(spacing);
                h[20] = uint32_t(std::llround(growth * (1 << 20))) & 0xFFFFF;
            }

            // Per-beam write or accumulate, set identifier and compounding index
            const bool per_beam = file.event_integer(i, "per_beam", frame ? 1 : 0) != 0;
            h[0] |= uint32_t(file.event_integer(i, "set", 0) & 3) << 20 | uint32_t(per_beam) << 19;
            if (frame)
                h[0] = (h[0] & 0x00FFFFFFu) | uint32_t(i % per_frame ? 1 : 0) << 24;
            if (file.has("index") || file.has(event_key(i, "index")))
                h[0] = (h[0] & 0x00FFFFFFu) | uint32_t(file.event_integer(i, "index", 0) & 0xFF) << 24;
            const std::string modes = file.event_text(i, "beam_modes", "");
            if (per_beam || !modes.empty()) {
                plan.beam_modes = true;
                for (int b = 0; b < beams; ++b) {
                    char mode = modes.empty() ? 'w' : modes[size_t(b) % modes.size()];
                    if (frame && modes.empty()) {
                        // The first event of the frame that forms a line writes it
                        const int line = (i % per_frame) * frame_step + b;
                        const int first_event = std::max(0, (line - frame_width + frame_step) / frame_step);
                        mode = i % per_frame == first_event ? 'w' : 'a';
                    }
                    if (mode != 'w' && mode != 'a') {
                        *error = "beam_modes takes w and a only";
                        return false;
                    }
                    plan.beams[size_t(b)][7] = mode == 'a';
                }
            }

            // Transmit model field as the case gives it, reserved code 3 included. The model's own
            // descriptor check then decides whether the event is invalid.
            if (plan.virtual_fields || file.has("tx_model") || file.has(event_key(i, "tx_model"))) {
                h[0] = (h[0] & ~(3u << 11)) | (uint32_t(file.event_integer(i, "tx_model", (h[0] >> 11) & 3)) & 3u) << 11;
                Memory scratch;
                for (int w = 0; w < 32; ++w)
                    scratch.write32(4 * w, h[w]);
                for (size_t b = 0; b < plan.beams.size(); ++b)
                    for (int w = 0; w < 8; ++w)
                        scratch.write32(0x80 + 32 * b + 4 * w, plan.beams[b][w]);
                if (!validate_descriptor(decode_descriptor(scratch, 0, build), build, nullptr))
                    plan.invalid = true;
            }

            // Broken fields of invalid descriptors, one kind per event in turn
            if (invalid_set.count(i)) {
                plan.invalid = true;
                switch (int(std::distance(invalid_set.begin(), invalid_set.find(i))) % 5) {
                case 0:
                    h[3] = (h[3] & ~0x3Fu) | 5;
                    break;
                case 1:
                    h[0] &= ~0x3Fu;
                    break;
                case 2:
                    h[0] = (h[0] & ~(0x1Fu << 6)) | uint32_t(build.groups_max()) << 6 | 0x3Fu;
                    h[0] = (h[0] & ~0x3Fu) | uint32_t(build.beams_max());
                    h[3] = (h[3] & ~0x3Fu) | 8;
                    break;
                case 3:
                    h[4] = 0;
                    break;
                default:
                    if (!plan.beams.empty())
                        plan.beams[0][5] |= 8;
                    break;
                }
            }

            // A beam count field outside 1 to BEAMS_MAX, so the beam entries are not read
            if (file.has(event_key(i, "beam_field"))) {
                const long long field = file.event_integer(i, "beam_field", 0);
                if ((field >= 1 && field <= build.beams_max()) || field < 0 || field > 0x3F) {
                    *error = "beam_field takes 0 or BEAMS_MAX + 1 to 63";
                    return false;
                }
                h[0] = (h[0] & ~0x3Fu) | uint32_t(field);
                plan.invalid = true;
            }

            // A drawn cost-rule break claims fewer core cycles per sample than the groups and passes need
            const int passes = (beams + build.units - 1) / build.units;
            if (envelope && drawn[i]["cost_break"] != 0) {
                plan.invalid = true;
                const int claimed = groups * passes > 8 ? 8 + int(rng() % (groups * passes - 8)) : 7;
                h[3] = (h[3] & ~0x3Fu) | uint32_t(claimed);
            }

            plan.capture_offset = offset;
            plan.capture_length = length;
            plan.late = i >= events;
            plan.early = early_set.count(i) != 0;
            plan.early_at = plan.early ? int(file.event_integer(i, "early_at", length / 2)) : -1;
            if (plan.early && plan.early_at < -offset) {
                *error = "early_at must not lie before the first sample time after the fire";
                return false;
            }
            plan.overrun = i == overrun_event;
            plan.overrun_expected = file.event_integer(i, "overrun_expected", 0) != 0;
            plan.fire_delay = int(file.event_integer(i, "fire_delay", 0));
            plan.fire_after_descriptor = int(file.event_integer(i, "fire_after_descriptor", -1));
            plan.fire_phase = int(file.event_integer(i, "fire_phase", -1));
            if (plan.fire_phase >= sc.cycles) {
                *error = "fire_phase must lie within the sample period";
                return false;
            }
            plan.missed = missed_set.count(i) != 0;
            plan.abort_after_fire = int(file.event_integer(i, "abort_after_fire", -1));
            {
                const long long before = file.event_integer(i, "abort_to_status", LLONG_MIN);
                plan.abort_to_status_set = before != LLONG_MIN;
                plan.abort_to_status = plan.abort_to_status_set ? int(before) : 0;
                const long long behind = file.event_integer(i, "abort_behind_status", LLONG_MIN);
                plan.abort_behind_status_set = behind != LLONG_MIN;
                plan.abort_behind_status = plan.abort_behind_status_set ? int(behind) : 0;
            }
            {
                // Status flags by name, separated by commas
                auto flags = [&](const std::string &key, uint32_t *mask) {
                    std::stringstream names(file.event_text(i, key, ""));
                    std::string item;
                    while (std::getline(names, item, ',')) {
                        item = trim(item);
                        if (item.empty())
                            continue;
                        if (!flag_names().count(item)) {
                            *error = "unknown status flag " + item;
                            return false;
                        }
                        *mask |= flag_names().at(item);
                    }
                    return true;
                };
                if (!flags("expect", &plan.expect) || !flags("expect_not", &plan.expect_not))
                    return false;
                if (plan.missed)
                    plan.expect |= kMissed;
            }

            // A rated case keeps every valid event inside the envelope. Random draws leave a margin for
            // the bus time that back pressure takes.
            if (!rated || plan.invalid || plan.overrun || plan.overrun_expected)
                break;
            plan.rating = rate_event(sc, plan);
            const double bus_limit = envelope ? 16.0 * (100 - sc.backpressure) / 100 * 0.8 : 16.0;
            Memory scratch;
            for (int w = 0; w < 32; ++w)
                scratch.write32(4 * w, plan.header[w]);
            for (size_t b = 0; b < plan.beams.size(); ++b)
                for (int w = 0; w < 8; ++w)
                    scratch.write32(0x80 + 32 * b + 4 * w, plan.beams[b][w]);
            std::string why;
            const bool valid = validate_descriptor(decode_descriptor(scratch, 0, build), build, &why);
            // A random event with hardly any active pair would test little, so it is drawn again too
            const bool inside = valid && plan.rating.lag <= 1984 && plan.rating.bytes_per_cycle <= bus_limit &&
                                (!envelope || plan.rating.covered >= 0.5);
            if (inside)
                break;
            if (!envelope) {
                char text[200];
                std::snprintf(text, sizeof text,
                              "event %d is outside the rated envelope: %s lag %.0f samples, %.2f bytes per cycle", i,
                              valid ? "" : why.c_str(), plan.rating.lag, plan.rating.bytes_per_cycle);
                *error = text;
                return false;
            }
        }

        if (!plan.invalid && plan.rating.lag == 0)
            plan.rating = rate_event(sc, plan);

        // Lines, shared across a compounding set of one set identifier, or by every event of a frame
        std::vector<uint64_t> lines;
        const int set_id = int(plan.header[0] >> 20) & 3;
        const bool new_lines = frame ? i == 0 : (plan.header[0] >> 24) == 0 || !set_lines[set_id];
        if (new_lines) {
            for (int b = 0; b < (frame ? frame_lines : std::max(beams, 1)); ++b) {
                uint64_t address = cursor + 16 * (rng() % 128);
                address += (sc.line_remainder + sc.line_modulo - address % sc.line_modulo) % sc.line_modulo;
                lines.push_back(address);
                cursor = (address + line_bytes + 64 + 15) & ~15ull;
            }
            set_lines[set_id] = lines;
            latest_lines = set_id;
        } else {
            lines = frame ? *set_lines[latest_lines] : *set_lines[set_id];
        }
        for (uint64_t line : lines)
            if (initialised.insert(line).second)
                for (uint32_t k = 0; k < line_bytes; k += 4)
                    sc.line_init.push_back({line + k, uint32_t(rng())});
        const size_t first_line = frame ? size_t((i % per_frame) * frame_step) : 0;
        for (int b = 0; b < int(plan.beams.size()); ++b) {
            const uint64_t line = lines[(first_line + size_t(b)) % lines.size()];
            plan.beams[b][5] |= uint32_t(line);
            plan.beams[b][6] = uint32_t(line >> 32);
        }
        sc.events.push_back(plan);
    }

    if (sc.ring_size < 2 || sc.ring_size > 4096) {
        *error = "ring_size must be 2..4096";
        return false;
    }
    if (sc.abort_fetch >= int(sc.ring_size) || sc.abort_fetch >= total) {
        *error = "abort_fetch must name a descriptor of the first pass around the ring";
        return false;
    }

    // A held descriptor beat must be the only thing that keeps its event from binding
    for (long long i : missed_set) {
        if (i < 0 || i >= total || sc.events[size_t(i)].late) {
            *error = "missed_event must name a descriptor of the ring";
            return false;
        }
        const EventPlan &plan = sc.events[size_t(i)];
        if (plan.invalid || plan.overrun || plan.early || plan.fire_after_descriptor >= 0 ||
            sc.abort_events.count(int(i))) {
            *error = "missed_event takes a valid descriptor without overrun_event, early, fire_after_descriptor or "
                     "abort_event";
            return false;
        }
    }
    if (!missed_set.empty() && (sc.abort_fetch >= 0 || sc.stall_fetch_fires > 0 || sc.extra_fires > 0 ||
                                sc.reset_at >= 0 || sc.desc_error >= 0 || sc.stop_after >= 0)) {
        *error = "missed_event takes no abort_fetch, stall_fetch_fires, extra_fires, reset_at, desc_error or stop_after";
        return false;
    }

    // The sweep runs the stimulus twice and must see the same bus both times up to its abort
    for (int i = 0; i < total; ++i) {
        const EventPlan &plan = sc.events[size_t(i)];
        if (!plan.abort_behind_status_set)
            continue;
        if (!sc.abort_events.count(i) || i == 0 || plan.abort_to_status_set || plan.abort_behind_status < 0 ||
            sc.abort_events.size() != 1 || sc.reset_at >= 0 || sc.abort_fetch >= 0 || sc.serial) {
            *error = "abort_behind_status needs its event as the only abort_event, an event before it, no "
                     "abort_to_status, abort_fetch, reset_at or serial, and a distance of 0 or more";
            return false;
        }
        if (sc.status_wait <= plan.abort_behind_status) {
            *error = "status_wait must be longer than abort_behind_status";
            return false;
        }
    }
    return true;
}

void descriptor_words(const Scenario &sc, int event, std::vector<std::pair<uint64_t, uint32_t>> &words,
                      uint32_t slot) {
    const EventPlan &plan = sc.events[event];
    const uint64_t base = sc.ring_base + 2048ull * slot;
    std::mt19937 junk(uint32_t(sc.seed * 31 + event));
    for (int w = 0; w < 32; ++w) {
        uint32_t value = plan.header[w];
        if (w >= 15)
            value = junk();
        if (plan.virtual_fields && w >= 15 && w <= 20)
            value = plan.header[w];
        words.push_back({base + 4 * w, value});
    }
    for (size_t b = 0; b < plan.beams.size(); ++b)
        for (int w = 0; w < 8; ++w) {
            uint32_t value = plan.beams[b][w];
            if (w == 7)
                value = plan.beam_modes ? uint32_t(junk() & ~1u) | plan.beams[b][7] : junk();
            if (w == 6)
                value |= junk() & 0xFFFFFF00u;
            words.push_back({base + 0x80 + 32 * b + 4 * w, value});
        }
}

}  // namespace dwd

namespace dwd {

// Phantom folder written by the phantom generator: setup, tables, descriptors and AFE data
bool load_phantom(const std::string &folder, const Build &build, Scenario &sc, std::string *error) {
    auto open = [&](const char *name, std::ifstream &in) {
        in.open(folder + "/" + name);
        if (!in)
            *error = "cannot open " + folder + "/" + name;
        return bool(in);
    };

    CaseFile setup;
    if (!setup.load(folder + "/setup.txt", error))
        return false;
    if (setup.integer("lanes", 0) != build.lanes || setup.integer("units", 0) != build.units) {
        *error = "phantom is for the " + setup.text("build", "other") + " build";
        return false;
    }
    sc.build = build;
    sc.name = setup.text("name", "phantom");
    sc.phantom_dir = folder;
    sc.dump = true;
    const int events = int(setup.integer("events", 1));

    for (int t = 0; t < kTables; ++t)
        for (int bank = 0; bank < 2; ++bank) {
            const int words[] = {4 * build.channels_max(), 256, 128, 16, build.channels_max(), build.channels_max() / 32,
                                 256};
            sc.table[t][bank].assign(words[t], 0);
        }
    std::ifstream tables;
    if (!open("tables.txt", tables))
        return false;
    unsigned code, bank, word;
    std::string value;
    while (tables >> code >> bank >> word >> value) {
        if (code >= kTables || bank > 1 || word >= sc.table[code][bank].size()) {
            *error = "tables.txt: word outside the tables";
            return false;
        }
        sc.table[code][bank][word] = uint32_t(std::stoul(value, nullptr, 16));
        sc.tx_window = sc.tx_window || code == kTxWindow;
    }

    sc.events.assign(events, EventPlan());
    std::vector<std::map<int, uint32_t>> slot_words(events);
    std::ifstream descriptors;
    if (!open("descriptors.txt", descriptors))
        return false;
    unsigned event;
    while (descriptors >> event >> word >> value) {
        if (event >= unsigned(events)) {
            *error = "descriptors.txt: event beyond the event count";
            return false;
        }
        slot_words[event][int(word)] = uint32_t(std::stoul(value, nullptr, 16));
    }
    int cycles = 0;
    int groups = 1;
    std::mt19937_64 rng(7);
    for (int e = 0; e < events; ++e) {
        EventPlan &plan = sc.events[e];
        // Words that the folder gives from the reserved range of release 1.0 are written as given
        for (int w = 0; w < 32; ++w)
            plan.header[w] = slot_words[e].count(w) ? slot_words[e][w] : 0;
        for (int w = 15; w <= 20; ++w)
            plan.virtual_fields = plan.virtual_fields || slot_words[e].count(w);
        const int beams = int(plan.header[0] & 0x3F);
        for (int b = 0; b < beams; ++b) {
            std::array<uint32_t, 8> beam{};
            for (int w = 0; w < 8; ++w)
                beam[w] = slot_words[e].count(32 + 8 * b + w) ? slot_words[e][32 + 8 * b + w] : 0;
            plan.beam_modes = plan.beam_modes || slot_words[e].count(32 + 8 * b + 7);
            plan.beams.push_back(beam);
        }
        plan.capture_offset = int(plan.header[1] & 0xFFFF);
        plan.capture_length = int(plan.header[1] >> 16);
        cycles = std::max(cycles, int(plan.header[3] & 0x3F));
        groups = std::max(groups, int((plan.header[0] >> 6) & 0x1F));

        const bool iq = (plan.header[0] >> 13) & 1;
        const int count = int(plan.header[2] & 0x3FFF) + 1;
        const int decimation = int((plan.header[0] >> 16) & 7) + 1;
        const uint32_t bytes = uint32_t(iq ? 8 * ((count + decimation - 1) / decimation) : 4 * count);
        for (const auto &beam : plan.beams)
            for (uint32_t k = 0; k < bytes; k += 4)
                sc.line_init.push_back({beam[5] + k, uint32_t(rng())});
    }
    sc.cycles = cycles;
    sc.afe_groups = std::min(groups, build.groups_max());
    sc.ring_size = uint32_t(events + 1);
    sc.ring_base = 0x100000000ull;
    sc.fire_gap = 0;
    sc.watchdog = 4000000;

    std::ifstream afe;
    if (!open("afe.txt", afe))
        return false;
    std::string label;
    int channels = 0, samples = 0, fires = 0;
    afe >> label >> channels >> label >> samples >> label;
    for (int e = 0; e < events && afe >> fires; ++e)
        sc.fire_samples.push_back(uint64_t(fires));
    if (int(sc.fire_samples.size()) != events) {
        *error = "afe.txt: expected one fire time per event";
        return false;
    }
    sc.phantom = std::make_shared<PhantomStream>();
    sc.phantom->channels = channels;
    sc.phantom->samples.assign(samples, std::vector<int16_t>(channels, 0));
    for (int t = 0; t < samples; ++t)
        for (int ch = 0; ch < channels; ++ch) {
            int sample;
            if (!(afe >> sample)) {
                *error = "afe.txt: short sample table";
                return false;
            }
            sc.phantom->samples[t][ch] = int16_t(sample);
        }
    return true;
}

}  // namespace dwd
