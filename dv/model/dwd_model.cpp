// Transaction-level reference model of Dwight-DAS

#include "dwd_model.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <cstring>

namespace dwd {

namespace {

int64_t saturate(int64_t value, int bits) {
    const int64_t high = (int64_t(1) << (bits - 1)) - 1;
    const int64_t low = -(int64_t(1) << (bits - 1));
    return std::min(std::max(value, low), high);
}

uint32_t merge_strobes(uint32_t old_value, uint32_t new_value, uint32_t strb) {
    uint32_t mask = 0;
    for (int i = 0; i < 4; ++i)
        if (strb & (1u << i))
            mask |= 0xFFu << (8 * i);
    return (old_value & ~mask) | (new_value & mask);
}

}  // namespace

int32_t sign_extend(uint32_t value, int bits) {
    const uint32_t mask = bits >= 32 ? 0xFFFFFFFFu : ((1u << bits) - 1);
    value &= mask;
    if (bits < 32 && (value & (1u << (bits - 1))))
        value |= ~mask;
    return int32_t(value);
}

Descriptor decode_descriptor(const Memory &memory, uint64_t slot, const Build &build) {
    Descriptor d;
    for (int i = 0; i < 32; ++i)
        d.word[i] = memory.read32(slot + 4 * i);
    const uint32_t *w = d.word;

    d.beams = w[0] & 0x3F;
    d.groups = (w[0] >> 6) & 0x1F;
    d.tx_model = (w[0] >> 11) & 0x3;
    d.iq = (w[0] >> 13) & 1;
    d.bank = (w[0] >> 14) & 1;
    d.irq = (w[0] >> 15) & 1;
    d.decimation = ((w[0] >> 16) & 0x7) + 1;
    d.compound = (w[0] >> 24) & 0xFF;
    d.capture_offset = w[1] & 0xFFFF;
    d.capture_length = w[1] >> 16;
    d.count = (w[2] & 0x3FFF) + 1;
    d.start = w[2] >> 16;
    d.cycles = w[3] & 0x3F;
    d.hold = w[3] >> 16;
    d.scale = w[4] & 0x3FFFFFF;
    d.tx_sin = sign_extend(w[5], 16);
    d.tx_cos = sign_extend(w[5] >> 16, 16);
    d.tx_origin_x = sign_extend(w[6], 20);
    d.tx_origin_z = sign_extend(w[7], 20);
    d.tx_source_x = sign_extend(w[8], 20);
    d.tx_source_z = sign_extend(w[9], 20);
    d.delay_adjust = sign_extend(w[10], 16);
    d.ap_slope = w[11] & 0xFFFF;
    d.ap_accept_cos = w[11] >> 16;
    d.ap_min = w[12] & 0xFFFFF;
    d.nco = w[13];
    d.rf_gain = w[14] & 0xFFFF;
    d.iq_gain = w[14] >> 16;
    d.per_beam = (w[0] >> 19) & 1;
    d.set = (w[0] >> 20) & 3;
    d.focus = w[15] & 0xFFFFF;
    d.zone = w[16] & 0xFFFFF;
    d.tx_slope = w[17] & 0xFFFF;
    d.tx_lines = (w[17] >> 16) & 0x3F;
    d.focal_width = w[18] & 0xFFFFF;
    d.line_spacing = w[19] & 0xFFFFF;
    d.spacing_growth = w[20] & 0xFFFFF;

    const int beams = std::min(d.beams, build.beams_max());
    for (int b = 0; b < beams; ++b) {
        const uint64_t base = slot + 0x80 + 32 * b;
        Beam beam;
        beam.origin_x = sign_extend(memory.read32(base + 0), 20);
        beam.origin_z = sign_extend(memory.read32(base + 4), 20);
        const uint32_t direction = memory.read32(base + 8);
        beam.dir_sin = sign_extend(direction, 16);
        beam.dir_cos = sign_extend(direction >> 16, 16);
        beam.ap_centre = sign_extend(memory.read32(base + 12), 20);
        beam.ap_drift = sign_extend(memory.read32(base + 16), 16);
        beam.line = memory.read32(base + 20) | (uint64_t(memory.read32(base + 24) & 0xFF) << 32);
        beam.mode = memory.read32(base + 28) & 1;
        d.beam.push_back(beam);
    }
    return d;
}

bool validate_descriptor(const Descriptor &d, const Build &build, std::string *why) {
    auto fail = [&](const char *text) {
        if (why)
            *why = text;
        return false;
    };
    if (d.beams < 1 || d.beams > build.beams_max())
        return fail("beams");
    if (d.groups < 1 || d.groups > build.groups_max())
        return fail("groups");
    if (d.capture_length < 1)
        return fail("capture length");
    if (d.cycles < 8 || d.cycles > 48)
        return fail("cycles per sample");
    const int passes = (d.beams + build.units - 1) / build.units;
    if (d.groups * passes > d.cycles)
        return fail("cost rule");
    if (d.scale == 0)
        return fail("scale");
    if (d.ap_slope == 0)
        return fail("aperture slope");
    if (std::abs(d.tx_sin) > 23170)
        return fail("tx direction");
    for (const Beam &beam : d.beam) {
        if (beam.line & 0xF)
            return fail("line alignment");
        if (std::abs(beam.dir_sin) > 23170)
            return fail("beam direction");
    }
    if (!d.virtual_source())
        return true;

    // Transmit model 3
    const int64_t unit = int64_t(1) << 30;
    const int64_t us = d.tx_sin, uc = d.tx_cos;
    if (d.tx_lines < 1 || d.tx_lines > 32)
        return fail("lines per event");
    if (d.focus == 0 || d.zone == 0)
        return fail("focus or zone");
    if (us * us + uc * uc > unit)
        return fail("tx direction length");
    for (const Beam &beam : d.beam) {
        const int64_t ds = beam.dir_sin, dc = beam.dir_cos;
        if (ds * ds + dc * dc > unit)
            return fail("beam direction length");
        if (ds * us + dc * uc < kVirtualMinDu)
            return fail("beam off the transmit axis");
    }
    return true;
}

int32_t Model::nco_cos(int index) {
    static std::vector<int32_t> table;
    if (table.empty())
        for (int k = 0; k < 1024; ++k)
            table.push_back(int32_t(std::lround(32767.0 * std::cos(2.0 * M_PI * k / 1024.0))));
    return table[index & 1023];
}

int32_t Model::nco_sin(int index) {
    static std::vector<int32_t> table;
    if (table.empty())
        for (int k = 0; k < 1024; ++k)
            table.push_back(int32_t(std::lround(32767.0 * std::sin(2.0 * M_PI * k / 1024.0))));
    return table[index & 1023];
}

Model::Model(const Build &build, const StreamSource &stream, Rules rules)
    : build_(build), stream_(stream), rules_(rules) {
    reset_state();
}

int Model::table_words(int table) const {
    switch (table) {
    case kElement:
        return 4 * build_.channels_max();
    case kWindow:
        return 256;
    case kFir:
        return 128;
    case kIqFir:
        return 16;
    case kTxWindow:
        return 256;
    case kTrim:
        return build_.channels_max();
    case kMute:
        return build_.channels_max() / 32;
    default:
        return 0;
    }
}

void Model::reset_state() {
    for (int bank = 0; bank < 2; ++bank)
        for (int t = 0; t < kTables; ++t) {
            bank_[bank].word[t].assign(table_words(t), 0);
            written_[t][bank].assign(table_words(t), 0);
        }
    enable_ = false;
    halted_ = false;
    settled_ = -1;
    read_error_slot_ = UINT64_MAX;
    fetch_stalled_ = false;
    sat_uncertain_ = false;
    quiet_ = true;
    irq_status_ = 0;
    irq_enable_ = 0;
    ring_base_ = 0;
    ring_size_ = 1;
    ring_head_ = 0;
    ring_tail_ = 0;
    fetch_ptr_ = 0;
    debt_ = 0;
    owed_seq_.clear();
    fire_seq_ = 0;
    for (uint32_t &c : counter_)
        c = 0;
    saturation_.assign(build_.channels_max(), 0);
    std::fill(std::begin(compound_broken_), std::end(compound_broken_), false);
    std::fill(std::begin(partial_events_), std::end(partial_events_), 0u);
    events_.clear();
    pending_.clear();
    capturing_ = -1;
    next_unseen_ = 0;
    next_unissued_ = 0;
    issued_ahead_.clear();
    early_starts_.clear();
    early_done_.clear();
}

void Model::count(Counter counter, uint64_t amount) {
    const uint64_t sum = uint64_t(counter_[counter]) + amount;
    counter_[counter] = uint32_t(std::min<uint64_t>(sum, 0xFFFFFFFFu));
}

int Model::live() const {
    int n = int(pending_.size());
    for (size_t i = next_unseen_; i < events_.size(); ++i)
        if (!events_[i].seen && std::find(pending_.begin(), pending_.end(), i) == pending_.end())
            ++n;
    return n;
}

// Log walk

Results Model::run(const std::vector<Txn> &log) {
    results_ = Results();
    reset_state();
    log_ = &log;

    for (size_t i = 0; i < log.size(); ++i) {
        const Txn &txn = log[i];
        position_ = i;
        if (txn.op != Op::MemWrite && txn.op != Op::MemClear)
            settle(txn.sample_time);

        switch (txn.op) {
        case Op::ApbWrite:
            apb_write(txn, i);
            break;
        case Op::ApbRead:
            apb_read(txn, i);
            break;
        case Op::MemWrite:
            memory_.write32(txn.address, txn.data);
            break;
        case Op::MemClear:
            memory_.clear();
            break;
        case Op::Fire:
            fire(txn);
            break;
        case Op::Reset:
            reset_state();
            results_.statuses.clear();
            results_.lines.clear();
            results_.events.clear();
            results_.notes.push_back("reset at cycle " + std::to_string(txn.cycle));
            break;
        case Op::FetchStall:
            fetch_stalled_ = true;
            break;
        case Op::FetchRelease:
            fetch_stalled_ = false;
            quiet_ = false;
            fetch();
            break;
        case Op::DupBeat:
        case Op::DropBeat:
        case Op::SwapBeat:
            if (capturing_ >= 0) {
                Event &event = events_[capturing_];
                event.beat_faults.push_back({txn.sample_time, txn.op, txn.group});
                // The harness does not count a repeated group-0 beat, but the block starts a sample
                // time on it, so one in the wait moves the stored window one period earlier
                if (txn.op == Op::DupBeat && txn.group == 0 && int64_t(txn.sample_time) < event.capture_start)
                    --event.capture_start;
            }
            break;
        case Op::StatusIssued:
            if (!issued_ahead_.erase(i))
                status_issued(txn);
            break;
        case Op::StatusSeen:
            status_seen(txn);
            break;
        case Op::LinesWritten:
            lines_written(txn);
            break;
        case Op::Quiesce:
            for (size_t e = next_unseen_; e < events_.size(); ++e)
                if (!events_[e].processed && std::find(pending_.begin(), pending_.end(), e) == pending_.end())
                    complete(events_[e]);
            quiet_ = true;
            break;
        case Op::ExpectOverrun:
            if (capturing_ >= 0)
                events_[capturing_].overrun = true;
            break;
        case Op::ReadErrorArm:
            read_error_slot_ = txn.address;
            break;
        case Op::LineError:
            if (capturing_ >= 0)
                events_[capturing_].error_lines.push_back(txn.address);
            break;
        case Op::StatusError:
            if (capturing_ >= 0)
                events_[capturing_].status_error = true;
            break;
        case Op::FetchStart:
        case Op::FetchDone:
            fetch_seen(txn);
            break;
        }
    }

    for (Event &event : events_)
        if (!event.processed && event.bound)
            complete(event);

    log_ = nullptr;
    results_.memory = memory_;
    results_.irq_status = irq_status_;
    results_.irq_enable = irq_enable_;
    return results_;
}

void Model::settle(uint64_t sample_time) {
    now_sample_ = std::max(now_sample_, sample_time);
    if (capturing_ < 0)
        return;
    Event &event = events_[capturing_];
    if (int64_t(now_sample_) >= event.capture_start + event.desc.capture_length) {
        event.captured = event.desc.capture_length;
        event.capture_done = true;
        settled_ = capturing_;
        capturing_ = -1;
    }
}

void Model::end_capture(uint64_t sample_time, bool by_fire, int cut_groups) {
    if (capturing_ < 0)
        return;
    Event &event = events_[capturing_];
    const int64_t end = event.capture_start + event.desc.capture_length;
    if (int64_t(sample_time) < end) {
        event.captured = int(std::max<int64_t>(0, int64_t(sample_time) - event.capture_start));
        event.early = by_fire;
        event.cut_sample = sample_time;
        if (event.captured > 0 && cut_groups >= 0 && cut_groups < event.desc.groups)
            event.cut_groups = cut_groups;
    } else {
        event.captured = event.desc.capture_length;
    }
    event.capture_done = true;
    capturing_ = -1;
}

void Model::fetch() {
    while (enable_ && !halted_ && !fetch_stalled_ && ring_size_ > 0 && fetch_ptr_ != ring_tail_ && live() < 4) {
        Event event;
        event.ring_index = int(fetch_ptr_);
        const uint64_t slot = ring_base_ + 2048ull * fetch_ptr_;

        // An error on the header read halts the ring and leaves the slot for the next start
        if (slot == read_error_slot_) {
            read_error_slot_ = UINT64_MAX;
            halted_ = true;
            irq_status_ |= kIrqRingHalt;
            count(kBusErrors);
            return;
        }
        event.desc = decode_descriptor(memory_, slot, build_);
        event.valid = validate_descriptor(event.desc, build_, &event.why);
        event.tables = bank_[event.desc.bank & 1];
        auto early = std::find(early_starts_.begin(), early_starts_.end(), fetch_ptr_);
        if (early != early_starts_.end()) {
            event.started = true;
            early_starts_.erase(early);
        }
        for (auto done = early_done_.begin(); done != early_done_.end(); ++done)
            if (done->first == fetch_ptr_) {
                event.last_beat = done->second;
                early_done_.erase(done);
                break;
            }
        fetch_ptr_ = (fetch_ptr_ + 1) % ring_size_;

        if (debt_ > 0) {
            pay_debt(event);
            events_.push_back(event);
        } else {
            events_.push_back(event);
            pending_.push_back(events_.size() - 1);
        }
    }
}

// A descriptor fetched while fires are owed takes the oldest of them and completes MISSED
void Model::pay_debt(Event &event) {
    --debt_;
    event.missed = true;
    event.bound = true;
    event.flags |= kMissed;
    if (!owed_seq_.empty()) {
        event.fire_seq = owed_seq_.front();
        event.fire_seq_known = true;
        owed_seq_.pop_front();
    }
}

// The design's fetch of a slot as the bus showed it, by its header request or its last beat
void Model::fetch_seen(const Txn &txn) {
    if (ring_size_ == 0 || txn.address < ring_base_)
        return;
    const uint32_t index = uint32_t((txn.address - ring_base_) / 2048);
    const bool done = txn.op == Op::FetchDone;
    for (size_t i = next_unseen_; i < events_.size(); ++i) {
        Event &event = events_[i];
        if (event.ring_index != int(index))
            continue;
        if (done && event.last_beat == UINT64_MAX) {
            event.last_beat = txn.cycle;
            return;
        }
        if (!done && !event.started) {
            event.started = true;
            return;
        }
    }
    if (done)
        early_done_.push_back({index, txn.cycle});
    else
        early_starts_.push_back(index);
}

bool Model::can_bind(const Event &event, uint64_t cycle) const {
    return event.last_beat != UINT64_MAX && cycle >= event.last_beat + kFireAfterDescriptor;
}

// The model fetches as soon as a table entry is free. A fetch the design had not started
// when an abort took effect was never live, so the model forgets it and fetches it again
// at the next start.
void Model::drop_unstarted() {
    while (events_.size() > next_unseen_) {
        const size_t last = events_.size() - 1;
        const Event &event = events_[last];
        if (event.started || (event.bound && !event.missed))
            break;
        pending_.erase(std::remove(pending_.begin(), pending_.end(), last), pending_.end());
        events_.pop_back();
    }
    early_starts_.clear();
    early_done_.clear();
}

void Model::fire(const Txn &txn) {
    const bool waiting = !pending_.empty() && can_bind(events_[pending_.front()], txn.cycle);
    if (!enable_ || (halted_ && !waiting)) {
        count(kIgnoredFires);
        return;
    }
    quiet_ = false;
    const uint32_t seq = ++fire_seq_;
    if (capturing_ < 0 && settled_ >= 0) {
        Event &last = events_[size_t(settled_)];
        if (int64_t(txn.samples_before) == last.capture_start + last.desc.capture_length) {
            last.fire_at_end = true;
            last.end_groups = txn.group;
        }
    }
    settled_ = -1;
    end_capture(txn.samples_before, true, txn.group);
    fetch();

    if (!waiting) {
        debt_ = std::min<uint32_t>(debt_ + 1, 65535);
        owed_seq_.push_back(seq);
        count(kMissedFires);
        irq_status_ |= kIrqMissedFire;

        // A descriptor still on its way is the next one fetched, so it pays this debt
        if (!pending_.empty()) {
            pay_debt(events_[pending_.front()]);
            pending_.pop_front();
        }
        return;
    }

    const size_t index = pending_.front();
    pending_.pop_front();
    Event &event = events_[index];
    event.bound = true;
    event.fire_sample = txn.sample_time;
    event.fire_cycle = txn.cycle;
    event.fire_seq = seq;
    event.fire_seq_known = true;
    if (!event.valid) {
        event.flags |= kInvalid;
        return;
    }
    event.capture_start = int64_t(txn.sample_time) + event.desc.capture_offset;
    event.capture_done = false;
    capturing_ = long(index);
}

void Model::abort(const Txn &txn) {
    if (capturing_ >= 0) {
        events_[size_t(capturing_)].abort_in_capture = true;
        events_[size_t(capturing_)].abort_sample = txn.sample_time;
    }
    end_capture(txn.sample_time, false);
    settled_ = -1;
    drop_unstarted();
    issue_ahead(txn.cycle);
    for (size_t i = next_unseen_; i < events_.size(); ++i) {
        Event &event = events_[i];
        if (event.seen || event.issued)
            continue;
        event.aborted = true;
        if (!event.bound) {
            // A fetch still on its way runs to the end and its descriptor is checked as usual
            if (!event.valid)
                event.flags |= kInvalid;
            event.bound = true;
            event.fire_seq = 0;
            event.fire_seq_known = true;
            event.captured = 0;
        } else if (!event.missed && event.valid && !event.lines_written) {
            sat_uncertain_ = true;
        }
        event.flags |= kAborted;
    }
    pending_.clear();
    enable_ = false;
    halted_ = false;
}

// An abort write is logged after the cycle in which it completes, and it takes effect from
// the next cycle, the one in its log entry. A status write whose first AWVALID comes in that
// cycle is logged after the abort but was issued before the abort could act on it.
void Model::issue_ahead(uint64_t cycle) {
    if (!log_)
        return;
    for (size_t j = position_ + 1; j < log_->size(); ++j) {
        const Txn &next = (*log_)[j];
        if (next.op == Op::FetchDone)
            continue;
        if (next.cycle > cycle)
            break;
        if (next.op == Op::StatusIssued && !issued_ahead_.count(j)) {
            status_issued(next);
            issued_ahead_.insert(j);
        }
    }
}

// Status writes go out in ring order, so each belongs to the oldest event without one
void Model::status_issued(const Txn &txn) {
    next_unissued_ = std::max(next_unissued_, next_unseen_);
    if (next_unissued_ >= events_.size()) {
        results_.notes.push_back("status write issued with no event expected at cycle " + std::to_string(txn.cycle));
        return;
    }
    events_[next_unissued_].issued = true;
    ++next_unissued_;
}

// Every line write of a fired event has its response, so an abort from now on drops no work
// of it and leaves its lines and record whole, ABORTED aside
void Model::lines_written(const Txn &txn) {
    if (ring_size_ == 0 || txn.address < ring_base_)
        return;
    const int index = int((txn.address - ring_base_) / 2048);
    for (size_t i = next_unseen_; i < events_.size(); ++i) {
        Event &event = events_[i];
        if (event.ring_index != index || !event.bound || event.seen)
            continue;
        if (!event.aborted)
            event.lines_written = true;
        return;
    }
    results_.notes.push_back("lines written with no fired event at cycle " + std::to_string(txn.cycle));
}

// Fetched events that have not fired are dropped and fetched again at the next start
void Model::stop() {
    while (!pending_.empty()) {
        events_.erase(events_.begin() + long(pending_.back()));
        pending_.pop_back();
    }
    early_starts_.clear();
    early_done_.clear();
    enable_ = false;
    halted_ = false;
}

void Model::status_seen(const Txn &txn) {
    if (next_unseen_ >= events_.size()) {
        results_.notes.push_back("status written with no event expected at cycle " + std::to_string(txn.cycle));
        return;
    }
    Event &event = events_[next_unseen_];
    if (!event.processed)
        complete(event);
    event.seen = true;
    ++next_unseen_;
    next_unissued_ = std::max(next_unissued_, next_unseen_);
    fetch();
}

// Completion: status, counters, interrupt, head
void Model::complete(Event &event) {
    if (event.processed)
        return;
    if (!event.capture_done && capturing_ >= 0 && &events_[capturing_] == &event)
        end_capture(now_sample_, false);
    process(event);
    event.processed = true;
    if (!event.error_lines.empty() && !(event.flags & (kInvalid | kMissed | kAborted)) && !event.overrun) {
        event.flags |= kBusError;
        count(kBusErrors, event.error_lines.size());
        for (uint64_t line : event.error_lines) {
            results_.lines[line].defined = false;
            forget_accumulated(line, results_.lines[line].bytes);
        }
    }
    if (event.status_error) {
        count(kBusErrors);
        irq_status_ |= kIrqEventError;
    }

    const bool failed = event.flags & (kInvalid | kMissed | kOverrun | kBusError | kAborted);
    bool &broken = compound_broken_[event.desc.set & 3];
    if (event.desc.compound == 0)
        broken = false;
    else if (broken)
        event.flags |= kCompoundBroken;
    if (failed)
        broken = true;

    const bool partial = event.overrun || (event.aborted && event.fire_seq != 0 && event.valid && !event.missed &&
                                           !event.lines_written);
    if (partial) {
        ++partial_events_[kSpreadOverflows];
        ++partial_events_[kRangeEvents];
    }
    if (event.flags & kInvalid)
        count(kInvalidEvents);
    if (event.flags & kOverrun)
        count(kOverruns);
    if (event.flags & kRange)
        count(kRangeEvents);
    count(kSpreadOverflows, event.spread);
    count(kEventsDone);

    StatusRecord status;
    status.ring_index = event.ring_index;
    status.address = ring_base_ + 2048ull * event.ring_index + 0x70;
    status.word[0] = event.flags | (uint32_t(event.ring_index & 0xFFFF) << 16);
    status.word[1] = std::min(event.spread, rules_.spread_status_max);
    status.word[2] = uint32_t(event.captured);
    status.word[3] = event.fire_seq;
    status.care[0] = 0xFFFF07FF;
    status.care[1] = 0xFFFFFFFF;
    status.care[2] = 0xFFFFFFFF;
    status.care[3] = event.fire_seq_known ? 0xFFFFFFFF : 0;
    // An aborted event that never fired, paid a debt or had every line written lost no work, so
    // its record is exact
    if (event.aborted && !(event.fire_seq == 0 || event.missed || event.lines_written)) {
        status.care[0] = 0xFFFF0000 | kDone | kAborted | kInvalid | kMissed;
        status.care[1] = 0;
        status.care[2] = event.fire_seq == 0 ? 0xFFFFFFFF : 0;
    }
    if (event.status_error)
        for (uint32_t &care : status.care)
            care = 0;
    if (event.overrun) {
        sat_uncertain_ = true;
        status.care[0] = 0xFFFF0000 | kDone | kOverrun | kInvalid | kMissed;
        status.care[1] = 0;
        status.care[2] = 0;
    }
    results_.statuses.push_back(status);

    EventReport report;
    report.ring_index = event.ring_index;
    report.flags = event.flags;
    report.captured = event.captured;
    report.fire_sample = event.fire_sample;
    report.fire_seq = event.fire_seq;
    report.spread = event.spread;
    report.clamped = event.clamped;
    report.silent_blocks = event.silent_blocks;
    const Descriptor &d = event.desc;
    static const char *const models[] = {"plane", "focused", "diverging", "model 3"};
    char shape[240];
    std::snprintf(shape, sizeof shape, "%s %s D%d, %d groups, %d beams, N %d, n0 %d, offset %d, length %d, bank %d%s",
                  models[d.tx_model & 3], d.iq ? "IQ" : "RF", d.decimation, d.groups, d.beams, d.count, d.start,
                  d.capture_offset, d.capture_length, d.bank, d.compound ? " accumulate" : "");
    if (d.per_beam || d.set) {
        std::string modes;
        for (int b = 0; b < int(d.beam.size()); ++b)
            modes += d.accumulates(b) ? 'a' : 'w';
        std::snprintf(shape + std::strlen(shape), sizeof shape - std::strlen(shape), ", set %d%s%s", d.set,
                      d.per_beam ? ", modes " : "", d.per_beam ? modes.c_str() : "");
    }
    report.shape = shape;
    results_.events.push_back(report);

    if (event.desc.irq)
        irq_status_ |= kIrqEventDone;
    if (event.flags & rules_.error_flags)
        irq_status_ |= kIrqEventError;
    if (ring_size_ > 0)
        ring_head_ = (uint32_t(event.ring_index) + 1) % ring_size_;
    if (enable_ && ring_head_ == ring_tail_)
        irq_status_ |= kIrqRingEmpty;
}

Framing replay_framing(int groups, uint64_t first_sample, const std::vector<BeatFault> &faults,
                       uint64_t next_limit) {
    constexpr int kRepeat = 0x100;
    Framing framing;

    // Beats below G of every faulty period, built as the harness builds them
    std::map<uint64_t, std::vector<int>> periods;
    for (const BeatFault &fault : faults) {
        if (periods.count(fault.sample_time))
            continue;
        auto has = [&](Op op, int group) {
            for (const BeatFault &other : faults)
                if (other.sample_time == fault.sample_time && other.op == op && other.group == group)
                    return true;
            return false;
        };
        std::vector<int> &order = periods[fault.sample_time];
        for (int g = 0; g < groups; ++g) {
            if (has(Op::DropBeat, g))
                continue;
            order.push_back(g);
            if (has(Op::DupBeat, g))
                order.push_back(g | kRepeat);
        }
        for (const BeatFault &other : faults) {
            if (other.sample_time != fault.sample_time || other.op != Op::SwapBeat)
                continue;
            auto first = std::find(order.begin(), order.end(), other.group);
            auto second = std::find(order.begin(), order.end(), other.group + 1);
            if (first != order.end() && second != order.end())
                std::iter_swap(first, second);
        }
    }

    // Expected group, -1 until the first group-0 beat after the fire
    int expected = -1;
    bool filling = false;
    uint64_t current = 0;
    uint64_t next_time = first_sample;
    auto group_zero = [&] {
        if (expected >= 1 && expected < groups)
            ++framing.errors;
        expected = 1;
    };
    for (const auto &period : periods) {
        const uint64_t time = period.first;
        if (time > next_time) {
            group_zero();
            expected = groups;
            filling = false;
            next_time = time;
        }
        for (int beat : period.second) {
            const int group = beat & 0xFF;
            if (group == 0) {
                group_zero();
                // A repeated group-0 beat starts a sample time that the harness does not count
                filling = !(beat & kRepeat);
                if (filling) {
                    current = time;
                    framing.stored[time] = 1;
                    next_time = time + 1;
                }
            } else if (expected < 0) {
                continue;
            } else if (group == expected) {
                if (filling)
                    framing.stored[current] |= 1u << group;
                ++expected;
            } else {
                ++framing.errors;
            }
        }
    }
    if (!periods.empty() && next_time < next_limit)
        group_zero();
    return framing;
}

// Engine: capture, delays, weights, taps, FIR, sums, outputs
void Model::process(Event &event) {
    const Descriptor &d = event.desc;
    const bool stopped = (event.flags & kAborted) && !event.lines_written;
    const bool failed = (event.flags & (kInvalid | kMissed)) || stopped || event.overrun || !event.valid;

    // A fire in the period of the last stored sample time ends the capture when that sample time
    // is not whole yet, because the capture ends only after its last group or the next group-0 beat
    if (event.fire_at_end && !event.early) {
        const int64_t end = event.capture_start + d.capture_length;
        bool open = event.end_groups >= 0 && event.end_groups < d.groups;
        std::vector<BeatFault> faults;
        for (const BeatFault &fault : event.beat_faults)
            if (fault.sample_time >= event.fire_sample && int64_t(fault.sample_time) < end)
                faults.push_back(fault);
        if (!open && !faults.empty()) {
            const Framing framing = replay_framing(d.groups, event.fire_sample, faults, uint64_t(end));
            const auto last = framing.stored.find(uint64_t(end - 1));
            open = last != framing.stored.end() && !((last->second >> (d.groups - 1)) & 1);
        }
        if (open) {
            event.early = true;
            event.cut_sample = uint64_t(end);
            if (event.end_groups >= 0 && event.end_groups < d.groups)
                event.cut_groups = event.end_groups;
        }
    }

    if (event.overrun) {
        event.flags |= kOverrun;
        event.captured = d.capture_length;
    }

    // Lines of a failed event are undefined
    if (failed) {
        if (event.valid)
            for (const Beam &beam : d.beam) {
                LineRegion &region = results_.lines[beam.line];
                region.address = beam.line;
                region.bytes = std::max(region.bytes, d.line_bytes());
                region.defined = false;
                forget_accumulated(beam.line, d.line_bytes());
            }
        if (event.early)
            event.flags |= kFireEarly;

        // Framing errors before an abort are counted. The beats of the sample period in which the
        // abort took effect may fall on either side of it, so a fault there leaves the counter open.
        if (stopped && event.abort_in_capture && event.abort_sample > 0) {
            std::vector<BeatFault> faults;
            bool unsure = false;
            for (const BeatFault &fault : event.beat_faults) {
                if (fault.sample_time < event.fire_sample || fault.sample_time >= event.abort_sample)
                    continue;
                if (fault.sample_time + 1 == event.abort_sample)
                    unsure = true;
                else
                    faults.push_back(fault);
            }
            if (!faults.empty()) {
                const Framing framing = replay_framing(d.groups, event.fire_sample, faults, event.abort_sample);
                if (framing.errors) {
                    event.flags |= kFraming;
                    count(kFramingErrors, framing.errors);
                }
            }
            if (unsure)
                ++partial_events_[kFramingErrors];
        }
        return;
    }
    if (event.early)
        event.flags |= kFireEarly;

    const int lanes = build_.lanes;
    const int units = build_.units;
    const int channels = d.groups * lanes;
    const int captured = event.captured;
    const TableBank &tables = event.tables;

    // Framing, from the first sample time after the fire to the end of the capture
    const uint64_t run_end = event.early ? event.cut_sample : uint64_t(event.capture_start + captured);
    std::vector<BeatFault> faults;
    for (const BeatFault &fault : event.beat_faults)
        if (fault.sample_time >= event.fire_sample && fault.sample_time < run_end)
            faults.push_back(fault);
    std::map<int, uint32_t> stored;
    if (!faults.empty()) {
        const Framing framing = replay_framing(d.groups, event.fire_sample, faults, event.early ? run_end : UINT64_MAX);
        if (framing.errors) {
            event.flags |= kFraming;
            count(kFramingErrors, framing.errors);
        }
        for (const auto &time : framing.stored) {
            const int64_t s = int64_t(time.first) - event.capture_start;
            if (s >= 0 && s < captured)
                stored[int(s)] = time.second;
        }
    }
    if (event.cut_groups >= 0 && captured > 0) {
        auto cut = stored.emplace(captured - 1, (1u << d.groups) - 1).first;
        cut->second &= (1u << event.cut_groups) - 1;
    }

    // Ingest
    std::vector<std::vector<int16_t>> samples(channels, std::vector<int16_t>(captured, 0));
    for (int c = 0; c < channels; ++c) {
        const bool muted = (tables.word[kMute][c / 32] >> (c % 32)) & 1;
        if (muted)
            continue;
        const uint32_t trim = tables.word[kTrim][c];
        const int64_t offset = sign_extend(trim, 16);
        const int64_t gain = trim >> 16;
        for (int s = 0; s < captured; ++s) {
            auto kept = stored.find(s);
            if (kept != stored.end() && !((kept->second >> (c / lanes)) & 1))
                continue;
            const int64_t x = sign_extend(uint32_t(stream_.adc(c, uint64_t(event.capture_start + s))), 14);
            const int64_t y = ((x - offset) * gain + 2048) >> 12;
            const int64_t clipped = saturate(y, 16);
            if (clipped != y && saturation_[c] < 65535)
                ++saturation_[c];
            samples[c][s] = int16_t(clipped);
        }
    }

    const int count_n = d.count;
    const int passes = (d.beams + units - 1) / units;
    std::vector<std::vector<int64_t>> sums(d.beams, std::vector<int64_t>(count_n, 0));
    std::vector<std::vector<uint32_t>> tx_weight(d.beams);
    for (int b = 0; b < d.beams; ++b) {
        std::vector<uint8_t> silent;
        transmit_weights(d, b, tables, tx_weight[b], silent);
        for (uint8_t tile : silent)
            event.silent_blocks += tile;
    }
    bool range = false;

    for (int pass = 0; pass < passes; ++pass) {
        std::vector<int> beams;
        for (int u = 0; u < units; ++u)
            if (pass * units + u < d.beams)
                beams.push_back(pass * units + u);

        std::vector<std::vector<uint32_t>> delay(beams.size());
        std::vector<std::vector<uint16_t>> weight(beams.size());
        std::vector<std::vector<uint8_t>> mask(beams.size());
        for (size_t u = 0; u < beams.size(); ++u) {
            std::vector<uint8_t> clamp;
            focus_delays(d, beams[u], tables, build_, delay[u], &clamp);
            apod_weights(d, beams[u], tables, build_, weight[u], mask[u]);
            const std::vector<uint32_t> &transmit = tx_weight[beams[u]];
            if (d.virtual_source())
                for (size_t k = 0; k < clamp.size(); ++k)
                    event.clamped += clamp[k] && weight[u][k] != 0 && transmit[k / channels] != 0;
            for (int c = 0; c < channels; ++c)
                for (int n = 1; n < count_n; ++n) {
                    const uint32_t previous = delay[u][size_t(n - 1) * channels + c];
                    const uint32_t current = delay[u][size_t(n) * channels + c];
                    if (current < previous || current > previous + 16)
                        results_.notes.push_back("model delay step out of 0..16 at event " +
                                                 std::to_string(event.ring_index));
                }
            if (dump_)
                for (int n = 0; n < count_n; ++n)
                    for (int c = 0; c < channels; ++c) {
                        const size_t k = size_t(n) * channels + c;
                        std::fprintf(dump_, "%d %d %d %d %u %u %u", event.ring_index, beams[u], n, c, delay[u][k],
                                     weight[u][k], mask[u][size_t(n / 64) * channels + c]);
                        if (dump_transmit_)
                            std::fprintf(dump_, " %u", transmit[n]);
                        std::fputc('\n', dump_);
                    }
        }

        for (int tile = 0; tile * 64 < count_n; ++tile) {
            const int first = tile * 64;
            const int last = std::min(count_n, first + 64);
            for (int c = 0; c < channels; ++c) {
                std::vector<bool> active(beams.size(), false);
                for (size_t u = 0; u < beams.size(); ++u)
                    active[u] = mask[u][size_t(tile) * channels + c] != 0;

                for (int n = first; n < last; ++n) {
                    const size_t k = size_t(n) * channels + c;
                    int64_t base = INT64_MAX;
                    for (size_t u = 0; u < beams.size(); ++u)
                        if (active[u])
                            base = std::min<int64_t>(base, int64_t(delay[u][k] >> 4) - 3);

                    for (size_t u = 0; u < beams.size(); ++u) {
                        const bool contributing = weight[u][k] != 0;
                        const int64_t floor_d = delay[u][k] >> 4;
                        const int phase = delay[u][k] & 15;
                        if (!active[u]) {
                            if (contributing && results_.notes.size() < 100)
                                results_.notes.push_back("weight outside the activity mask at event " +
                                                         std::to_string(event.ring_index));
                            continue;
                        }
                        const int64_t offset = floor_d - 3 - base;
                        if (offset > 24) {
                            if (contributing)
                                ++event.spread;
                            continue;
                        }
                        if (!contributing)
                            continue;

                        int64_t acc = 0;
                        for (int tap = 0; tap < 8; ++tap) {
                            const int64_t index = floor_d - 3 + tap;
                            int64_t x = 0;
                            if (index >= captured)
                                range = true;
                            else if (index >= 0)
                                x = samples[c][index];
                            const int64_t coef = sign_extend(tables.word[kFir][8 * phase + tap], 16);
                            acc += coef * x;
                        }
                        const int64_t fir = saturate((acc + (1 << 12)) >> 13, 20);
                        const int64_t product = (fir * int64_t(weight[u][k]) + (1 << 15)) >> 16;
                        sums[beams[u]][n] += product;
                    }
                }
            }
        }
    }
    if (event.spread)
        event.flags |= kSpread;
    if (range)
        event.flags |= kRange;

    // RF or IQ per line
    for (int b = 0; b < d.beams; ++b) {
        std::vector<int64_t> &a = sums[b];
        if (d.virtual_source())
            for (int n = 0; n < count_n; ++n)
                a[n] = drain_weight(a[n], tx_weight[b][n]);
        const uint64_t line = d.beam[b].line;
        const bool accumulate = d.accumulates(b);
        LineRegion &region = results_.lines[line];
        region.address = line;
        region.bytes = std::max(region.bytes, d.line_bytes());
        if (!accumulate)
            region.defined = true;

        if (!d.iq) {
            for (int n = 0; n < count_n; ++n) {
                const int64_t out = saturate((a[n] * int64_t(d.rf_gain) + 128) >> 8, 24);
                write_line_word(event, accumulate, line, line + 4ull * n, int32_t(out));
            }
            continue;
        }

        std::vector<int64_t> in_i(count_n), in_q(count_n);
        for (int n = 0; n < count_n; ++n) {
            const uint32_t phase = uint32_t(uint64_t(n) * d.nco);
            const int index = int(phase >> 22);
            in_i[n] = (a[n] * nco_cos(index) + (1 << 14)) >> 15;
            in_q[n] = (-(a[n] * nco_sin(index)) + (1 << 14)) >> 15;
        }
        for (int m = 0; m < d.outputs(); ++m) {
            int64_t y_i = 0, y_q = 0;
            for (int k = 0; k < 16; ++k) {
                const int n = m * d.decimation - k;
                if (n < 0)
                    continue;
                const int64_t h = sign_extend(tables.word[kIqFir][k], 16);
                y_i += h * in_i[n];
                y_q += h * in_q[n];
            }
            const int64_t t_i = (y_i + (1 << 14)) >> 15;
            const int64_t t_q = (y_q + (1 << 14)) >> 15;
            const int64_t out_i = saturate((t_i * int64_t(d.iq_gain) + 128) >> 8, 24);
            const int64_t out_q = saturate((t_q * int64_t(d.iq_gain) + 128) >> 8, 24);
            write_line_word(event, accumulate, line, line + 8ull * m, int32_t(out_i));
            write_line_word(event, accumulate, line, line + 8ull * m + 4, int32_t(out_q));
        }
    }
}

void Model::forget_accumulated(uint64_t line, uint32_t bytes) {
    results_.accumulated.erase(results_.accumulated.lower_bound(line), results_.accumulated.lower_bound(line + bytes));
}

void Model::write_line_word(const Event &event, bool accumulate, uint64_t line, uint64_t address, int32_t value) {
    if (!accumulate) {
        memory_.write32(address, uint32_t(value));
        results_.accumulated.erase(address);
        return;
    }
    Accumulated &last = results_.accumulated[address];
    last.line = line;
    last.value = value;
    last.ring_index = event.ring_index;
    last.fire_cycle = event.fire_cycle;
    const int64_t old_value = int32_t(memory_.read32(address));
    memory_.write32(address, uint32_t(int32_t(saturate(old_value + value, 32))));
}

// Registers and tables

bool Model::table_decode(uint32_t address, int *table, int *bank, int *word) const {
    if (address < reg::kTableBase)
        return false;
    const uint32_t offset = address - reg::kTableBase;
    *table = int(offset / 0x4000);
    *bank = int((offset / 0x2000) & 1);
    *word = int((offset & 0x1FFF) / 4);
    return *table < kTables && *word < table_words(*table) && (address & 3) == 0;
}

bool Model::bank_certainly_busy(int bank) const {
    if (capturing_ < 0)
        return false;
    const Event &event = events_[capturing_];
    return event.desc.bank == bank && !event.capture_done;
}

bool Model::bank_certainly_free(int) const { return quiet_ && pending_.empty() && live() == 0; }


static uint32_t table_mask(int table, int word) {
    switch (table) {
    case kElement:
        return (word & 3) == 3 ? 0xFFFFFFFFu : 0xFFFFFu;
    case kWindow:
    case kFir:
    case kIqFir:
    case kTxWindow:
        return 0xFFFFu;
    default:
        return 0xFFFFFFFFu;
    }
}

void Model::apb_write(const Txn &txn, size_t index) {
    ApbExpect expect;
    expect.txn = index;
    expect.error_checked = true;
    const uint32_t address = uint32_t(txn.address) & 0x3FFFC;
    const uint32_t data = txn.data;
    auto done = [&](bool error) {
        expect.error = error;
        results_.apb.push_back(expect);
    };
    auto unsure = [&]() {
        expect.error_checked = false;
        results_.apb.push_back(expect);
        return !txn.seen_error;
    };
    const bool idle = !enable_ && quiet_ && live() == 0;
    const bool surely_live = capturing_ >= 0;

    if (address >= reg::kTableBase) {
        int table, bank, word;
        if (!table_decode(address, &table, &bank, &word) || txn.strb != 0xF)
            return done(true);
        if (bank_certainly_busy(bank))
            return done(true);
        const bool free = bank_certainly_free(bank);
        if (free || unsure()) {
            bank_[bank].word[table][word] = data & table_mask(table, word);
            written_[table][bank][word] = 1;
        }
        if (free)
            done(false);
        return;
    }

    if (address >= reg::kSatBase && address < 0x10000) {
        if (address >= reg::kSatBase + 4u * build_.channels_max())
            return done(true);
        saturation_[(address - reg::kSatBase) / 4] = 0;
        return done(false);
    }
    if (address >= reg::kCounterBase && address < reg::kCounterBase + 4 * reg::kCounters) {
        counter_[(address - reg::kCounterBase) / 4] = 0;
        partial_events_[(address - reg::kCounterBase) / 4] = 0;
        return done(false);
    }

    switch (address) {
    case reg::kCtrl: {
        const uint32_t value = merge_strobes(enable_ ? 1u : 0u, data, txn.strb);
        quiet_ = false;
        if (value & 2) {
            abort(txn);
            return done(false);
        }
        if ((value & 1) && !enable_) {
            if (surely_live)
                return done(true);
            if (!idle && !unsure())
                return;
            enable_ = true;
            fetch_ptr_ = ring_head_;
            early_starts_.clear();
            early_done_.clear();
            debt_ = 0;
            owed_seq_.clear();
            fire_seq_ = 0;
            fetch();
            if (idle)
                done(false);
            return;
        }
        if (!(value & 1) && enable_)
            stop();
        return done(false);
    }
    case reg::kIrqStatus:
        irq_status_ &= ~merge_strobes(0, data, txn.strb);
        return done(false);
    case reg::kIrqEnable:
        irq_enable_ = merge_strobes(irq_enable_, data, txn.strb) & 0x1F;
        return done(false);
    case reg::kRingBaseLo:
    case reg::kRingBaseHi:
    case reg::kRingSize: {
        if (enable_ || surely_live)
            return done(true);
        if (address == reg::kRingSize) {
            const uint32_t value = merge_strobes(ring_size_, data, txn.strb) & 0x1FFF;
            if (value == 0 || value > 4096)
                return done(true);
        }
        if (!idle && !unsure())
            return;
        if (address == reg::kRingBaseLo) {
            ring_base_ = (ring_base_ & ~0xFFFFFFFFull) |
                         (merge_strobes(uint32_t(ring_base_), data, txn.strb) & ~0x7FFu);
        } else if (address == reg::kRingBaseHi) {
            ring_base_ = (ring_base_ & 0xFFFFFFFFull) |
                         (uint64_t(merge_strobes(uint32_t(ring_base_ >> 32), data, txn.strb) & 0xFF) << 32);
        } else {
            ring_size_ = merge_strobes(ring_size_, data, txn.strb) & 0x1FFF;
            ring_head_ = 0;
            ring_tail_ = 0;
            fetch_ptr_ = 0;
        }
        if (idle)
            done(false);
        return;
    }
    case reg::kRingTail: {
        const uint32_t value = merge_strobes(ring_tail_, data, txn.strb) & 0xFFF;
        if (value >= ring_size_)
            return done(true);
        ring_tail_ = value;
        quiet_ = false;
        fetch();
        return done(false);
    }
    default:
        return done(true);
    }
}

void Model::apb_read(const Txn &txn, size_t index) {
    ApbExpect expect;
    expect.txn = index;
    expect.error_checked = true;
    const uint32_t address = uint32_t(txn.address) & 0x3FFFC;
    auto answer = [&](bool determinate, uint32_t value) {
        expect.error = false;
        expect.data_checked = determinate;
        expect.rdata = value;
        results_.apb.push_back(expect);
    };
    auto error = [&]() {
        expect.error = true;
        expect.data_checked = true;
        expect.rdata = 0;
        results_.apb.push_back(expect);
    };

    if (address >= reg::kTableBase) {
        int table, bank, word;
        if (!table_decode(address, &table, &bank, &word))
            return error();
        if (bank_certainly_busy(bank))
            return error();
        if (!bank_certainly_free(bank)) {
            expect.error_checked = false;
            results_.apb.push_back(expect);
            return;
        }
        return answer(written_[table][bank][word] != 0, bank_[bank].word[table][word]);
    }

    if (address >= reg::kSatBase && address < 0x10000) {
        if (address >= reg::kSatBase + 4u * build_.channels_max())
            return error();
        return answer(quiet_ && !sat_uncertain_, saturation_[(address - reg::kSatBase) / 4]);
    }
    if (address >= reg::kCounterBase && address < reg::kCounterBase + 4 * reg::kCounters) {
        const int counter = int(address - reg::kCounterBase) / 4;
        const uint32_t partial = partial_events_[counter];
        if (partial && counter == kFramingErrors) {
            // A beat fault in the period of an abort adds at most a beat of every group and a group-0 beat
            expect.ranged = true;
            expect.rdata_max = uint32_t(std::min<uint64_t>(
                uint64_t(counter_[counter]) + uint64_t(partial) * uint64_t(build_.groups_max() + 2), 0xFFFFFFFFu));
        } else if (partial && (counter == kSpreadOverflows || counter == kRangeEvents)) {
            // At least what the completed events counted, and for RANGE_EVENTS at most one per partial event more
            expect.ranged = true;
            expect.rdata_max = counter == kRangeEvents
                                   ? uint32_t(std::min<uint64_t>(uint64_t(counter_[counter]) + partial, 0xFFFFFFFFu))
                                   : 0xFFFFFFFFu;
        }
        return answer(quiet_, counter_[counter]);
    }

    const bool idle = quiet_ && live() == 0;
    switch (address) {
    case reg::kId:
        return answer(true, reg::kIdValue);
    case reg::kBuild:
        return answer(true, uint32_t(build_.lanes) | uint32_t(build_.units) << 8 |
                                uint32_t(build_.groups_max()) << 16 | uint32_t(build_.beams_max()) << 24);
    case reg::kCtrl:
        return answer(true, enable_ ? 1 : 0);
    case reg::kStatus:
        return answer(idle, (enable_ && !halted_ ? 1u : 0u) | (halted_ ? 2u : 0u));
    case reg::kIrqStatus:
        return answer(quiet_, irq_status_);
    case reg::kIrqEnable:
        return answer(true, irq_enable_);
    case reg::kRingBaseLo:
        return answer(true, uint32_t(ring_base_) & ~0x7FFu);
    case reg::kRingBaseHi:
        return answer(true, uint32_t(ring_base_ >> 32) & 0xFF);
    case reg::kRingSize:
        return answer(true, ring_size_);
    case reg::kRingHead:
        return answer(quiet_, ring_head_);
    case reg::kRingTail:
        return answer(true, ring_tail_);
    case reg::kFireDebt:
        return answer(quiet_, debt_);
    case reg::kBankBusy:
        return answer(idle, 0);
    default:
        return error();
    }
}

}  // namespace dwd
