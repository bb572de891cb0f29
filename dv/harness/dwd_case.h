// Test case file and the scenario built from it
#pragma once

#include <cstdint>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "dwd_model.h"

namespace dwd {

class CaseFile {
public:
    bool load(const std::string &path, std::string *error);

    // "large.key" and "small.key" replace "key" on their own build and are ignored on the other
    void select_build(const std::string &build);

    bool has(const std::string &key) const { return values_.count(key) != 0; }
    std::string text(const std::string &key, const std::string &fallback) const;
    long long integer(const std::string &key, long long fallback) const;
    double number(const std::string &key, double fallback) const;
    std::vector<long long> list(const std::string &key) const;

    // Event override "eN.key" ahead of "key"
    long long event_integer(int event, const std::string &key, long long fallback) const;
    double event_number(int event, const std::string &key, double fallback) const;
    std::string event_text(int event, const std::string &key, const std::string &fallback) const;

    std::vector<std::string> unused() const;

private:
    std::map<std::string, std::string> values_;
    mutable std::set<std::string> used_;
};

// Deterministic AFE data
class SyntheticStream : public StreamSource {
public:
    SyntheticStream(uint64_t seed, int amplitude, int tone_period) : seed_(seed), amplitude_(amplitude), tone_period_(tone_period) {}
    int adc(int channel, uint64_t t) const override;
    // Sample time t gives the data of t + samples from now on
    void skip(uint64_t samples) { skipped_ += samples; }

private:
    uint64_t skipped_ = 0;
    uint64_t seed_;
    int amplitude_;
    int tone_period_;
};

// Channel data of a phantom folder, sample 0 placed at global sample time base
class PhantomStream : public StreamSource {
public:
    int adc(int channel, uint64_t t) const override;

    int channels = 0;
    uint64_t base = 0;
    std::vector<std::vector<int16_t>> samples;  // [sample][channel]
};

// Bits 15:14 of every lane carry junk that the block must ignore
uint32_t lane_junk(uint64_t seed, int channel, uint64_t t);

// Element table of one bank
struct ArrayShape {
    std::string kind = "linear";  // linear, phased or convex
    double pitch = 0.3;           // mm between elements, along the arc for convex
    double radius = 60;           // convex only, mm
    double shift = 0;             // lateral shift of the whole array, mm
    double depth = 0;             // z of a linear or phased array, apex of a convex one, mm
    int elements = 16;            // elements the array is centred on
};

// Where a point of the rated envelope lies, from the lag rule of the envelope chapter
struct Rating {
    double lag = 0;              // samples, against the 1,984-sample bound
    double spread = 0;           // largest delay spread across active pairs at one output
    double slowest = 1;          // slowest advance of the oldest needed sample per output
    double growth = 0;
    double bytes_per_cycle = 0;  // output bandwidth
    double covered = 0;          // share of outputs with at least one active pair
};

struct EventPlan {
    uint32_t header[32] = {};
    std::vector<std::array<uint32_t, 8>> beams;
    int capture_offset = 0;
    int capture_length = 0;
    bool invalid = false;
    bool late = false;          // written after the extra fires
    bool early = false;
    int early_at = -1;          // next fire comes this many samples into the capture, or before it into the wait
    bool overrun = false;
    bool overrun_expected = false;  // from the channel memory lag, no write stall
    uint32_t expect = 0;            // status flags the model must report for this event
    uint32_t expect_not = 0;        // status flags it must not report
    bool virtual_fields = false;    // header words 15 to 20 hold transmit model 3 fields, not junk
    bool beam_modes = false;        // beam word 7 holds the MODE bit, not junk
    int fire_delay = 0;             // cycles between the event being ready and its fire
    int fire_after_descriptor = -1;  // fire exactly this many cycles after its descriptor's last beat
    int fire_phase = -1;             // phase of the sample period of its fire, or -1 for the first idle cycle
    bool missed = false;            // fired while the last beat of its descriptor is held, so it pays a fire debt
    int abort_after_fire = -1;      // cycles from its fire to an abort, or -1 for halfway through the capture
    bool abort_to_status_set = false;
    int abort_to_status = 0;        // cycles from the abort to the first AWVALID of its status write
    bool abort_behind_status_set = false;
    int abort_behind_status = 0;    // cycles from the abort's effect to the previous event's status AWVALID
    Rating rating;
};

struct Scenario {
    Build build;
    std::string name;
    uint64_t seed = 1;

    // Tables, both banks
    std::vector<uint32_t> table[kTables][2];
    ArrayShape array[2];
    bool tx_window = false;         // table 6 is loaded and read back

    // Ring and events
    uint64_t ring_base = 0;
    uint32_t ring_size = 0;
    std::vector<EventPlan> events;
    std::vector<std::pair<uint64_t, uint32_t>> line_init;  // address, word

    // AFE
    int afe_groups = 1;
    int cycles = 16;
    int amplitude = 2000;
    int tone_period = 0;

    // Bus and APB behaviour
    int axi_latency = 64;
    int axi_latency_min = 0;
    int backpressure = 20;
    int apb_idle = 4;

    // Program
    int fire_gap = 16;
    int fetch_margin = 64;          // cycles from a descriptor's last beat to the first fire that may bind to it
    bool serial = false;
    int fires_before_enable = 0;
    int stall_fetch_fires = 0;
    int extra_fires = 0;
    std::set<int> abort_events;     // events whose capture an abort falls into
    bool abort_fast = false;        // restart as soon as the aborted events are done
    bool abort_missed = false;      // a fire into the restarted ring before its first fetch
    int abort_poll = 16;            // cycles between reads of STATUS before a fast restart
    int abort_fetch = -1;           // descriptor whose fetch the abort is timed against
    int abort_fetch_after = -1;     // cycles from its last beat to the abort, or -1 for a held read
    bool abort_fetch_beams = false; // hold the beam entries rather than the header
    bool abort_fetch_last = false;  // the descriptor is the last before the tail
    int abort_fires = 0;            // events fired and done before that abort
    int stop_after = -1;
    int desc_error = -1;
    int line_error_event = -1, line_error_beam = 0;
    int status_error = -1;
    int fires_while_stopped = 0;
    long long reset_at = -1;
    int reset_cycles = 0;  // length of every reset, drawn when 0
    bool apb_first_cycle = false;
    bool apb_errors = false;
    bool busy_bank_check = false;
    int dup_event = -1, dup_sample = 0, dup_group = 1;
    int drop_event = -1, drop_sample = 0, drop_group = 1;
    int swap_event = -1, swap_sample = 0, swap_group = 1;
    long long framing_errors = -1;  // framing errors the model must count over the run
    long long watchdog = 2000000;
    bool dump = false;
    int min_utilization = 0;
    uint32_t drop_landing = 0;      // landings that drops must meet, a byte of drop monitor bits each
    int min_held_reads = 0;
    int write_hold_event = -1, write_hold_cycles = 0;
    int overrun_release = -1;       // cycles from the next fire to the end of an overrun's write hold
    int status_wait = 300;          // AWREADY low this long after a status write is held behind line writes
    int min_active = 0;
    bool clamp_free = false;        // no step clamp on a weighted pair of a model 3 event
    long long min_silent = 0;       // (beam, tile) pairs of model 3 events without transmit weight
    int max_active = 100;
    uint64_t line_modulo = 16;      // line addresses are line_remainder modulo line_modulo
    uint64_t line_remainder = 0;

    // Phantom folder: fixed fire sample times and the data behind them
    std::string phantom_dir;
    std::vector<uint64_t> fire_samples;
    std::shared_ptr<PhantomStream> phantom;
};

bool build_scenario(const CaseFile &file, const Build &build, Scenario &scenario, std::string *error);
Rating rate_event(const Scenario &scenario, const EventPlan &plan);
bool load_phantom(const std::string &folder, const Build &build, Scenario &scenario, std::string *error);

// Slot address and the words software writes for event i
void descriptor_words(const Scenario &scenario, int event, std::vector<std::pair<uint64_t, uint32_t>> &words,
                      uint32_t slot);

}  // namespace dwd
