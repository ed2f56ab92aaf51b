// =============================================================================
// pt_scoreboard.cpp : acceptable answers and shootdown coverage
// =============================================================================

#include <cstdio>

#include "pt_model.h"

namespace model {

namespace {

using u128 = unsigned __int128;

bool ranges_overlap(uint64_t base_a, unsigned shift_a, uint64_t base_b, uint64_t bytes_b) {
  const u128 size_a = shift_a >= 64 ? (u128{1} << 64) : (u128{1} << shift_a);
  const u128 start_a = shift_a >= 64 ? 0 : (base_a & ~(static_cast<uint64_t>(size_a) - 1));
  const u128 start_b = base_b;
  return start_a < start_b + bytes_b && start_b < start_a + size_a;
}

uint64_t get_bits(const uint8_t* bytes, unsigned low, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    const unsigned bit = low + i;
    value |= uint64_t{(bytes[bit / 8] >> (bit % 8)) & 1u} << i;
  }
  return value;
}

void put_bits(uint8_t* bytes, unsigned low, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; ++i) {
    const unsigned bit = low + i;
    const uint8_t mask = static_cast<uint8_t>(1u << (bit % 8));
    if (value >> i & 1) {
      bytes[bit / 8] |= mask;
    } else {
      bytes[bit / 8] &= static_cast<uint8_t>(~mask);
    }
  }
}

uint16_t asid_of(uint64_t satp) { return static_cast<uint16_t>(satp >> 44); }
uint16_t vmid_of(uint64_t hgatp) { return static_cast<uint16_t>(hgatp >> 44 & 0x3FFF); }

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

// =============================================================================
// Actions
// =============================================================================

void encode_action(const Action& action, uint8_t bytes[16]) {
  for (unsigned i = 0; i < 16; ++i) {
    bytes[i] = 0;
  }
  put_bits(bytes, 0, 3, action.kind);
  put_bits(bytes, 3, 1, action.scope_vs);
  put_bits(bytes, 4, 1, action.use_asid);
  put_bits(bytes, 5, 1, action.every);
  put_bits(bytes, 16, 10, action.pages);
  put_bits(bytes, 32, 16, action.asid);
  put_bits(bytes, 48, 14, action.vmid);
  put_bits(bytes, 64, 64, action.address);
}

Action decode_action(const uint8_t bytes[16]) {
  Action action;
  action.kind = static_cast<uint8_t>(get_bits(bytes, 0, 3));
  action.scope_vs = get_bits(bytes, 3, 1) != 0;
  action.use_asid = get_bits(bytes, 4, 1) != 0;
  action.every = get_bits(bytes, 5, 1) != 0;
  action.pages = static_cast<uint16_t>(get_bits(bytes, 16, 10));
  action.asid = static_cast<uint16_t>(get_bits(bytes, 32, 16));
  action.vmid = static_cast<uint16_t>(get_bits(bytes, 48, 14));
  action.address = get_bits(bytes, 64, 64);
  return action;
}

void write_payload(SparseMem& mem, uint64_t base, const std::vector<Action>& actions) {
  for (size_t i = 0; i < actions.size(); ++i) {
    uint8_t bytes[16];
    encode_action(actions[i], bytes);
    mem.write_bytes(base + 16 * i, bytes, sizeof bytes);
  }
}

std::vector<Action> read_payload(const SparseMem& mem, uint64_t base, unsigned count) {
  std::vector<Action> actions;
  for (unsigned i = 0; i < count; ++i) {
    uint8_t bytes[16];
    mem.read_bytes(base + 16 * i, bytes, sizeof bytes);
    actions.push_back(decode_action(bytes));
  }
  return actions;
}

bool action_malformed(const Action& action, Build build) {
  const auto kind = static_cast<SdKind>(action.kind);
  if (action.kind > 4) {
    return true;
  }
  if ((kind == SdKind::Addr || kind == SdKind::Gpa) && (action.pages == 0 || action.pages > SD_MAX_PAGES)) {
    return true;
  }
  if (build == Build::Native && (kind == SdKind::Gpa || kind == SdKind::Vmid || action.scope_vs)) {
    return true;
  }
  return false;
}

Action executed_action(const Action& action, Build build) {
  if (!action_malformed(action, build)) {
    return action;
  }
  Action all;
  all.kind = static_cast<uint8_t>(SdKind::All);
  all.every = true;
  return all;
}

bool target_bit(const TargetMask& mask, unsigned target) {
  return target < SD_TARGETS && (mask[target / 64] >> (target % 64) & 1);
}

void set_target(TargetMask& mask, unsigned target) {
  if (target < SD_TARGETS) {
    mask[target / 64] |= uint64_t{1} << (target % 64);
  }
}

uint8_t status_of(const uint8_t vector[32], unsigned target) {
  return static_cast<uint8_t>(vector[target / 4] >> (2 * (target % 4)) & 3);
}

uint8_t doorbell_refusal(const SdRequest& request, unsigned num_harts, unsigned cluster_id,
                         unsigned slots_in_use) {
  if (request.actions.empty() || request.actions.size() > SD_MAX_ACTIONS) {
    return 2;
  }
  for (unsigned hart = num_harts; hart < SD_CLUSTER_HARTS; ++hart) {
    if (target_bit(request.targets, SD_CLUSTER_HARTS * cluster_id + hart)) {
      return 3;
    }
  }
  return slots_in_use >= 32 ? 1 : 0;
}

// =============================================================================
// Coverage rules
// =============================================================================

namespace {

bool scope_matches(const Action& action, const WalkResult& entry) {
  if (action.scope_vs) {
    return entry.virt && entry.vmid == action.vmid;
  }
  return !entry.virt;
}

// Page compares take the address bits of the TLB tag, and a range past its
// highest page goes on at page 0
uint64_t tag_mask(Build build) { return build == Build::Hyp ? (uint64_t{1} << 59) - 1 : (uint64_t{1} << 57) - 1; }

bool tag_ranges_overlap(uint64_t base_a, unsigned shift_a, uint64_t base_b, uint64_t bytes_b, uint64_t mask) {
  const uint64_t a = base_a & mask;
  const uint64_t b = base_b & mask;
  const uint64_t to_top = mask - b + 1;
  if (bytes_b <= to_top) {
    return ranges_overlap(a, shift_a, b, bytes_b);
  }
  return ranges_overlap(a, shift_a, b, to_top) || ranges_overlap(a, shift_a, 0, bytes_b - to_top);
}

// A TLB entry made from this translation is covered by the action
bool tlb_covered(const Action& action, const WalkResult& entry, uint64_t mask) {
  switch (static_cast<SdKind>(action.kind)) {
    case SdKind::Addr:
      if (!scope_matches(action, entry)) {
        return false;
      }
      if (action.use_asid && (entry.global || entry.asid != action.asid)) {
        return false;
      }
      return tag_ranges_overlap(entry.vaddr, entry.page_shift, action.address & ~uint64_t{0xFFF},
                                uint64_t{action.pages} << 12, mask);
    case SdKind::Asid:
      return scope_matches(action, entry) && !entry.global && entry.asid == action.asid;
    case SdKind::Gpa: {
      if (!entry.virt || (!action.every && entry.vmid != action.vmid)) {
        return false;
      }

      // Without a G-stage the entry's own guest range stands for its G-stage page
      const unsigned shift = entry.g_page_shift >= 64 ? entry.page_shift : entry.g_page_shift;
      return tag_ranges_overlap(entry.gpa, shift, action.address & ~uint64_t{0xFFF},
                                uint64_t{action.pages} << 12, mask);
    }
    case SdKind::Vmid:
      return entry.virt && entry.vmid == action.vmid;
    case SdKind::All:
      return action.every || scope_matches(action, entry);
  }
  return false;
}

// Roles of the first PTE whose old value the stale answer needs
enum class Role : uint8_t { Leaf, FirstPointer, GPointer, GTableLeaf };

Role role_of(const WalkStep& step) {
  const bool pointer = (step.value & PTE_V) && !(step.value & (PTE_R | PTE_W | PTE_X));
  if (step.stage == Stage::First) {
    return pointer ? Role::FirstPointer : Role::Leaf;
  }
  if (pointer) {
    return Role::GPointer;
  }
  return step.table < 0 ? Role::Leaf : Role::GTableLeaf;
}

// A TLB or walk cache can hold the PTE; anything else only a walk in flight
bool cacheable(const WalkStep& step) {
  const uint64_t pte = step.value;
  if ((pte & PTE_RSVD_MASK) || !(pte & PTE_V) || ((pte & PTE_W) && !(pte & PTE_R))) {
    return false;
  }
  if (!(pte & (PTE_R | PTE_W | PTE_X))) {
    return step.level > 0 && !(pte & (PTE_D | PTE_A | PTE_U));
  }
  const uint64_t size = uint64_t{1} << level_shift(step.level);
  if ((pte_phys(pte) & (size - 1)) || !(pte & PTE_A)) {
    return false;
  }
  return step.stage == Stage::First || (pte & PTE_U);
}

// A TLB entry can give the answer: a translation of a paged stage, or the
// page fault of a cacheable first-stage leaf's permissions. A store to a
// writable clean page is walked again, so an entry never gives that fault.
bool entry_answer(const XlateReq& req, const WalkResult& walk) {
  if (!walk.rsp.fault) {
    return walk.page_shift < 64;
  }
  const uint8_t cause = walk.rsp.cause;
  if ((cause != EXC_INST_PAGE && cause != EXC_LOAD_PAGE && cause != EXC_STORE_PAGE) || walk.steps.empty()) {
    return false;
  }
  const WalkStep& last = walk.steps.back();
  if (last.stage != Stage::First || !(last.value & (PTE_R | PTE_W | PTE_X)) || !cacheable(last)) {
    return false;
  }
  return req.access != Access::Store || !(last.value & PTE_W) || (last.value & PTE_D);
}

// The walk-cache entry that holds the old value is covered by the action
bool walk_cache_covered(const Action& action, Role role, const WalkResult& entry) {
  const auto kind = static_cast<SdKind>(action.kind);
  if (kind == SdKind::Vmid) {
    return entry.virt && entry.vmid == action.vmid;
  }
  if (kind == SdKind::All && action.every) {
    return true;
  }
  switch (role) {
    case Role::FirstPointer:
      if (kind == SdKind::Asid) {
        return scope_matches(action, entry) && !entry.global && entry.asid == action.asid;
      }
      return kind == SdKind::All && scope_matches(action, entry);
    case Role::GTableLeaf:
      // A GPA action removes every nested entry of its VMID, whatever its range
      return kind == SdKind::Gpa && entry.virt && (action.every || entry.vmid == action.vmid);
    default:
      return false;
  }
}

}  // namespace

// =============================================================================
// Software events
// =============================================================================

const PtModel::Overlay::Entry* PtModel::Overlay::find(uint64_t addr) const {
  auto it = entries.find(addr);
  return it == entries.end() ? nullptr : &it->second;
}

void PtModel::note_table_change(const std::vector<PteWrite>& writes, bool walks_idle) {
  if (writes.empty()) {
    return;
  }
  Diff diff;
  diff.writes = writes;
  diff.stamp = ++stamp_;
  diff.walks_idle = walks_idle;
  diffs_.push_back(std::move(diff));
}

void PtModel::note_online(uint32_t online_mask) {
  const uint64_t stamp = ++stamp_;
  for (unsigned hart = 0; hart < num_harts_; ++hart) {
    const bool was = online_ >> hart & 1;
    const bool now = online_mask >> hart & 1;
    if (was == now) {
      continue;
    }
    online_change_stamp_[hart] = stamp;
    if (!now) {
      offline_since_[hart] = stamp;
    } else {
      offline_periods_[hart].push_back(OfflinePeriod{offline_since_[hart], stamp});
    }
  }
  online_ = online_mask;
}

void PtModel::note_reset() {
  diffs_.clear();
  requests_.clear();
  reuses_.clear();
  horizon_ = 0;
  next_seq_ = 1;
  ++stamp_;
  online_ = num_harts_ >= 32 ? ~uint32_t{0} : (uint32_t{1} << num_harts_) - 1;
  for (unsigned hart = 0; hart < num_harts_; ++hart) {
    online_change_stamp_[hart] = stamp_;
    offline_periods_[hart].clear();
  }
}

void PtModel::note_context_reuse(Register reg, uint64_t old_value, uint64_t new_value, uint16_t vmid) {
  if (old_value == new_value) {
    return;
  }
  Reuse reuse;
  reuse.reg = reg;
  reuse.old_value = old_value;
  reuse.new_value = new_value;
  reuse.vmid = vmid;
  reuse.stamp = ++stamp_;
  reuses_.push_back(reuse);
}

bool PtModel::hart_flushed_after(unsigned hart, uint64_t stamp, uint64_t accept_stamp) const {
  for (const OfflinePeriod& period : offline_periods_[hart]) {
    if (period.offline_stamp > stamp && period.online_stamp <= accept_stamp) {
      return true;
    }
  }
  return false;
}

bool PtModel::local_target(const Request& request, unsigned hart) const {
  return target_bit(request.request.targets, SD_CLUSTER_HARTS * cluster_id_ + hart);
}

bool PtModel::any_local_target(const Request& request) const {
  for (unsigned hart = 0; hart < SD_CLUSTER_HARTS; ++hart) {
    if (local_target(request, hart)) {
      return true;
    }
  }
  return false;
}

// =============================================================================
// Responses
// =============================================================================

// A request covers the hart's TLBs when the hart applied a covering action,
// or was skipped, so its TLBs were empty
bool PtModel::tlb_cleared_by(const Request& request, unsigned hart, const WalkResult& stale) const {
  if (!local_target(request, hart)) {
    return false;
  }
  const uint8_t status = request.status[SD_CLUSTER_HARTS * cluster_id_ + hart];
  if (status == ST_SKIPPED) {
    return true;
  }
  if (status != ST_DONE) {
    return false;
  }
  for (const Action& action : request.executed) {
    if (tlb_covered(action, stale, tag_mask(build_))) {
      return true;
    }
  }
  return false;
}

bool PtModel::stale_covered(unsigned hart, const WalkResult& stale, const WalkStep& step, size_t diff,
                            uint64_t accept_stamp) const {
  const Role role = role_of(step);
  if (role == Role::Leaf) {
    if (hart_flushed_after(hart, diffs_[diff].stamp, accept_stamp)) {
      return true;
    }
    for (const Request& request : requests_) {
      if (request.completed && request.diff_count > diff && tlb_cleared_by(request, hart, stale)) {
        return true;
      }
    }
    return false;
  }

  // The walk-cache entry must be gone, and the hart's TLBs cleared by the same
  // request or by a later one
  return cache_and_tlb_cleared(
      hart, stale, accept_stamp, [diff](const Request& request) { return request.diff_count > diff; },
      [&](const Action& action) { return walk_cache_covered(action, role, stale); });
}

// A completed request that starts late enough removed the walk-cache entry,
// and it or a later request cleared the hart's TLBs
bool PtModel::cache_and_tlb_cleared(unsigned hart, const WalkResult& stale, uint64_t accept_stamp,
                                    const std::function<bool(const Request&)>& late_enough,
                                    const std::function<bool(const Action&)>& removes_cache_entry) const {
  for (const Request& cache_clear : requests_) {
    if (!cache_clear.completed || !late_enough(cache_clear) || !any_local_target(cache_clear)) {
      continue;
    }
    bool covered = false;
    for (const Action& action : cache_clear.executed) {
      covered = covered || removes_cache_entry(action);
    }
    if (!covered) {
      continue;
    }
    if (tlb_cleared_by(cache_clear, hart, stale) ||
        hart_flushed_after(hart, cache_clear.complete_stamp, accept_stamp)) {
      return true;
    }
    for (const Request& later : requests_) {
      if (later.completed && later.issue_stamp > cache_clear.complete_stamp && tlb_cleared_by(later, hart, stale)) {
        return true;
      }
    }
  }
  return false;
}

// =============================================================================
// Reused ASID and VMID
// =============================================================================

// The request holds the new value of the reuse; older is its context with the old value
bool PtModel::reuse_applies(const Reuse& reuse, const HartCtx& ctx, const XlateReq& req, HartCtx& older) const {
  const bool virt = build_ == Build::Hyp && req.virt;
  older = ctx;
  switch (reuse.reg) {
    case Register::Satp:
      if (virt || ctx.satp != reuse.new_value) {
        return false;
      }
      older.satp = reuse.old_value;
      return true;
    case Register::Vsatp:
      if (!virt || ctx.vsatp != reuse.new_value || (ctx.hgatp >> 44 & 0x3FFF) != reuse.vmid) {
        return false;
      }
      older.vsatp = reuse.old_value;
      return true;
    case Register::Hgatp:
      if (!virt || ctx.hgatp != reuse.new_value) {
        return false;
      }
      older.hgatp = reuse.old_value;
      return true;
  }
  return false;
}

// A request issued after the reuse removed the tag's walk-cache entries and the
// hart's TLB entries of the old translation, or a later request did the latter
bool PtModel::reuse_covered(unsigned hart, const Reuse& reuse, const WalkResult& stale,
                            uint64_t accept_stamp) const {
  const Role role = reuse.reg == Register::Hgatp ? Role::GPointer : Role::FirstPointer;
  return cache_and_tlb_cleared(
      hart, stale, accept_stamp, [&reuse](const Request& request) { return request.issue_stamp > reuse.stamp; },
      [&](const Action& action) { return walk_cache_covered(action, role, stale); });
}

// Walk caches record the mode of their stage, so across a reuse that changes
// the paged mode only TLB entries of the earlier mode answer. An entry filled
// with satp or vsatp Bare is never used under a paged mode, nor the reverse.
bool PtModel::earlier_mode_answer(const std::vector<size_t>& reuses, const XlateReq& req,
                                  const WalkResult& old) const {
  for (size_t k : reuses) {
    const Reuse& reuse = reuses_[k];
    if (reuse.reg == Register::Hgatp) {
      if (g_stage_mode(reuse.old_value, hyp_sv57) == g_stage_mode(reuse.new_value, hyp_sv57)) {
        continue;
      }
    } else {
      const Mode before = first_stage_mode(reuse.old_value, build_, hyp_sv57);
      const Mode after = first_stage_mode(reuse.new_value, build_, hyp_sv57);
      if (before == after) {
        continue;
      }
      if (before == Mode::Bare || after == Mode::Bare) {
        return false;
      }
    }
    if (!entry_answer(req, old)) {
      return false;
    }
  }
  return true;
}

// =============================================================================
// Requests of an earlier context
// =============================================================================

// The live context has other tables under the request's ASID or VMID, so its
// TLB entries can answer the request. shared is the request's context with the
// live translation registers.
bool PtModel::live_tables(const HartCtx& ctx, const HartCtx& live, const XlateReq& req, HartCtx& shared) const {
  const bool virt = build_ == Build::Hyp && req.virt;
  shared = ctx;
  if (!virt) {
    if (live.satp == ctx.satp || !first_stage_translates(ctx.satp) || !first_stage_translates(live.satp) ||
        asid_of(live.satp) != asid_of(ctx.satp)) {
      return false;
    }
    shared.satp = live.satp;
    return true;
  }

  if (live.vsatp == ctx.vsatp && live.hgatp == ctx.hgatp) {
    return false;
  }
  const bool vs_stage = first_stage_translates(ctx.vsatp);
  const bool g_stage = g_stage_translates(ctx.hgatp);
  if (vs_stage != first_stage_translates(live.vsatp) || g_stage != g_stage_translates(live.hgatp) ||
      !(vs_stage || g_stage) || vmid_of(live.hgatp) != vmid_of(ctx.hgatp) ||
      (vs_stage && asid_of(live.vsatp) != asid_of(ctx.vsatp))) {
    return false;
  }
  shared.vsatp = live.vsatp;
  shared.hgatp = live.hgatp;
  return true;
}

CheckResult PtModel::check_response(unsigned hart, const HartCtx& ctx, const XlateReq& req,
                                    const XlateRsp& rsp, uint64_t accept_stamp, const HartCtx* live) const {
  std::vector<HartCtx> held;
  if (live) {
    held.push_back(*live);
  }
  return check_response(hart, ctx, req, rsp, accept_stamp, held);
}

CheckResult PtModel::check_response(unsigned hart, const HartCtx& ctx, const XlateReq& req,
                                    const XlateRsp& rsp, uint64_t accept_stamp,
                                    const std::vector<HartCtx>& live) const {
  CheckResult result;
  const WalkResult current = walk(ctx, req);
  if (same_answer(current.rsp, rsp)) {
    return result;
  }

  // Contexts whose translations the request may meet: its own, each live one
  // that shares the tag but not the tables (translations only), then the
  // old value of each reuse of their tag, going back one reuse at a time
  struct Candidate {
    HartCtx ctx;
    std::vector<size_t> reuses;
    bool live = false;
  };
  std::vector<Candidate> contexts{Candidate{ctx, {}, false}};
  std::vector<HartCtx> live_shared;
  for (const HartCtx& held : live) {
    HartCtx shared;
    if (rsp.fault || !live_tables(ctx, held, req, shared)) {
      continue;
    }
    bool seen = false;
    for (const HartCtx& other : live_shared) {
      seen = seen || (other.satp == shared.satp && other.vsatp == shared.vsatp && other.hgatp == shared.hgatp);
    }
    if (!seen) {
      live_shared.push_back(shared);
      contexts.push_back(Candidate{shared, {}, true});
    }
  }
  for (size_t i = 0; i < contexts.size(); ++i) {
    const size_t before = contexts[i].reuses.empty() ? reuses_.size() : contexts[i].reuses.back();
    for (size_t k = before; k-- > 0;) {
      HartCtx older;
      if (!reuse_applies(reuses_[k], contexts[i].ctx, req, older)) {
        continue;
      }
      Candidate next{older, contexts[i].reuses, contexts[i].live};
      next.reuses.push_back(k);
      contexts.push_back(next);
    }
  }

  unsigned candidates = 0;
  unsigned reused = 0;
  auto reuse_gone = [&](const Candidate& candidate, const WalkResult& stale) {
    for (size_t k : candidate.reuses) {
      if (reuse_covered(hart, reuses_[k], stale, accept_stamp)) {
        return true;
      }
    }
    return false;
  };

  // An older answer that matches and that no completed request has covered
  auto stale_accepted = [&](const Candidate& candidate, const Overlay& overlay) {
    const WalkResult stale = walk_with(candidate.ctx, req, &overlay);
    if (!same_answer(stale.rsp, rsp) || !earlier_mode_answer(candidate.reuses, req, stale)) {
      return false;
    }

    // First PTE whose old value differs from memory
    for (const WalkStep& read : stale.steps) {
      const Overlay::Entry* entry = overlay.find(read.addr);
      if (entry && entry->value != mem_.read64(read.addr)) {
        if (diffs_[entry->diff].walks_idle && !cacheable(read)) {
          return false;
        }
        ++candidates;
        reused += !candidate.reuses.empty();
        return !stale_covered(hart, stale, read, entry->diff, accept_stamp) && !reuse_gone(candidate, stale);
      }
    }
    return false;
  };

  for (const Candidate& candidate : contexts) {
    if (candidate.live && candidate.reuses.empty() && same_answer(walk(candidate.ctx, req).rsp, rsp)) {
      return result;
    }
    if (!candidate.reuses.empty()) {
      const WalkResult old = walk(candidate.ctx, req);
      if (same_answer(old.rsp, rsp) && earlier_mode_answer(candidate.reuses, req, old)) {
        ++candidates;
        ++reused;
        if (!reuse_gone(candidate, old)) {
          return result;
        }
      }
    }

    // Older generations, newest first, then each older diff alone
    Overlay generations;
    for (size_t k = diffs_.size(); k-- > horizon_;) {
      const auto& writes = diffs_[k].writes;
      for (auto it = writes.rbegin(); it != writes.rend(); ++it) {
        generations.entries[it->addr] = Overlay::Entry{it->old_value, k};
      }
      if (stale_accepted(candidate, generations)) {
        return result;
      }
    }
    for (size_t k = diffs_.empty() ? 0 : diffs_.size() - 1; k-- > horizon_;) {
      Overlay single;
      const auto& writes = diffs_[k].writes;
      for (auto it = writes.rbegin(); it != writes.rend(); ++it) {
        single.entries[it->addr] = Overlay::Entry{it->old_value, k};
      }
      if (stale_accepted(candidate, single)) {
        return result;
      }
    }
  }

  result.ok = false;
  result.message = "hart " + std::to_string(hart) + " " + to_string(req) + ": expected " +
                   to_string(current.rsp) + ", seen " + to_string(rsp);
  if (reused) {
    result.message += " (a translation of the tables before a reuse of its ASID or VMID matches, but a completed "
                      "shootdown covered it)";
  } else if (candidates) {
    result.message += " (an older translation matches but a completed shootdown covered it)";
  }
  for (const HartCtx& shared : live_shared) {
    result.message += "; the live context with satp " + hex(shared.satp) + " vsatp " + hex(shared.vsatp) +
                      " hgatp " + hex(shared.hgatp) + " gives " + to_string(walk(shared, req).rsp);
  }
  result.message += "; PTEs read:";
  for (const WalkStep& step : current.steps) {
    result.message += " " + hex(step.addr) + "=" + hex(step.value);
  }
  return result;
}

CheckResult PtModel::check_updates(const std::vector<PteUpdate>& updates) const {
  CheckResult result;
  for (const PteUpdate& update : updates) {
    const uint64_t bits = (update.swap & ~update.compare) & (PTE_A | PTE_D);
    const uint64_t now = mem_.read64(update.addr);
    if ((now & bits) != bits) {
      result.ok = false;
      result.message += "PTE at " + hex(update.addr) + " reads " + hex(now) + ", A/D bits " + hex(bits) +
                        " expected set; ";
    }
  }
  return result;
}

// =============================================================================
// Shootdown requests
// =============================================================================

int PtModel::note_doorbell(const SdRequest& request, uint32_t returning_mask) {
  Request entry;
  entry.request = request;
  entry.seq = next_seq_;
  next_seq_ = next_seq_ == 0xFFFF ? 1 : static_cast<uint16_t>(next_seq_ + 1);
  entry.issue_stamp = ++stamp_;
  entry.diff_count = diffs_.size();
  entry.online_at_doorbell = online_;
  entry.returning_at_doorbell = returning_mask;
  if (request.payload_error) {
    Action all;
    all.kind = static_cast<uint8_t>(SdKind::All);
    all.every = true;
    entry.executed.push_back(all);
  } else {
    for (const Action& action : request.actions) {
      entry.executed.push_back(executed_action(action, build_));
    }
  }
  requests_.push_back(std::move(entry));
  return static_cast<int>(requests_.size() - 1);
}

uint16_t PtModel::sequence(int request) const { return requests_.at(request).seq; }

SdExpect expect_statuses(const SdRequest& request, Build build, unsigned num_harts, unsigned cluster_id,
                         uint32_t online_mask, uint32_t changed_mask, bool allow_local_timeout) {
  SdExpect out;
  out.payload_error = request.payload_error;
  for (const Action& action : request.actions) {
    out.malformed = out.malformed || action_malformed(action, build);
  }

  for (unsigned target = 0; target < SD_TARGETS; ++target) {
    if (!target_bit(request.targets, target)) {
      out.allowed[target] = 1u << ST_NONE;
      continue;
    }

    // The inter-cluster link is not built, so remote targets time out
    if (target / SD_CLUSTER_HARTS != cluster_id) {
      out.allowed[target] = 1u << ST_TIMEOUT;
      continue;
    }

    const unsigned hart = target % SD_CLUSTER_HARTS;
    uint8_t allowed = 0;
    if (hart < num_harts) {
      if (changed_mask >> hart & 1) {
        allowed = (1u << ST_DONE) | (1u << ST_SKIPPED);
      } else {
        allowed = (online_mask >> hart & 1) ? (1u << ST_DONE) : (1u << ST_SKIPPED);
      }
      if (allow_local_timeout) {
        allowed |= 1u << ST_TIMEOUT;
      }
    }
    out.allowed[target] = allowed;
  }
  return out;
}

CheckResult check_completion(const SdExpect& expected, const uint8_t status[32], const uint8_t record[16]) {
  CheckResult result;
  auto fail = [&](const std::string& text) {
    result.ok = false;
    result.message += text + "; ";
  };

  // Status vector
  unsigned counts[4] = {0, 0, 0, 0};
  for (unsigned target = 0; target < SD_TARGETS; ++target) {
    const uint8_t seen = status_of(status, target);
    ++counts[seen];
    if (!(expected.allowed[target] >> seen & 1)) {
      fail("target " + std::to_string(target) + " status " + std::to_string(seen) + ", allowed mask " +
           hex(expected.allowed[target]));
    }
  }

  // Completion record
  const uint64_t low = get_bits(record, 0, 64);
  const uint64_t high = get_bits(record, 64, 64);
  const uint64_t seq = low & 0xFFFF;
  if (seq != expected.seq) {
    fail("sequence " + hex(seq) + ", expected " + hex(expected.seq));
  }
  if (!(low >> 16 & 1)) {
    fail("valid bit clear");
  }

  // A failed payload read has no actions to call malformed
  if (!expected.payload_error && (low >> 17 & 1) != (expected.malformed ? 1u : 0u)) {
    fail("malformed flag " + std::to_string(low >> 17 & 1));
  }
  if ((low >> 18 & 1) != (expected.payload_error ? 1u : 0u)) {
    fail("payload error flag " + std::to_string(low >> 18 & 1));
  }
  if ((low >> 32 & 0xFF) != counts[ST_DONE] || (low >> 40 & 0xFF) != counts[ST_SKIPPED] ||
      (low >> 48 & 0xFF) != counts[ST_TIMEOUT]) {
    fail("record counts " + std::to_string(low >> 32 & 0xFF) + "/" + std::to_string(low >> 40 & 0xFF) +
         "/" + std::to_string(low >> 48 & 0xFF) + ", vector holds " + std::to_string(counts[ST_DONE]) +
         "/" + std::to_string(counts[ST_SKIPPED]) + "/" + std::to_string(counts[ST_TIMEOUT]));
  }
  const uint64_t defined = 0xFFFFull | 0x7ull << 16 | 0xFFFFFFull << 32;
  if ((low & ~defined) != 0 || high != 0) {
    fail("nonzero reserved record bits " + hex(low & ~defined) + " " + hex(high));
  }
  return result;
}

SdExpect PtModel::expect(int request_id) const {
  const Request& request = requests_.at(request_id);
  uint32_t changed = request.returning_at_doorbell;
  for (unsigned hart = 0; hart < num_harts_; ++hart) {
    if (online_change_stamp_[hart] > request.issue_stamp) {
      changed |= uint32_t{1} << hart;
    }
  }
  SdExpect out = expect_statuses(request.request, build_, num_harts_, cluster_id_, request.online_at_doorbell,
                                 changed, allow_local_timeout);
  out.seq = request.seq;
  for (const auto& entry : request.remote) {
    expect_remote(out, request.request, entry.first, entry.second);
  }
  return out;
}

CheckResult PtModel::note_completion(int request_id, const uint8_t status[32], const uint8_t record[16]) {
  Request& request = requests_.at(request_id);
  if (request.completed) {
    CheckResult twice;
    twice.ok = false;
    twice.message = "request " + std::to_string(request.seq) + " completed twice";
    return twice;
  }
  const CheckResult result = check_completion(expect(request_id), status, record);
  for (unsigned target = 0; target < SD_TARGETS; ++target) {
    request.status[target] = status_of(status, target);
  }

  close_request(request);
  return result;
}

void PtModel::close_request(Request& request) {
  request.completed = true;
  request.complete_stamp = ++stamp_;

  // Everything older is covered on every hart by a completed ALL of every scope
  bool all_harts = true;
  for (unsigned hart = 0; hart < num_harts_; ++hart) {
    const uint8_t seen = request.status[SD_CLUSTER_HARTS * cluster_id_ + hart];
    all_harts = all_harts && (seen == ST_DONE || seen == ST_SKIPPED);
  }
  bool everything = false;
  for (const Action& action : request.executed) {
    everything = everything || (static_cast<SdKind>(action.kind) == SdKind::All && action.every);
  }
  if (all_harts && everything && request.diff_count > horizon_) {
    horizon_ = request.diff_count;
  }
}

// =============================================================================
// Inter-cluster requests
// =============================================================================

uint32_t ack_status_word(uint32_t harts, uint32_t online_mask) {
  uint32_t word = 0;
  for (unsigned hart = 0; hart < SD_CLUSTER_HARTS; ++hart) {
    if (harts >> hart & 1) {
      word |= uint32_t{(online_mask >> hart & 1) ? ST_DONE : ST_SKIPPED} << (2 * hart);
    }
  }
  return word;
}

void expect_remote(SdExpect& expected, const SdRequest& request, unsigned cluster, const RemoteOutcome& outcome) {
  for (unsigned hart = 0; hart < SD_CLUSTER_HARTS; ++hart) {
    const unsigned target = SD_CLUSTER_HARTS * cluster + hart;
    if (!target_bit(request.targets, target)) {
      continue;
    }
    uint8_t allowed = 0;
    if (outcome.outcomes & REMOTE_ACK) {
      allowed |= static_cast<uint8_t>(1u << (outcome.ack_status >> (2 * hart) & 3));
    }
    if (outcome.outcomes & REMOTE_TIMEOUT) {
      allowed |= 1u << ST_TIMEOUT;
    }
    expected.allowed[target] = allowed;
  }
}

void PtModel::note_remote_outcome(int request, unsigned cluster, const RemoteOutcome& outcome) {
  requests_.at(request).remote[cluster] = outcome;
}

int PtModel::note_remote_request(const SdRequest& request) {
  Request entry;
  entry.request = request;
  entry.remote_origin = true;
  entry.issue_stamp = ++stamp_;
  entry.diff_count = diffs_.size();
  entry.online_at_doorbell = online_;
  for (const Action& action : request.actions) {
    entry.executed.push_back(executed_action(action, build_));
  }
  requests_.push_back(std::move(entry));
  return static_cast<int>(requests_.size() - 1);
}

CheckResult PtModel::note_remote_ack(int request_id, uint32_t status_word) {
  Request& request = requests_.at(request_id);
  CheckResult result;
  if (request.completed) {
    result.ok = false;
    result.message = "remote request acknowledged twice";
    return result;
  }

  // An ACK carries done or skipped for each targeted hart, and 0 elsewhere, also for a
  // targeted hart number that the cluster does not have
  const SdExpect expected = expect(request_id);
  for (unsigned hart = 0; hart < SD_CLUSTER_HARTS; ++hart) {
    const unsigned target = SD_CLUSTER_HARTS * cluster_id_ + hart;
    const uint8_t seen = static_cast<uint8_t>(status_word >> (2 * hart) & 3);
    const uint8_t allowed = hart >= num_harts_ ? static_cast<uint8_t>(1u << ST_NONE)
                                               : expected.allowed[target] & static_cast<uint8_t>(~(1u << ST_TIMEOUT));
    if (!(allowed >> seen & 1)) {
      result.ok = false;
      result.message += "hart " + std::to_string(hart) + " status " + std::to_string(seen) + ", allowed mask " +
                        hex(allowed) + "; ";
    }
    request.status[target] = seen;
  }
  close_request(request);
  return result;
}

}  // namespace model
