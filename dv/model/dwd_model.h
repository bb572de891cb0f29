// Transaction-level reference model of Dwight-DAS
#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "dwd_memory.h"

namespace dwd {

struct Build {
    int lanes = 16;
    int units = 8;

    int groups_max() const { return lanes == 16 ? 16 : 8; }
    int channels_max() const { return lanes * groups_max(); }
    int beams_max() const { return units * 4; }
};

// Register map
namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kBuild = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kStatus = 0x00C;
constexpr uint32_t kIrqStatus = 0x010;
constexpr uint32_t kIrqEnable = 0x014;
constexpr uint32_t kRingBaseLo = 0x018;
constexpr uint32_t kRingBaseHi = 0x01C;
constexpr uint32_t kRingSize = 0x020;
constexpr uint32_t kRingHead = 0x024;
constexpr uint32_t kRingTail = 0x028;
constexpr uint32_t kFireDebt = 0x02C;
constexpr uint32_t kCounterBase = 0x040;
constexpr int kCounters = 9;
constexpr uint32_t kBankBusy = 0x064;
constexpr uint32_t kSatBase = 0x0C000;
constexpr uint32_t kTableBase = 0x10000;
// Minor version 0 until retrospective transmit focusing is in the RTL, then 0x44570101
constexpr uint32_t kIdValue = 0x44570101;
}  // namespace reg

enum Counter {
    kEventsDone,
    kMissedFires,
    kIgnoredFires,
    kOverruns,
    kSpreadOverflows,
    kRangeEvents,
    kFramingErrors,
    kBusErrors,
    kInvalidEvents,
};

enum Table { kElement, kWindow, kFir, kIqFir, kTrim, kMute, kTxWindow, kTables };

enum StatusFlag : uint32_t {
    kDone = 1u << 0,
    kInvalid = 1u << 1,
    kMissed = 1u << 2,
    kOverrun = 1u << 3,
    kBusError = 1u << 4,
    kAborted = 1u << 5,
    kFireEarly = 1u << 6,
    kRange = 1u << 7,
    kSpread = 1u << 8,
    kCompoundBroken = 1u << 9,
    kFraming = 1u << 10,
};

enum IrqBit : uint32_t {
    kIrqEventDone = 1u << 0,
    kIrqEventError = 1u << 1,
    kIrqMissedFire = 1u << 2,
    kIrqRingHalt = 1u << 3,
    kIrqRingEmpty = 1u << 4,
};

// Flags that raise EVENT_ERROR and the limit of the status spread count
struct Rules {
    uint32_t error_flags = kInvalid | kMissed | kOverrun | kBusError | kAborted | kRange | kSpread |
                           kFraming | kCompoundBroken | kFireEarly;
    uint32_t spread_status_max = 0xFFFFFFFFu;
};

struct Beam {
    int32_t origin_x = 0;
    int32_t origin_z = 0;
    int32_t dir_sin = 0;
    int32_t dir_cos = 0;
    int32_t ap_centre = 0;
    int32_t ap_drift = 0;
    uint64_t line = 0;
    uint32_t mode = 0;
};

// Decoded descriptor
struct Descriptor {
    uint32_t word[32] = {};
    int beams = 0;
    int groups = 0;
    int tx_model = 0;
    bool iq = false;
    int bank = 0;
    bool irq = false;
    int decimation = 1;
    int compound = 0;
    int capture_offset = 0;
    int capture_length = 0;
    int count = 0;
    int start = 0;
    int cycles = 0;
    int hold = 0;
    uint32_t scale = 0;
    int32_t tx_sin = 0;
    int32_t tx_cos = 0;
    int32_t tx_origin_x = 0;
    int32_t tx_origin_z = 0;
    int32_t tx_source_x = 0;
    int32_t tx_source_z = 0;
    int32_t delay_adjust = 0;
    uint32_t ap_slope = 0;
    uint32_t ap_accept_cos = 0;
    uint32_t ap_min = 0;
    uint32_t nco = 0;
    uint32_t rf_gain = 0;
    uint32_t iq_gain = 0;
    bool per_beam = false;
    int set = 0;
    uint32_t focus = 0;
    uint32_t zone = 0;
    uint32_t tx_slope = 0;
    int tx_lines = 0;
    uint32_t focal_width = 0;
    uint32_t line_spacing = 0;
    uint32_t spacing_growth = 0;
    std::vector<Beam> beam;

    bool virtual_source() const { return tx_model == 3; }
    bool accumulates(int b) const { return per_beam ? (beam[b].mode & 1) != 0 : compound != 0; }

    int outputs() const { return iq ? (count + decimation - 1) / decimation : count; }
    uint32_t line_bytes() const { return uint32_t(outputs()) * (iq ? 8 : 4); }
};

int32_t sign_extend(uint32_t value, int bits);
Descriptor decode_descriptor(const Memory &memory, uint64_t slot, const Build &build);
bool validate_descriptor(const Descriptor &desc, const Build &build, std::string *why);

// One bank of every table
struct TableBank {
    std::vector<uint32_t> word[kTables];
};

// Delays of one beam over a whole line, index n * channels + c. The optional clamp marks the
// outputs where the step clamp changed the delay.
void focus_delays(const Descriptor &desc, int beam, const TableBank &tables, const Build &build,
                  std::vector<uint32_t> &delay, std::vector<uint8_t> *clamp = nullptr);
// Weights at [n * channels + c], activity mask at [tile * channels + c]
void apod_weights(const Descriptor &desc, int beam, const TableBank &tables, const Build &build,
                  std::vector<uint16_t> &weight, std::vector<uint8_t> &active);

// Transmit model 3 constants of one beam, in the formats of the focusing chapter
struct VirtualBeam {
    int64_t zf = 0;      // 16 fraction bits
    int64_t zs = 0;      // 16 fraction bits
    int64_t sx = 0;      // P - F at m = 0, 16 fraction bits
    int64_t sz = 0;
    int64_t w0 = 0;      // 31 fraction bits
    int64_t du = 0;      // 30 fraction bits
    int64_t near_tiles = 0;  // Kin, tiles before the zone
    int64_t far_tile = 0;    // Kfar, first tile of the far branch
    int64_t near_offset = 0;  // e-, 16 fraction bits
    int64_t far_offset = 0;   // e+
};
VirtualBeam virtual_beam(const Descriptor &desc, int beam);

// Beam term of an anchor at depth index m of a block in the given tile: value at 27 fraction bits,
// slope and curvature at 24
struct BeamTerm {
    int64_t value = 0;
    int64_t slope = 0;
    int64_t curve = 0;
};
BeamTerm virtual_term(const VirtualBeam &virt, const Beam &beam, int tile, int64_t m);

// Transmit weight of one beam at every output (65536 when the event does not weight), and per
// tile whether the weight is zero at all three anchors
void transmit_weights(const Descriptor &desc, int beam, const TableBank &tables, std::vector<uint32_t> &weight,
                      std::vector<uint8_t> &silent);

// The transmit weight applied to a 28-bit beam sum at the drain
int64_t drain_weight(int64_t sum, uint32_t weight);

// Millimetres in Q7.12 to samples in Q.12
int64_t to_samples(int64_t mm_q12, uint32_t scale);

// Smallest ds*us + dc*uc of a model 3 beam, the cosine of 8 degrees at 30 fraction bits
constexpr int64_t kVirtualMinDu = 1063283884;

// A fire binds to an event only from this many cycles after the last beat of its descriptor
constexpr uint64_t kFireAfterDescriptor = 3;

// Transactions as the harness applied or saw them, in order
enum class Op {
    ApbWrite,
    ApbRead,
    MemWrite,
    MemClear,
    Fire,
    Reset,
    FetchStall,
    FetchRelease,
    DupBeat,
    DropBeat,
    StatusSeen,
    Quiesce,
    ExpectOverrun,
    ReadErrorArm,
    LineError,
    StatusError,
    FetchStart,
    FetchDone,
    StatusIssued,
    LinesWritten,
    SwapBeat,
};

struct Txn {
    Op op = Op::Quiesce;
    uint64_t cycle = 0;
    uint64_t sample_time = 0;
    uint64_t address = 0;
    uint32_t data = 0;
    uint32_t strb = 0xF;
    uint32_t seen_rdata = 0;
    bool seen_error = false;
    // Fire: group-0 beats before the fire cycle, groups of the last sample time seen
    uint64_t samples_before = 0;
    int group = 0;
};

struct ApbExpect {
    size_t txn = 0;
    bool error_checked = false;
    bool error = false;
    bool data_checked = false;
    uint32_t rdata = 0;
    // A counter that an overrun or aborted event may have added to is checked between rdata and rdata_max
    bool ranged = false;
    uint32_t rdata_max = 0;
};

struct StatusRecord {
    int ring_index = 0;
    uint64_t address = 0;
    uint32_t word[4] = {};
    uint32_t care[4] = {};
};

struct LineRegion {
    uint64_t address = 0;
    uint32_t bytes = 0;
    bool defined = true;
};

// Last accumulate write of a word whose line is undefined, for a check against the word the design read back
struct Accumulated {
    uint64_t line = 0;
    int32_t value = 0;
    int ring_index = 0;
    uint64_t fire_cycle = 0;
};

struct EventReport {
    int ring_index = 0;
    uint32_t flags = 0;
    int captured = 0;
    uint64_t fire_sample = 0;
    uint32_t fire_seq = 0;
    uint32_t spread = 0;
    // Model 3 outputs of pairs with receive and transmit weight where the step clamp acted, and
    // (beam, tile) pairs that left the activity mask on a zero transmit weight
    uint64_t clamped = 0;
    uint64_t silent_blocks = 0;
    std::string shape;
};

// A beat fault in one sample period of the stream: a repeated, missing or swapped beat
struct BeatFault {
    uint64_t sample_time = 0;  // group-0 beats before the period
    Op op = Op::DupBeat;       // DupBeat, DropBeat or SwapBeat (the group and the next trade places)
    int group = 0;
};

// Framing errors of one capture, and the groups stored in each sample time filled by a faulty period
struct Framing {
    uint64_t errors = 0;
    std::map<uint64_t, uint32_t> stored;
};

// Replays the beats of a capture from its first sample time after the fire. Periods without a fault
// hold groups 0 to G-1 in order. The group-0 beat that follows the last fault is judged only when it
// comes before next_limit.
Framing replay_framing(int groups, uint64_t first_sample, const std::vector<BeatFault> &faults,
                       uint64_t next_limit);

class StreamSource {
public:
    virtual ~StreamSource() = default;
    // 14-bit two's complement value of channel c at global sample time t
    virtual int adc(int channel, uint64_t t) const = 0;
};

struct Results {
    std::vector<StatusRecord> statuses;
    std::vector<ApbExpect> apb;
    std::map<uint64_t, LineRegion> lines;
    std::map<uint64_t, Accumulated> accumulated;
    std::vector<EventReport> events;
    std::vector<std::string> notes;
    Memory memory;
    uint32_t irq_status = 0;
    uint32_t irq_enable = 0;
};

class Model {
public:
    Model(const Build &build, const StreamSource &stream, Rules rules = Rules());

    Results run(const std::vector<Txn> &log);

    // The transmit weight goes into an eighth column when asked for, so that dumps of release 1.0 keep seven
    void set_dump(FILE *dump, bool transmit_weight = false) {
        dump_ = dump;
        dump_transmit_ = transmit_weight;
    }

    static int32_t nco_cos(int index);
    static int32_t nco_sin(int index);

private:
    struct Event {
        int ring_index = 0;
        Descriptor desc;
        bool valid = true;
        std::string why;
        uint32_t flags = kDone;
        bool missed = false;
        bool aborted = false;
        bool overrun = false;
        bool status_error = false;
        std::vector<uint64_t> error_lines;
        bool bound = false;
        bool started = false;  // its header read was presented at the bus
        uint64_t last_beat = UINT64_MAX;  // cycle of the last beat of its descriptor
        uint64_t fire_cycle = 0;
        bool issued = false;  // its status write is on the bus
        bool lines_written = false;  // every line write has its response
        bool seen = false;
        bool processed = false;
        bool capture_done = true;
        uint64_t fire_sample = 0;
        uint32_t fire_seq = 0;
        bool fire_seq_known = false;
        int64_t capture_start = 0;
        int captured = 0;
        bool early = false;
        uint32_t spread = 0;
        uint64_t clamped = 0;
        uint64_t silent_blocks = 0;
        std::vector<BeatFault> beat_faults;
        int cut_groups = -1;
        uint64_t cut_sample = 0;  // group-0 beats before the fire that ended the capture
        // The next fire came after the group-0 beat of the last stored sample time, with this many
        // beats of that period before it
        bool fire_at_end = false;
        int end_groups = -1;
        bool abort_in_capture = false;
        uint64_t abort_sample = 0;  // group-0 beats before the abort
        TableBank tables;
        uint32_t mute_seen = 0;
    };

    void reset_state();
    void apb_write(const Txn &txn, size_t index);
    void apb_read(const Txn &txn, size_t index);
    bool table_decode(uint32_t address, int *table, int *bank, int *word) const;
    bool bank_certainly_busy(int bank) const;
    bool bank_certainly_free(int bank) const;
    int table_words(int table) const;
    void settle(uint64_t sample_time);
    void fetch();
    void fetch_seen(const Txn &txn);
    void pay_debt(Event &event);
    bool can_bind(const Event &event, uint64_t cycle) const;
    void drop_unstarted();
    void fire(const Txn &txn);
    void end_capture(uint64_t sample_time, bool by_fire, int cut_groups = -1);
    void stop();
    void abort(const Txn &txn);
    void issue_ahead(uint64_t cycle);
    void status_issued(const Txn &txn);
    void lines_written(const Txn &txn);
    void status_seen(const Txn &txn);
    void complete(Event &event);
    void count(Counter counter, uint64_t amount = 1);
    int live() const;

    void process(Event &event);
    void write_line_word(const Event &event, bool accumulate, uint64_t line, uint64_t address, int32_t value);
    void forget_accumulated(uint64_t line, uint32_t bytes);

    Build build_;
    const StreamSource &stream_;
    Rules rules_;
    FILE *dump_ = nullptr;
    bool dump_transmit_ = false;

    Memory memory_;
    TableBank bank_[2];
    std::vector<uint8_t> written_[kTables][2];

    bool enable_ = false;
    bool halted_ = false;
    uint64_t read_error_slot_ = UINT64_MAX;
    bool fetch_stalled_ = false;
    bool sat_uncertain_ = false;
    bool quiet_ = true;
    uint32_t irq_status_ = 0;
    uint32_t irq_enable_ = 0;
    uint64_t ring_base_ = 0;
    uint32_t ring_size_ = 0;
    uint32_t ring_head_ = 0;
    uint32_t ring_tail_ = 0;
    uint32_t fetch_ptr_ = 0;
    uint32_t debt_ = 0;
    std::deque<uint32_t> owed_seq_;
    uint32_t fire_seq_ = 0;
    long settled_ = -1;  // event whose capture settle() ended, until the next fire
    uint32_t counter_[reg::kCounters] = {};
    std::vector<uint32_t> saturation_;
    uint64_t now_sample_ = 0;
    bool compound_broken_[4] = {};
    // Events that stopped part way (OVERRUN, or ABORTED after their fire) since each counter was cleared.
    // Their spread and range counts depend on how far they got.
    uint32_t partial_events_[reg::kCounters] = {};

    // Fetch starts seen at the bus before the model fetched that slot
    std::vector<uint32_t> early_starts_;
    // Descriptors whose last beat the bus showed before the model fetched that slot
    std::vector<std::pair<uint32_t, uint64_t>> early_done_;

    std::vector<Event> events_;        // every fetched event since reset, ring order
    std::deque<size_t> pending_;       // fetched, not yet fired
    long capturing_ = -1;
    size_t next_unseen_ = 0;
    size_t next_unissued_ = 0;

    // The log being walked, for an abort that looks ahead at status writes issued in its cycle
    const std::vector<Txn> *log_ = nullptr;
    size_t position_ = 0;
    std::set<size_t> issued_ahead_;

    Results results_;
};

}  // namespace dwd
