// =============================================================================
// pt_builder.h : page-table builder on the sparse memory
// =============================================================================

#pragma once

#include <cstdint>
#include <unordered_map>
#include <vector>

#include "sparse_mem.h"

namespace model {

// =============================================================================
// PTE format
// =============================================================================

constexpr uint64_t PTE_V = uint64_t{1} << 0;
constexpr uint64_t PTE_R = uint64_t{1} << 1;
constexpr uint64_t PTE_W = uint64_t{1} << 2;
constexpr uint64_t PTE_X = uint64_t{1} << 3;
constexpr uint64_t PTE_U = uint64_t{1} << 4;
constexpr uint64_t PTE_G = uint64_t{1} << 5;
constexpr uint64_t PTE_A = uint64_t{1} << 6;
constexpr uint64_t PTE_D = uint64_t{1} << 7;

constexpr unsigned PTE_PPN_SHIFT = 10;
constexpr uint64_t PTE_PPN_MASK  = ((uint64_t{1} << 44) - 1) << PTE_PPN_SHIFT;
constexpr uint64_t PTE_RSVD_MASK = ~uint64_t{0} << 54;

// Common leaf permission sets, A and D set
constexpr uint64_t PTE_LEAF_RW  = PTE_V | PTE_R | PTE_W | PTE_A | PTE_D;
constexpr uint64_t PTE_LEAF_RX  = PTE_V | PTE_R | PTE_X | PTE_A | PTE_D;
constexpr uint64_t PTE_LEAF_RWX = PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D;

constexpr uint64_t pte_make(uint64_t phys, uint64_t flags) {
  return ((phys >> 12) << PTE_PPN_SHIFT & PTE_PPN_MASK) | flags;
}

constexpr uint64_t pte_phys(uint64_t pte) { return (pte & PTE_PPN_MASK) >> PTE_PPN_SHIFT << 12; }

// =============================================================================
// Translation modes
// =============================================================================

enum class Mode : uint8_t { Bare, Sv39, Sv48, Sv57, Sv39x4, Sv48x4, Sv57x4 };

unsigned mode_levels(Mode mode);
bool mode_is_guest(Mode mode);

// Bits of the virtual (or guest physical) address the mode translates
unsigned mode_addr_bits(Mode mode);

// MODE field of satp, vsatp (first-stage modes) and hgatp (x4 modes)
uint64_t mode_field(Mode mode);

constexpr unsigned level_shift(int level) { return 12 + 9 * static_cast<unsigned>(level); }

// One software write of a PTE, old and new value
struct PteWrite {
  uint64_t addr = 0;
  uint64_t old_value = 0;
  uint64_t new_value = 0;
};

// =============================================================================
// Random tables
// =============================================================================

struct RandomFill {
  int      mappings = 64;
  uint64_t va_base = 0;                      // canonical start of the mapped window
  uint64_t va_span = uint64_t{1} << 32;
  uint64_t pa_base = uint64_t{1} << 40;      // leaf targets
  uint64_t pa_span = uint64_t{1} << 32;
  int      max_level = 2;                    // largest leaf level used
  int      bad_percent = 20;                 // leaves given a faulting encoding
  int      user_percent = 50;
  bool     clear_ad = false;                 // also draw clean and unaccessed leaves
};

// A probe address drawn by random_fill, with the level the leaf was placed at
struct RandomProbe {
  uint64_t va = 0;
  int      level = -1;                       // -1 for an address left unmapped
};

// =============================================================================
// Builder
// =============================================================================

// Tables are built in address spaces. A first-stage or G-stage space keeps
// its tables in host memory. A VS-stage space keeps them in guest memory, at
// guest physical addresses mapped 4 KiB, readable, writable and U, in its
// G-stage space. Every PTE write is kept in a journal for the model.
class PtBuilder {
 public:
  PtBuilder(SparseMem& mem, uint64_t pool_base, uint64_t pool_size);

  // Zeroed host pages from the pool
  uint64_t alloc_pages(uint64_t count, uint64_t align_pages = 1);

  int new_space(Mode mode, int g_space = -1, uint64_t guest_table_base = uint64_t{1} << 30);
  Mode mode(int space) const;
  uint64_t root(int space) const;     // physical, or guest physical for VS

  // A VS space whose table pages are copied to new host pages, mapped at the same
  // guest physical addresses in another G-stage space. Every PTE keeps its value.
  int copy_guest_space(int space, int g_space);

  uint64_t satp(int space, uint16_t asid) const;
  uint64_t hgatp(int space, uint16_t vmid) const;

  // Leaf at level (0 for 4 KiB) with the given flags; returns the PTE's physical address.
  // Missing tables are created, and a leaf or invalid PTE on the path is replaced by a
  // pointer.
  uint64_t map(int space, uint64_t va, uint64_t pa, int level, uint64_t flags);
  uint64_t unmap(int space, uint64_t va, int level);
  uint64_t set_pte(int space, uint64_t va, int level, uint64_t value);

  // Existing PTE of va at level, 0 when the path is missing
  uint64_t pte_addr(int space, uint64_t va, int level) const;
  uint64_t pte_guest_addr(int space, uint64_t va, int level) const;
  uint64_t read_pte(int space, uint64_t va, int level) const;

  void write_pte_at(uint64_t pa, uint64_t value);
  std::vector<PteWrite> take_journal();
  const std::vector<PteWrite>& journal() const { return journal_; }

  // Random mappings for fault tests; the probes cover mapped and unmapped pages
  std::vector<RandomProbe> random_fill(int space, uint64_t seed, const RandomFill& fill);

  SparseMem& memory() { return mem_; }

 private:
  struct Space {
    Mode     mode = Mode::Bare;
    uint64_t root = 0;
    int      g_space = -1;
    uint64_t guest_next = 0;
    std::unordered_map<uint64_t, uint64_t> guest_pages;
  };

  uint64_t new_table(Space& space, uint64_t pages);
  uint64_t host_addr(const Space& space, uint64_t addr) const;
  unsigned top_index_bits(Mode mode) const;
  uint64_t index(Mode mode, uint64_t va, int level) const;
  struct Location {
    uint64_t host = 0;
    uint64_t own = 0;                 // in the space's own addresses
  };
  Location walk_to(int space, uint64_t va, int level, bool create);

  SparseMem& mem_;
  uint64_t pool_next_;
  uint64_t pool_end_;
  std::vector<Space> spaces_;
  std::vector<PteWrite> journal_;
};

}  // namespace model
