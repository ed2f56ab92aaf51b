// =============================================================================
// spike_gen.cpp : Spike probe programs and their expected results
// =============================================================================

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <random>
#include <sstream>
#include <string>
#include <utility>
#include <vector>

#include "pt_builder.h"
#include "pt_model.h"
#include "sparse_mem.h"

using namespace model;

namespace {

// =============================================================================
// Memory map shared with link.ld, start.S and run.sh
// =============================================================================

constexpr uint64_t kTableBase  = 0x81000000;
constexpr uint64_t kTableSize  = 0x00800000;
constexpr uint64_t kTargetBase = 0x100000000;
constexpr uint64_t kTargetSize = 0x100000000;

// Probe code page, mapped once without U and once with U. In two-stage
// programs it is also the guest physical address of the code page.
constexpr uint64_t kCodePage   = 0x80700000;
constexpr uint64_t kCodeVaS    = 0x10000000;
constexpr uint64_t kCodeVaU    = 0x10001000;

// Guest physical address of the VS-stage table pages
constexpr uint64_t kGuestTables = 0x180000000;

// mstatus and vsstatus fields set around a probe
constexpr uint64_t kMppS  = uint64_t{1} << 11;
constexpr uint64_t kSum   = uint64_t{1} << 18;
constexpr uint64_t kMxr   = uint64_t{1} << 19;
constexpr uint64_t kMpv   = uint64_t{1} << 39;

constexpr uint64_t kNoTrap    = ~uint64_t{0};
constexpr uint64_t kEcallU    = 8;
constexpr uint64_t kEcallS    = 9;
constexpr uint64_t kEcallVs   = 10;
constexpr int      kRecWords  = 7;

constexpr uint64_t kGuestLeaf = PTE_V | PTE_R | PTE_W | PTE_X | PTE_U | PTE_A | PTE_D;
constexpr uint64_t kGiB       = uint64_t{1} << 30;

struct Probe {
  uint64_t va = 0;
  Access   access = Access::Load;
  bool     priv_u = false;
  bool     sum = false;                // vsstatus.SUM in two-stage programs
  bool     mxr = false;                // mstatus.MXR
  bool     vmxr = false;               // vsstatus.MXR, two-stage programs only
  uint64_t pa = 0;                     // 0 when the model expects a fault
  uint64_t token = 0;
  uint64_t pte_addr = 0;               // PTE that decided the walk, 0 for none
  uint64_t vs_pte_addr = 0;            // last VS-stage PTE of a two-stage walk
  uint64_t expect[kRecWords] = {};
  std::string text;
};

// A single-stage program has g_mode Bare and two_stage clear
struct Options {
  uint64_t seed = 1;
  Mode     mode = Mode::Sv39;
  Mode     g_mode = Mode::Bare;
  bool     two_stage = false;
  std::string mode_text = "sv39";
  bool     adue = false;
  bool     corrupt = false;
  int      mappings = 48;
  int      per_va = 3;
  std::string out;
};

[[noreturn]] void usage() {
  std::fprintf(stderr,
               "usage: spike_gen gen --seed N --mode MODE --adue 0|1 [--corrupt 1] --out DIR\n"
               "       spike_gen check EXPECTED SIGNATURE\n"
               "MODE is sv39, sv48 or sv57, or VS-G for a two-stage program with VS one of\n"
               "bare, sv39, sv48, sv57 and G one of bare, sv39x4, sv48x4, sv57x4\n");
  std::exit(2);
}

int top_level(Mode mode) { return static_cast<int>(mode_levels(mode)) - 1; }

// =============================================================================
// Probe list
// =============================================================================

std::vector<Probe> make_probes(const Options& opt, PtBuilder& builder, int space) {
  // Windows start a quarter of a half above zero and below the top
  const unsigned sign_bit = mode_addr_bits(opt.mode) - 1;
  const uint64_t low_base = uint64_t{1} << (sign_bit - 2);
  const uint64_t high_base = ~uint64_t{0} << (sign_bit - 2);

  RandomFill fill;
  fill.mappings = opt.mappings;
  fill.va_span = uint64_t{1} << 36;
  fill.pa_base = kTargetBase;
  fill.pa_span = kTargetSize;
  fill.max_level = 2;
  fill.bad_percent = 25;
  fill.user_percent = 50;
  fill.clear_ad = true;

  builder.map(space, kCodeVaS, kCodePage, 0, PTE_V | PTE_R | PTE_X | PTE_A);
  builder.map(space, kCodeVaU, kCodePage, 0, PTE_V | PTE_R | PTE_X | PTE_U | PTE_A);

  // Streams differ by mode, and ADUE 0 and 1 share their tables
  const uint64_t stream = opt.seed * 16 + mode_levels(opt.mode) * 2;
  fill.va_base = low_base;
  std::vector<RandomProbe> spots = builder.random_fill(space, stream, fill);
  fill.va_base = high_base;
  const std::vector<RandomProbe> high = builder.random_fill(space, stream + 1, fill);
  spots.insert(spots.end(), high.begin(), high.end());

  std::mt19937_64 rng(stream ^ 0x5EEDF00Dull);

  // Pointers carrying A, D or U, each over one 2 MiB region
  int marked = 0;
  for (const RandomProbe& spot : spots) {
    if (marked == 2 || spot.level != 0) {
      continue;
    }
    const uint64_t pointer = builder.read_pte(space, spot.va, 1);
    if ((pointer & PTE_V) && !(pointer & (PTE_R | PTE_W | PTE_X))) {
      static const uint64_t kMarks[] = {PTE_A, PTE_D, PTE_U};
      builder.set_pte(space, spot.va, 1, pointer | kMarks[rng() % 3]);
      ++marked;
    }
  }

  // Non-canonical addresses, one bit above the translated range flipped
  const unsigned bits = mode_addr_bits(opt.mode);
  for (int i = 0; i < 4; ++i) {
    const uint64_t va = spots[rng() % spots.size()].va;
    const unsigned flip = bits + static_cast<unsigned>(rng() % (64 - bits));
    spots.push_back(RandomProbe{va ^ (uint64_t{1} << flip), -1});
  }

  std::vector<Probe> probes;
  for (const RandomProbe& spot : spots) {
    for (int k = 0; k < opt.per_va; ++k) {
      Probe probe;
      probe.va = spot.va;
      probe.access = static_cast<Access>(rng() % 3);
      probe.priv_u = rng() % 2;
      probe.sum = rng() % 2;
      probe.mxr = rng() % 2;

      // First probe of a leaf follows its U bit and one of its permissions,
      // so that enough probes translate
      const uint64_t leaf = spot.level >= 0 ? builder.read_pte(space, spot.va, spot.level) : 0;
      if (k == 0 && (leaf & (PTE_R | PTE_W | PTE_X))) {
        probe.priv_u = (leaf & PTE_U) != 0;
        const uint64_t granted[] = {leaf & PTE_X, leaf & PTE_R, leaf & PTE_W};
        for (int tries = 0; tries < 3 && !granted[static_cast<int>(probe.access)]; ++tries) {
          probe.access = static_cast<Access>((static_cast<int>(probe.access) + 1) % 3);
        }
      }
      probes.push_back(probe);
    }
  }
  return probes;
}

// =============================================================================
// Two-stage probe list
// =============================================================================

// Guest physical window of 4 GiB that the VS-stage leaves point into. It lies
// above the range of the next narrower G-stage mode.
uint64_t guest_window(Mode g_mode) {
  switch (g_mode) {
    case Mode::Sv39x4: return 0x10000000000;
    case Mode::Sv48x4: return 0x2000000000000;
    case Mode::Sv57x4: return 0xA0000000000000;
    default:           return kTargetBase;
  }
}

// Guest physical address of the G-stage leaf of the largest size. With a
// Bare VS-stage the Sv57x4 one has bit 58 set.
uint64_t guest_big_page(Mode g_mode, bool vs_paged) {
  switch (g_mode) {
    case Mode::Sv48x4: return 0x3000000000000;
    case Mode::Sv57x4: return vs_paged ? 0x50000000000000 : 0x500000000000000;
    default:           return 0;
  }
}

// Tables of both stages with random leaves, the largest leaf of each stage,
// and VS-stage table pages whose G-stage leaf is read-only or invalid. Every
// translating probe lands in the first gibibyte of the leaf targets or in the
// targets of the random leaves.
std::vector<Probe> make_guest_probes(const Options& opt, PtBuilder& builder, int vs_space, int g_space) {
  const bool vs_paged = vs_space >= 0;
  const bool g_paged = g_space >= 0;
  const uint64_t stream = opt.seed * 16 + mode_levels(opt.mode) * 2 + mode_levels(opt.g_mode) * 64;
  std::mt19937_64 rng(stream ^ 0x5EEDF00Dull);
  std::vector<RandomProbe> spots;

  // Code page
  if (vs_paged) {
    builder.map(vs_space, kCodeVaS, kCodePage, 0, PTE_V | PTE_R | PTE_X | PTE_A);
    builder.map(vs_space, kCodeVaU, kCodePage, 0, PTE_V | PTE_R | PTE_X | PTE_U | PTE_A);
  }
  if (g_paged) {
    builder.map(g_space, kCodePage, kCodePage, 0, PTE_V | PTE_R | PTE_X | PTE_U | PTE_A);
  }

  // Guest window: the low half in 1 GiB pages, the second without W and D,
  // the high half in 2 MiB pages of which one in four is missing, one has A
  // and D clear and one has fewer permissions, and random 4 KiB pages cut
  // out of them
  const uint64_t window = guest_window(opt.g_mode);
  if (g_paged) {
    builder.map(g_space, window, kTargetBase, 2, kGuestLeaf);
    builder.map(g_space, window + kGiB, kTargetBase + kGiB, 2, kGuestLeaf & ~(PTE_W | PTE_D));
    static const uint64_t kFewer[] = {PTE_R, PTE_X, PTE_R | PTE_W, PTE_R | PTE_X};
    for (uint64_t offset = 2 * kGiB; offset < 4 * kGiB; offset += uint64_t{1} << 21) {
      uint64_t flags = kGuestLeaf;
      switch (offset >> 21 & 3) {
        case 1: continue;
        case 2: flags &= ~(PTE_A | PTE_D); break;
        case 3: flags = PTE_V | PTE_U | PTE_A | PTE_D | kFewer[rng() % 4]; break;
        default: break;
      }
      builder.map(g_space, window + offset, kTargetBase + offset, 1, flags);
    }
    RandomFill fill;
    fill.mappings = 24;
    fill.va_base = window + 2 * kGiB;
    fill.va_span = 2 * kGiB;
    fill.pa_base = kTargetBase + 2 * kGiB;
    fill.pa_span = 2 * kGiB;
    fill.max_level = 0;
    fill.bad_percent = 30;
    fill.clear_ad = true;
    const std::vector<RandomProbe> cut = builder.random_fill(g_space, stream + 2, fill);
    if (!vs_paged) {
      spots.insert(spots.end(), cut.begin(), cut.end());
    }
  }

  // Largest G-stage leaf, and the guest physical address of the first target
  uint64_t first_target = kTargetBase;
  if (g_paged) {
    const uint64_t big = guest_big_page(opt.g_mode, vs_paged);
    const uint64_t size = uint64_t{1} << level_shift(top_level(opt.g_mode));
    const uint64_t host = kTargetBase & ~(size - 1);
    builder.map(g_space, big, host, top_level(opt.g_mode), kGuestLeaf);
    first_target = big + (kTargetBase - host);
  }

  if (vs_paged) {
    // Random VS-stage leaves in two windows, as in single-stage programs
    const unsigned sign_bit = mode_addr_bits(opt.mode) - 1;
    RandomFill fill;
    fill.mappings = opt.mappings;
    fill.va_span = uint64_t{1} << 36;
    fill.pa_base = window;
    fill.pa_span = 4 * kGiB;
    fill.max_level = 2;
    fill.bad_percent = 25;
    fill.user_percent = 50;
    fill.clear_ad = true;
    fill.va_base = uint64_t{1} << (sign_bit - 2);
    spots = builder.random_fill(vs_space, stream, fill);
    fill.va_base = ~uint64_t{0} << (sign_bit - 2);
    const std::vector<RandomProbe> high = builder.random_fill(vs_space, stream + 1, fill);
    spots.insert(spots.end(), high.begin(), high.end());

    // Largest VS-stage leaf, in the last slot of the low half
    const uint64_t size = uint64_t{1} << level_shift(top_level(opt.mode));
    const uint64_t va = (uint64_t{1} << sign_bit) - size;
    const uint64_t gpa = first_target & ~(size - 1);
    builder.map(vs_space, va, gpa, top_level(opt.mode), PTE_LEAF_RWX | (rng() % 2 ? PTE_U : 0));
    for (int i = 0; i < 6; ++i) {
      spots.push_back(RandomProbe{va + (first_target - gpa) + (rng() % kGiB & ~uint64_t{7}), top_level(opt.mode)});
    }

    // VS-stage pointers carrying A, D or U
    int marked = 0;
    for (const RandomProbe& spot : spots) {
      if (marked == 2 || spot.level != 0) {
        continue;
      }
      const uint64_t pointer = builder.read_pte(vs_space, spot.va, 1);
      if ((pointer & PTE_V) && !(pointer & (PTE_R | PTE_W | PTE_X))) {
        static const uint64_t kMarks[] = {PTE_A, PTE_D, PTE_U};
        builder.set_pte(vs_space, spot.va, 1, pointer | kMarks[rng() % 3]);
        ++marked;
      }
    }

    // Two VS-stage leaf tables of the windows, one read-only and one invalid
    // in the G-stage, for implicit guest-page faults
    if (g_paged) {
      uint64_t bad_tables[2] = {0, 0};
      int found = 0;
      for (size_t i = spots.size() / 3; i < spots.size() && found < 2; ++i) {
        const uint64_t pte = builder.pte_guest_addr(vs_space, spots[i].va, 0);
        const uint64_t table = pte & ~uint64_t{0xFFF};
        if (spots[i].level != 0 || !pte || (found == 1 && table == bad_tables[0])) {
          continue;
        }
        bad_tables[found++] = table;
      }
      for (int i = 0; i < found; ++i) {
        const uint64_t leaf = builder.read_pte(g_space, bad_tables[i], 0);
        builder.set_pte(g_space, bad_tables[i], 0, i == 0 ? leaf & ~PTE_W : leaf & ~PTE_V);
      }
    }

    // Not sign extended from the top bit of the VS-stage mode
    const unsigned bits = mode_addr_bits(opt.mode);
    for (int i = 0; i < 4; ++i) {
      const uint64_t va_in = spots[rng() % spots.size()].va;
      const unsigned flip = bits + static_cast<unsigned>(rng() % (64 - bits));
      spots.push_back(RandomProbe{va_in ^ (uint64_t{1} << flip), -1});
    }
  } else {
    // Guest physical addresses: the window, the largest G-stage leaf, and
    // addresses above the G-stage range
    for (int i = 0; i < 24; ++i) {
      spots.push_back(RandomProbe{window + (rng() % (4 * kGiB) & ~uint64_t{7}), -1});
    }
    for (int i = 0; i < 6; ++i) {
      spots.push_back(RandomProbe{first_target + (rng() % kGiB & ~uint64_t{7}), top_level(opt.g_mode)});
    }
    const unsigned bits = mode_addr_bits(opt.g_mode);
    for (int i = 0; i < 6; ++i) {
      const uint64_t gpa = spots[rng() % spots.size()].va;
      const unsigned flip = bits + static_cast<unsigned>(rng() % (64 - bits));
      spots.push_back(RandomProbe{gpa | uint64_t{1} << flip, -1});
    }
  }

  std::vector<Probe> probes;
  for (const RandomProbe& spot : spots) {
    for (int k = 0; k < opt.per_va; ++k) {
      Probe probe;
      probe.va = spot.va;
      probe.access = static_cast<Access>(rng() % 3);
      probe.priv_u = rng() % 2;
      probe.sum = rng() % 2;
      probe.mxr = rng() % 2;
      probe.vmxr = rng() % 2;

      // First probe of a leaf follows its U bit and one of its permissions
      uint64_t leaf = 0;
      if (spot.level >= 0) {
        leaf = vs_paged ? builder.read_pte(vs_space, spot.va, spot.level)
                        : builder.read_pte(g_space, spot.va, spot.level);
      }
      if (k == 0 && (leaf & (PTE_R | PTE_W | PTE_X))) {
        probe.priv_u = vs_paged ? (leaf & PTE_U) != 0 : probe.priv_u;
        const uint64_t granted[] = {leaf & PTE_X, leaf & PTE_R, leaf & PTE_W};
        for (int tries = 0; tries < 3 && !granted[static_cast<int>(probe.access)]; ++tries) {
          probe.access = static_cast<Access>((static_cast<int>(probe.access) + 1) % 3);
        }
      }
      probes.push_back(probe);
    }
  }
  return probes;
}

// =============================================================================
// Expected records
// =============================================================================

// Reason for the model's answer, for the coverage counts
std::string classify(const PtModel& model, const HartCtx& ctx, const XlateReq& req, const WalkResult& walk) {
  if (!walk.rsp.fault) {
    return walk.updates.empty() ? "translated" : "translated_ad_set";
  }
  if (walk.rsp.cause >= EXC_INST_GUEST) {
    if (walk.rsp.implicit) {
      return "guest_implicit";
    }
    return walk.steps.empty() || walk.steps.back().stage != Stage::G ? "guest_range" : "guest_final";
  }
  if (walk.steps.empty()) {
    return "non_canonical";
  }
  const WalkStep& last = walk.steps.back();
  const uint64_t pte = last.value;
  const bool pointer = (pte & PTE_V) && !(pte & (PTE_R | PTE_W | PTE_X));
  if (!(pte & PTE_V)) {
    return "invalid";
  }
  if (pte & PTE_RSVD_MASK) {
    return "reserved_bits";
  }
  if ((pte & PTE_W) && !(pte & PTE_R)) {
    return "write_without_read";
  }
  if (pointer) {
    return last.level == 0 ? "pointer_at_level_0" : "pointer_with_adu";
  }
  if (pte_phys(pte) & ((uint64_t{1} << level_shift(last.level)) - 1)) {
    return "misaligned_superpage";
  }
  HartCtx updating = ctx;
  updating.adue = true;
  updating.hadue = true;
  return model.walk(updating, req).rsp.fault ? "permission" : "a_or_d_clear";
}

// Walks every probe in program order. With ADUE set, the A and D updates of
// each walk are written back before the next one, as Spike does.
void expect_probes(const Options& opt, SparseMem& mem, const HartCtx& base, std::vector<Probe>& probes) {
  PtModel model(mem, opt.two_stage ? Build::Hyp : Build::Native, 1, 0);
  model.hyp_sv57 = true;
  static const char* kAccess[] = {"fetch", "load", "store"};

  for (size_t i = 0; i < probes.size(); ++i) {
    Probe& probe = probes[i];
    HartCtx ctx = base;
    if (opt.two_stage) {
      ctx.vsum = probe.sum;
      ctx.vmxr = probe.vmxr;
      ctx.hadue = opt.adue;
    } else {
      ctx.sum = probe.sum;
    }
    ctx.mxr = probe.mxr;
    ctx.adue = opt.adue;

    XlateReq req;
    req.vaddr = probe.va;
    req.access = probe.access;
    req.priv_u = probe.priv_u;
    req.virt = opt.two_stage;

    const WalkResult walk = model.walk(ctx, req);
    const std::string reason = classify(model, ctx, req, walk);
    for (const PteUpdate& update : walk.updates) {
      mem.write64(update.addr, update.swap);
    }

    probe.token = 0xC0DE000000000000ull | (opt.seed & 0xFFFF) << 32 | static_cast<uint64_t>(i) << 4 | 0x5;
    probe.pte_addr = walk.steps.empty() ? 0 : walk.steps.back().addr;
    if (opt.two_stage) {
      for (const WalkStep& step : walk.steps) {
        probe.vs_pte_addr = step.stage == Stage::First ? step.addr : probe.vs_pte_addr;
      }
    }
    probe.pa = walk.rsp.fault ? 0 : walk.rsp.paddr;

    const uint64_t ecall_s = opt.two_stage ? kEcallVs : kEcallS;
    uint64_t* expect = probe.expect;
    if (walk.rsp.fault) {
      expect[0] = walk.rsp.cause;
      expect[1] = walk.rsp.tval;
      expect[2] = probe.access == Access::Fetch ? probe.va : 0;
      expect[4] = walk.rsp.tval2;
      expect[5] = walk.rsp.implicit ? 1 : 0;
    } else if (probe.access == Access::Fetch) {
      expect[0] = probe.priv_u ? kEcallU : ecall_s;
      expect[1] = 0;
      expect[2] = probe.va;
    } else {
      expect[0] = kNoTrap;
      expect[1] = 0;
      expect[2] = probe.token;
    }
    expect[3] = probe.pte_addr ? mem.read64(probe.pte_addr) : 0;
    expect[6] = probe.vs_pte_addr ? mem.read64(probe.vs_pte_addr) : 0;

    char text[300];
    if (opt.two_stage) {
      std::snprintf(text, sizeof text, "va 0x%016" PRIx64 " %s V%s vsum %d vmxr %d mxr %d [%s] model %s", probe.va,
                    kAccess[static_cast<int>(probe.access)], probe.priv_u ? "U" : "S", probe.sum ? 1 : 0,
                    probe.vmxr ? 1 : 0, probe.mxr ? 1 : 0, reason.c_str(), to_string(walk.rsp).c_str());
    } else {
      std::snprintf(text, sizeof text, "va 0x%016" PRIx64 " %s %s sum %d mxr %d [%s] model %s", probe.va,
                    kAccess[static_cast<int>(probe.access)], probe.priv_u ? "U" : "S", probe.sum ? 1 : 0,
                    probe.mxr ? 1 : 0, reason.c_str(), to_string(walk.rsp).c_str());
    }
    probe.text = text;
  }
}

// =============================================================================
// Output
// =============================================================================

std::string generated_by(const Options& opt) {
  std::ostringstream text;
  text << "Generated by spike_gen gen --seed " << opt.seed << " --mode " << opt.mode_text
       << " --adue " << (opt.adue ? 1 : 0) << (opt.corrupt ? " --corrupt 1" : "");
  return text.str();
}

void write_program(const Options& opt, const SparseMem& mem, uint64_t table_end, const HartCtx& ctx,
                   const std::vector<Probe>& probes, const std::string& path) {
  std::ofstream out(path);
  out << "# " << generated_by(opt) << "\n\n";

  char line[800];
  out << "  .section .rodata\n  .balign 8\n";
  std::snprintf(line, sizeof line,
                "  .globl satp_value\nsatp_value:\n  .dword 0x%016" PRIx64 "\n"
                "  .globl vsatp_value\nvsatp_value:\n  .dword 0x%016" PRIx64 "\n"
                "  .globl hgatp_value\nhgatp_value:\n  .dword 0x%016" PRIx64 "\n"
                "  .globl two_stage\ntwo_stage:\n  .dword %d\n"
                "  .globl table_base\ntable_base:\n  .dword 0x%016" PRIx64 "\n"
                "  .globl code_page\ncode_page:\n  .dword 0x%016" PRIx64 "\n"
                "  .globl adue_enable\nadue_enable:\n  .dword %d\n"
                "  .globl probe_count\nprobe_count:\n  .dword %zu\n\n",
                ctx.satp, ctx.vsatp, ctx.hgatp, opt.two_stage ? 1 : 0, kTableBase, kCodePage, opt.adue ? 1 : 0,
                probes.size());
  out << line;

  // kind, va, mstatus, entry, pa, token, pte address, vsstatus, VS-stage pte
  // address. A fetch enters at its own address, and a load or store at the
  // code page of its privilege, which a Bare VS-stage leaves at its guest
  // physical address.
  out << "  .globl probe_list\nprobe_list:\n";
  const bool vs_bare = opt.two_stage && opt.mode == Mode::Bare;
  for (const Probe& probe : probes) {
    uint64_t mstatus = (probe.priv_u ? 0 : kMppS) | (probe.mxr ? kMxr : 0);
    uint64_t vsstatus = 0;
    if (opt.two_stage) {
      mstatus |= kMpv;
      vsstatus = (probe.sum ? kSum : 0) | (probe.vmxr ? kMxr : 0);
    } else {
      mstatus |= probe.sum ? kSum : 0;
    }
    uint64_t entry = probe.priv_u ? kCodeVaU : kCodeVaS;
    if (probe.access == Access::Fetch) {
      entry = probe.va;
    } else if (vs_bare) {
      entry = kCodePage;
    }
    std::snprintf(line, sizeof line,
                  "  .dword %d, 0x%016" PRIx64 ", 0x%010" PRIx64 ", 0x%016" PRIx64 ", 0x%014" PRIx64
                  ", 0x%016" PRIx64 ", 0x%08" PRIx64 ", 0x%05" PRIx64 ", 0x%08" PRIx64 "\n",
                  static_cast<int>(probe.access), probe.va, mstatus, entry, probe.pa, probe.token,
                  probe.pte_addr, vsstatus, probe.vs_pte_addr);
    out << line;
  }

  out << "\n  .section .signature, \"aw\", @progbits\n  .balign 64\n  .globl probe_results\n"
      << "probe_results:\n  .zero " << probes.size() * kRecWords * 8 << "\n";

  // Table image, runs of zero words folded
  out << "\n  .section .pagetables, \"aw\", @progbits\n  .balign 4096\n  .globl page_tables\npage_tables:\n";
  uint64_t zeros = 0;
  for (uint64_t addr = kTableBase; addr < table_end; addr += 8) {
    const uint64_t word = mem.read64(addr);
    if (word == 0) {
      zeros += 8;
      continue;
    }
    if (zeros) {
      out << "  .zero " << zeros << "\n";
      zeros = 0;
    }
    std::snprintf(line, sizeof line, "  .dword 0x%016" PRIx64 "\n", word);
    out << line;
  }
  if (zeros) {
    out << "  .zero " << zeros << "\n";
  }
}

void write_expected(const Options& opt, const std::vector<Probe>& probes, const std::string& path) {
  std::ofstream out(path);
  out << "# " << generated_by(opt) << "\n# probe cause tval value pte tval2 implicit vs_pte : description\n";
  for (size_t i = 0; i < probes.size(); ++i) {
    const Probe& probe = probes[i];
    std::ostringstream line;
    line << i;
    for (int w = 0; w < kRecWords; ++w) {
      char word[24];
      std::snprintf(word, sizeof word, " %016" PRIx64, probe.expect[w]);
      line << word;
    }
    out << line.str() << " : " << probe.text << "\n";
  }
}

int generate(const Options& opt) {
  SparseMem mem;
  PtBuilder builder(mem, kTableBase, kTableSize);
  HartCtx ctx;
  std::vector<Probe> probes;
  if (!opt.two_stage) {
    const int space = builder.new_space(opt.mode);
    probes = make_probes(opt, builder, space);
    ctx.satp = builder.satp(space, 0);
  } else {
    const int g_space = opt.g_mode != Mode::Bare ? builder.new_space(opt.g_mode) : -1;
    int vs_space = -1;
    if (opt.mode != Mode::Bare) {
      vs_space = g_space >= 0 ? builder.new_space(opt.mode, g_space, kGuestTables) : builder.new_space(opt.mode);
    }
    probes = make_guest_probes(opt, builder, vs_space, g_space);
    ctx.vsatp = vs_space >= 0 ? builder.satp(vs_space, 1) : 0;
    ctx.hgatp = g_space >= 0 ? builder.hgatp(g_space, 1) : 0;
  }
  builder.take_journal();

  // Image taken before the model's A and D updates. An empty allocation
  // returns the first free page, the end of the tables.
  const uint64_t table_end = builder.alloc_pages(0);
  SparseMem image;
  for (uint64_t addr = kTableBase; addr < table_end; addr += 8) {
    image.write64(addr, mem.read64(addr));
  }

  expect_probes(opt, mem, ctx, probes);

  // Control run: the first translating probe loses its leaf after the model
  // has answered, so the check must report it
  if (opt.corrupt) {
    for (const Probe& probe : probes) {
      if (probe.pa && probe.pte_addr) {
        image.write64(probe.pte_addr, image.read64(probe.pte_addr) & ~PTE_V);
        break;
      }
    }
  }
  write_program(opt, image, table_end, ctx, probes, opt.out + "/probes.S");
  write_expected(opt, probes, opt.out + "/expected.txt");
  std::printf("%zu probes, %" PRIu64 " table pages\n", probes.size(), (table_end - kTableBase) / 4096);
  return 0;
}

// =============================================================================
// Check
// =============================================================================

// The signature holds one 64-bit word a line, as Spike prints it with a
// granularity of 8
int check(const std::string& expected_path, const std::string& signature_path) {
  std::ifstream expected_file(expected_path);
  std::ifstream signature_file(signature_path);
  if (!expected_file || !signature_file) {
    std::printf("cannot open %s or %s\n", expected_path.c_str(), signature_path.c_str());
    return 2;
  }

  std::vector<uint64_t> seen;
  std::string line;
  while (std::getline(signature_file, line)) {
    if (line.empty()) {
      continue;
    }
    char* end = nullptr;
    seen.push_back(std::strtoull(line.c_str(), &end, 16));
    if (end == line.c_str() || *end != '\0') {
      std::printf("unparsed signature line: %s\n", line.c_str());
      return 2;
    }
  }

  static const char* kField[] = {"cause", "tval", "value", "pte", "tval2", "implicit", "vs_pte"};
  size_t passed = 0;
  size_t failed = 0;
  while (std::getline(expected_file, line)) {
    if (line.empty() || line[0] == '#') {
      continue;
    }
    std::istringstream fields(line);
    size_t index = 0;
    uint64_t expect[kRecWords];
    fields >> std::dec >> index >> std::hex;
    for (int w = 0; w < kRecWords; ++w) {
      fields >> expect[w];
    }
    const size_t colon = line.find(" : ");
    if (!fields || colon == std::string::npos) {
      std::printf("unparsed expected line: %s\n", line.c_str());
      return 2;
    }
    const std::string text = line.substr(colon + 3);

    if ((index + 1) * kRecWords > seen.size()) {
      std::printf("probe %zu: no record in the signature\n", index);
      ++failed;
      continue;
    }
    std::string diff;
    for (int w = 0; w < kRecWords; ++w) {
      const uint64_t got = seen[index * kRecWords + w];
      if (got != expect[w]) {
        char part[120];
        std::snprintf(part, sizeof part, " %s expected 0x%" PRIx64 " seen 0x%" PRIx64, kField[w], expect[w],
                      got);
        diff += part;
      }
    }
    if (diff.empty()) {
      ++passed;
    } else {
      std::printf("probe %zu: %s:%s\n", index, text.c_str(), diff.c_str());
      ++failed;
    }
  }
  if ((passed + failed) * kRecWords != seen.size()) {
    std::printf("signature holds %zu words for %zu probes\n", seen.size(), passed + failed);
    ++failed;
  }
  std::printf("%zu passed, %zu failed\n", passed, failed);
  return failed ? 1 : 0;
}

// sv39, sv48 or sv57, or VS-G for two stages with at least one paged
bool parse_mode(const std::string& text, Options& opt) {
  static const std::pair<const char*, Mode> kFirst[] = {
      {"bare", Mode::Bare}, {"sv39", Mode::Sv39}, {"sv48", Mode::Sv48}, {"sv57", Mode::Sv57}};
  static const std::pair<const char*, Mode> kG[] = {
      {"bare", Mode::Bare}, {"sv39x4", Mode::Sv39x4}, {"sv48x4", Mode::Sv48x4}, {"sv57x4", Mode::Sv57x4}};
  const size_t dash = text.find('-');
  const std::string first = text.substr(0, dash);
  bool found = false;
  for (const auto& [name, mode] : kFirst) {
    if (first == name && (dash != std::string::npos || mode != Mode::Bare)) {
      opt.mode = mode;
      found = true;
    }
  }
  if (!found) {
    return false;
  }
  opt.mode_text = text;
  opt.two_stage = dash != std::string::npos;
  if (!opt.two_stage) {
    return true;
  }
  for (const auto& [name, mode] : kG) {
    if (text.substr(dash + 1) == name) {
      opt.g_mode = mode;
      return opt.mode != Mode::Bare || mode != Mode::Bare;
    }
  }
  return false;
}

}  // namespace

// =============================================================================
// Command line
// =============================================================================

int main(int argc, char** argv) {
  if (argc < 2) {
    usage();
  }
  const std::string command = argv[1];
  if (command == "check") {
    if (argc != 4) {
      usage();
    }
    return check(argv[2], argv[3]);
  }
  if (command != "gen") {
    usage();
  }

  Options opt;
  for (int i = 2; i + 1 < argc; i += 2) {
    const std::string key = argv[i];
    const std::string value = argv[i + 1];
    if (key == "--seed") {
      opt.seed = std::strtoull(value.c_str(), nullptr, 0);
    } else if (key == "--mode") {
      if (!parse_mode(value, opt)) {
        usage();
      }
    } else if (key == "--adue") {
      opt.adue = value == "1";
    } else if (key == "--corrupt") {
      opt.corrupt = value == "1";
    } else if (key == "--mappings") {
      opt.mappings = std::atoi(value.c_str());
    } else if (key == "--out") {
      opt.out = value;
    } else {
      usage();
    }
  }
  if (opt.out.empty() || argc % 2 != 0) {
    usage();
  }
  return generate(opt);
}
