// Sparse byte memory shared by the AXI slave and the reference model
#pragma once

#include <array>
#include <cstdint>
#include <unordered_map>

namespace dwd {

class Memory {
public:
    static constexpr uint64_t kPageBytes = 4096;

    uint8_t read8(uint64_t address) const {
        auto it = pages_.find(address / kPageBytes);
        if (it == pages_.end())
            return 0;
        return it->second.data[address % kPageBytes];
    }

    void write8(uint64_t address, uint8_t value) {
        pages_[address / kPageBytes].data[address % kPageBytes] = value;
    }

    uint32_t read32(uint64_t address) const {
        uint32_t value = 0;
        for (int i = 0; i < 4; ++i)
            value |= uint32_t(read8(address + i)) << (8 * i);
        return value;
    }

    void write32(uint64_t address, uint32_t value) {
        for (int i = 0; i < 4; ++i)
            write8(address + i, uint8_t(value >> (8 * i)));
    }

    void clear() { pages_.clear(); }

private:
    struct Page {
        std::array<uint8_t, kPageBytes> data{};
    };
    std::unordered_map<uint64_t, Page> pages_;
};

}  // namespace dwd
