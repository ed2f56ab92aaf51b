// =============================================================================
// pt_builder.cpp : page-table builder on the sparse memory
// =============================================================================

#include "pt_builder.h"

#include <random>
#include <stdexcept>

namespace model {

// =============================================================================
// Modes
// =============================================================================

unsigned mode_levels(Mode mode) {
  switch (mode) {
    case Mode::Sv39:
    case Mode::Sv39x4:
      return 3;
    case Mode::Sv48:
    case Mode::Sv48x4:
      return 4;
    case Mode::Sv57:
    case Mode::Sv57x4:
      return 5;
    default:
      return 0;
  }
}

bool mode_is_guest(Mode mode) { return mode == Mode::Sv39x4 || mode == Mode::Sv48x4 || mode == Mode::Sv57x4; }

unsigned mode_addr_bits(Mode mode) {
  switch (mode) {
    case Mode::Sv39:   return 39;
    case Mode::Sv48:   return 48;
    case Mode::Sv57:   return 57;
    case Mode::Sv39x4: return 41;
    case Mode::Sv48x4: return 50;
    case Mode::Sv57x4: return 59;
    default:           return 64;
  }
}

uint64_t mode_field(Mode mode) {
  switch (mode) {
    case Mode::Sv39:
    case Mode::Sv39x4:
      return 8;
    case Mode::Sv48:
    case Mode::Sv48x4:
      return 9;
    case Mode::Sv57:
    case Mode::Sv57x4:
      return 10;
    default:
      return 0;
  }
}

// =============================================================================
// Spaces and tables
// =============================================================================

PtBuilder::PtBuilder(SparseMem& mem, uint64_t pool_base, uint64_t pool_size)
    : mem_(mem), pool_next_(pool_base), pool_end_(pool_base + pool_size) {}

uint64_t PtBuilder::alloc_pages(uint64_t count, uint64_t align_pages) {
  const uint64_t align = align_pages * SparseMem::kPageBytes;
  const uint64_t base = (pool_next_ + align - 1) / align * align;
  if (base + count * SparseMem::kPageBytes > pool_end_) {
    throw std::runtime_error("page-table pool exhausted");
  }
  pool_next_ = base + count * SparseMem::kPageBytes;
  for (uint64_t i = 0; i < count * SparseMem::kPageBytes; i += 8) {
    mem_.write64(base + i, 0);
  }
  return base;
}

uint64_t PtBuilder::new_table(Space& space, uint64_t pages) {
  const uint64_t host = alloc_pages(pages, pages);
  if (space.g_space < 0) {
    return host;
  }

  // Guest table pages are mapped one to one in the G-stage
  const uint64_t gpa = space.guest_next;
  space.guest_next += pages * SparseMem::kPageBytes;
  for (uint64_t i = 0; i < pages; ++i) {
    const uint64_t offset = i * SparseMem::kPageBytes;
    map(space.g_space, gpa + offset, host + offset, 0, PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D);
    space.guest_pages[(gpa + offset) >> 12] = (host + offset) >> 12;
  }
  return gpa;
}

int PtBuilder::new_space(Mode mode, int g_space, uint64_t guest_table_base) {
  if (g_space >= 0 && (mode_is_guest(mode) || !mode_is_guest(spaces_.at(g_space).mode))) {
    throw std::invalid_argument("a VS space needs a first-stage mode over a G-stage space");
  }
  const int id = static_cast<int>(spaces_.size());
  spaces_.emplace_back();
  spaces_[id].mode = mode;
  spaces_[id].g_space = g_space;
  spaces_[id].guest_next = guest_table_base & ~(SparseMem::kPageBytes - 1);

  // x4 roots are four pages, aligned to 16 KiB
  const uint64_t root = new_table(spaces_[id], mode_is_guest(mode) ? 4 : 1);
  spaces_[id].root = root;
  return id;
}

int PtBuilder::copy_guest_space(int space, int g_space) {
  const Space from = spaces_.at(space);
  if (from.g_space < 0 || !mode_is_guest(spaces_.at(g_space).mode)) {
    throw std::invalid_argument("a guest space is copied onto a G-stage space");
  }
  const int id = static_cast<int>(spaces_.size());
  spaces_.emplace_back();
  spaces_[id].mode = from.mode;
  spaces_[id].root = from.root;
  spaces_[id].g_space = g_space;
  spaces_[id].guest_next = from.guest_next;

  // The copies are fresh pages, so their writes are not journaled
  for (const auto& [guest_page, host_page] : from.guest_pages) {
    const uint64_t host = alloc_pages(1);
    for (uint64_t offset = 0; offset < SparseMem::kPageBytes; offset += 8) {
      mem_.write64(host + offset, mem_.read64((host_page << 12) + offset));
    }
    map(g_space, guest_page << 12, host, 0, PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D);
    spaces_[id].guest_pages[guest_page] = host >> 12;
  }
  return id;
}

Mode PtBuilder::mode(int space) const { return spaces_.at(space).mode; }

uint64_t PtBuilder::root(int space) const { return spaces_.at(space).root; }

uint64_t PtBuilder::satp(int space, uint16_t asid) const {
  const Space& s = spaces_.at(space);
  return mode_field(s.mode) << 60 | uint64_t{asid} << 44 | (s.root >> 12);
}

uint64_t PtBuilder::hgatp(int space, uint16_t vmid) const {
  const Space& s = spaces_.at(space);
  return mode_field(s.mode) << 60 | uint64_t{vmid & 0x3FFFu} << 44 | (s.root >> 12);
}

uint64_t PtBuilder::host_addr(const Space& space, uint64_t addr) const {
  if (space.g_space < 0) {
    return addr;
  }
  auto it = space.guest_pages.find(addr >> 12);
  if (it == space.guest_pages.end()) {
    throw std::runtime_error("guest table page not made by this builder");
  }
  return it->second << 12 | (addr & 0xFFF);
}

unsigned PtBuilder::top_index_bits(Mode mode) const { return mode_is_guest(mode) ? 11 : 9; }

uint64_t PtBuilder::index(Mode mode, uint64_t va, int level) const {
  const unsigned bits = level == static_cast<int>(mode_levels(mode)) - 1 ? top_index_bits(mode) : 9;
  return va >> level_shift(level) & ((uint64_t{1} << bits) - 1);
}

PtBuilder::Location PtBuilder::walk_to(int space, uint64_t va, int level, bool create) {
  const Mode mode = spaces_.at(space).mode;
  const int levels = static_cast<int>(mode_levels(mode));
  if (level < 0 || level >= levels) {
    throw std::invalid_argument("level outside the mode");
  }

  uint64_t table = spaces_[space].root;
  for (int lvl = levels - 1; lvl > level; --lvl) {
    const uint64_t own = table + index(mode, va, lvl) * 8;
    const uint64_t host = host_addr(spaces_[space], own);
    const uint64_t pte = mem_.read64(host);
    if ((pte & PTE_V) && !(pte & (PTE_R | PTE_W | PTE_X))) {
      table = pte_phys(pte);
      continue;
    }
    if (!create) {
      return Location{};
    }
    const uint64_t next = new_table(spaces_[space], 1);
    write_pte_at(host, pte_make(next, PTE_V));
    table = next;
  }

  const uint64_t own = table + index(mode, va, level) * 8;
  return Location{host_addr(spaces_[space], own), own};
}

// =============================================================================
// PTE writes
// =============================================================================

void PtBuilder::write_pte_at(uint64_t pa, uint64_t value) {
  journal_.push_back(PteWrite{pa, mem_.read64(pa), value});
  mem_.write64(pa, value);
}

std::vector<PteWrite> PtBuilder::take_journal() {
  std::vector<PteWrite> out;
  out.swap(journal_);
  return out;
}

uint64_t PtBuilder::map(int space, uint64_t va, uint64_t pa, int level, uint64_t flags) {
  return set_pte(space, va, level, pte_make(pa, flags));
}

uint64_t PtBuilder::set_pte(int space, uint64_t va, int level, uint64_t value) {
  const Location where = walk_to(space, va, level, true);
  write_pte_at(where.host, value);
  return where.host;
}

uint64_t PtBuilder::unmap(int space, uint64_t va, int level) {
  const Location where = walk_to(space, va, level, false);
  if (where.host != 0) {
    write_pte_at(where.host, 0);
  }
  return where.host;
}

uint64_t PtBuilder::pte_addr(int space, uint64_t va, int level) const {
  return const_cast<PtBuilder*>(this)->walk_to(space, va, level, false).host;
}

uint64_t PtBuilder::pte_guest_addr(int space, uint64_t va, int level) const {
  return const_cast<PtBuilder*>(this)->walk_to(space, va, level, false).own;
}

uint64_t PtBuilder::read_pte(int space, uint64_t va, int level) const {
  const uint64_t addr = pte_addr(space, va, level);
  return addr ? mem_.read64(addr) : 0;
}

// =============================================================================
// Random tables
// =============================================================================

std::vector<RandomProbe> PtBuilder::random_fill(int space, uint64_t seed, const RandomFill& fill) {
  std::mt19937_64 rng(seed);
  auto draw = [&rng](uint64_t range) { return range ? rng() % range : 0; };
  auto percent = [&](int chance) { return static_cast<int>(draw(100)) < chance; };

  const bool guest = mode_is_guest(mode(space));
  const int max_level = std::min(fill.max_level, static_cast<int>(mode_levels(mode(space))) - 1);
  static const uint64_t kPerms[] = {PTE_R, PTE_R | PTE_W, PTE_R | PTE_X, PTE_R | PTE_W | PTE_X, PTE_X};

  std::vector<RandomProbe> probes;
  for (int i = 0; i < fill.mappings; ++i) {
    // Leaf size, mostly 4 KiB
    int level = 0;
    if (max_level > 0 && percent(40)) {
      level = 1 + static_cast<int>(draw(static_cast<uint64_t>(max_level)));
    }
    const uint64_t size = uint64_t{1} << level_shift(level);
    const uint64_t va = fill.va_base + draw(fill.va_span / size) * size;
    uint64_t pa = fill.pa_base + draw(fill.pa_span / size) * size;

    uint64_t flags = PTE_V | PTE_A | PTE_D | kPerms[draw(5)];
    if (guest || percent(fill.user_percent)) {
      flags |= PTE_U;
    }
    if (!guest && percent(10)) {
      flags |= PTE_G;
    }
    if (fill.clear_ad) {
      if (percent(20)) {
        flags &= ~PTE_A;
      }
      if (percent(30)) {
        flags &= ~PTE_D;
      }
    }

    // Faulting encodings
    bool pointer_at_last = false;
    if (percent(fill.bad_percent)) {
      switch (draw(7)) {
        case 0:
          flags &= ~PTE_V;
          break;
        case 1:
          flags = (flags & ~(PTE_R | PTE_X)) | PTE_W;
          break;
        case 2:
          flags |= uint64_t{1} << (54 + draw(10));
          break;
        case 3:
          if (level > 0) {
            pa += SparseMem::kPageBytes << draw(static_cast<uint64_t>(9 * level));
          } else {
            flags &= ~PTE_V;
          }
          break;
        case 4:
          flags ^= PTE_U;
          break;
        case 5:
          if (level == 0) {
            pointer_at_last = true;
          } else {
            flags &= ~PTE_A;
          }
          break;
        default:
          flags &= ~(PTE_A | PTE_D);
          break;
      }
    }

    if (pointer_at_last) {
      set_pte(space, va, 0, pte_make(pa, PTE_V));
    } else {
      map(space, va, pa, level, flags);
    }
    probes.push_back(RandomProbe{va + (draw(size) & ~uint64_t{7}), level});

    if (percent(25)) {
      probes.push_back(RandomProbe{fill.va_base + (draw(fill.va_span) & ~uint64_t{7}), -1});
    }
  }
  return probes;
}

}  // namespace model
