// Sparse byte-addressed host memory
#pragma once

#include <cstdint>
#include <cstring>
#include <memory>
#include <unordered_map>

#include "vdl_util.h"

namespace vdl {

class Memory {
 public:
  static constexpr uint64_t kPage = 4096;

  explicit Memory(uint64_t fill_seed = 0) : fill_seed_(fill_seed) {}

  uint8_t read8(uint64_t address) const {
    auto it = pages_.find(address / kPage);
    if (it == pages_.end()) return background(address);
    return it->second[address % kPage];
  }
  void write8(uint64_t address, uint8_t value) { page(address)[address % kPage] = value; }

  void read(uint64_t address, uint8_t* data, size_t length) const {
    while (length) {
      size_t chunk = std::min<size_t>(length, kPage - address % kPage);
      auto it = pages_.find(address / kPage);
      if (it == pages_.end()) {
        for (size_t i = 0; i < chunk; i++) data[i] = background(address + i);
      } else {
        std::memcpy(data, it->second.get() + address % kPage, chunk);
      }
      address += chunk;
      data += chunk;
      length -= chunk;
    }
  }
  Bytes read(uint64_t address, size_t length) const {
    Bytes data(length);
    read(address, data.data(), length);
    return data;
  }
  void write(uint64_t address, const uint8_t* data, size_t length) {
    while (length) {
      size_t chunk = std::min<size_t>(length, kPage - address % kPage);
      std::memcpy(page(address) + address % kPage, data, chunk);
      address += chunk;
      data += chunk;
      length -= chunk;
    }
  }
  void write(uint64_t address, const Bytes& data) { write(address, data.data(), data.size()); }

  uint64_t read64(uint64_t address) const {
    uint8_t b[8];
    read(address, b, 8);
    return get_le(b, 8);
  }
  uint32_t read32(uint64_t address) const {
    uint8_t b[4];
    read(address, b, 4);
    return uint32_t(get_le(b, 4));
  }
  void write64(uint64_t address, uint64_t value) {
    uint8_t b[8];
    put_le(b, 8, value);
    write(address, b, 8);
  }
  void write32(uint64_t address, uint32_t value) {
    uint8_t b[4];
    put_le(b, 4, value);
    write(address, b, 4);
  }

  // Fill a range with bytes drawn from a seed
  void fill_random(uint64_t address, size_t length, uint64_t seed) {
    Rng rng(seed);
    Bytes data(length);
    for (size_t i = 0; i < length; i += 8) {
      uint64_t word = rng.next();
      for (size_t j = 0; j < 8 && i + j < length; j++) data[i + j] = uint8_t(word >> (8 * j));
    }
    write(address, data);
  }

  // Untouched memory reads as a pattern of its address, so a stray read is visible
  uint8_t background(uint64_t address) const {
    uint64_t z = (address >> 3) * 0x9E3779B97F4A7C15ull ^ fill_seed_;
    z ^= z >> 29;
    return uint8_t(z >> (8 * (address & 7)));
  }

  void clear() { pages_.clear(); }

 private:
  uint8_t* page(uint64_t address) {
    auto& slot = pages_[address / kPage];
    if (!slot) {
      slot.reset(new uint8_t[kPage]);
      uint64_t base = address / kPage * kPage;
      for (uint64_t i = 0; i < kPage; i++) slot[i] = background(base + i);
    }
    return slot.get();
  }

  uint64_t fill_seed_;
  std::unordered_map<uint64_t, std::unique_ptr<uint8_t[]>> pages_;
};

}  // namespace vdl
