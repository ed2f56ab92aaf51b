// =============================================================================
// pt_model.cpp : reference translation walk
// =============================================================================

#include "pt_model.h"

#include <cstdio>
#include <functional>
#include <utility>

namespace model {

namespace {

constexpr uint64_t kPaMask = SparseMem::kAddrMask;

enum class FaultKind : uint8_t { None, Page, Guest, Access };

uint8_t cause_of(FaultKind kind, Access access) {
  static const uint8_t kCodes[3][3] = {
      {EXC_INST_PAGE, EXC_LOAD_PAGE, EXC_STORE_PAGE},
      {EXC_INST_GUEST, EXC_LOAD_GUEST, EXC_STORE_GUEST},
      {EXC_INST_ACCESS, EXC_LOAD_ACCESS, EXC_STORE_ACCESS},
  };
  const int row = kind == FaultKind::Page ? 0 : kind == FaultKind::Guest ? 1 : 2;
  return kCodes[row][static_cast<int>(access)];
}

bool pte_is_pointer(uint64_t pte) { return (pte & PTE_V) && !(pte & (PTE_R | PTE_W | PTE_X)); }

// Encoding checks shared by both stages: reserved bits, V, W without R,
// non-leaf with D, A or U
bool pte_invalid(uint64_t pte) {
  if ((pte & PTE_RSVD_MASK) || !(pte & PTE_V)) {
    return true;
  }
  if ((pte & PTE_W) && !(pte & PTE_R)) {
    return true;
  }
  return pte_is_pointer(pte) && (pte & (PTE_D | PTE_A | PTE_U));
}

// Result of one stage
struct StageOut {
  FaultKind fault = FaultKind::None;
  uint64_t  addr = 0;
  unsigned  page_shift = 12;
};

// One walk in progress; memory reads see this walk's own updates first
class Walker {
 public:
  using Lookup = std::function<bool(uint64_t addr, uint64_t& value)>;

  Walker(const SparseMem& mem, Lookup overlay, WalkResult& out)
      : mem_(mem), overlay_(std::move(overlay)), out_(out) {}

  Mode     g_mode = Mode::Bare;
  uint64_t g_root = 0;
  bool     g_mxr = false;
  bool     g_adue = false;

  bool read_error(uint64_t addr) const { return mem_.is_error(addr, 8, false); }

  uint64_t load(uint64_t addr) const {
    for (auto it = pending_.rbegin(); it != pending_.rend(); ++it) {
      if (it->addr == addr) {
        return it->swap;
      }
    }
    uint64_t value = 0;
    if (overlay_ && overlay_(addr, value)) {
      return value;
    }
    return mem_.read64(addr);
  }

  void step(uint64_t addr, uint64_t value, Stage stage, int level, int table, uint64_t gpa) {
    out_.steps.push_back(WalkStep{addr, value, stage, level, table, gpa});
  }

  // A and D update by AtomicCompare; false for an access fault
  bool update(uint64_t addr, uint64_t pte, bool store) {
    if (mem_.is_error(addr, 8, true)) {
      return false;
    }
    const uint64_t swap = pte | PTE_A | (store ? PTE_D : 0);
    pending_.push_back(PteUpdate{addr, pte, swap});
    out_.updates.push_back(PteUpdate{addr, pte, swap});
    return true;
  }

  // ---------------------------------------------------------------------------
  // G-stage translation of a guest physical address
  // ---------------------------------------------------------------------------
  StageOut g_translate(uint64_t gpa, Access access, bool need_x, int table) {
    StageOut out;
    if (g_mode == Mode::Bare) {
      out.addr = gpa & kPaMask;
      out.page_shift = 64;
      return out;
    }

    const unsigned bits = mode_addr_bits(g_mode);
    if (gpa >> bits) {
      out.fault = FaultKind::Guest;
      return out;
    }

    const int levels = static_cast<int>(mode_levels(g_mode));
    uint64_t base = g_root;
    for (int level = levels - 1; level >= 0; --level) {
      const unsigned index_bits = level == levels - 1 ? 11 : 9;
      const uint64_t index = gpa >> level_shift(level) & ((uint64_t{1} << index_bits) - 1);
      const uint64_t addr = (base + index * 8) & kPaMask;
      if (read_error(addr)) {
        out.fault = FaultKind::Access;
        return out;
      }
      const uint64_t pte = load(addr);
      step(addr, pte, Stage::G, level, table, gpa);

      if (pte_invalid(pte)) {
        out.fault = FaultKind::Guest;
        return out;
      }
      if (pte_is_pointer(pte)) {
        if (level == 0) {
          out.fault = FaultKind::Guest;
          return out;
        }
        base = pte_phys(pte);
        continue;
      }

      // G-stage leaf
      const uint64_t size = uint64_t{1} << level_shift(level);
      bool allowed = (pte & PTE_U) != 0;
      if (need_x || access == Access::Fetch) {
        allowed = allowed && (pte & PTE_X);
      } else if (access == Access::Load) {
        allowed = allowed && ((pte & PTE_R) || (g_mxr && (pte & PTE_X)));
      } else {
        allowed = allowed && (pte & PTE_W);
      }
      if (!allowed || (pte_phys(pte) & (size - 1))) {
        out.fault = FaultKind::Guest;
        return out;
      }

      const bool store = access == Access::Store && !need_x;
      if (!(pte & PTE_A) || (store && !(pte & PTE_D))) {
        if (!g_adue) {
          out.fault = FaultKind::Guest;
          return out;
        }
        if (!update(addr, pte, store)) {
          out.fault = FaultKind::Access;
          return out;
        }
      }

      out.addr = (pte_phys(pte) & ~(size - 1)) | (gpa & (size - 1));
      out.page_shift = level_shift(level);
      return out;
    }
    out.fault = FaultKind::Guest;
    return out;
  }

 private:
  const SparseMem& mem_;
  Lookup overlay_;
  WalkResult& out_;
  std::vector<PteUpdate> pending_;
};

}  // namespace

// =============================================================================
// Modes
// =============================================================================

Mode first_stage_mode(uint64_t satp, Build build, bool hyp_sv57) {
  switch (satp >> 60) {
    case 8:  return Mode::Sv39;
    case 9:  return Mode::Sv48;
    case 10: return build == Build::Native || hyp_sv57 ? Mode::Sv57 : Mode::Bare;
    default: return Mode::Bare;
  }
}

Mode g_stage_mode(uint64_t hgatp, bool hyp_sv57) {
  switch (hgatp >> 60) {
    case 8:  return Mode::Sv39x4;
    case 9:  return Mode::Sv48x4;
    case 10: return hyp_sv57 ? Mode::Sv57x4 : Mode::Bare;
    default: return Mode::Bare;
  }
}

// =============================================================================
// Printing and comparison
// =============================================================================

bool same_answer(const XlateRsp& a, const XlateRsp& b) {
  if (a.fault != b.fault) {
    return false;
  }
  if (!a.fault) {
    return a.paddr == b.paddr;
  }
  return a.cause == b.cause && a.tval == b.tval && a.tval2 == b.tval2 && a.implicit == b.implicit &&
         a.paddr == b.paddr;
}

std::string to_string(const XlateRsp& rsp) {
  char text[160];
  if (rsp.fault) {
    std::snprintf(text, sizeof text, "fault cause %u tval 0x%016llx tval2 0x%016llx implicit %d",
                  rsp.cause, static_cast<unsigned long long>(rsp.tval),
                  static_cast<unsigned long long>(rsp.tval2), rsp.implicit ? 1 : 0);
  } else {
    std::snprintf(text, sizeof text, "pa 0x%014llx", static_cast<unsigned long long>(rsp.paddr));
  }
  return text;
}

std::string to_string(const XlateReq& req) {
  static const char* kAccess[] = {"fetch", "load", "store"};
  char text[160];
  std::snprintf(text, sizeof text, "tag %u va 0x%016llx %s%s %s V=%d", req.tag,
                static_cast<unsigned long long>(req.vaddr), kAccess[static_cast<int>(req.access)],
                req.hlvx ? " hlvx" : "", req.priv_u ? "U" : "S", req.virt ? 1 : 0);
  return text;
}

// =============================================================================
// Walk
// =============================================================================

PtModel::PtModel(SparseMem& mem, Build build, unsigned num_harts, unsigned cluster_id)
    : mem_(mem),
      build_(build),
      num_harts_(num_harts),
      cluster_id_(cluster_id),
      online_(num_harts >= 32 ? ~uint32_t{0} : (uint32_t{1} << num_harts) - 1),
      online_change_stamp_(num_harts, 0),
      offline_since_(num_harts, 0),
      offline_periods_(num_harts) {}

WalkResult PtModel::walk(const HartCtx& ctx, const XlateReq& req) const {
  return walk_with(ctx, req, nullptr);
}

WalkResult PtModel::walk_with(const HartCtx& ctx, const XlateReq& req, const Overlay* overlay) const {
  WalkResult result;
  Walker::Lookup lookup;
  if (overlay) {
    lookup = [overlay](uint64_t addr, uint64_t& value) {
      const Overlay::Entry* entry = overlay->find(addr);
      if (entry) {
        value = entry->value;
      }
      return entry != nullptr;
    };
  }
  Walker walker(mem_, lookup, result);

  // Context as the block samples it
  const bool virt = build_ == Build::Hyp && req.virt;
  const bool hlvx = build_ == Build::Hyp && req.hlvx;
  const Access access = req.access;
  const uint64_t satp = virt ? ctx.vsatp : ctx.satp;
  const Mode s_mode = first_stage_mode(satp, build_, hyp_sv57);
  const uint64_t s_root = (satp & ((uint64_t{1} << 44) - 1)) << 12;
  const bool sum = virt ? ctx.vsum : ctx.sum;
  const bool mxr = virt ? (ctx.vmxr || ctx.mxr) : ctx.mxr;
  const bool adue = virt ? ctx.hadue : ctx.adue;

  result.vaddr = req.vaddr;
  result.virt = virt;
  result.asid = static_cast<uint16_t>(satp >> 44);
  if (virt) {
    walker.g_mode = g_stage_mode(ctx.hgatp, hyp_sv57);
    walker.g_root = (ctx.hgatp & ((uint64_t{1} << 44) - 4)) << 12;
    walker.g_mxr = ctx.mxr;
    walker.g_adue = ctx.adue;
    result.vmid = static_cast<uint16_t>(ctx.hgatp >> 44 & 0x3FFF);
  }

  XlateRsp& rsp = result.rsp;
  rsp.tag = req.tag;
  auto fail = [&](FaultKind kind, uint64_t gpa, bool implicit) {
    rsp.fault = true;
    rsp.paddr = 0;
    rsp.cause = cause_of(kind, access);
    rsp.tval = req.vaddr;
    rsp.tval2 = kind == FaultKind::Guest ? gpa >> 2 : 0;
    rsp.implicit = kind == FaultKind::Guest && implicit;
    return result;
  };

  // ---------------------------------------------------------------------------
  // First stage (single stage or VS-stage)
  // ---------------------------------------------------------------------------
  uint64_t gpa = req.vaddr;
  result.page_shift = 64;
  if (s_mode != Mode::Bare) {
    const unsigned bits = mode_addr_bits(s_mode);
    const uint64_t upper = static_cast<uint64_t>(static_cast<int64_t>(req.vaddr) >> (bits - 1));
    if (upper != 0 && upper != ~uint64_t{0}) {
      return fail(FaultKind::Page, 0, false);
    }

    const int levels = static_cast<int>(mode_levels(s_mode));
    uint64_t base = s_root;
    for (int level = levels - 1; level >= 0; --level) {
      const uint64_t index = req.vaddr >> level_shift(level) & 0x1FF;
      const uint64_t pte_gpa = base + index * 8;
      uint64_t pte_addr = pte_gpa & kPaMask;
      result.page_shift = level_shift(level);

      // Implicit read of a VS-stage PTE through the G-stage
      if (virt) {
        const StageOut g = walker.g_translate(pte_gpa, Access::Load, false, level);
        if (g.fault != FaultKind::None) {
          return fail(g.fault, pte_gpa, true);
        }
        pte_addr = g.addr;
      }

      if (walker.read_error(pte_addr)) {
        return fail(FaultKind::Access, 0, false);
      }
      const uint64_t pte = walker.load(pte_addr);
      walker.step(pte_addr, pte, Stage::First, level, -1, 0);
      result.global = result.global || (pte & PTE_G);

      if (pte_invalid(pte)) {
        return fail(FaultKind::Page, 0, false);
      }
      if (pte_is_pointer(pte)) {
        if (level == 0) {
          return fail(FaultKind::Page, 0, false);
        }
        base = pte_phys(pte);
        continue;
      }

      // Leaf: privilege, permission, alignment, then A and D
      const uint64_t size = uint64_t{1} << level_shift(level);
      bool allowed;
      if (req.priv_u) {
        allowed = (pte & PTE_U) != 0;
      } else {
        allowed = !(pte & PTE_U) || (access != Access::Fetch && sum);
      }
      if (access == Access::Fetch || hlvx) {
        allowed = allowed && (pte & PTE_X);
      } else if (access == Access::Load) {
        allowed = allowed && ((pte & PTE_R) || (mxr && (pte & PTE_X)));
      } else {
        allowed = allowed && (pte & PTE_W);
      }
      if (!allowed || (pte_phys(pte) & (size - 1))) {
        return fail(FaultKind::Page, 0, false);
      }

      const bool store = access == Access::Store;
      if (!(pte & PTE_A) || (store && !(pte & PTE_D))) {
        if (!adue) {
          return fail(FaultKind::Page, 0, false);
        }

        // A VS-stage update is a guest store to the PTE
        uint64_t write_addr = pte_addr;
        if (virt) {
          const StageOut g = walker.g_translate(pte_gpa, Access::Store, false, level);
          if (g.fault != FaultKind::None) {
            return fail(g.fault, pte_gpa, true);
          }
          write_addr = g.addr;
        }
        if (!walker.update(write_addr, pte, store)) {
          return fail(FaultKind::Access, 0, false);
        }
      }

      gpa = (pte_phys(pte) & ~(size - 1)) | (req.vaddr & (size - 1));
      break;
    }
  }

  // ---------------------------------------------------------------------------
  // G-stage of the access
  // ---------------------------------------------------------------------------
  result.gpa = virt ? gpa : 0;
  uint64_t pa = gpa & kPaMask;
  result.g_page_shift = 64;
  if (virt) {
    const StageOut g = walker.g_translate(gpa, access, hlvx, -1);
    if (g.fault != FaultKind::None) {
      return fail(g.fault, gpa, false);
    }
    pa = g.addr;
    result.g_page_shift = g.page_shift;

    // With a Bare VS-stage the entry is as large as the G-stage leaf
    if (s_mode == Mode::Bare) {
      result.page_shift = g.page_shift;
    }
  }

  rsp.fault = false;
  rsp.paddr = pa;
  return result;
}

}  // namespace model
