// =============================================================================
// pt_shadow.h : TLB contents of directed tests and purge counts
// =============================================================================

#pragma once

#include <cstdint>
#include <functional>
#include <vector>

#include "pt_model.h"

namespace model {

// =============================================================================
// Cached leaf entry
// =============================================================================

enum class TlbArray : uint8_t { Itlb = 0, Dtlb = 1, L2 = 2 };

struct ShadowEntry {
  uint64_t base = 0;           // virtual address of the entry at its size
  unsigned shift = 12;         // entry size
  bool     virt = false;
  bool     vs_bare = false;
  bool     global = false;
  bool     frag = false;       // smaller than the translation it caches
  bool     gbig = false;       // G-stage leaf larger than the entry or than 2 MiB, or Bare
  uint8_t  ghash = 0;
  uint64_t gpa = 0;            // G-stage page holding the entry's guest page
  unsigned g_shift = 64;       // G-stage leaf, 64 without a G-stage
  uint16_t asid = 0;
  uint16_t vmid = 0;
  bool     maybe = false;      // the L2 may not hold it
};

// Removals of entries that the arrays may not hold are counted apart, so a
// counter is checked against a range
struct PurgeCount {
  uint64_t purged = 0;
  uint64_t overpurged = 0;
  uint64_t maybe_purged = 0;
  uint64_t maybe_overpurged = 0;

  PurgeCount& operator+=(const PurgeCount& other) {
    purged += other.purged;
    overpurged += other.overpurged;
    maybe_purged += other.maybe_purged;
    maybe_overpurged += other.maybe_overpurged;
    return *this;
  }
};

// Hash of the 2 MiB guest frame that holds gpa, as kept beside a V=1 entry
uint8_t guest_frame_hash(uint64_t gpa);

// The entry that a translation leaves in an L1 or in the L2
ShadowEntry shadow_entry(const WalkResult& walk, bool vs_bare, bool l2);

// =============================================================================
// Shadow of the ITLB, DTLB and L2 of every hart
// =============================================================================

// Follows the leaf entries that a directed test leaves in each array, from
// the answers it sees. Replacement is not modelled: a hart whose arrays may
// have evicted an entry is no longer exact, and its counts are not checked.
class TlbShadow {
 public:
  TlbShadow(Build build, unsigned num_harts);

  // A successful answer on a port (0 ITLB, 1 DTLB); an L1 hit leaves the L2
  // alone. A slower answer that an L1 entry already covered may have been a
  // replay that hit it, so its L2 entry is only possible.
  void note_answer(unsigned hart, int port, const WalkResult& walk, bool vs_bare, bool l1_hit);

  // One executed action on one hart: removes the covered entries and counts them.
  // The observer sees every entry of the hart with the executed action.
  using Observer = std::function<void(TlbArray, const ShadowEntry&, const Action&, bool removed)>;
  PurgeCount apply(unsigned hart, const Action& action, const Observer& observer = nullptr);

  // Every entry of the hart is gone (reset, offline flush)
  void clear(unsigned hart);
  void lose(unsigned hart) { exact_[hart] = false; }
  bool exact(unsigned hart) const { return exact_[hart]; }
  size_t entries(unsigned hart, TlbArray array) const;

 private:
  std::vector<ShadowEntry>& array(unsigned hart, TlbArray which) { return arrays_[hart * 3 + unsigned(which)]; }
  void check_capacity(unsigned hart);

  Build build_;
  std::vector<std::vector<ShadowEntry>> arrays_;
  std::vector<bool> exact_;
};

}  // namespace model
