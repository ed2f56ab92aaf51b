// =============================================================================
// sparse_mem.cpp : sparse 56-bit physical memory
// =============================================================================

#include "sparse_mem.h"

#include <cstring>

namespace model {

const SparseMem::Page* SparseMem::find_page(uint64_t addr) const {
  auto it = pages_.find((addr & kAddrMask) / kPageBytes);
  return it == pages_.end() ? nullptr : it->second.get();
}

SparseMem::Page& SparseMem::touch_page(uint64_t addr) {
  auto& slot = pages_[(addr & kAddrMask) / kPageBytes];
  if (!slot) {
    slot = std::make_unique<Page>();
    slot->fill(0);
  }
  return *slot;
}

uint8_t SparseMem::read8(uint64_t addr) const {
  const Page* page = find_page(addr);
  return page ? (*page)[addr % kPageBytes] : 0;
}

void SparseMem::write8(uint64_t addr, uint8_t value) { touch_page(addr)[addr % kPageBytes] = value; }

void SparseMem::read_bytes(uint64_t addr, void* data, size_t count) const {
  auto* out = static_cast<uint8_t*>(data);
  for (size_t i = 0; i < count; ++i) {
    out[i] = read8(addr + i);
  }
}

void SparseMem::write_bytes(uint64_t addr, const void* data, size_t count) {
  const auto* in = static_cast<const uint8_t*>(data);
  for (size_t i = 0; i < count; ++i) {
    write8(addr + i, in[i]);
  }
}

void SparseMem::write_strobed(uint64_t addr, const void* data, uint64_t strobe, size_t count) {
  const auto* in = static_cast<const uint8_t*>(data);
  for (size_t i = 0; i < count && i < 64; ++i) {
    if (strobe >> i & 1) {
      write8(addr + i, in[i]);
    }
  }
}

uint64_t SparseMem::read64(uint64_t addr) const {
  uint64_t value = 0;
  for (unsigned i = 0; i < 8; ++i) {
    value |= uint64_t{read8(addr + i)} << (8 * i);
  }
  return value;
}

void SparseMem::write64(uint64_t addr, uint64_t value) {
  for (unsigned i = 0; i < 8; ++i) {
    write8(addr + i, static_cast<uint8_t>(value >> (8 * i)));
  }
}

Word128 SparseMem::read128(uint64_t addr) const { return Word128{read64(addr), read64(addr + 8)}; }

void SparseMem::write128(uint64_t addr, const Word128& value) {
  write64(addr, value.lo);
  write64(addr + 8, value.hi);
}

uint64_t SparseMem::atomic_compare(uint64_t addr, uint64_t compare, uint64_t swap) {
  const uint64_t old = read64(addr);
  if (old == compare) {
    write64(addr, swap);
  }
  return old;
}

// =============================================================================
// Error ranges
// =============================================================================

void SparseMem::add_error_range(uint64_t base, uint64_t size, bool reads, bool writes) {
  errors_.push_back(Range{base & kAddrMask, size, reads, writes});
}

void SparseMem::clear_error_ranges() { errors_.clear(); }

bool SparseMem::is_error(uint64_t addr, size_t count, bool write) const {
  const uint64_t first = addr & kAddrMask;
  for (const Range& range : errors_) {
    if (!(write ? range.writes : range.reads)) {
      continue;
    }
    if (first < range.base + range.size && range.base < first + count) {
      return true;
    }
  }
  return false;
}

void SparseMem::clear() {
  pages_.clear();
  errors_.clear();
}

}  // namespace model
