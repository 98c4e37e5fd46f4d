// Sparse byte memory

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <unordered_map>

namespace tb {

constexpr uint32_t kPageBytes = 4096;

// Sparse array of 4 KB pages; a missing page reads as its fill value
template <typename T>
class PageMap {
 public:
  using Page = std::array<T, kPageBytes>;

  explicit PageMap(std::function<T(uint32_t)> fill) : fill_(std::move(fill)) {}

  T get(uint32_t addr) const {
    const Page* page = find(addr / kPageBytes);
    return page != nullptr ? (*page)[addr % kPageBytes] : fill_(addr);
  }

  T& at(uint32_t addr) { return (*touch(addr / kPageBytes))[addr % kPageBytes]; }

  void clear() {
    pages_.clear();
    last_index_ = ~0u;
    last_page_ = nullptr;
  }

  // Visit every page that exists, with its first address
  void for_each_page(const std::function<void(uint32_t, const Page&)>& visit) const {
    for (const auto& entry : pages_) {
      visit(entry.first * kPageBytes, *entry.second);
    }
  }

 private:
  const Page* find(uint32_t index) const {
    if (index == last_index_) {
      return last_page_;
    }
    const auto it = pages_.find(index);
    if (it == pages_.end()) {
      return nullptr;
    }
    last_index_ = index;
    last_page_ = it->second.get();
    return last_page_;
  }

  Page* touch(uint32_t index) {
    Page* page = const_cast<Page*>(find(index));
    if (page != nullptr) {
      return page;
    }
    auto fresh = std::make_unique<Page>();
    for (uint32_t offset = 0; offset < kPageBytes; ++offset) {
      (*fresh)[offset] = fill_(index * kPageBytes + offset);
    }
    page = fresh.get();
    pages_.emplace(index, std::move(fresh));
    last_index_ = index;
    last_page_ = page;
    return page;
  }

  std::function<T(uint32_t)> fill_;
  std::unordered_map<uint32_t, std::unique_ptr<Page>> pages_;
  mutable uint32_t last_index_ = ~0u;
  mutable Page* last_page_ = nullptr;
};

// Byte that a never-written address holds, so that reading unwritten memory
// gives repeatable values that differ from anything the block writes
inline uint8_t junk_byte(uint32_t addr) {
  uint64_t z = addr * 0x9E3779B97F4A7C15ull + 0x632BE59BD9B4E019ull;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return static_cast<uint8_t>(z ^ (z >> 31));
}

class Memory {
 public:
  Memory() : bytes_(junk_byte) {}

  uint8_t read8(uint32_t addr) const { return bytes_.get(addr); }
  void write8(uint32_t addr, uint8_t value) { bytes_.at(addr) = value; }

  uint32_t read32(uint32_t addr) const {
    uint32_t word = 0;
    for (uint32_t byte = 0; byte < 4; ++byte) {
      word |= static_cast<uint32_t>(read8(addr + byte)) << (8 * byte);
    }
    return word;
  }

  void write32(uint32_t addr, uint32_t value) {
    for (uint32_t byte = 0; byte < 4; ++byte) {
      write8(addr + byte, static_cast<uint8_t>(value >> (8 * byte)));
    }
  }

  void clear() { bytes_.clear(); }

 private:
  PageMap<uint8_t> bytes_;
};

}  // namespace tb
