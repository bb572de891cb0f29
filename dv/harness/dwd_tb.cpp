// Testbench around dwd_top

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <ctime>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vdwd_top.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#include "dwd_case.h"
#include "dwd_model.h"

#ifndef DWD_LANES
#define DWD_LANES 16
#endif
#ifndef DWD_UNITS
#define DWD_UNITS 8
#endif

using namespace dwd;

namespace {

// A held last line response comes this late, so that it alone holds back the status write
constexpr uint64_t kResponseHold = 200;
// Cycles from the stall of AW behind the next event's line write to the held response
constexpr uint64_t kBehindRelease = 40;

struct Hung {
    std::string what;
};
struct ResetNow {};

// Random numbers that keep a count of the draws. While set aside, draws come
// from a second engine and leave the main sequence where it is.
class Draws {
public:
    explicit Draws(uint64_t seed) : engine_(seed), aside_engine_(~seed) {}
    uint64_t operator()() {
        ++count_;
        return aside_ ? aside_engine_() : engine_();
    }
    void discard(uint64_t count) { engine_.discard(count); }
    void set_aside(bool aside) { aside_ = aside; }
    uint64_t count() const { return count_; }

private:
    std::mt19937_64 engine_;
    std::mt19937_64 aside_engine_;
    bool aside_ = false;
    uint64_t count_ = 0;
};

// A table load that leaves cycles out of the simulation and keeps the random
// sequence of the full load, in which every write has its idle gap
struct Fold {
    bool loading = false;
    bool active = false;        // drive draws set aside, the full load's draws discarded
    bool padding = false;       // cycles that bring the phase back in line, outside the full load
    std::vector<int> draws;     // drive draws per phase of the sample period, -1 until seen
    int known = 0;
    int phase = 0;              // phase of the full load
    uint64_t cycles = 0;        // cycles of the full load so far
};

// First run of a status sweep, up to the first AWVALID of the status write held behind line writes
struct StatusProbe {
    bool done = false;
    uint64_t awvalid = 0;
    uint64_t response = 0;        // last line response of the held event
    uint64_t stalled = 0;         // AWREADY low from the cycle after this one
    bool blocked = false;         // a line write of the next event held AW at that response
    std::vector<uint64_t> trace;  // running hash of the master's AXI outputs and irq, per cycle
};
struct ProbeDone {};

struct WriteBurst {
    uint64_t address = 0;
    int beats = 0;
    bool have_address = false;
    std::vector<std::array<uint8_t, 16>> data;
    std::vector<uint16_t> strobes;
    bool complete = false;
    bool error = false;
    uint64_t respond_at = 0;
    bool hold_response = false;  // no response until released or until hold_until
    uint64_t hold_until = UINT64_MAX;
    bool was_held = false;
};

struct ReadBurst {
    uint64_t address = 0;
    int beats = 0;
    int sent = 0;
    uint64_t ready_at = 0;
    bool error = false;
    bool held = false;       // no beat until released
    bool hold_last = false;  // last beat held until released
    std::vector<std::array<uint8_t, 16>> data;
};

struct Observed {
    uint64_t address;
    uint32_t word[4];
    uint64_t cycle;
};

class Bench {
public:
    Bench(const Scenario &scenario, const std::string &coverage_path, long long state_seed, int argc, char **argv,
          StatusProbe *probe = nullptr, bool probing = false)
        : sc_(scenario), synthetic_(scenario.seed, scenario.amplitude, scenario.tone_period), rng_(scenario.seed),
          coverage_path_(coverage_path), probe_(probe), probing_(probing) {
        for (const EventPlan &plan : scenario.events)
            status_timed_ |= plan.abort_to_status_set;
        stream_ = scenario.phantom ? static_cast<const StreamSource *>(scenario.phantom.get()) : &synthetic_;
        context_ = std::make_unique<VerilatedContext>();
        // The engine utilization monitor takes its limit as a plusarg, and
        // the drop monitor the landing it must see
        std::vector<const char *> args(argv, argv + argc);
        const std::string utilization = "+min_utilization=" + std::to_string(scenario.min_utilization);
        if (scenario.min_utilization > 0)
            args.push_back(utilization.c_str());
        const std::string landing = "+drop_landing=" + std::to_string(scenario.drop_landing);
        if (scenario.drop_landing != 0)
            args.push_back(landing.c_str());
        context_->commandArgs(int(args.size()), args.data());
        context_->randReset(2);
        context_->randSeed(int((state_seed >= 0 ? uint64_t(state_seed) : scenario.seed) & 0x7FFFFFFF));
        context_->assertOn(true);
        top_ = std::make_unique<Vdwd_top>(context_.get(), "top");
        allowed_regions();
    }

    ~Bench() {
        // The first run of a sweep stops part way, where the end-of-run checks would not hold
        if (!probing_)
            top_->final();
#if VM_COVERAGE
        if (!coverage_path_.empty())
            context_->coveragep()->write(coverage_path_.c_str());
#endif
    }

    int run();
    bool probe();
    void record_ports(FILE *file);

private:
    // Clocking
    void tick();

    // Bus latency of one burst, from the case's floor up to its limit
    uint64_t latency() {
        if (sc_.axi_latency <= sc_.axi_latency_min)
            return uint64_t(sc_.axi_latency_min);
        return uint64_t(sc_.axi_latency_min) + rng_() % uint64_t(sc_.axi_latency - sc_.axi_latency_min + 1);
    }
    void drive();
    void sample();
    void check_protocol();
    void wait_cycles(uint64_t count);
    template <typename Pred> void wait_until(const std::string &what, Pred pred);

    // Stimulus
    void program(bool with_reset_fault);
    void do_reset(int cycles);
    uint32_t apb(bool write, uint32_t address, uint32_t data, uint32_t strb = 0xF, bool first = false);
    void apb_write(uint32_t address, uint32_t data) {
        if (address == reg::kCtrl && (data & 1))
            std::fill(desc_beats_.begin(), desc_beats_.end(), 0);
        apb(true, address, data);
    }
    bool fetched(int event) const;
    bool last_beat_held() const;
    uint32_t apb_read(uint32_t address) { return apb(false, address, 0); }
    void fire(bool at_slot = true, int phase = -1);
    void write_descriptor(int event, uint32_t slot);
    void load_tables();
    void fold_drive(int drawn);
    void fold_idle(uint64_t cycles);
    void apb_error_checks();
    Txn &log(Op op, uint64_t address = 0, uint32_t data = 0);

    // Memory
    void allowed_regions();
    bool allowed(uint64_t address) const;
    void check_write(const WriteBurst &burst);
    void commit_write(const WriteBurst &burst);

    // Aborts timed against a descriptor fetch
    void abort_at_fetch();
    uint64_t timed_abort(int after, bool &release);
    void abort_after_beat(int after);
    void abort_at_status(int event, int before);
    void abort_behind_status(int event, int before);
    bool in_lines(int event, uint64_t address) const;
    void trace_outputs();
    void after_abort(uint64_t abort_cycle);
    void report_abort();
    int descriptor_beats(int event) const;
    bool status_address(uint64_t address) const;
    uint64_t line_bytes(int event, const WriteBurst &burst) const;
    static uint64_t line_length(const EventPlan &plan);
    void status_ports(uint64_t address, int port, uint64_t cycle);

    // Results
    void write_lines();
    void error(const std::string &text);
    void compare(const Results &results, bool complete);

    const Scenario &sc_;
    SyntheticStream synthetic_;
    const StreamSource *stream_ = nullptr;
    Draws rng_;
    std::string coverage_path_;
    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vdwd_top> top_;

    uint64_t cycle_ = 0;
    bool rst_ = true;
    uint64_t reset_cycles_ = 0;
    long long reset_fault_at_ = -1;
    std::vector<Txn> log_;
    std::vector<std::string> errors_;
    size_t error_count_ = 0;
    std::string waiting_for_;

    // AFE
    uint64_t g0_beats_ = 0;
    int period_phase_ = 0;
    int groups_this_time_ = 0;
    std::vector<int> beat_plan_;
    long long dup_at_ = -1, drop_at_ = -1, swap_at_ = -1;
    int dup_group_ = 0, drop_group_ = 0, swap_group_ = 0;
    bool beat_valid_ = false;
    int beat_group_ = 0;
    uint64_t beat_time_ = 0;

    // Transmit
    bool fire_now_ = false;
    uint64_t last_fire_sample_ = 0;
    uint64_t enabled_at_ = 0;                 // cycle of the first ring start, 0 before it
    bool fired_after_enable_ = false;
    uint64_t folded_samples_ = 0;             // sample times of table loads left out of the simulation
    Fold fold_;

    // APB
    bool apb_psel_ = false, apb_penable_ = false, apb_pwrite_ = false;
    uint32_t apb_paddr_ = 0, apb_pwdata_ = 0, apb_pstrb_ = 0;
    bool apb_done_ = false;
    uint32_t apb_rdata_ = 0;
    bool apb_err_ = false;

    // Frame memory
    Memory dram_;
    std::vector<std::pair<uint64_t, uint64_t>> regions_;
    std::deque<WriteBurst> writes_;          // in AW order
    std::deque<ReadBurst> reads_;
    int writes_outstanding_ = 0;
    bool aw_ready_ = false, w_ready_ = false, ar_ready_ = false;
    bool b_valid_ = false, r_valid_ = false;
    bool ar_stall_ = false, w_stall_ = false;
    bool overrun_hold_ = false;              // write channel held for an overrun until the next fire
    uint64_t write_hold_until_ = 0;
    uint64_t read_error_at_ = UINT64_MAX;
    uint64_t write_error_from_ = UINT64_MAX, write_error_to_ = 0;
    std::vector<int> desc_beats_;             // descriptor beats read per slot since it was written or the ring started
    std::vector<uint64_t> desc_done_cycle_;
    std::vector<int> slot_event_;             // event whose descriptor a slot holds
    uint64_t hold_address_ = UINT64_MAX;      // next read of this address is held
    uint64_t hold_last_address_ = UINT64_MAX; // next read of this address has its last beat held
    bool release_beat_ = false;               // give the held beat in this cycle, ready or not
    uint64_t last_descriptor_beat_ = 0;       // cycle of the last beat of a descriptor
    uint64_t apb_done_at_ = 0;                // cycle in which the last APB access completed
    int ctrl_waits_ = 0;                      // wait states of the last CTRL write
    uint64_t last_fetch_request_ = 0;         // cycle of the last descriptor header request
    bool status_timed_ = false;               // an abort of the case is timed against a status write
    long long status_lead_ = -1;              // cycles from a write response to the next status AWVALID
    // Line bytes still to be written by the event whose last line write gets its response held
    int hold_lines_event_ = -1;
    uint64_t hold_lines_left_ = 0;
    bool hold_lines_timed_ = false;           // released by a timed abort, else kResponseHold cycles late
    bool release_response_ = false;           // give the held write response in this cycle
    uint64_t held_response_at_ = 0;           // cycle in which the held response was taken
    // Port cycles of status writes without a response yet: AWVALID, address taken, WVALID, data taken
    struct StatusPorts {
        uint64_t address = 0;
        uint64_t cycle[4] = {0, 0, 0, 0};
    };
    std::deque<StatusPorts> status_ports_;
    std::unordered_map<uint64_t, uint64_t> status_awvalid_;  // last first-AWVALID cycle per status address
    // Status write held on AW behind the next event's line writes, for an abort swept across its wait
    StatusProbe *probe_ = nullptr;
    bool probing_ = false;
    uint64_t trace_hash_ = 0;
    long long trace_split_ = -1;              // first cycle whose outputs differ from the first run's
    int behind_event_ = -1;
    bool aw_held_ = false;                    // AWREADY low until the held response is taken
    uint64_t aw_hold_until_ = 0;              // and then low before this cycle
    uint64_t behind_stalled_ = 0;
    uint64_t behind_response_ = 0;
    uint64_t behind_status_ = 0;              // first AWVALID of the held event's status write
    bool behind_blocked_ = false;
    // Data and cycle of the last line read of each word
    std::unordered_map<uint64_t, std::pair<uint32_t, uint64_t>> last_read_;
    std::vector<Observed> statuses_;
    std::deque<std::pair<WriteBurst, uint64_t>> responded_;  // recent write bursts and their response cycles
    int held_reads_ = 0;
    uint64_t statuses_seen_ = 0;
    uint64_t last_status_cycle_ = 0;

    // Port record: what the block puts out, in order, without cycles
    FILE *ports_ = nullptr;
    bool ports_irq_ = false;
    bool polling_ = false;                    // APB reads until no event is live, as many as timing takes

    // Sampled DUT outputs of the current cycle
    struct {
        bool awvalid, wvalid, arvalid, bready, rready, pready, pslverr;
        uint64_t awaddr, araddr;
        int awlen, arlen, awsize, arsize, awburst, arburst, awcache, arcache, awprot, arprot, awid, arid;
        bool wlast;
        uint16_t wstrb;
        std::array<uint8_t, 16> wdata;
        uint32_t prdata;
        bool irq;
    } out_{}, prev_{};
    bool prev_valid_ = false;
    bool prev_aw_taken_ = false, prev_ar_taken_ = false, prev_w_taken_ = false;
};

void Bench::error(const std::string &text) {
    ++error_count_;
    if (errors_.size() < 60) {
        errors_.push_back(text);
        std::printf("ERROR cycle %" PRIu64 ": %s\n", cycle_, text.c_str());
    }
}

Txn &Bench::log(Op op, uint64_t address, uint32_t data) {
    Txn txn;
    txn.op = op;
    txn.cycle = cycle_;
    txn.sample_time = g0_beats_;
    txn.samples_before = g0_beats_;
    txn.address = address;
    txn.data = data;
    log_.push_back(txn);
    return log_.back();
}

// Lines first, because the order of writes is kept only within a line
void Bench::record_ports(FILE *file) {
    ports_ = file;
    if (!ports_)
        return;
    for (const EventPlan &plan : sc_.events)
        for (const auto &beam : plan.beams)
            std::fprintf(ports_, "line %010" PRIx64 " %" PRIu64 "\n", beam[5] | (uint64_t(beam[6] & 0xFF) << 32),
                         line_length(plan));
}

// Allowed write bytes: every line of the scenario and the status words of every slot
void Bench::allowed_regions() {
    for (const EventPlan &plan : sc_.events) {
        const uint64_t bytes = line_length(plan);
        for (const auto &beam : plan.beams) {
            const uint64_t line = beam[5] | (uint64_t(beam[6] & 0xFF) << 32);
            regions_.push_back({line, line + bytes});
        }
    }
    for (uint32_t slot = 0; slot < sc_.ring_size; ++slot) {
        const uint64_t status = sc_.ring_base + 2048ull * slot + 0x70;
        regions_.push_back({status, status + 16});
    }
    std::sort(regions_.begin(), regions_.end());
}

bool Bench::allowed(uint64_t address) const {
    auto it = std::upper_bound(regions_.begin(), regions_.end(), std::make_pair(address, UINT64_MAX));
    while (it != regions_.begin()) {
        --it;
        if (address >= it->first && address < it->second)
            return true;
        if (it->second + 0x100000 < address)
            break;
    }
    return false;
}

void Bench::check_write(const WriteBurst &burst) {
    for (int beat = 0; beat < burst.beats; ++beat) {
        const uint64_t base = burst.address + 16ull * beat;
        for (int byte = 0; byte < 16; ++byte) {
            if (!(burst.strobes[beat] & (1u << byte)) || allowed(base + byte))
                continue;
            char text[120];
            std::snprintf(text, sizeof text, "write outside every line and status record at 0x%010" PRIx64,
                          base + byte);
            error(text);
            return;
        }
    }
}

// A write reaches memory when its response is taken, the last moment AXI4 allows, so a
// read accepted before that response returns the old bytes
void Bench::commit_write(const WriteBurst &burst) {
    for (int beat = 0; beat < burst.beats; ++beat) {
        const uint64_t base = burst.address + 16ull * beat;
        for (int byte = 0; byte < 16; ++byte)
            if ((burst.strobes[beat] & (1u << byte)) && allowed(base + byte))
                dram_.write8(base + byte, burst.data[beat][byte]);
    }
}

// Drive the inputs of this cycle from the bench state
void Bench::drive() {
    Vdwd_top &t = *top_;
    t.rst_n = !rst_;

    // AFE beat: groups in order from the start of each sample period
    beat_valid_ = false;
    if (period_phase_ == 0) {
        beat_plan_.clear();
        const long long now = (long long)g0_beats_;
        for (int g = 0; g < sc_.afe_groups; ++g) {
            if (now == drop_at_ && g == drop_group_)
                continue;
            beat_plan_.push_back(g);
            if (now == dup_at_ && g == dup_group_)
                beat_plan_.push_back(g | 0x100);
        }
        if (now == dup_at_)
            log(Op::DupBeat).group = dup_group_;
        // Without its group-0 beat the period does not advance the count, so the drop is disarmed
        if (now == drop_at_) {
            log(Op::DropBeat).group = drop_group_;
            drop_at_ = -1;
        }
        if (now == swap_at_) {
            auto first = std::find(beat_plan_.begin(), beat_plan_.end(), swap_group_);
            auto second = std::find(beat_plan_.begin(), beat_plan_.end(), swap_group_ + 1);
            if (first != beat_plan_.end() && second != beat_plan_.end())
                std::iter_swap(first, second);
            log(Op::SwapBeat).group = swap_group_;
            swap_at_ = -1;
        }
    }
    if (period_phase_ < int(beat_plan_.size())) {
        beat_valid_ = true;
        beat_group_ = beat_plan_[period_phase_] & 0xFF;
        const bool duplicate = beat_plan_[period_phase_] & 0x100;
        // The group-0 beat has already been counted when later groups of the
        // same sample time go out, so they take the time before the count
        beat_time_ = beat_group_ == 0 ? g0_beats_ : g0_beats_ - 1;
        for (int lane = 0; lane < DWD_LANES; ++lane) {
            const int channel = beat_group_ * DWD_LANES + lane;
            uint32_t value = uint32_t(stream_->adc(channel, beat_time_)) |
                             (lane_junk(sc_.seed, channel, beat_time_ + folded_samples_) << 14);
            if (duplicate)
                value = uint32_t(rng_()) & 0xFFFF;
            const int word = lane / 2;
            const int shift = (lane % 2) * 16;
            if (shift == 0)
                t.s_axis_tdata[word] = value;
            else
                t.s_axis_tdata[word] |= value << 16;
        }
    } else {
        for (int word = 0; word < DWD_LANES / 2; ++word)
            t.s_axis_tdata[word] = uint32_t(rng_());
    }
    t.s_axis_tvalid = beat_valid_;
    t.s_axis_tuser = beat_valid_ ? beat_group_ : uint32_t(rng_() % (DWD_LANES == 16 ? 16 : 8));

    t.tx_fire = fire_now_;

    // APB
    t.s_apb_psel = apb_psel_;
    t.s_apb_penable = apb_penable_;
    t.s_apb_pwrite = apb_pwrite_;
    t.s_apb_paddr = apb_paddr_;
    t.s_apb_pwdata = apb_pwdata_;
    t.s_apb_pstrb = apb_pstrb_;
    t.s_apb_pprot = uint32_t(rng_() & 7);

    // AXI slave readies, random back pressure
    auto chance = [&]() { return int(rng_() % 100) >= sc_.backpressure; };
    // Write data are taken only for an address already accepted
    bool data_wanted = false;
    for (const WriteBurst &burst : writes_)
        data_wanted |= !burst.complete;
    const bool write_held = w_stall_ || cycle_ < write_hold_until_;
    aw_ready_ = !rst_ && !write_held && !aw_held_ && cycle_ >= aw_hold_until_ && chance();
    w_ready_ = !rst_ && !write_held && data_wanted && chance();
    ar_ready_ = !rst_ && !ar_stall_ && chance();
    t.m_axi_awready = aw_ready_;
    t.m_axi_wready = w_ready_;
    t.m_axi_arready = ar_ready_;

    // Write response in order, held until taken
    if (!b_valid_ && !rst_ && !writes_.empty() && writes_.front().complete && writes_.front().respond_at <= cycle_) {
        WriteBurst &front = writes_.front();
        if (!front.hold_response || release_response_ || cycle_ >= front.hold_until) {
            front.hold_response = false;
            b_valid_ = true;
        }
    }
    t.m_axi_bvalid = b_valid_;
    t.m_axi_bresp = (b_valid_ && writes_.front().error) ? 2 : (rng_() % 4 == 0 ? 1 : 0);
    t.m_axi_bid = 0;

    // Read data in order, held until taken
    if (!r_valid_ && !rst_ && !reads_.empty() && reads_.front().ready_at <= cycle_) {
        const ReadBurst &front = reads_.front();
        const bool held = front.held || (front.hold_last && front.sent == front.beats - 1);
        if (release_beat_ || (!held && chance()))
            r_valid_ = true;
    }
    t.m_axi_rvalid = r_valid_;
    t.m_axi_rid = 0;
    t.m_axi_rresp = (r_valid_ && reads_.front().error) ? 2 : (rng_() % 4 == 0 ? 1 : 0);
    if (r_valid_) {
        const ReadBurst &burst = reads_.front();
        for (int word = 0; word < 4; ++word) {
            uint32_t value = 0;
            for (int byte = 0; byte < 4; ++byte)
                value |= uint32_t(burst.data[burst.sent][4 * word + byte]) << (8 * byte);
            t.m_axi_rdata[word] = value;
        }
        t.m_axi_rlast = burst.sent == burst.beats - 1;
    } else {
        for (int word = 0; word < 4; ++word)
            t.m_axi_rdata[word] = uint32_t(rng_());
        t.m_axi_rlast = rng_() & 1;
    }
}

void Bench::sample() {
    Vdwd_top &t = *top_;
    out_.awvalid = t.m_axi_awvalid;
    out_.wvalid = t.m_axi_wvalid;
    out_.arvalid = t.m_axi_arvalid;
    out_.bready = t.m_axi_bready;
    out_.rready = t.m_axi_rready;
    out_.pready = t.s_apb_pready;
    out_.pslverr = t.s_apb_pslverr;
    out_.prdata = t.s_apb_prdata;
    out_.awaddr = t.m_axi_awaddr;
    out_.araddr = t.m_axi_araddr;
    out_.awlen = t.m_axi_awlen;
    out_.arlen = t.m_axi_arlen;
    out_.awsize = t.m_axi_awsize;
    out_.arsize = t.m_axi_arsize;
    out_.awburst = t.m_axi_awburst;
    out_.arburst = t.m_axi_arburst;
    out_.awcache = t.m_axi_awcache;
    out_.arcache = t.m_axi_arcache;
    out_.awprot = t.m_axi_awprot;
    out_.arprot = t.m_axi_arprot;
    out_.awid = t.m_axi_awid;
    out_.arid = t.m_axi_arid;
    out_.wlast = t.m_axi_wlast;
    out_.wstrb = t.m_axi_wstrb;
    for (int word = 0; word < 4; ++word)
        for (int byte = 0; byte < 4; ++byte)
            out_.wdata[4 * word + byte] = uint8_t(t.m_axi_wdata[word] >> (8 * byte));
    out_.irq = t.irq;
}

void Bench::check_protocol() {
    char text[200];
    if (rst_) {
        if (reset_cycles_ >= 2 && (out_.awvalid || out_.wvalid || out_.arvalid || out_.bready || out_.rready ||
                                   out_.pready))
            error("a VALID, READY or PREADY is high during reset");
        return;
    }

    auto check_address = [&](const char *channel, uint64_t address, int len, int size, int burst, int cache, int prot,
                             int id) {
        if (size != 4 || burst != 1 || cache != 3 || prot != 0 || id != 0) {
            std::snprintf(text, sizeof text, "%s: size %d burst %d cache %d prot %d id %d", channel, size, burst,
                          cache, prot, id);
            error(text);
        }
        if (len > 127) {
            std::snprintf(text, sizeof text, "%s: burst of %d beats", channel, len + 1);
            error(text);
        }
        if (address & 15) {
            std::snprintf(text, sizeof text, "%s: address 0x%010" PRIx64 " not 16-byte aligned", channel, address);
            error(text);
        }
        if ((address >> 12) != ((address + 16ull * (len + 1) - 1) >> 12)) {
            std::snprintf(text, sizeof text, "%s: burst at 0x%010" PRIx64 " of %d beats crosses 4 KiB", channel,
                          address, len + 1);
            error(text);
        }
        if (address >> 40) {
            std::snprintf(text, sizeof text, "%s: address above 40 bits", channel);
            error(text);
        }
    };
    if (out_.awvalid && aw_ready_)
        check_address("AW", out_.awaddr, out_.awlen, out_.awsize, out_.awburst, out_.awcache, out_.awprot,
                      out_.awid);
    if (out_.arvalid && ar_ready_)
        check_address("AR", out_.araddr, out_.arlen, out_.arsize, out_.arburst, out_.arcache, out_.arprot,
                      out_.arid);
}

void Bench::tick() {
    if (reset_fault_at_ >= 0 && (long long)cycle_ >= reset_fault_at_) {
        reset_fault_at_ = -1;
        throw ResetNow{};
    }
    if ((long long)cycle_ > sc_.watchdog)
        throw Hung{waiting_for_};

    const uint64_t drawn = rng_.count();
    rng_.set_aside(fold_.active);
    drive();
    rng_.set_aside(false);
    if (fold_.loading)
        fold_drive(int(rng_.count() - drawn));
    top_->clk = 0;
    top_->eval();
    sample();
    check_protocol();
    if (probe_)
        trace_outputs();

    // VALID must stay high with a steady payload until READY
    char text[200];
    if (!rst_ && prev_valid_ && cycle_ > 0) {
        if (prev_.awvalid && !prev_aw_taken_ &&
            (!out_.awvalid || out_.awaddr != prev_.awaddr || out_.awlen != prev_.awlen))
            error("AWVALID fell or AW payload changed before AWREADY");
        if (prev_.arvalid && !prev_ar_taken_ &&
            (!out_.arvalid || out_.araddr != prev_.araddr || out_.arlen != prev_.arlen))
            error("ARVALID fell or AR payload changed before ARREADY");
        if (prev_.wvalid && !prev_w_taken_ &&
            (!out_.wvalid || out_.wdata != prev_.wdata || out_.wstrb != prev_.wstrb || out_.wlast != prev_.wlast))
            error("WVALID fell or W payload changed before WREADY");
    }

    if (!rst_ && out_.wvalid && !out_.awvalid && !w_ready_) {
        bool pending = false;
        for (const WriteBurst &burst : writes_)
            pending |= !burst.complete;
        if (!pending)
            error("WVALID raised before AWVALID of its burst");
    }

    // A descriptor fetch shows at the bus with its header request
    if (!rst_ && out_.arvalid && !(prev_.arvalid && !prev_ar_taken_) && out_.araddr >= sc_.ring_base &&
        out_.araddr < sc_.ring_base + 2048ull * sc_.ring_size && (out_.araddr & 2047) == 0) {
        log(Op::FetchStart, out_.araddr);
        last_fetch_request_ = cycle_;
    }

    // A status write is issued with its first AWVALID
    if (!rst_ && out_.awvalid && !(prev_.awvalid && !prev_aw_taken_) && status_address(out_.awaddr)) {
        log(Op::StatusIssued, out_.awaddr);
        if (held_response_at_)
            status_lead_ = (long long)(cycle_ - held_response_at_);
        status_awvalid_[out_.awaddr] = cycle_;
        if (behind_event_ >= 0 && behind_response_ && !behind_status_ &&
            out_.awaddr == sc_.ring_base + 2048ull * (uint32_t(behind_event_) % sc_.ring_size) + 0x70)
            behind_status_ = cycle_;
        StatusPorts ports;
        ports.address = out_.awaddr;
        ports.cycle[0] = cycle_;
        status_ports_.push_back(ports);
    }
    if (!rst_ && out_.wvalid && !(prev_.wvalid && !prev_w_taken_)) {
        const WriteBurst *next = nullptr;
        for (const WriteBurst &burst : writes_)
            if (!burst.complete) {
                next = &burst;
                break;
            }
        const uint64_t address = next ? next->address : out_.awaddr;
        if ((next || out_.awvalid) && status_address(address))
            status_ports(address, 2, cycle_);
    }

    // A line write of the next event waits on AW while the held event's last response is out, so
    // AW is held there and the response follows, leaving the status write queued behind it
    if (behind_event_ >= 0 && !behind_stalled_ && !rst_ && out_.awvalid && !aw_ready_ &&
        in_lines(behind_event_ + 1, out_.awaddr)) {
        for (WriteBurst &burst : writes_)
            if (burst.was_held && burst.hold_response) {
                burst.hold_until = cycle_ + kBehindRelease;
                behind_stalled_ = cycle_;
                aw_held_ = true;
                break;
            }
    }

    const bool aw_taken = !rst_ && out_.awvalid && aw_ready_;
    const bool w_taken = !rst_ && out_.wvalid && w_ready_;
    const bool ar_taken = !rst_ && out_.arvalid && ar_ready_;
    const bool b_taken = !rst_ && b_valid_ && out_.bready;
    const bool r_taken = !rst_ && r_valid_ && out_.rready;

    // APB completion
    if (apb_psel_ && apb_penable_ && out_.pready && !rst_) {
        apb_done_ = true;
        apb_done_at_ = cycle_;
        apb_rdata_ = out_.prdata;
        apb_err_ = out_.pslverr;
        if (ports_ && apb_pwrite_)
            std::fprintf(ports_, "apb %05x write %d\n", apb_paddr_, int(out_.pslverr));
        else if (ports_)
            std::fprintf(ports_, "%s %05x %08x %d\n", polling_ ? "poll" : "apb", apb_paddr_, out_.prdata,
                         int(out_.pslverr));
    }

    // The start state is random until reset, so irq is recorded only out of reset, from low
    if (ports_ && !rst_ && out_.irq != ports_irq_) {
        ports_irq_ = out_.irq;
        std::fprintf(ports_, "irq %d\n", int(out_.irq));
    }
    // Lines and the ring have records of their own, because their order between each other depends on timing
    if (ports_ && aw_taken && !status_address(out_.awaddr))
        std::fprintf(ports_, "aw %010" PRIx64 " %d\n", out_.awaddr, out_.awlen + 1);
    if (ports_ && ar_taken) {
        const bool ring = out_.araddr >= sc_.ring_base && out_.araddr < sc_.ring_base + 2048ull * sc_.ring_size;
        std::fprintf(ports_, "%s %010" PRIx64 " %d\n", ring ? "fetch" : "ar", out_.araddr, out_.arlen + 1);
    }

    // Simulation time counts cycles, so assertion messages give the cycle
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    if (rst_)
        ++reset_cycles_;

    // The outputs of a reset cycle still show the state before it
    prev_ = out_;
    prev_valid_ = !rst_;
    prev_aw_taken_ = aw_taken;
    prev_ar_taken_ = ar_taken;
    prev_w_taken_ = w_taken;

    // AFE bookkeeping
    if (beat_valid_ && beat_group_ == 0 && !(period_phase_ < int(beat_plan_.size()) && (beat_plan_[period_phase_] & 0x100)))
        ++g0_beats_;
    if (beat_valid_)
        groups_this_time_ = beat_group_ == 0 ? 1 : groups_this_time_ + 1;
    period_phase_ = (period_phase_ + 1) % sc_.cycles;
    fire_now_ = false;

    // Write address and data, matched in order
    if (aw_taken) {
        if (status_address(out_.awaddr))
            status_ports(out_.awaddr, 1, cycle_ - 1);
        WriteBurst burst;
        burst.address = out_.awaddr;
        burst.beats = out_.awlen + 1;
        burst.have_address = true;
        if (burst.address < write_error_to_ && write_error_from_ < burst.address + 16ull * burst.beats) {
            burst.error = true;
            write_error_from_ = UINT64_MAX;
            write_error_to_ = 0;
        }
        writes_.push_back(burst);
        ++writes_outstanding_;
        if (writes_outstanding_ > 8)
            error("more than 8 write bursts outstanding");
    }
    if (w_taken) {
        size_t index = 0;
        while (index < writes_.size() && writes_[index].complete)
            ++index;
        if (index >= writes_.size()) {
            error("write data beat with no write address presented");
        } else {
            WriteBurst &burst = writes_[index];
            if (ports_) {
                std::fprintf(ports_, "%s %010" PRIx64 " ", status_address(burst.address) ? "status" : "w",
                             burst.address + 16ull * burst.data.size());
                for (int byte = 15; byte >= 0; --byte)
                    std::fprintf(ports_, "%02x", out_.wdata[byte]);
                std::fprintf(ports_, " %04x\n", out_.wstrb);
            }
            burst.data.push_back(out_.wdata);
            burst.strobes.push_back(out_.wstrb);
            const bool last = int(burst.data.size()) == burst.beats;
            if (out_.wlast != last) {
                std::snprintf(text, sizeof text, "WLAST %d on beat %zu of a %d-beat burst at 0x%010" PRIx64,
                              int(out_.wlast), burst.data.size(), burst.beats, burst.address);
                error(text);
            }
            if (last) {
                burst.complete = true;
                burst.respond_at = cycle_ + latency();
                check_write(burst);
                if (status_address(burst.address))
                    status_ports(burst.address, 3, cycle_ - 1);
                if (hold_lines_event_ >= 0) {
                    const uint64_t bytes = line_bytes(hold_lines_event_, burst);
                    hold_lines_left_ -= std::min(hold_lines_left_, bytes);
                    if (bytes && !hold_lines_left_) {
                        burst.hold_response = true;
                        burst.was_held = true;
                        if (!hold_lines_timed_)
                            burst.hold_until = burst.respond_at + kResponseHold;
                        hold_lines_event_ = -1;
                    }
                }
            }
        }
    }
    if (b_taken) {
        const WriteBurst &burst = writes_.front();
        if (burst.was_held)
            held_response_at_ = cycle_ - 1;
        if (burst.was_held && behind_event_ >= 0 && !behind_response_) {
            behind_response_ = cycle_ - 1;
            behind_blocked_ = out_.awvalid && in_lines(behind_event_ + 1, out_.awaddr);
            aw_held_ = false;
            aw_hold_until_ = cycle_ + uint64_t(sc_.status_wait);
            log(Op::LinesWritten, sc_.ring_base + 2048ull * (uint32_t(behind_event_) % sc_.ring_size));
        }
        commit_write(burst);
        const uint64_t offset = burst.address - sc_.ring_base;
        if (burst.address >= sc_.ring_base && offset < 2048ull * sc_.ring_size && (offset & 2047) == 0x70) {
            Observed status;
            status.address = burst.address;
            status.cycle = cycle_;
            for (int w = 0; w < 4; ++w)
                status.word[w] = dram_.read32(burst.address + 4 * w);
            if (burst.beats != 1 || burst.strobes[0] != 0xFFFF)
                error("status write is not one full beat");
            statuses_.push_back(status);
            ++statuses_seen_;
            if (!status_ports_.empty() && status_ports_.front().address == burst.address) {
                const StatusPorts &ports = status_ports_.front();
                if (!sc_.abort_events.empty() || sc_.abort_fetch >= 0)
                    std::printf("status write of slot %" PRIu64 ": AWVALID in cycle %" PRIu64 ", address taken in %" PRIu64
                                ", WVALID in %" PRIu64 ", data taken in %" PRIu64 ", response in %" PRIu64 "\n",
                                offset / 2048, ports.cycle[0], ports.cycle[1], ports.cycle[2], ports.cycle[3],
                                cycle_ - 1);
                status_ports_.pop_front();
            } else {
                error("status write response with no status AWVALID seen before it");
            }
            last_status_cycle_ = cycle_;
            log(Op::StatusSeen, burst.address);
        }
        responded_.push_back({burst, cycle_});
        if (responded_.size() > 64)
            responded_.pop_front();
        writes_.pop_front();
        --writes_outstanding_;
        b_valid_ = false;
    }

    // Read address: data are taken from memory now
    if (ar_taken) {
        ReadBurst burst;
        burst.address = out_.araddr;
        burst.beats = out_.arlen + 1;
        burst.ready_at = cycle_ + latency();
        if (burst.address == read_error_at_) {
            burst.error = true;
            read_error_at_ = UINT64_MAX;
        }
        if (burst.address == hold_address_) {
            burst.held = true;
            hold_address_ = UINT64_MAX;
        }
        if (burst.address == hold_last_address_) {
            burst.hold_last = true;
            hold_last_address_ = UINT64_MAX;
        }
        const uint64_t end = burst.address + 16ull * burst.beats;
        for (const WriteBurst &w : writes_)
            if (w.address < end && burst.address < w.address + 16ull * w.beats) {
                std::snprintf(text, sizeof text,
                              "read at 0x%010" PRIx64 " overlaps a write at 0x%010" PRIx64 " that has no response",
                              burst.address, w.address);
                error(text);
                break;
            }
        // A line read issued right after the response of a write to the same bytes was held behind it
        const bool ring_read = burst.address >= sc_.ring_base && burst.address < sc_.ring_base + 2048ull * sc_.ring_size;
        for (const auto &done : responded_)
            if (!ring_read && done.first.address < end && burst.address < done.first.address + 16ull * done.first.beats &&
                cycle_ <= done.second + 16) {
                ++held_reads_;
                break;
            }
        for (int beat = 0; beat < burst.beats; ++beat) {
            std::array<uint8_t, 16> data;
            for (int byte = 0; byte < 16; ++byte)
                data[byte] = dram_.read8(burst.address + 16ull * beat + byte);
            burst.data.push_back(data);
            if (!ring_read)
                for (int word = 0; word < 4; ++word) {
                    const uint64_t address = burst.address + 16ull * beat + 4 * word;
                    last_read_[address] = {dram_.read32(address), cycle_};
                }
        }
        reads_.push_back(burst);
        if (reads_.size() > 8)
            error("more than 8 read bursts outstanding");
    }
    if (r_taken) {
        ReadBurst &burst = reads_.front();
        const uint64_t address = burst.address + 16ull * burst.sent;
        if (address >= sc_.ring_base && address < sc_.ring_base + 2048ull * sc_.ring_size) {
            const size_t slot = size_t((address - sc_.ring_base) / 2048);
            ++desc_beats_[slot];
            desc_done_cycle_[slot] = cycle_;
            if (slot_event_[slot] >= 0 && desc_beats_[slot] == descriptor_beats(slot_event_[slot])) {
                last_descriptor_beat_ = cycle_ - 1;
                log(Op::FetchDone, sc_.ring_base + 2048ull * slot).cycle = last_descriptor_beat_;
            }
        }
        ++burst.sent;
        if (burst.sent == burst.beats)
            reads_.pop_front();
        r_valid_ = false;
    }
}

void Bench::wait_cycles(uint64_t count) {
    for (uint64_t i = 0; i < count; ++i)
        tick();
}

template <typename Pred> void Bench::wait_until(const std::string &what, Pred pred) {
    waiting_for_ = what;
    while (!pred())
        tick();
    waiting_for_.clear();
}

uint32_t Bench::apb(bool write, uint32_t address, uint32_t data, uint32_t strb, bool first) {
    if (!first)
        wait_cycles(sc_.apb_idle ? rng_() % (sc_.apb_idle + 1) : 0);
    Txn txn;
    txn.op = write ? Op::ApbWrite : Op::ApbRead;
    txn.address = address;
    txn.data = data;
    txn.strb = write ? strb : 0;
    txn.sample_time = g0_beats_;

    apb_psel_ = true;
    apb_penable_ = false;
    apb_pwrite_ = write;
    apb_paddr_ = address;
    apb_pwdata_ = write ? data : uint32_t(rng_());
    apb_pstrb_ = write ? strb : 0;
    apb_done_ = false;
    tick();
    apb_penable_ = true;
    int waited = 0;
    while (!apb_done_) {
        tick();
        if (++waited > 32 && !apb_done_) {
            char text[100];
            std::snprintf(text, sizeof text, "APB access to 0x%05x took more than 32 cycles", address);
            error(text);
            waiting_for_ = text;
            while (!apb_done_)
                tick();
        }
    }
    apb_psel_ = false;
    apb_penable_ = false;
    apb_paddr_ = uint32_t(rng_()) & 0x3FFFF;
    if (write && address == reg::kCtrl)
        ctrl_waits_ = waited - 1;

    txn.cycle = cycle_;
    txn.seen_rdata = apb_rdata_;
    txn.seen_error = apb_err_;
    // The write takes effect at the end of the completing cycle, so it is ordered at that cycle
    txn.sample_time = g0_beats_;
    txn.samples_before = g0_beats_;
    log_.push_back(txn);
    return apb_rdata_;
}

// Abort next to the fetch of descriptor abort_fetch, after the first abort_fires events are done
void Bench::abort_at_fetch() {
    wait_until("events before the abort", [&] { return int(statuses_seen_) >= sc_.abort_fires; });
    if (sc_.abort_fetch_after >= 0) {
        wait_until("last descriptor beat held", [&] { return last_beat_held(); });
        wait_cycles(200);
        abort_after_beat(sc_.abort_fetch_after);
        report_abort();
        after_abort(cycle_);
        return;
    }

    // The read stays held well past the abort, so the fetch is in flight when it lands. The
    // wait before it lets any further fetch that could start show its request.
    auto held = [&] {
        for (const ReadBurst &burst : reads_)
            if (burst.held && burst.sent == 0)
                return true;
        return false;
    };
    wait_until("held descriptor read", held);
    wait_cycles(200);
    apb_write(reg::kCtrl, 2);
    report_abort();
    const uint64_t at = cycle_;
    if (!held())
        error("the held descriptor read was answered before the abort");
    wait_cycles(300);
    for (ReadBurst &burst : reads_)
        burst.held = false;
    after_abort(at);
}

// Abort write that completes exactly `after` cycles after the cycle in which `release` is
// set, which may come after the write. The wait states of the previous CTRL write tell
// when the access will complete. Returns the release cycle.
uint64_t Bench::timed_abort(int after, bool &release) {
    const int waits = ctrl_waits_;
    const uint64_t setup = cycle_ + 1 + uint64_t(std::max(0, after - 1 - waits));
    const uint64_t beat = setup + 1 + uint64_t(waits) - uint64_t(after);
    apb_done_ = false;
    bool done = false;
    while (!done || cycle_ <= beat) {
        if (!done && cycle_ > setup + 32) {
            error("abort write took more than 32 cycles");
            break;
        }
        release = cycle_ == beat;
        if (!done && cycle_ >= setup) {
            apb_psel_ = true;
            apb_penable_ = cycle_ > setup;
            apb_pwrite_ = true;
            apb_paddr_ = reg::kCtrl;
            apb_pwdata_ = 2;
            apb_pstrb_ = 0xF;
        }
        tick();
        if (apb_done_ && !done) {
            done = true;
            apb_psel_ = false;
            apb_penable_ = false;
            apb_paddr_ = uint32_t(rng_()) & 0x3FFFF;
            Txn &txn = log(Op::ApbWrite, reg::kCtrl, 2);
            txn.seen_rdata = apb_rdata_;
            txn.seen_error = apb_err_;
        }
    }
    release = false;
    return beat;
}

// Abort write that completes exactly `after` cycles after the held last descriptor beat
void Bench::abort_after_beat(int after) {
    timed_abort(after, release_beat_);
    if (apb_done_at_ != last_descriptor_beat_ + uint64_t(after)) {
        char text[200];
        std::snprintf(text, sizeof text,
                      "abort completed in cycle %" PRIu64 " with the last descriptor beat in cycle %" PRIu64
                      ", the case asks for %d cycles between them",
                      apb_done_at_, last_descriptor_beat_, after);
        error(text);
    } else {
        std::printf("abort completed in cycle %" PRIu64 ", %d cycles after the last beat of descriptor %d\n",
                    apb_done_at_, after, sc_.abort_fetch);
    }
}

// Abort write that completes `before` cycles ahead of the first AWVALID of the event's
// status write. The response to the event's last line write is held, and the status
// write is taken to follow that response by as many cycles as the previous one did.
void Bench::abort_at_status(int event, int before) {
    wait_until("held last line response of event " + std::to_string(event), [&] {
        return !writes_.empty() && writes_.front().hold_response && writes_.front().hold_until == UINT64_MAX &&
               writes_.front().complete && writes_.front().respond_at <= cycle_ && !b_valid_;
    });
    wait_cycles(kResponseHold);
    if (status_lead_ < 0) {
        error("no earlier status write gives the cycles from a line response to the status write");
        for (WriteBurst &burst : writes_)
            burst.hold_response = false;
        apb_write(reg::kCtrl, 2);
        return;
    }
    const long long lead = status_lead_;
    held_response_at_ = 0;
    timed_abort(int(lead) - before, release_response_);
    wait_until("held line response taken", [&] { return held_response_at_ != 0; });
    const uint64_t due = held_response_at_ + uint64_t(lead);
    const uint64_t status = sc_.ring_base + 2048ull * (uint32_t(event) % sc_.ring_size) + 0x70;
    wait_until("status write of event " + std::to_string(event), [&] {
        auto seen = status_awvalid_.find(status);
        return seen != status_awvalid_.end() && seen->second > held_response_at_;
    });
    char text[240];
    // An abort can delay the status write, but nothing brings it forward
    if (status_awvalid_[status] < due) {
        std::snprintf(text, sizeof text,
                      "status write of event %d showed AWVALID in cycle %" PRIu64 ", before it was due in cycle %" PRIu64,
                      event, status_awvalid_[status], due);
        error(text);
    }
    if (apb_done_at_ + uint64_t(before) != due) {
        std::snprintf(text, sizeof text,
                      "abort completed in cycle %" PRIu64 " with the status write of event %d due in cycle %" PRIu64
                      ", the case asks for %d cycles between them",
                      apb_done_at_, event, due, before);
        error(text);
    } else {
        std::printf("abort completed in cycle %" PRIu64 ", %d cycles before the status write of event %d is due "
                    "(line response in cycle %" PRIu64 ", %lld cycles ahead of it)\n",
                    apb_done_at_, before, event, held_response_at_, lead);
    }
}

// Abort that takes effect `before` cycles ahead of the first AWVALID of the previous event's
// status write, which waits on AW behind this event's line writes. The first run of the
// stimulus stops at that AWVALID. The second places the abort against it and must see the
// same outputs as the first up to the abort's effect, or the distance is not the one measured.
void Bench::abort_behind_status(int event, int before) {
    const int held = event - 1;
    const std::string name = "status write of event " + std::to_string(held);
    if (probing_) {
        wait_until(name, [&] { return behind_status_ != 0; });
        probe_->awvalid = behind_status_;
        probe_->response = behind_response_;
        probe_->stalled = behind_stalled_;
        probe_->blocked = behind_blocked_;
        probe_->done = true;
        throw ProbeDone{};
    }

    char text[300];
    const uint64_t due = probe_->awvalid;
    const uint64_t effect = due - uint64_t(before);
    if (due < uint64_t(before) + 3 + uint64_t(ctrl_waits_) || cycle_ + 3 + uint64_t(ctrl_waits_) > effect) {
        std::snprintf(text, sizeof text,
                      "abort %d cycles before the status write of event %d in cycle %" PRIu64
                      " cannot be placed from cycle %" PRIu64,
                      before, held, due, cycle_);
        error(text);
        apb_write(reg::kCtrl, 2);
        return;
    }
    bool unused = false;
    timed_abort(int(effect - 2 - cycle_), unused);

    // The abort takes effect from the cycle after the write completes
    const uint64_t took = apb_done_at_ + 1;
    const long long distance = (long long)due - (long long)took;
    wait_until(name, [&] { return behind_status_ != 0; });
    std::printf("sweep point: abort completed in cycle %" PRIu64 " and took effect in cycle %" PRIu64
                ", %lld cycles before the status write of event %d first showed AWVALID in cycle %" PRIu64
                " on the first run (AWREADY low from cycle %" PRIu64 ", last line response in cycle %" PRIu64
                "); on this run it first showed AWVALID in cycle %" PRIu64 ", %lld cycles after the effect\n",
                apb_done_at_, took, distance, held, due, probe_->stalled + 1, probe_->response, behind_status_,
                (long long)behind_status_ - (long long)took);
    if (distance != before) {
        std::snprintf(text, sizeof text,
                      "abort took effect %lld cycles before the status write of event %d, the case asks for %d",
                      distance, held, before);
        error(text);
    }
    if (trace_split_ >= 0 && uint64_t(trace_split_) < took) {
        std::snprintf(text, sizeof text,
                      "outputs differ from the first run's in cycle %lld, before the abort took effect in cycle %" PRIu64,
                      trace_split_, took);
        error(text);
    }
    if (!probe_->blocked) {
        std::snprintf(text, sizeof text,
                      "no line write of event %d held AW at the last line response of event %d, so its status write "
                      "did not wait behind one",
                      event, held);
        error(text);
    }
    if (probe_->response >= took || behind_response_ != probe_->response) {
        std::snprintf(text, sizeof text,
                      "last line response of event %d in cycle %" PRIu64 " (first run %" PRIu64
                      ") is not ahead of the abort in cycle %" PRIu64,
                      held, behind_response_, probe_->response, took);
        error(text);
    }
    if (before == 0 && behind_status_ != due) {
        std::snprintf(text, sizeof text,
                      "status write of event %d first showed AWVALID in cycle %" PRIu64
                      ", not in the abort's effect cycle %" PRIu64 " as on the first run",
                      held, behind_status_, due);
        error(text);
    }
}

// Address inside one of the lines of an event
bool Bench::in_lines(int event, uint64_t address) const {
    if (event < 0 || event >= int(sc_.events.size()))
        return false;
    const EventPlan &plan = sc_.events[size_t(event)];
    const uint64_t bytes = line_length(plan);
    for (const auto &beam : plan.beams) {
        const uint64_t line = beam[5] | (uint64_t(beam[6] & 0xFF) << 32);
        if (address >= line && address < line + bytes)
            return true;
    }
    return false;
}

// Running hash of the master's AXI outputs and irq. APB answers are left out, because the
// abort write itself differs between the runs.
void Bench::trace_outputs() {
    auto mix = [&](uint64_t value) {
        trace_hash_ ^= value + 0x9E3779B97F4A7C15ull + (trace_hash_ << 6) + (trace_hash_ >> 2);
    };
    mix(uint64_t(out_.awvalid) | uint64_t(out_.wvalid) << 1 | uint64_t(out_.arvalid) << 2 |
        uint64_t(out_.bready) << 3 | uint64_t(out_.rready) << 4 | uint64_t(out_.wlast) << 5 |
        uint64_t(out_.irq) << 6 | uint64_t(out_.wstrb) << 8 | uint64_t(out_.awlen) << 24 |
        uint64_t(out_.arlen) << 32);
    mix(out_.awaddr);
    mix(out_.araddr);
    for (int word = 0; word < 2; ++word) {
        uint64_t value = 0;
        for (int byte = 0; byte < 8; ++byte)
            value |= uint64_t(out_.wdata[8 * word + byte]) << (8 * byte);
        mix(value);
    }
    if (probing_) {
        probe_->trace.push_back(trace_hash_);
    } else if (trace_split_ < 0 && (cycle_ >= probe_->trace.size() || probe_->trace[cycle_] != trace_hash_)) {
        trace_split_ = (long long)cycle_;
    }
}

bool Bench::status_address(uint64_t address) const {
    const uint64_t offset = address - sc_.ring_base;
    return address >= sc_.ring_base && offset < 2048ull * sc_.ring_size && (offset & 2047) == 0x70;
}

// Port cycle of the oldest status write at this address that has not yet reached that port
void Bench::status_ports(uint64_t address, int port, uint64_t cycle) {
    for (StatusPorts &ports : status_ports_)
        if (ports.address == address && ports.cycle[port] == 0) {
            ports.cycle[port] = cycle;
            return;
        }
}

// Bytes of each line of an event
uint64_t Bench::line_length(const EventPlan &plan) {
    const bool iq = (plan.header[0] >> 13) & 1;
    const int count = int(plan.header[2] & 0x3FFF) + 1;
    const int decimation = int((plan.header[0] >> 16) & 7) + 1;
    return iq ? 8ull * uint64_t((count + decimation - 1) / decimation) : 4ull * uint64_t(count);
}

// Strobed bytes of a write burst inside the lines of an event
uint64_t Bench::line_bytes(int event, const WriteBurst &burst) const {
    const EventPlan &plan = sc_.events[size_t(event)];
    const uint64_t bytes = line_length(plan);
    uint64_t inside = 0;
    for (int beat = 0; beat < burst.beats; ++beat)
        for (int byte = 0; byte < 16; ++byte) {
            if (!(burst.strobes[beat] & (1u << byte)))
                continue;
            const uint64_t address = burst.address + 16ull * beat + byte;
            for (const auto &beam : plan.beams) {
                const uint64_t line = beam[5] | (uint64_t(beam[6] & 0xFF) << 32);
                if (address >= line && address < line + bytes) {
                    ++inside;
                    break;
                }
            }
        }
    return inside;
}

// Statuses of the aborted events, then the head, the state and the interrupt
void Bench::after_abort(uint64_t abort_cycle) {
    wait_until("aborted statuses", [&] { return cycle_ >= std::max(abort_cycle, last_status_cycle_) + 5000; });
    log(Op::Quiesce);
    apb_read(reg::kCtrl);
    apb_read(reg::kRingHead);
    apb_read(reg::kStatus);
    const bool pin = out_.irq;
    const uint32_t status = apb_read(reg::kIrqStatus);
    const uint32_t enable = apb_read(reg::kIrqEnable);
    if (pin != ((status & enable) != 0))
        error("irq pin disagrees with IRQ_STATUS & IRQ_ENABLE after the abort");
    apb_write(reg::kIrqStatus, status);
    wait_cycles(3);
    apb_read(reg::kIrqStatus);
    if (out_.irq)
        error("irq still high after IRQ_STATUS was cleared after the abort");
}

// Where the abort fell against the fetches, as the bus showed them
void Bench::report_abort() {
    const Txn *abort = nullptr;
    for (auto it = log_.rbegin(); it != log_.rend() && !abort; ++it)
        if (it->op == Op::ApbWrite && it->address == reg::kCtrl && (it->data & 2))
            abort = &*it;
    if (!abort)
        return;
    std::printf("abort in cycle %" PRIu64 ": last descriptor request in cycle %" PRIu64
                ", last status response in cycle %" PRIu64 "\n",
                abort->cycle - 1, last_fetch_request_, last_status_cycle_ - 1);
}

void Bench::fire(bool at_slot, int phase) {
    // Fire in the first idle cycle after the beats of a sample time, or with the last beat at full rate
    const int slot = phase >= 0 ? phase : std::min(sc_.afe_groups + 1, sc_.cycles - 1);
    if (at_slot)
        wait_until("fire slot", [&] { return period_phase_ == slot; });
    fire_now_ = true;
    if (enabled_at_ && !fired_after_enable_) {
        fired_after_enable_ = true;
        std::printf("first fire in cycle %" PRIu64 ", %" PRIu64 " cycles after the ring start\n", cycle_,
                    cycle_ - enabled_at_);
    }
    Txn txn;
    txn.op = Op::Fire;
    txn.cycle = cycle_;
    const bool beat_in_fire_cycle = period_phase_ < int(beat_plan_.size());
    const bool group0_now = beat_in_fire_cycle && (beat_plan_[period_phase_] & 0xFF) == 0;
    txn.samples_before = g0_beats_;
    txn.sample_time = g0_beats_ + (group0_now ? 1 : 0);
    txn.group = groups_this_time_ + 0;
    log_.push_back(txn);
    last_fire_sample_ = txn.sample_time;
    // A fire is input, but its sample time tells whether two runs had the same stimulus
    if (ports_)
        std::fprintf(ports_, "fire %" PRIu64 " %d\n", txn.sample_time, txn.group);
    tick();
}

void Bench::write_descriptor(int event, uint32_t slot) {
    desc_beats_[slot] = 0;
    slot_event_[slot] = event;
    std::vector<std::pair<uint64_t, uint32_t>> words;
    descriptor_words(sc_, event, words, slot);
    for (const auto &word : words) {
        dram_.write32(word.first, word.second);
        log(Op::MemWrite, word.first, word.second);
    }
}

// The header, then the beam entries if the beam count is legal
int Bench::descriptor_beats(int event) const {
    const int beams = int(sc_.events[event].header[0] & 0x3F);
    return 8 + ((beams >= 1 && beams <= sc_.build.beams_max()) ? 2 * beams : 0);
}

// Every beat of the descriptor has arrived
bool Bench::fetched(int event) const {
    const size_t slot = size_t(event) % sc_.ring_size;
    return desc_beats_[slot] >= descriptor_beats(event) && cycle_ >= desc_done_cycle_[slot] + uint64_t(sc_.fetch_margin);
}

// The last beat of a descriptor is due and waits only for its release
bool Bench::last_beat_held() const {
    return !reads_.empty() && reads_.front().hold_last && reads_.front().sent == reads_.front().beats - 1 &&
           reads_.front().ready_at <= cycle_;
}

void Bench::do_reset(int cycles) {
    rst_ = true;
    reset_cycles_ = 0;
    apb_psel_ = apb_penable_ = false;
    fire_now_ = false;
    writes_.clear();
    reads_.clear();
    writes_outstanding_ = 0;
    responded_.clear();
    b_valid_ = r_valid_ = false;
    ar_stall_ = w_stall_ = false;
    overrun_hold_ = false;
    write_hold_until_ = 0;
    hold_lines_event_ = -1;
    aw_held_ = false;
    aw_hold_until_ = 0;
    status_ports_.clear();
    status_awvalid_.clear();
    for (int i = 0; i < cycles; ++i)
        tick();
    rst_ = false;
    log(Op::Reset);
    desc_beats_.assign(sc_.ring_size, 0);
    desc_done_cycle_.assign(sc_.ring_size, 0);
    slot_event_.assign(sc_.ring_size, -1);
    last_read_.clear();
    hold_address_ = hold_last_address_ = UINT64_MAX;
    release_beat_ = false;
    statuses_.clear();
    statuses_seen_ = 0;

    dram_.clear();
    log(Op::MemClear);
    for (const auto &word : sc_.line_init) {
        dram_.write32(word.first, word.second);
        log(Op::MemWrite, word.first, word.second);
    }
}

// Table writes go back to back. Each write still draws its idle gap, and the
// draws of the gap cycles are discarded, so that every later draw comes out
// as in the full load. The load then ends in the full load's phase of the
// sample period, and the AFE data skip the sample times left out.
//
// Words that no event can read are left out in the same way. An event reads
// only the bank named in its CONTROL word, and the element, trim and mute
// entries of its own channel groups. Word 0 of the bank read back at the end
// is always written.
void Bench::load_tables() {
    static const int order[] = {kElement, kWindow, kFir, kIqFir, kTrim, kMute, kTxWindow};
    bool bank_read[2] = {false, false};
    int channels = 0;
    for (const EventPlan &plan : sc_.events) {
        const uint32_t control = plan.header[0];
        bank_read[(control >> 14) & 1] = true;
        const int groups = int((control >> 6) & 0x1F);
        const bool legal = groups >= 1 && groups <= sc_.build.groups_max();
        channels = std::max(channels, legal ? groups * DWD_LANES : sc_.build.channels_max());
    }
    auto readable = [&](int table, int bank, size_t word) {
        if (word == 0 && bank == (table & 1))
            return true;
        if (!bank_read[bank])
            return false;
        switch (table) {
        case kElement:
            return word < size_t(4 * channels);
        case kTrim:
            return word < size_t(channels);
        case kMute:
            return word < size_t((channels + 31) / 32);
        default:
            return true;
        }
    };

    const uint64_t start = cycle_;
    const int period = sc_.cycles;
    fold_ = Fold();
    fold_.loading = true;
    fold_.draws.assign(size_t(period), -1);
    fold_.phase = period_phase_;

    // The first word, element 0 of bank 0, is always written and gives the cycles of every write
    size_t written = 0, total = 0;
    int write_cycles = 0;
    for (int bank = 0; bank < 2; ++bank)
        for (int table : order) {
            if (table == kTxWindow && !sc_.tx_window)
                continue;
            const auto &words = sc_.table[table][bank];
            total += words.size();
            for (size_t w = 0; w < words.size(); ++w) {
                fold_idle(sc_.apb_idle ? rng_() % (sc_.apb_idle + 1) : 0);
                if (!readable(table, bank, w)) {
                    fold_idle(uint64_t(write_cycles));
                    rng_();  // the address after the access
                    continue;
                }
                const uint64_t before = cycle_;
                apb(true, reg::kTableBase + 0x4000u * table + 0x2000u * bank + 4u * w, words[w], 0xF, true);
                if (!write_cycles)
                    write_cycles = int(cycle_ - before);
                else if (write_cycles != int(cycle_ - before))
                    error("table writes took " + std::to_string(write_cycles) + " and " +
                          std::to_string(cycle_ - before) + " cycles, so the writes left out cannot be timed");
                ++written;
            }
        }

    fold_.padding = true;
    while (fold_.active && period_phase_ != fold_.phase)
        tick();
    const uint64_t full = fold_.cycles;
    fold_ = Fold();
    const uint64_t left_out = (full - (cycle_ - start)) / uint64_t(period);
    folded_samples_ += left_out;
    synthetic_.skip(left_out);
    std::printf("tables: %zu of %zu words written (channels 0 to %d, banks%s%s) in %" PRIu64 " cycles, cycles %" PRIu64
                " to %" PRIu64 ", %" PRIu64 " sample periods left out\n",
                written, total, channels - 1, bank_read[0] ? " 0" : "", bank_read[1] ? " 1" : "", cycle_ - start,
                start, cycle_, left_out);
}

// Drive draws of one simulated cycle of a table load. A draw count that
// changes at one phase breaks the count of the cycles left out.
void Bench::fold_drive(int drawn) {
    int &seen = fold_.draws[size_t(period_phase_)];
    if (seen < 0) {
        seen = drawn;
        ++fold_.known;
    } else if (seen != drawn) {
        error("the testbench drew " + std::to_string(drawn) + " and " + std::to_string(seen) +
              " random numbers in one phase of the table load");
    }
    if (fold_.padding)
        return;
    if (fold_.active)
        rng_.discard(uint64_t(fold_.draws[size_t(fold_.phase)]));
    fold_.phase = (fold_.phase + 1) % sc_.cycles;
    ++fold_.cycles;
    fold_.active = fold_.known == sc_.cycles;
}

// Idle cycles of the full load. They are simulated until every phase has
// shown its draw count, and left out after that.
void Bench::fold_idle(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) {
        if (!fold_.active) {
            tick();
            continue;
        }
        rng_.discard(uint64_t(fold_.draws[size_t(fold_.phase)]));
        fold_.phase = (fold_.phase + 1) % sc_.cycles;
        ++fold_.cycles;
    }
}

void Bench::apb_error_checks() {
    const uint32_t channels = uint32_t(sc_.build.channels_max());
    apb(true, reg::kId, 1);
    apb(true, reg::kBuild, 1);
    apb(true, reg::kStatus, 1);
    apb(true, reg::kRingHead, 1);
    apb(true, reg::kFireDebt, 1);
    apb(true, reg::kBankBusy, 1);
    apb(false, 0x030, 0);
    apb(true, 0x03C, 5);
    apb(false, 0x068, 0);
    apb(false, 0x0BFFC, 0);
    apb(false, reg::kSatBase + 4 * channels, 0);
    apb(true, reg::kSatBase + 4 * channels, 0);
    apb(false, 0x28000, 0);
    apb(true, 0x3FFFC, 0);
    apb(false, reg::kTableBase + 0x4000 * 1 + 4 * 256, 0);
    apb(true, reg::kTableBase + 0x4000 * 5 + 4 * (channels / 32), 0);
    apb(true, reg::kTableBase + 0x4000 * 2, 0x1234, 0x3);
    apb(true, reg::kRingSize, 0);
    apb(true, reg::kRingSize, 4097);
    apb(true, reg::kRingSize, 8);
    apb(true, reg::kRingTail, 8);
    apb(true, reg::kRingTail, 7);
    apb(false, reg::kRingTail, 0);
    apb(true, reg::kRingSize, 0x00000003, 0x1);
    apb(false, reg::kRingHead, 0);
    apb(false, reg::kRingTail, 0);
    apb(true, reg::kIrqEnable, 0xFFFFFFFF, 0x2);
    apb(false, reg::kIrqEnable, 0);
    apb(true, reg::kIrqEnable, 0);
    apb(true, reg::kRingBaseLo, 0xFFFFFFFF);
    apb(false, reg::kRingBaseLo, 0);
    apb(true, reg::kRingBaseHi, 0xFFFFFFFF);
    apb(false, reg::kRingBaseHi, 0);
    apb(false, reg::kBuild + 2, 0);
    apb(false, reg::kTableBase + 0x4000 * 2 + 4, 0);
    apb(true, reg::kCounterBase + 8, 0x55, 0);

    // Table 6 ends at word 255 of each bank, and nothing is mapped from 0x2C000
    if (sc_.tx_window) {
        apb(false, reg::kTableBase + 0x4000 * kTxWindow + 4 * 256, 0);
        apb(true, reg::kTableBase + 0x4000 * kTxWindow + 0x2000 + 4 * 256, 0);
        apb(true, reg::kTableBase + 0x4000 * kTxWindow + 0x2000 + 4, 0x1234, 0x3);
        apb(false, reg::kTableBase + 0x4000 * kTables, 0);
        apb(true, reg::kTableBase + 0x4000 * kTables + 0x3FFC, 0);
    }
}

void Bench::program(bool with_reset_fault) {
    const int drawn_reset = 8 + int(rng_() % 16);
    do_reset(sc_.reset_cycles > 0 ? sc_.reset_cycles : drawn_reset);

    // An access whose setup phase is in the first cycle after reset
    if (sc_.apb_first_cycle)
        apb(false, reg::kId, 0, 0xF, true);
    apb_read(reg::kId);
    apb_read(reg::kBuild);
    for (int c = 0; c < reg::kCounters; ++c)
        apb_read(reg::kCounterBase + 4 * c);
    if (sc_.apb_errors)
        apb_error_checks();

    // Ignored fires before the first start
    for (int i = 0; i < sc_.fires_before_enable; ++i) {
        wait_cycles(100);
        fire();
    }

    load_tables();
    apb_write(reg::kIrqEnable, 0x1F);
    apb_write(reg::kRingBaseLo, uint32_t(sc_.ring_base));
    apb_write(reg::kRingBaseHi, uint32_t(sc_.ring_base >> 32));
    apb_write(reg::kRingSize, sc_.ring_size);
    for (int c = 0; c < sc_.build.channels_max(); c += 7)
        apb_write(reg::kSatBase + 4 * c, 0);
    if (sc_.apb_errors)
        for (int c = 0; c < reg::kCounters; ++c)
            apb_write(reg::kCounterBase + 4 * c, 0);

    const int total = int(sc_.events.size());
    int initial = 0;
    while (initial < total && !sc_.events[initial].late)
        ++initial;

    // Software ring pointer: descriptors written so far, and the first one held back for a fire debt
    int written = 0;
    auto next_missed = [&](int from) {
        while (from < total && !sc_.events[size_t(from)].missed)
            ++from;
        return from;
    };
    int missed_gate = next_missed(0);
    auto refill = [&](int limit) {
        bool advanced = false;
        limit = std::min(limit, missed_gate);
        while (written < limit && written - int(statuses_seen_) < int(sc_.ring_size) - 1) {
            write_descriptor(written, uint32_t(written % sc_.ring_size));
            ++written;
            advanced = true;
        }
        if (advanced)
            apb_write(reg::kRingTail, uint32_t(written % sc_.ring_size));
    };

    if (sc_.stall_fetch_fires > 0) {
        ar_stall_ = true;
        log(Op::FetchStall);
    }
    if (sc_.desc_error >= 0) {
        read_error_at_ = sc_.ring_base + 2048ull * (uint32_t(sc_.desc_error) % sc_.ring_size);
        log(Op::ReadErrorArm, read_error_at_);
    }
    // An abort timed against a fetch: hold that descriptor's read, or the last beat of it
    int fill_limit = initial;
    bool abort_fetch_pending = sc_.abort_fetch >= 0;
    if (abort_fetch_pending) {
        const uint64_t slot = sc_.ring_base + 2048ull * uint32_t(sc_.abort_fetch);
        const bool entries = descriptor_beats(sc_.abort_fetch) > 8;
        if (sc_.abort_fetch_after >= 0)
            hold_last_address_ = slot + (entries ? 0x80 : 0);
        else
            hold_address_ = slot + (sc_.abort_fetch_beams ? 0x80 : 0);
        if (sc_.abort_fetch_last)
            fill_limit = std::min(initial, sc_.abort_fetch + 1);
    }

    refill(fill_limit);
    apb_write(reg::kCtrl, 1);
    std::printf("ring started in cycle %" PRIu64 "\n", cycle_);
    if (!enabled_at_)
        enabled_at_ = cycle_;
    if (with_reset_fault && sc_.reset_at >= 0)
        reset_fault_at_ = (long long)cycle_ + sc_.reset_at;

    // Fires during a stalled fetch go into debt and the first descriptors pay it
    if (sc_.stall_fetch_fires > 0) {
        for (int i = 0; i < sc_.stall_fetch_fires; ++i) {
            wait_cycles(200);
            fire();
        }
        wait_cycles(300);
        ar_stall_ = false;
        log(Op::FetchRelease);
        wait_cycles(1500);
    }

    uint64_t next_earliest = g0_beats_;
    int event = sc_.stall_fetch_fires;
    while (event < initial) {
        if (abort_fetch_pending && event == sc_.abort_fires) {
            abort_fetch_pending = false;
            if (sc_.abort_fetch_last && written != sc_.abort_fetch + 1)
                error("descriptor " + std::to_string(sc_.abort_fetch) + " is not the last before the tail");
            abort_at_fetch();

            // Restart on an empty ring, then give it the remaining descriptors
            apb_write(reg::kCtrl, 1);
            fill_limit = initial;
            wait_cycles(200);
            refill(fill_limit);
            wait_cycles(1500);
            next_earliest = g0_beats_;
            event = int(statuses_seen_);
            continue;
        }
        refill(fill_limit);
        const EventPlan &plan = sc_.events[event];

        // The ring halted on this descriptor: a fire is ignored, then a stop and a start fetch it again
        if (sc_.desc_error == event) {
            wait_until("statuses before the halt", [&] { return int(statuses_seen_) >= event; });
            wait_cycles(2000);
            log(Op::Quiesce);
            apb_read(reg::kStatus);
            apb_read(reg::kIrqStatus);
            fire();
            wait_cycles(200);
            apb_write(reg::kCtrl, 0);
            apb_write(reg::kCtrl, 1);
            wait_cycles(1500);
        }

        // A descriptor that pays a fire debt goes into the ring only after the previous capture
        // and its fire gap, with the last beat of its fetch held. Every later read waits behind
        // that beat, so the hold must not start any earlier than the fire can follow it.
        const size_t slot = size_t(event) % sc_.ring_size;
        const bool after_descriptor = plan.fire_after_descriptor >= 0;
        if (plan.missed) {
            wait_until("sample time for event " + std::to_string(event), [&] {
                return g0_beats_ >= next_earliest && (!sc_.serial || int(statuses_seen_) >= event);
            });
            hold_last_address_ = sc_.ring_base + 2048ull * slot + (descriptor_beats(event) > 8 ? 0x80 : 0);
            missed_gate = next_missed(event + 1);
            wait_until("held last beat of descriptor " + std::to_string(event), [&] {
                if (written <= event)
                    refill(fill_limit);
                return last_beat_held();
            });
        } else {
            // Entry free and descriptor fetched, and the previous capture over
            wait_until("descriptor " + std::to_string(event) + " fetch room", [&] {
                if (written <= event)
                    refill(fill_limit);
                const int needed = sc_.serial ? event : event - 3;
                const bool arrived = after_descriptor ? desc_beats_[slot] >= descriptor_beats(event) : fetched(event);
                return written > event && int(statuses_seen_) >= needed && arrived;
            });
        }

        // A fire a set distance from the descriptor's last beat, in whatever phase of the sample period that falls
        if (after_descriptor) {
            const uint64_t target = desc_done_cycle_[slot] - 1 + uint64_t(plan.fire_after_descriptor);
            if (cycle_ > target || g0_beats_ < next_earliest)
                error("fire " + std::to_string(plan.fire_after_descriptor) + " cycles after descriptor " +
                      std::to_string(event) + " cannot be placed");
            wait_until("fire after descriptor " + std::to_string(event), [&] { return cycle_ >= target; });
        }
        wait_until("sample time for event " + std::to_string(event),
                   [&] { return sc_.phantom || g0_beats_ >= next_earliest; });
        wait_cycles(after_descriptor || plan.missed ? 0 : uint64_t(plan.fire_delay));

        // A phantom event fires so that its sample time 0 is the phantom's own fire time
        if (sc_.phantom) {
            if (event == 0)
                sc_.phantom->base = g0_beats_ + 2 - std::min<uint64_t>(sc_.fire_samples[0], g0_beats_ + 2);
            const uint64_t target = sc_.phantom->base + sc_.fire_samples[event];
            if (g0_beats_ > target)
                error("phantom fire time of event " + std::to_string(event) + " has passed");
            wait_until("phantom fire time", [&] { return g0_beats_ >= target; });
        }

        if (plan.overrun) {
            w_stall_ = true;
        }
        fire(!after_descriptor, plan.fire_phase);
        if (plan.missed) {
            std::printf("fire in cycle %" PRIu64 " with the last beat of descriptor %d held\n", cycle_ - 1, event);
            for (ReadBurst &burst : reads_)
                burst.hold_last = false;
        }
        if (after_descriptor) {
            // The fire was driven in the cycle before the one fire() returns in
            const uint64_t fired_in = cycle_ - 1;
            const uint64_t distance = fired_in - (desc_done_cycle_[slot] - 1);
            std::printf("fire in cycle %" PRIu64 ", %" PRIu64 " cycles after the last beat of descriptor %d\n",
                        fired_in, distance, event);
            if (distance != uint64_t(plan.fire_after_descriptor))
                error("fire of event " + std::to_string(event) + " missed its distance from the descriptor");
        }
        const uint64_t fired = last_fire_sample_;
        const uint64_t fire_cycle = cycle_;

        // An overrun's write hold ends a set time after the next fire
        if (overrun_hold_ && !plan.overrun) {
            wait_cycles(uint64_t(sc_.overrun_release));
            w_stall_ = false;
            overrun_hold_ = false;
        }
        if (sc_.write_hold_event == event)
            write_hold_until_ = cycle_ + uint64_t(sc_.write_hold_cycles);
        // With an abort timed against a status write, every event has its last line response
        // held, so the earlier events show how soon the status write follows that response
        if (status_timed_) {
            hold_lines_event_ = event;
            hold_lines_left_ = uint64_t(plan.beams.size()) * line_length(plan);
            hold_lines_timed_ = sc_.abort_events.count(event) && plan.abort_to_status_set;
        }
        if (event + 1 < total && sc_.events[size_t(event) + 1].abort_behind_status_set) {
            behind_event_ = event;
            hold_lines_event_ = event;
            hold_lines_left_ = uint64_t(plan.beams.size()) * line_length(plan);
            hold_lines_timed_ = true;
        }
        if (plan.overrun || plan.overrun_expected)
            log(Op::ExpectOverrun);
        if (sc_.line_error_event == event && sc_.line_error_beam < int(plan.beams.size())) {
            const auto &beam = plan.beams[sc_.line_error_beam];
            const uint64_t line = beam[5] | (uint64_t(beam[6] & 0xFF) << 32);
            write_error_from_ = line;
            write_error_to_ = line + 16;
            log(Op::LineError, line);
        }
        if (sc_.status_error == event) {
            write_error_from_ = sc_.ring_base + 2048ull * (uint32_t(event) % sc_.ring_size) + 0x70;
            write_error_to_ = write_error_from_ + 16;
            log(Op::StatusError, write_error_from_);
        }
        // Beat faults count from sample time O, and a negative time reaches back into the wait
        auto fault_at = [&](const char *key, int sample) {
            if (plan.capture_offset + sample < 0)
                error(std::string(key) + " lies before sample time 0 of event " + std::to_string(event));
            return (long long)(fired + plan.capture_offset) + sample;
        };
        if (sc_.dup_event == event) {
            dup_at_ = fault_at("dup_beat", sc_.dup_sample);
            dup_group_ = sc_.dup_group;
        }
        if (sc_.drop_event == event) {
            drop_at_ = fault_at("drop_beat", sc_.drop_sample);
            drop_group_ = sc_.drop_group;
        }
        if (sc_.swap_event == event) {
            swap_at_ = fault_at("swap_beat", sc_.swap_sample);
            swap_group_ = sc_.swap_group;
        }
        const uint64_t capture_end = fired + plan.capture_offset + plan.capture_length;
        next_earliest = plan.invalid || plan.missed ? fired + sc_.fire_gap : capture_end + sc_.fire_gap;
        if (plan.early)
            next_earliest = fired + plan.capture_offset + plan.early_at;

        // A table access to the bank of a capturing event must fail
        if (sc_.busy_bank_check && !plan.invalid && plan.capture_length > 200) {
            const uint32_t bank = (plan.header[0] >> 14) & 1;
            wait_until("capture running", [&] { return g0_beats_ >= fired + plan.capture_offset + 20; });
            apb(true, reg::kTableBase + 0x4000u * kWindow + 0x2000u * bank, 0x1234);
            apb(false, reg::kTableBase + 0x4000u * kFir + 0x2000u * bank + 4, 0);
            if (sc_.tx_window)
                apb(true, reg::kTableBase + 0x4000u * kTxWindow + 0x2000u * bank + 8, 0x4321);
        }

        if (plan.overrun && sc_.overrun_release >= 0) {
            overrun_hold_ = true;
        } else if (plan.overrun) {
            wait_until("overrun capture end", [&] { return g0_beats_ >= capture_end + 64; });
            wait_cycles(2000);
            w_stall_ = false;
            wait_until("overrun event status", [&] { return int(statuses_seen_) > event; });
        }

        // Stop the ring once this event is done, fire into the stopped ring, then start again
        if (sc_.stop_after == event) {
            wait_until("statuses before the stop", [&] { return int(statuses_seen_) > event; });
            wait_cycles(1000);
            apb_write(reg::kCtrl, 0);
            wait_cycles(500);
            log(Op::Quiesce);
            apb_read(reg::kStatus);
            for (int i = 0; i < sc_.fires_while_stopped; ++i) {
                wait_cycles(150);
                fire();
            }
            wait_cycles(200);
            apb_write(reg::kCtrl, 1);
            wait_cycles(1500);
            next_earliest = g0_beats_;
        }

        if (sc_.abort_events.count(event)) {
            if (plan.abort_to_status_set) {
                abort_at_status(event, plan.abort_to_status);
            } else if (plan.abort_behind_status_set) {
                abort_behind_status(event, plan.abort_behind_status);
            } else {
                if (plan.abort_after_fire >= 0)
                    wait_until("abort point", [&] { return cycle_ >= fire_cycle + uint64_t(plan.abort_after_fire); });
                else
                    wait_until("abort point",
                               [&] { return g0_beats_ >= fired + plan.capture_offset + plan.capture_length / 2; });
                apb_write(reg::kCtrl, 2);
            }
            report_abort();

            // Start again as soon as no event is live, so the next event follows at once
            if (sc_.abort_fast) {
                waiting_for_ = "no live event after the abort";
                polling_ = true;
                while ((apb_read(reg::kStatus) >> 2) & 7)
                    wait_cycles(uint64_t(sc_.abort_poll));
                polling_ = false;
                event = int(statuses_seen_);

                // A fire while the first fetch is held at the bus goes into debt, and that
                // descriptor pays it and completes MISSED
                if (sc_.abort_missed) {
                    ar_stall_ = true;
                    log(Op::FetchStall);
                }
                apb_write(reg::kCtrl, 1);
                if (sc_.abort_missed) {
                    fire();
                    ar_stall_ = false;
                    log(Op::FetchRelease);
                    ++event;
                }
                next_earliest = g0_beats_;
                continue;
            }
            const uint64_t aborted_from = uint64_t(event);
            wait_until("aborted statuses", [&] {
                return statuses_seen_ > aborted_from && cycle_ >= last_status_cycle_ + 5000;
            });
            wait_cycles(1000);
            log(Op::Quiesce);
            apb_read(reg::kCtrl);
            apb_read(reg::kRingHead);
            apb_read(reg::kStatus);
            event = int(statuses_seen_);
            apb_write(reg::kCtrl, 1);
            wait_cycles(1500);
            next_earliest = g0_beats_;
            continue;
        }
        ++event;
    }

    // Fires with an empty ring, then descriptors that pay the debt
    if (sc_.extra_fires > 0) {
        wait_until("all initial statuses", [&] { return int(statuses_seen_) >= initial; });
        wait_until("sample time", [&] { return g0_beats_ >= next_earliest; });
        for (int i = 0; i < sc_.extra_fires; ++i) {
            wait_cycles(100);
            fire();
        }
        wait_cycles(500);
        log(Op::Quiesce);
        apb_read(reg::kFireDebt);
        apb_read(reg::kIrqStatus);
        refill(total);
        wait_until("missed statuses", [&] { return int(statuses_seen_) >= total - 1; });
        wait_until("last descriptor fetch", [&] { return fetched(total - 1); });
        wait_cycles(uint64_t(sc_.events[total - 1].fire_delay));
        fire();
    }

    waiting_for_ = "final statuses";
    wait_until("every status record", [&] { return int(statuses_seen_) >= total; });
    wait_cycles(3000);
    log(Op::Quiesce);

    // Final register state
    for (uint32_t address = 0; address <= reg::kBankBusy; address += 4)
        if (address < 0x030 || address >= 0x040)
            apb_read(address);
    for (int c = 0; c < sc_.build.channels_max(); ++c)
        apb_read(reg::kSatBase + 4 * c);
    for (int t = 0; t < kTables; ++t)
        if (t != kTxWindow || sc_.tx_window)
            apb_read(reg::kTableBase + 0x4000u * t + 0x2000u * (t & 1));
    const bool irq_pin = out_.irq;
    const uint32_t status = apb_read(reg::kIrqStatus);
    const uint32_t enable = apb_read(reg::kIrqEnable);
    if (irq_pin != ((status & enable) != 0))
        error("irq pin disagrees with IRQ_STATUS & IRQ_ENABLE");
    apb_write(reg::kIrqStatus, status);
    wait_cycles(3);
    apb_read(reg::kIrqStatus);
    if (out_.irq)
        error("irq still high after IRQ_STATUS was cleared");
    for (int c = 0; c < reg::kCounters; ++c) {
        apb_write(reg::kCounterBase + 4 * c, 0xFFFFFFFF);
        apb_read(reg::kCounterBase + 4 * c);
    }
}

void Bench::compare(const Results &results, bool complete) {
    char text[240];

    // APB answers
    for (const ApbExpect &expect : results.apb) {
        const Txn &txn = log_[expect.txn];
        if (expect.error_checked && txn.seen_error != expect.error) {
            std::snprintf(text, sizeof text, "APB %s 0x%05" PRIx64 " at cycle %" PRIu64 ": PSLVERR %d, expected %d",
                          txn.op == Op::ApbWrite ? "write" : "read", txn.address, txn.cycle, int(txn.seen_error),
                          int(expect.error));
            error(text);
        } else if (expect.data_checked && txn.op == Op::ApbRead && expect.ranged) {
            if (txn.seen_rdata < expect.rdata || txn.seen_rdata > expect.rdata_max) {
                std::snprintf(text, sizeof text,
                              "APB read 0x%05" PRIx64 " at cycle %" PRIu64 ": 0x%08x, expected 0x%08x to 0x%08x",
                              txn.address, txn.cycle, txn.seen_rdata, expect.rdata, expect.rdata_max);
                error(text);
            }
        } else if (expect.data_checked && txn.op == Op::ApbRead && txn.seen_rdata != expect.rdata) {
            std::snprintf(text, sizeof text, "APB read 0x%05" PRIx64 " at cycle %" PRIu64 ": 0x%08x, expected 0x%08x",
                          txn.address, txn.cycle, txn.seen_rdata, expect.rdata);
            error(text);
        }
    }

    if (!complete)
        return;

    // Status records in ring order
    if (statuses_.size() != results.statuses.size()) {
        std::snprintf(text, sizeof text, "%zu status records written, expected %zu", statuses_.size(),
                      results.statuses.size());
        error(text);
    }
    for (size_t i = 0; i < std::min(statuses_.size(), results.statuses.size()); ++i) {
        const Observed &seen = statuses_[i];
        const StatusRecord &want = results.statuses[i];
        if (seen.address != want.address) {
            std::snprintf(text, sizeof text, "status %zu at 0x%010" PRIx64 ", expected slot %d at 0x%010" PRIx64, i,
                          seen.address, want.ring_index, want.address);
            error(text);
            continue;
        }
        for (int w = 0; w < 4; ++w)
            if ((seen.word[w] ^ want.word[w]) & want.care[w]) {
                std::snprintf(text, sizeof text, "status of slot %d word %d: 0x%08x, expected 0x%08x (mask 0x%08x)",
                              want.ring_index, w, seen.word[w], want.word[w], want.care[w]);
                error(text);
            }
    }

    // Output lines
    int line_errors = 0;
    for (const auto &item : results.lines) {
        const LineRegion &region = item.second;
        if (!region.defined)
            continue;
        int mismatches = 0;
        for (uint32_t k = 0; k < region.bytes; k += 4) {
            const uint32_t seen = dram_.read32(region.address + k);
            const uint32_t want = results.memory.read32(region.address + k);
            if (seen != want) {
                if (mismatches < 4 && line_errors < 40) {
                    std::snprintf(text, sizeof text, "line 0x%010" PRIx64 " word %u: 0x%08x, expected 0x%08x",
                                  region.address, k / 4, seen, want);
                    error(text);
                    ++line_errors;
                }
                ++mismatches;
            }
        }
        if (mismatches >= 4) {
            std::snprintf(text, sizeof text, "line 0x%010" PRIx64 ": %d of %u words differ", region.address,
                          mismatches, region.bytes / 4);
            error(text);
        }
    }

    // A later event of a broken compounding set still reads each word and adds its own value,
    // so where it was the last to write a word of an undefined line, that word is the sum of
    // what its read returned and the model's value
    int accumulate_errors = 0;
    size_t accumulate_checked = 0;
    for (const auto &item : results.accumulated) {
        const Accumulated &last = item.second;
        auto region = results.lines.find(last.line);
        if (region == results.lines.end() || region->second.defined)
            continue;
        ++accumulate_checked;
        auto read = last_read_.find(item.first);
        const uint32_t seen = dram_.read32(item.first);
        if (read == last_read_.end() || read->second.second < last.fire_cycle) {
            if (accumulate_errors++ < 8) {
                std::snprintf(text, sizeof text, "word 0x%010" PRIx64 " of slot %d was not read back after its fire",
                              item.first, last.ring_index);
                error(text);
            }
            continue;
        }
        const int64_t sum = int64_t(int32_t(read->second.first)) + last.value;
        const uint32_t want = uint32_t(int32_t(std::max<int64_t>(INT32_MIN, std::min<int64_t>(INT32_MAX, sum))));
        if (seen != want && accumulate_errors++ < 8) {
            std::snprintf(text, sizeof text,
                          "word 0x%010" PRIx64 " of slot %d: 0x%08x, expected 0x%08x from the read 0x%08x and the "
                          "model's 0x%08x",
                          item.first, last.ring_index, seen, want, read->second.first, uint32_t(last.value));
            error(text);
        }
    }
    if (accumulate_errors > 8)
        error(std::to_string(accumulate_errors) + " accumulated words of undefined lines differ");
    if (accumulate_checked)
        std::printf("%zu accumulated words of undefined lines checked against their read-back\n", accumulate_checked);

    for (const std::string &note : results.notes)
        if (note.rfind("reset at", 0) != 0)
            error("model: " + note);

    // Flags the case requires, so that a corner case cannot pass without happening
    for (size_t i = 0; i < sc_.events.size(); ++i) {
        const uint32_t expect = sc_.events[i].expect;
        if (!expect)
            continue;
        if (results.events.size() != sc_.events.size()) {
            error("expected flags of event " + std::to_string(i) + " cannot be matched: " +
                  std::to_string(results.events.size()) + " events completed");
            continue;
        }
        if ((results.events[i].flags & expect) != expect) {
            std::snprintf(text, sizeof text, "event %zu completed with flags 0x%03x, the case expects 0x%03x", i,
                          results.events[i].flags, expect);
            error(text);
        }
    }
    // Reads of the counter clear it, so their expected values add up to the count of the run
    if (sc_.framing_errors >= 0) {
        long long counted = 0;
        for (const ApbExpect &expect : results.apb) {
            const Txn &txn = log_[expect.txn];
            if (txn.op == Op::ApbRead && expect.data_checked &&
                txn.address == reg::kCounterBase + 4 * uint32_t(kFramingErrors))
                counted += expect.rdata;
        }
        if (counted != sc_.framing_errors) {
            std::snprintf(text, sizeof text, "the model counts %lld framing errors, the case expects %lld", counted,
                          sc_.framing_errors);
            error(text);
        }
    }
    for (size_t i = 0; i < sc_.events.size() && i < results.events.size(); ++i) {
        const uint32_t unwanted = sc_.events[i].expect_not & results.events[i].flags;
        if (unwanted) {
            std::snprintf(text, sizeof text, "event %zu completed with flags 0x%03x, the case forbids 0x%03x", i,
                          results.events[i].flags, sc_.events[i].expect_not);
            error(text);
        }
    }

    // Model 3 events: the step clamp on weighted pairs, and beams that left a block on their transmit weight
    uint64_t clamped = 0, silent = 0;
    for (const EventReport &event : results.events) {
        if (event.shape.rfind("model 3", 0) != 0)
            continue;
        std::printf("event slot %d: step clamp on %" PRIu64 " outputs of weighted pairs, %" PRIu64
                    " beam tiles without transmit weight\n",
                    event.ring_index, event.clamped, event.silent_blocks);
        clamped += event.clamped;
        silent += event.silent_blocks;
    }
    if (sc_.clamp_free && clamped)
        error("the step clamp acted on " + std::to_string(clamped) + " outputs of model 3 pairs with weight");
    if (silent < uint64_t(sc_.min_silent))
        error(std::to_string(silent) + " beam tiles without transmit weight, the case expects at least " +
              std::to_string(sc_.min_silent));

    // Share of non-zero words in each event's expected lines, so that a case cannot pass on silence
    for (size_t i = 0; i < sc_.events.size(); ++i) {
        const EventPlan &plan = sc_.events[i];
        if (plan.invalid || plan.beams.empty())
            continue;
        const uint64_t bytes = line_length(plan);
        uint64_t words = 0, nonzero = 0;
        bool defined = true;
        for (const auto &beam : plan.beams) {
            const uint64_t line = beam[5] | (uint64_t(beam[6] & 0xFF) << 32);
            auto region = results.lines.find(line);
            defined &= region != results.lines.end() && region->second.defined;
            for (uint64_t k = 0; k < bytes; k += 4, ++words)
                nonzero += results.memory.read32(line + k) != 0;
        }
        if (!defined)
            continue;
        const double share = 100.0 * double(nonzero) / double(std::max<uint64_t>(words, 1));
        std::printf("event %zu: %.1f %% of %" PRIu64 " expected line words are not zero\n", i, share, words);
        if (share < sc_.min_active || share > sc_.max_active) {
            std::snprintf(text, sizeof text,
                          "event %zu: %.1f %% of its line words are not zero, the case expects %d to %d %%", i, share,
                          sc_.min_active, sc_.max_active);
            error(text);
        }
    }
    if (held_reads_ < sc_.min_held_reads) {
        std::snprintf(text, sizeof text, "%d line reads followed an overlapping write response, the case expects %d",
                      held_reads_, sc_.min_held_reads);
        error(text);
    }
}

// Frame memory words of every line, as the design left them
void Bench::write_lines() {
    const std::string path = sc_.phantom_dir + "/lines.txt";
    FILE *out = std::fopen(path.c_str(), "w");
    if (!out) {
        error("cannot write " + path);
        return;
    }
    for (const EventPlan &plan : sc_.events) {
        const uint64_t bytes = line_length(plan);
        for (const auto &beam : plan.beams) {
            const uint64_t line = beam[5] | (uint64_t(beam[6] & 0xFF) << 32);
            for (uint64_t k = 0; k < bytes; k += 4)
                std::fprintf(out, "%010" PRIx64 " %08x\n", line + k, dram_.read32(line + k));
        }
    }
    std::fclose(out);
}

// First run of a status sweep: the same stimulus up to the abort point, then on to the status write
bool Bench::probe() {
    std::printf("case %s, first run to find the status write the abort is placed against\n", sc_.name.c_str());
    try {
        program(true);
        error("the first run ended without reaching its abort");
    } catch (const ProbeDone &) {
    } catch (const Hung &hang) {
        error("watchdog in the first run: no progress by cycle " + std::to_string(cycle_) + " while waiting for " +
              hang.what);
    }
    if (probe_->done)
        std::printf("first run: status write AWVALID in cycle %" PRIu64 ", AWREADY low from cycle %" PRIu64
                    ", last line response in cycle %" PRIu64 "\n",
                    probe_->awvalid, probe_->stalled + 1, probe_->response);
    if (error_count_) {
        std::printf("FAIL %s: %zu mismatches in the first run\n", sc_.name.c_str(), error_count_);
        return false;
    }
    return true;
}

int Bench::run() {
    std::printf("case %s, build %dx%d, seed %" PRIu64 "\n", sc_.name.c_str(), DWD_LANES, DWD_UNITS, sc_.seed);
    for (size_t i = 0; i < sc_.events.size(); ++i) {
        const EventPlan &plan = sc_.events[i];
        if (plan.invalid)
            continue;
        std::printf("event %zu: lag bound %.0f samples (spread %.0f, slowest advance %.3f, growth %.0f), %.2f bytes "
                    "per cycle\n",
                    i, plan.rating.lag, plan.rating.spread, plan.rating.slowest, plan.rating.growth,
                    plan.rating.bytes_per_cycle);
    }
    bool hung = false;
    try {
        try {
            program(true);
        } catch (const ResetNow &) {
            std::printf("reset in mid-traffic at cycle %" PRIu64 "\n", cycle_);
            program(false);
        }
    } catch (const Hung &hang) {
        error("watchdog: no progress by cycle " + std::to_string(cycle_) + " while waiting for " + hang.what);
        char text[240];
        std::snprintf(text, sizeof text,
                      "at the watchdog: %zu read bursts and %zu write bursts outstanding, last status response in "
                      "cycle %" PRIu64 ", ARVALID %d RREADY %d AWVALID %d WVALID %d BREADY %d",
                      reads_.size(), writes_.size(), last_status_cycle_, int(out_.arvalid), int(out_.rready),
                      int(out_.awvalid), int(out_.wvalid), int(out_.bready));
        std::printf("%s\n", text);
        hung = true;
    }

    Model model(sc_.build, *stream_);
    FILE *dump = nullptr;
    if (sc_.dump) {
        const std::string path = sc_.phantom_dir.empty() ? sc_.name + ".delays" : sc_.phantom_dir + "/delays.txt";
        dump = std::fopen(path.c_str(), "w");
        if (!dump)
            error("cannot write " + path);
        model.set_dump(dump, sc_.tx_window);
    }
    const Results results = model.run(log_);
    if (dump)
        std::fclose(dump);
    compare(results, !hung);
    if (!sc_.phantom_dir.empty())
        write_lines();

    // What the model leaves open, because an aborted or overrun event stops where timing puts it
    if (ports_) {
        for (const auto &item : results.lines)
            if (!item.second.defined)
                std::fprintf(ports_, "open line %010" PRIx64 " %u\n", item.second.address, item.second.bytes);
        for (size_t i = 0; i < results.statuses.size(); ++i)
            if (results.statuses[i].word[0] & (kAborted | kOverrun))
                std::fprintf(ports_, "open status %zu\n", i);
    }

    for (const EventReport &event : results.events)
        std::printf("event slot %d: flags 0x%03x, captured %d, fire %u, spread %u, %s\n", event.ring_index, event.flags,
                    event.captured, event.fire_seq, event.spread, event.shape.c_str());
    for (const Observed &status : statuses_)
        std::printf("status seen at cycle %" PRIu64 ": 0x%010" PRIx64 " %08x %08x %08x %08x\n", status.cycle,
                    status.address, status.word[0], status.word[1], status.word[2], status.word[3]);
    std::printf("%" PRIu64 " cycles, %zu transactions, %zu status records seen, %d line reads right behind a "
                "write response\n",
                cycle_, log_.size(), statuses_.size(), held_reads_);
    std::printf("processor time %.1f s\n", double(std::clock()) / CLOCKS_PER_SEC);
    if (error_count_) {
        std::printf("FAIL %s: %zu mismatches\n", sc_.name.c_str(), error_count_);
        return 1;
    }
    std::printf("PASS %s\n", sc_.name.c_str());
    return 0;
}

}  // namespace

int main(int argc, char **argv) {
    std::string case_path, coverage, phantom_dir, ports_path;
    long long seed_override = -1, state_seed = -1;
    for (int i = 1; i < argc; ++i) {
        const std::string arg = argv[i];
        if (arg == "--case" && i + 1 < argc)
            case_path = argv[++i];
        else if (arg == "--coverage" && i + 1 < argc)
            coverage = argv[++i];
        else if (arg == "--seed" && i + 1 < argc)
            seed_override = std::atoll(argv[++i]);
        else if (arg == "--state-seed" && i + 1 < argc)
            state_seed = std::atoll(argv[++i]);
        else if (arg == "--phantom" && i + 1 < argc)
            phantom_dir = argv[++i];
        else if (arg == "--ports" && i + 1 < argc)
            ports_path = argv[++i];
    }
    if (case_path.empty() == phantom_dir.empty()) {
        std::fprintf(stderr,
                     "usage: %s --case FILE | --phantom DIR [--seed N] [--state-seed N] [--coverage FILE] [--ports FILE]\n",
                     argv[0]);
        return 2;
    }
    std::unique_ptr<FILE, int (*)(FILE *)> ports(nullptr, std::fclose);
    if (!ports_path.empty()) {
        ports.reset(std::fopen(ports_path.c_str(), "w"));
        if (!ports) {
            std::fprintf(stderr, "cannot write %s\n", ports_path.c_str());
            return 2;
        }
    }
    Build build;
    build.lanes = DWD_LANES;
    build.units = DWD_UNITS;
    std::string problem;

    if (!phantom_dir.empty()) {
        Scenario scenario;
        if (!load_phantom(phantom_dir, build, scenario, &problem)) {
            std::fprintf(stderr, "%s: %s\n", phantom_dir.c_str(), problem.c_str());
            return 2;
        }
        Bench bench(scenario, coverage, state_seed, argc, argv);
        bench.record_ports(ports.get());
        return bench.run();
    }

    CaseFile file;
    if (!file.load(case_path, &problem)) {
        std::fprintf(stderr, "%s\n", problem.c_str());
        return 2;
    }
    const std::string builds = file.text("builds", "both");
    if ((builds == "large" && DWD_LANES != 16) || (builds == "small" && DWD_LANES != 8)) {
        std::printf("case %s is for the %s build only\n", case_path.c_str(), builds.c_str());
        return 3;
    }
    file.select_build(DWD_LANES == 16 ? "large" : "small");
    Scenario scenario;
    if (!build_scenario(file, build, scenario, &problem)) {
        std::fprintf(stderr, "%s: %s\n", case_path.c_str(), problem.c_str());
        return 2;
    }
    if (seed_override >= 0)
        scenario.seed = uint64_t(seed_override);
    for (const std::string &key : file.unused()) {
        std::fprintf(stderr, "%s: unknown key %s\n", case_path.c_str(), key.c_str());
        return 2;
    }
#ifndef DWD_DROP_MONITOR
    if (scenario.drop_landing != 0) {
        std::fprintf(stderr, "%s: drop_landing needs a build with the drop monitor bound\n", case_path.c_str());
        return 2;
    }
#endif

    // An abort placed against a status write's first AWVALID needs a first run that finds it
    bool sweep = false;
    for (const EventPlan &plan : scenario.events)
        sweep |= plan.abort_behind_status_set;
    StatusProbe probe;
    if (sweep) {
        Bench first(scenario, "", state_seed, argc, argv, &probe, true);
        if (!first.probe())
            return 1;
    }
    Bench bench(scenario, coverage, state_seed, argc, argv, sweep ? &probe : nullptr);
    bench.record_ports(ports.get());
    return bench.run();
}
