// =============================================================================
// sparse_mem.h : sparse 56-bit physical memory
// =============================================================================

#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <memory>
#include <unordered_map>
#include <vector>

namespace model {

struct Word128 {
  uint64_t lo = 0;
  uint64_t hi = 0;
};

// Byte-addressed memory of 2^56 bytes. Pages are allocated on first write,
// and bytes never written read as zero. Addresses wrap at 56 bits.
class SparseMem {
 public:
  static constexpr unsigned kAddrBits = 56;
  static constexpr uint64_t kAddrMask = (uint64_t{1} << kAddrBits) - 1;
  static constexpr uint64_t kPageBytes = 4096;

  uint8_t read8(uint64_t addr) const;
  void write8(uint64_t addr, uint8_t value);

  // Little endian, any alignment
  uint64_t read64(uint64_t addr) const;
  void write64(uint64_t addr, uint64_t value);
  Word128 read128(uint64_t addr) const;
  void write128(uint64_t addr, const Word128& value);

  void read_bytes(uint64_t addr, void* data, size_t count) const;
  void write_bytes(uint64_t addr, const void* data, size_t count);

  // One bit of strobe per byte, bit 0 for addr
  void write_strobed(uint64_t addr, const void* data, uint64_t strobe, size_t count);

  // 8-byte compare and swap; returns the value found
  uint64_t atomic_compare(uint64_t addr, uint64_t compare, uint64_t swap);

  // Ranges that answer reads, writes or both with an error response. An
  // AtomicCompare counts as a write. Errors never change the data.
  void add_error_range(uint64_t base, uint64_t size, bool reads = true, bool writes = true);
  void clear_error_ranges();
  bool is_error(uint64_t addr, size_t count = 8, bool write = false) const;

  size_t pages_touched() const { return pages_.size(); }
  void clear();

 private:
  using Page = std::array<uint8_t, kPageBytes>;

  const Page* find_page(uint64_t addr) const;
  Page& touch_page(uint64_t addr);

  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;

  struct Range {
    uint64_t base;
    uint64_t size;
    bool     reads;
    bool     writes;
  };
  std::vector<Range> errors_;
};

}  // namespace model
