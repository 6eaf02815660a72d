// Sparse host memory
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstring>
#include <memory>
#include <unordered_map>
#include <vector>

#include "checkpoint.h"

namespace gbtb {

class SparseMem {
 public:
  static constexpr uint64_t kPage = 4096;

  void write(uint64_t addr, const void* src, uint64_t len) {
    const uint8_t* p = static_cast<const uint8_t*>(src);
    while (len) {
      uint64_t off = addr % kPage;
      uint64_t n = std::min<uint64_t>(len, kPage - off);
      std::memcpy(page(addr).data() + off, p, n);
      addr += n;
      p += n;
      len -= n;
    }
  }

  void read(uint64_t addr, void* dst, uint64_t len) const {
    uint8_t* p = static_cast<uint8_t*>(dst);
    while (len) {
      uint64_t off = addr % kPage;
      uint64_t n = std::min<uint64_t>(len, kPage - off);
      auto it = pages_.find(addr / kPage);
      if (it != pages_.end()) {
        std::memcpy(p, it->second->data() + off, n);
      } else {
        for (uint64_t i = 0; i < n; i++) p[i] = fill(addr + i);
      }
      addr += n;
      p += n;
      len -= n;
    }
  }

  void fill_zero(uint64_t addr, uint64_t len) {
    static const uint8_t zeros[kPage] = {};
    while (len) {
      uint64_t n = std::min<uint64_t>(len, kPage - addr % kPage);
      write(addr, zeros, n);
      addr += n;
      len -= n;
    }
  }

  uint64_t read64(uint64_t addr) const {
    uint64_t v;
    read(addr, &v, 8);
    return v;
  }
  uint32_t read32(uint64_t addr) const {
    uint32_t v;
    read(addr, &v, 4);
    return v;
  }
  void write64(uint64_t addr, uint64_t v) { write(addr, &v, 8); }
  void write32(uint64_t addr, uint32_t v) { write(addr, &v, 4); }

  void clear() { pages_.clear(); }

  // Pages in address order, so two checkpoints of the same state are the same bytes
  void save(CheckpointWriter& w) const {
    w.tag("memory");
    std::vector<uint64_t> numbers;
    numbers.reserve(pages_.size());
    for (const auto& p : pages_) numbers.push_back(p.first);
    std::sort(numbers.begin(), numbers.end());
    w.pod(uint64_t(numbers.size()));
    for (uint64_t n : numbers) {
      w.pod(n);
      w.bytes(pages_.at(n)->data(), kPage);
    }
  }
  void load(CheckpointReader& r) {
    r.tag("memory");
    pages_.clear();
    uint64_t n = r.get<uint64_t>();
    for (uint64_t i = 0; i < n; i++) {
      uint64_t number = r.get<uint64_t>();
      auto& slot = pages_[number];
      slot = std::make_unique<Page>();
      r.bytes(slot->data(), kPage);
    }
  }

  // Unwritten bytes read as an address hash, so stale reads never look like zeros
  static uint8_t fill(uint64_t addr) {
    uint64_t x = addr * 0x9E3779B97F4A7C15ull;
    return static_cast<uint8_t>((x >> 56) ^ (x >> 29));
  }

 private:
  using Page = std::array<uint8_t, kPage>;

  Page& page(uint64_t addr) {
    auto& slot = pages_[addr / kPage];
    if (!slot) {
      slot = std::make_unique<Page>();
      uint64_t base = addr / kPage * kPage;
      for (uint64_t i = 0; i < kPage; i++) (*slot)[i] = fill(base + i);
    }
    return *slot;
  }

  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
};

}  // namespace gbtb
