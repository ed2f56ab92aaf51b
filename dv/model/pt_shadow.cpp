// =============================================================================
// pt_shadow.cpp : TLB contents of directed tests and purge counts
// =============================================================================

#include "pt_shadow.h"

#include <algorithm>

namespace model {

namespace {

constexpr unsigned kGigaShift = 30;
constexpr unsigned kMegaShift = 21;

constexpr size_t kItlbEntries = 32;
constexpr size_t kDtlbEntries = 48;
constexpr size_t kL2Ways = 8;
constexpr size_t kL2MidWays = 3;
constexpr size_t kL2Sets = 256;
constexpr size_t kL2SpSets = 64;

uint64_t size_of(unsigned shift) { return shift >= 64 ? ~uint64_t{0} : uint64_t{1} << shift; }

// Address bits that the TLB tag and the guest hash hold: VA[58:0] in HYP, VA[56:0] in NATIVE
uint64_t tag_mask(Build build) { return build == Build::Hyp ? (uint64_t{1} << 59) - 1 : (uint64_t{1} << 57) - 1; }

bool overlaps(const ShadowEntry& entry, uint64_t first, uint64_t last) {
  const uint64_t end = entry.base + (size_of(entry.shift) - 1);
  return entry.base <= last && first <= end;
}

// Same translation context, so that a fill replaces the entry
bool same_context(const ShadowEntry& a, const ShadowEntry& b) {
  return a.virt == b.virt && a.vs_bare == b.vs_bare && a.vmid == b.vmid && a.global == b.global &&
         (a.global || a.asid == b.asid);
}

bool scope_matches(const ShadowEntry& entry, const Action& action, bool any_vmid) {
  if (!action.scope_vs) return !entry.virt;
  return entry.virt && (any_vmid || entry.vmid == action.vmid);
}

}  // namespace

// =============================================================================
// Entries
// =============================================================================

uint8_t guest_frame_hash(uint64_t gpa) {
  const uint64_t frame = gpa >> kMegaShift;
  uint8_t hash = 0;
  for (unsigned nibble = 0; nibble < 10; ++nibble) hash ^= frame >> (4 * nibble) & 0xF;
  return hash;
}

ShadowEntry shadow_entry(const WalkResult& walk, bool vs_bare, bool l2) {
  ShadowEntry entry;
  entry.virt = walk.virt;
  entry.shift = walk.virt ? std::min(walk.page_shift, walk.g_page_shift) : walk.page_shift;
  entry.frag = walk.virt && walk.page_shift > entry.shift;
  if (l2 && entry.shift > kGigaShift) {
    entry.shift = kGigaShift;
    entry.frag = true;
  }
  entry.base = walk.vaddr & ~(size_of(entry.shift) - 1);
  entry.vs_bare = walk.virt && vs_bare;
  entry.global = walk.global || entry.vs_bare;
  entry.asid = entry.global ? 0 : walk.asid;
  entry.vmid = walk.virt ? walk.vmid : 0;
  // The hash names one 2 MiB guest frame, so an entry under a G-stage page
  // larger than itself or than 2 MiB goes with every GPA action
  entry.gbig = walk.virt && (walk.g_page_shift > entry.shift || walk.g_page_shift > kMegaShift);
  entry.ghash = walk.virt ? guest_frame_hash(walk.gpa) : 0;
  entry.g_shift = walk.virt ? walk.g_page_shift : 64;
  entry.gpa = entry.g_shift < 64 ? walk.gpa & ~(size_of(entry.g_shift) - 1) : 0;
  return entry;
}

// =============================================================================
// Shadow
// =============================================================================

TlbShadow::TlbShadow(Build build, unsigned num_harts)
    : build_(build), arrays_(num_harts * 3), exact_(num_harts, true) {}

size_t TlbShadow::entries(unsigned hart, TlbArray which) const { return arrays_[hart * 3 + unsigned(which)].size(); }

void TlbShadow::clear(unsigned hart) {
  for (unsigned which = 0; which < 3; ++which) arrays_[hart * 3 + which].clear();
}

void TlbShadow::note_answer(unsigned hart, int port, const WalkResult& walk, bool vs_bare, bool l1_hit) {
  if (walk.rsp.fault) return;
  if (walk.page_shift >= 64) {
    // A translation without any stage: whether it is cached is not specified
    exact_[hart] = false;
    return;
  }

  // The L1 fill takes the entry overlapping it and clears the others
  WalkResult tagged = walk;
  tagged.vaddr &= tag_mask(build_);
  const ShadowEntry l1 = shadow_entry(tagged, vs_bare, false);
  std::vector<ShadowEntry>& first = array(hart, port == 0 ? TlbArray::Itlb : TlbArray::Dtlb);
  const bool held = std::any_of(first.begin(), first.end(), [&](const ShadowEntry& entry) {
    return same_context(entry, l1) && overlaps(entry, tagged.vaddr, tagged.vaddr);
  });
  first.erase(std::remove_if(first.begin(), first.end(),
                             [&](const ShadowEntry& entry) {
                               return same_context(entry, l1) &&
                                      overlaps(entry, l1.base, l1.base + (size_of(l1.shift) - 1));
                             }),
              first.end());
  first.push_back(l1);

  // A miss leaves the translation in the L2, in place of an entry of the same page
  if (!l1_hit) {
    ShadowEntry l2 = shadow_entry(tagged, vs_bare, true);
    std::vector<ShadowEntry>& second = array(hart, TlbArray::L2);
    const auto same_page = [&](const ShadowEntry& entry) {
      return same_context(entry, l2) && entry.base == l2.base && entry.shift == l2.shift;
    };
    const auto existing = std::find_if(second.begin(), second.end(), same_page);
    l2.maybe = held && (existing == second.end() || existing->maybe);
    second.erase(std::remove_if(second.begin(), second.end(), same_page), second.end());
    second.push_back(l2);
  }
  check_capacity(hart);
}

void TlbShadow::check_capacity(unsigned hart) {
  if (array(hart, TlbArray::Itlb).size() > kItlbEntries || array(hart, TlbArray::Dtlb).size() > kDtlbEntries) {
    exact_[hart] = false;
  }
  std::vector<size_t> small(kL2Sets, 0);
  std::vector<size_t> mid(kL2SpSets, 0);
  std::vector<size_t> big(kL2SpSets, 0);
  for (const ShadowEntry& entry : array(hart, TlbArray::L2)) {
    if (entry.shift == 12) {
      if (++small[entry.base >> 12 & (kL2Sets - 1)] > kL2Ways) exact_[hart] = false;
    } else if (entry.shift == kMegaShift) {
      if (++mid[entry.base >> kMegaShift & (kL2SpSets - 1)] > kL2MidWays) exact_[hart] = false;
    } else {
      if (++big[entry.base >> kGigaShift & (kL2SpSets - 1)] > 1) exact_[hart] = false;
    }
  }
}

namespace {

struct Removal {
  bool removed = false;
  bool over = false;
};

// A range past the top of the tag wraps to page 0
bool overlaps_tag(const ShadowEntry& entry, uint64_t first, uint64_t last, uint64_t mask) {
  if (last <= mask) return overlaps(entry, first, last);
  return overlaps(entry, first, mask) || overlaps(entry, 0, last & mask);
}

// Whether one executed action removes an entry, and whether as an overpurge
Removal removal(const ShadowEntry& entry, const Action& action, bool l2, uint64_t mask) {
  Removal result;
  const uint64_t first = action.address & mask & ~uint64_t{0xFFF};
  const uint64_t last = first + uint64_t{action.pages} * 0x1000 - 1;
  switch (static_cast<SdKind>(action.kind)) {
    case SdKind::Addr: {
      // The L2 clears fragments from flops that hold no VMID or ASID
      const bool any_context = l2 && entry.frag;
      if (!scope_matches(entry, action, any_context)) break;
      if (action.use_asid && (entry.global || (!any_context && entry.asid != action.asid))) break;
      result.removed = entry.frag || overlaps_tag(entry, first, last, mask);
      result.over = entry.frag;
      break;
    }
    case SdKind::Asid:
      result.removed = scope_matches(entry, action, false) && !entry.global && entry.asid == action.asid;
      break;
    case SdKind::Gpa:
      result.removed = entry.virt && (action.every || l2 || entry.vmid == action.vmid) &&
                       (entry.gbig || entry.ghash == guest_frame_hash(first) || entry.ghash == guest_frame_hash(last & mask));
      result.over = result.removed;
      break;
    case SdKind::Vmid:
      result.removed = entry.virt && entry.vmid == action.vmid;
      break;
    case SdKind::All:
      result.removed = action.every || scope_matches(entry, action, false);
      break;
  }
  return result;
}

}  // namespace

PurgeCount TlbShadow::apply(unsigned hart, const Action& requested, const Observer& observer) {
  const Action action = executed_action(requested, build_);
  PurgeCount count;
  for (unsigned which = 0; which < 3; ++which) {
    const bool l2 = which == unsigned(TlbArray::L2);
    std::vector<ShadowEntry>& entries = arrays_[hart * 3 + which];
    std::vector<ShadowEntry> kept;
    for (const ShadowEntry& entry : entries) {
      const Removal result = removal(entry, action, l2, tag_mask(build_));
      if (observer) observer(TlbArray(which), entry, action, result.removed);
      if (!result.removed) {
        kept.push_back(entry);
        continue;
      }
      if (entry.maybe) {
        ++count.maybe_purged;
        count.maybe_overpurged += result.over;
        continue;
      }
      ++count.purged;
      count.overpurged += result.over;
    }
    entries.swap(kept);
  }
  return count;
}

}  // namespace model
