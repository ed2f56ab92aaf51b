// =============================================================================
// tests_sv57.cpp : Sv57 and Sv57x4 translation tests
// =============================================================================

#include <algorithm>
#include <map>
#include <set>
#include <vector>

#include "tb_access.h"
#include "tb_test.h"
#include "tb_world.h"

using namespace tb;
using model::Mode;

namespace {

constexpr uint64_t kGuestLeaf = model::PTE_LEAF_RWX | model::PTE_U;
constexpr uint64_t kTableGpa  = 0x1'0000'0000;
constexpr uint64_t kHostBase  = 0x20'0000'0000;
constexpr uint64_t kPaMask    = (uint64_t(1) << kPaBits) - 1;

const Mode kVsModes[] = {Mode::Bare, Mode::Sv39, Mode::Sv48, Mode::Sv57};
const Mode kGModes[] = {Mode::Bare, Mode::Sv39x4, Mode::Sv48x4, Mode::Sv57x4};

const char* mode_name(Mode mode) {
  static const char* kNames[] = {"Bare", "Sv39", "Sv48", "Sv57", "Sv39x4", "Sv48x4", "Sv57x4"};
  return kNames[static_cast<int>(mode)];
}

int levels_of(Mode mode) { return mode == Mode::Bare ? 0 : static_cast<int>(model::mode_levels(mode)); }

uint64_t level_size(int level) { return uint64_t(1) << model::level_shift(level); }

uint64_t sign_extend(uint64_t va, unsigned bits) {
  const unsigned unused = 64 - bits;
  return static_cast<uint64_t>(static_cast<int64_t>(va << unused) >> unused);
}

void need_sv57(World& world) {
  if (world.env.native()) world.env.fail("the test needs the HYP build");
  if (!world.model->hyp_sv57) world.env.fail("BUILD does not give Sv57x4, the model runs without it");
}

model::HartCtx to_ctx(const HartCsr& csr) {
  model::HartCtx ctx;
  ctx.satp = csr.satp;
  ctx.vsatp = csr.vsatp;
  ctx.hgatp = csr.hgatp;
  ctx.sum = csr.sum;
  ctx.mxr = csr.mxr;
  ctx.vsum = csr.vsum;
  ctx.vmxr = csr.vmxr;
  ctx.adue = csr.adue;
  ctx.hadue = csr.hadue;
  return ctx;
}

model::WalkResult model_walk(World& world, const HartCsr& csr, const XlateReq& req) {
  return world.model->walk(to_ctx(csr), World::to_model(req, 0));
}

// Where the model's walk of a request stops: ok, vsL (first stage, level L),
// gL (G-stage of the access), impL (G-stage of the VS level L table), range
std::string outcome(const model::WalkResult& walk) {
  if (!walk.rsp.fault) return "ok";
  if (walk.steps.empty()) return "range";
  const model::WalkStep& last = walk.steps.back();
  if (last.stage == model::Stage::First) return format("vs%d", last.level);
  if (last.table < 0) return format("g%d", last.level);
  return format("imp%d", last.table);
}

void expect_answer(World& world, const HartCsr& csr, const XlateReq& req, const XlateRsp& rsp, const char* what) {
  const model::XlateRsp expected = model_walk(world, csr, req).rsp;
  const bool same = rsp.fault == expected.fault && (rsp.fault ? rsp.cause == expected.cause && rsp.tval == expected.tval &&
                                                                    rsp.tval2 == expected.tval2 &&
                                                                    rsp.implicit == expected.implicit
                                                              : rsp.pa == expected.paddr);
  if (!same) {
    world.env.fail(format("%s: va 0x%016llx answered fault %d pa 0x%llx cause %d tval2 0x%llx implicit %d, model %s",
                          what, (unsigned long long)req.va, rsp.fault, (unsigned long long)rsp.pa, rsp.cause,
                          (unsigned long long)rsp.tval2, rsp.implicit, model::to_string(expected).c_str()));
  }
}

// Invalid encodings of a pointer and of a leaf at one level
uint64_t bad_pointer(Env& env, uint64_t pte) {
  switch (env.random(0, 4)) {
    case 0:  return pte & ~model::PTE_V;
    case 1:  return pte | model::PTE_A;
    case 2:  return pte | model::PTE_U;
    case 3:  return pte | model::PTE_W;
    default: return pte | uint64_t(1) << env.random(54, 63);
  }
}

uint64_t bad_leaf(Env& env, uint64_t pte, int level, bool g_stage) {
  switch (env.random(0, 5)) {
    case 0:  return pte & ~model::PTE_V;
    case 1:  return pte & ~model::PTE_R & ~model::PTE_X;
    case 2:  return pte | uint64_t(1) << env.random(54, 63);
    case 3:  return pte & ~model::PTE_A;
    case 4:  return g_stage ? pte & ~model::PTE_U : pte & ~model::PTE_V;
    default: return level > 0 ? pte + (uint64_t(1) << model::PTE_PPN_SHIFT) : pte & ~model::PTE_V;
  }
}

// =============================================================================
// One VS-stage mode over one G-stage mode
// =============================================================================

struct Probe {
  uint64_t    va = 0;
  std::string planted;
};

struct Pair {
  Mode     vs_mode = Mode::Bare;
  Mode     g_mode = Mode::Bare;
  int      vs_space = -1;
  int      g_space = -1;
  uint64_t vsatp = 0;
  uint64_t hgatp = 0;
  std::vector<Probe> probes;
  std::string name() const { return format("%s over %s", mode_name(vs_mode), mode_name(g_mode)); }
};

// Tables of one pair. Each probe has a root index of its own in both stages,
// so a fault planted on its path touches no other probe: a good probe, a bad
// PTE at every VS level and at every G level of the final address, and a bad
// G-stage leaf under every VS table but the shared root.
Pair build_pair(World& world, int index, Mode vs_mode, Mode g_mode) {
  Env& env = world.env;
  model::PtBuilder& builder = world.builder;
  Pair pair;
  pair.vs_mode = vs_mode;
  pair.g_mode = g_mode;
  const int vs_levels = levels_of(vs_mode);
  const int g_levels = levels_of(g_mode);
  const uint16_t asid = static_cast<uint16_t>(0x40 + index);
  const uint16_t vmid = static_cast<uint16_t>(0x100 + index);
  if (g_levels) pair.g_space = builder.new_space(g_mode);
  if (vs_levels) pair.vs_space = builder.new_space(vs_mode, pair.g_space, kTableGpa);
  pair.vsatp = vs_levels ? builder.satp(pair.vs_space, asid) : 0;
  pair.hgatp = g_levels ? builder.hgatp(pair.g_space, vmid) : uint64_t(vmid) << 44;

  std::vector<std::string> plan = {"ok", "ok", "ok"};
  for (int level = 0; level < vs_levels; ++level) plan.push_back(format("vs%d", level));
  for (int level = 0; level < g_levels; ++level) plan.push_back(format("g%d", level));
  if (vs_levels && g_levels) {
    for (int level = 0; level < vs_levels - 1; ++level) plan.push_back(format("imp%d", level));
  }

  const uint64_t host_region = kHostBase + (uint64_t(index) << 36);
  for (size_t slot = 0; slot < plan.size(); ++slot) {
    const std::string& kind = plan[slot];
    const int planted_level = kind == "ok" ? -1 : kind.back() - '0';
    const bool vs_fault = kind.rfind("vs", 0) == 0;
    const bool g_fault = kind[0] == 'g';
    const bool implicit = kind.rfind("imp", 0) == 0;

    // Leaf levels, no larger than a planted level of their stage
    int vs_leaf = vs_levels ? int(env.random(0, std::min(2, vs_levels - 1))) : -1;
    int g_leaf = g_levels ? int(env.random(0, std::min(2, g_levels - 1))) : -1;
    if (vs_fault || implicit) vs_leaf = std::min(vs_leaf, planted_level);
    if (g_fault) g_leaf = std::min(g_leaf, planted_level);

    // Guest physical region of the probe, at a G-stage root index of its own
    uint64_t gpa_base = 0;
    if (g_levels) {
      const unsigned top_shift = model::level_shift(g_levels - 1);
      uint64_t root_index = 16 + slot;
      // A Bare VS-stage over Sv57x4 reaches GPA bit 58 on every other probe
      if (!vs_levels && g_mode == Mode::Sv57x4 && slot % 2) root_index += 0x400;
      gpa_base = root_index << top_shift;
    } else {
      gpa_base = 0x40'0000'0000 + (uint64_t(index * 32 + slot) << 30);
    }

    Probe probe;
    probe.planted = kind;
    uint64_t gpa = 0;
    if (vs_levels) {
      const unsigned bits = model::mode_addr_bits(vs_mode);
      const unsigned top_shift = model::level_shift(vs_levels - 1);
      const uint64_t root_index = slot % 2 ? 511 - slot : 1 + slot;
      const uint64_t low = env.random(0, (uint64_t(1) << (top_shift - 12)) - 1) << 12;
      probe.va = sign_extend(root_index << top_shift | low, bits);
      const uint64_t vs_size = level_size(vs_leaf);
      gpa = gpa_base | (probe.va & (vs_size - 1) & ((uint64_t(1) << top_shift) - 1));
      // U on a leaf would stop a supervisor load before a later planted fault
      const uint64_t flags = model::PTE_LEAF_RWX | (vs_fault && env.chance(0.3) ? model::PTE_U : 0);
      builder.map(pair.vs_space, probe.va & ~(vs_size - 1), gpa_base, vs_leaf, flags);
      if (g_levels == 0) gpa = gpa_base | (probe.va & (vs_size - 1));
    } else {
      const uint64_t span = g_levels ? model::level_shift(g_levels - 1) : 30;
      probe.va = gpa_base | env.random(0, (uint64_t(1) << (span - 12)) - 1) << 12;
      gpa = probe.va;
    }
    if (g_levels) {
      const uint64_t g_size = level_size(g_leaf);
      const uint64_t host = host_region + (uint64_t(slot) << 30);
      builder.map(pair.g_space, gpa & ~(g_size - 1), host & ~(g_size - 1), g_leaf, kGuestLeaf);
    }

    // Faults are planted last, so that no later map replaces them
    if (vs_fault) {
      const uint64_t pte = builder.read_pte(pair.vs_space, probe.va, planted_level);
      builder.set_pte(pair.vs_space, probe.va, planted_level,
                      planted_level == vs_leaf ? bad_leaf(env, pte, planted_level, false) : bad_pointer(env, pte));
    } else if (g_fault) {
      const uint64_t pte = builder.read_pte(pair.g_space, gpa, planted_level);
      builder.set_pte(pair.g_space, gpa, planted_level,
                      planted_level == g_leaf ? bad_leaf(env, pte, planted_level, true) : bad_pointer(env, pte));
    } else if (implicit) {
      const uint64_t table = builder.pte_guest_addr(pair.vs_space, probe.va, planted_level) & ~uint64_t(0xFFF);
      const uint64_t pte = builder.read_pte(pair.g_space, table, 0);
      builder.set_pte(pair.g_space, table, 0, env.chance(0.5) ? pte & ~model::PTE_V : pte & ~model::PTE_U);
    }
    pair.probes.push_back(probe);
  }
  return pair;
}

// Per-request attributes that keep the planted fault the first one met
XlateReq plain_request(uint64_t va, int access) {
  XlateReq req;
  req.va = va;
  req.virt = true;
  req.access = access;
  return req;
}

}  // namespace

// =============================================================================
// Every VS-stage mode over every G-stage mode, faults at every level
// =============================================================================

TB_TEST(sv57_mode_pairs) {
  World& world = World::create(env);
  need_sv57(world);
  env.axi().cfg.latency_min = 8;
  env.axi().cfg.latency_max = 24;
  env.axi().cfg.r_gap = 0.1;

  std::vector<Pair> pairs;
  for (int v = 0; v < 4; ++v) {
    for (int g = 0; g < 4; ++g) pairs.push_back(build_pair(world, v * 4 + g, kVsModes[v], kGModes[g]));
  }
  world.builder.take_journal();

  // The plan of every probe, as the model sees it with a plain load
  for (const Pair& pair : pairs) {
    HartCsr csr;
    csr.vsatp = pair.vsatp;
    csr.hgatp = pair.hgatp;
    for (const Probe& probe : pair.probes) {
      const std::string seen = outcome(model_walk(world, csr, plain_request(probe.va, kLoad)));
      if (seen != probe.planted) {
        env.fail(format("%s: probe 0x%016llx planted %s, the model stops at %s", pair.name().c_str(),
                        (unsigned long long)probe.va, probe.planted.c_str(), seen.c_str()));
      }
    }
  }

  // Pairs in rounds, one pair per hart, each with a VMID and ASID of its own
  std::map<std::string, std::set<std::string>> covered;
  std::map<int, int> causes;
  int implicit_faults = 0;
  const size_t rounds = (pairs.size() + kNumHarts - 1) / kNumHarts;
  env.watchdog = std::max<uint64_t>(env.watchdog, env.cycle() + 120000 * rounds);
  for (size_t round = 0; round < rounds; ++round) {
    for (int hart = 0; hart < kNumHarts; ++hart) {
      const size_t index = round * kNumHarts + hart;
      if (index >= pairs.size()) continue;
      const Pair& pair = pairs[index];
      HartCsr& csr = env.csr[hart];
      csr.vsatp = pair.vsatp;
      csr.hgatp = pair.hgatp;
      csr.sum = env.chance(0.5);
      csr.mxr = env.chance(0.5);
      csr.vsum = env.chance(0.5);
      csr.vmxr = env.chance(0.5);
      csr.adue = false;
      csr.hadue = false;
    }
    env.run(kContextDelay + 1);

    for (int hart = 0; hart < kNumHarts; ++hart) {
      const size_t index = round * kNumHarts + hart;
      if (index >= pairs.size()) continue;
      const Pair& pair = pairs[index];
      for (int port = 0; port < 2; ++port) {
        CorePort& core = env.core(hart, port);
        core.rate = 0.6;
        core.on_response = [&world, &covered, &causes, &implicit_faults, &pairs, index, hart](
                               const Accepted& record, const XlateRsp& rsp, uint64_t) {
          const std::string where = outcome(model_walk(world, world.env.csr[hart], record.req));
          covered[pairs[index].name()].insert(where);
          ++causes[rsp.fault ? rsp.cause : 0];
          implicit_faults += rsp.implicit;
        };
        std::vector<XlateReq> reqs;
        for (const Probe& probe : pair.probes) {
          const uint64_t offset = env.random(0, 511) << 3;
          reqs.push_back(plain_request(probe.va + offset, port == kItlb ? kFetch : kLoad));
          for (int extra = 0; extra < 2; ++extra) {
            XlateReq req = plain_request(probe.va + (env.random(0, 511) << 3), kLoad);
            req.priv_u = env.chance(0.3);
            req.access = port == kItlb ? kFetch : (env.chance(0.4) ? kStore : kLoad);
            req.hlvx = port == kDtlb && req.access == kLoad && env.chance(0.2);
            reqs.push_back(req);
          }
        }
        std::shuffle(reqs.begin(), reqs.end(), env.rng());
        for (const XlateReq& req : reqs) core.push(req);
      }
    }
    world.drain(100000);
    for (int hart = 0; hart < kNumHarts; ++hart) {
      env.core(hart, kItlb).on_response = nullptr;
      env.core(hart, kDtlb).on_response = nullptr;
    }
  }

  // Every planted stop was answered at least once
  for (const Pair& pair : pairs) {
    for (const Probe& probe : pair.probes) {
      if (!covered[pair.name()].count(probe.planted)) {
        env.fail(format("%s: no answer stopped at %s", pair.name().c_str(), probe.planted.c_str()));
      }
    }
  }
  env.note(format("%llu answers: translations %d, page faults %d/%d/%d, guest-page faults %d/%d/%d, implicit %d",
                  (unsigned long long)world.responses_checked, causes[0], causes[12], causes[13], causes[15],
                  causes[20], causes[21], causes[23], implicit_faults));
}

// =============================================================================
// Address range edges of Sv57 and Sv57x4
// =============================================================================

TB_TEST(sv57_range_edges) {
  World& world = World::create(env);
  need_sv57(world);
  model::PtBuilder& builder = world.builder;
  const int plain = builder.new_space(Mode::Sv57);
  const int g_space = builder.new_space(Mode::Sv57x4);
  const int vs_space = builder.new_space(Mode::Sv57, g_space, kTableGpa);

  // Top and bottom pages of both halves at V=0 and V=1
  const uint64_t low_top = 0x00FF'FFFF'FFFF'F000;
  const uint64_t high_bottom = 0xFF00'0000'0000'0000;
  builder.map(plain, low_top, 0x9000'1000, 0, model::PTE_LEAF_RWX);
  builder.map(plain, high_bottom, 0x9000'2000, 0, model::PTE_LEAF_RWX);
  builder.map(vs_space, low_top, 0x3000'0000, 0, model::PTE_LEAF_RWX);
  builder.map(vs_space, high_bottom, 0x3000'1000, 0, model::PTE_LEAF_RWX);
  builder.map(g_space, 0x3000'0000, 0xA000'0000, 0, kGuestLeaf);
  builder.map(g_space, 0x3000'1000, 0xA000'1000, 0, kGuestLeaf);

  // Guest physical pages under vsatp Bare that differ only in bits 58:57
  const uint64_t guest_low = 0x0000'1234'5678'9000;
  const uint64_t top_bits[] = {0, uint64_t(1) << 57, uint64_t(1) << 58, uint64_t(3) << 57};
  for (int i = 0; i < 4; ++i) builder.map(g_space, guest_low | top_bits[i], 0xB000'0000 + 0x1000 * i, 0, kGuestLeaf);
  builder.take_journal();

  HartCsr& csr = env.csr[0];
  csr.satp = builder.satp(plain, 5);
  csr.vsatp = builder.satp(vs_space, 6);
  csr.hgatp = builder.hgatp(g_space, 9);
  env.run(kContextDelay + 1);

  auto request = [&](uint64_t va, bool virt, int access) {
    XlateReq req;
    req.va = va;
    req.virt = virt;
    req.access = access;
    return req;
  };

  // Canonical pages fill the L1 and the L2, then every address that differs
  // from them only above bit 56 must fault without a PTE read
  const uint64_t canonical[] = {low_top | 0x18, high_bottom | 0x20};
  const int above[] = {57, 58, 59, 62, 63};
  for (int virt = 0; virt < 2; ++virt) {
    for (uint64_t va : canonical) {
      for (int port = 0; port < 2; ++port) {
        const XlateReq req = request(va, virt, port == kItlb ? kFetch : kLoad);
        expect_answer(world, csr, req, world.translate(0, port, req), "canonical Sv57 page");
      }
      for (int bit : above) {
        for (int port = 0; port < 2; ++port) {
          const XlateReq req = request(va ^ uint64_t(1) << bit, virt, port == kItlb ? kFetch : kStore);
          const uint64_t reads = env.axi().reads_total;
          const XlateRsp rsp = world.translate(0, port, req);
          expect_answer(world, csr, req, rsp, "Sv57 address not sign extended");
          if (!rsp.fault || rsp.tval2 != 0 || rsp.implicit) {
            env.fail(format("V=%d va 0x%016llx not sign extended was answered without a page fault", virt,
                            (unsigned long long)req.va));
          }
          if (env.axi().reads_total != reads) {
            env.fail(format("V=%d va 0x%016llx not sign extended read %llu PTEs", virt, (unsigned long long)req.va,
                            (unsigned long long)(env.axi().reads_total - reads)));
          }
        }
      }
    }
  }

  // vsatp Bare over Sv57x4: bits 58:57 select four host pages, in the L1 and in the L2
  csr.vsatp = 0;
  env.run(kContextDelay + 1);
  std::vector<uint64_t> answers;
  for (int pass = 0; pass < 2; ++pass) {
    for (int i = 0; i < 4; ++i) {
      const XlateReq req = request(guest_low | top_bits[i] | 0x2C8, true, kFetch);
      const XlateRsp rsp = world.translate(0, kItlb, req);
      expect_answer(world, csr, req, rsp, "guest physical page by bits 58:57, ITLB");
      if (pass == 0) answers.push_back(rsp.pa);
    }
  }
  for (int i = 0; i < 4; ++i) {
    // The ITLB misses filled the L2; the DTLB misses and hits there
    const XlateReq req = request(guest_low | top_bits[i] | 0x2D0, true, kLoad);
    uint64_t latency = 0;
    const XlateRsp rsp = world.translate(0, kDtlb, req, &latency);
    expect_answer(world, csr, req, rsp, "guest physical page by bits 58:57, L2");
    if (latency != 8) {
      env.fail(format("GPA 0x%016llx: DTLB miss answered after %llu cycles, an L2 hit takes 8",
                      (unsigned long long)req.va, (unsigned long long)latency));
    }
  }
  std::set<uint64_t> distinct;
  for (uint64_t pa : answers) distinct.insert(pa >> 12);
  if (distinct.size() != 4) env.fail(format("four guest pages gave %zu host pages", distinct.size()));

  // Bits 63:59 of the guest physical address: a guest-page fault with the
  // whole address in tval2, never a hit on the entry of the low page
  for (int bit = 59; bit < 64; ++bit) {
    for (int i : {0, 3}) {
      for (int port = 0; port < 2; ++port) {
        const XlateReq req = request(guest_low | top_bits[i] | uint64_t(1) << bit | 0x40, true,
                                     port == kItlb ? kFetch : kLoad);
        const uint64_t reads = env.axi().reads_total;
        const XlateRsp rsp = world.translate(0, port, req);
        expect_answer(world, csr, req, rsp, "guest physical address above bit 58");
        const int cause = port == kItlb ? 20 : 21;
        if (!rsp.fault || rsp.cause != cause || rsp.tval2 != req.va >> 2 || rsp.implicit) {
          env.fail(format("GPA 0x%016llx: fault %d cause %d tval2 0x%llx, expected cause %d with tval2 0x%llx",
                          (unsigned long long)req.va, rsp.fault, rsp.cause, (unsigned long long)rsp.tval2, cause,
                          (unsigned long long)(req.va >> 2)));
        }
        if (env.axi().reads_total != reads) env.fail(format("GPA 0x%016llx out of range read PTEs", (unsigned long long)req.va));
      }
    }
  }
}

// =============================================================================
// 256 TiB leaves in either stage and in both
// =============================================================================

TB_TEST(sv57_huge_pages) {
  World& world = World::create(env);
  need_sv57(world);
  model::PtBuilder& builder = world.builder;

  // VS-stage 256 TiB leaf over 4 KiB and 2 MiB G-stage pages, G-stage
  // 256 TiB leaf under 4 KiB VS pages, and both stages 256 TiB
  const int g_small = builder.new_space(Mode::Sv57x4);
  const int vs_huge = builder.new_space(Mode::Sv57, g_small, kTableGpa);
  const uint64_t vs_huge_va = 0xFF80'0000'0000'0000 | uint64_t(0x1FE) << 48;  // root index 0x1FE, upper half
  const uint64_t huge_gpa = uint64_t(0x23) << 48;
  builder.map(vs_huge, vs_huge_va, huge_gpa, 4, model::PTE_LEAF_RWX);
  const std::vector<uint64_t> offsets = {0x0, 0x60'0000, 0x2000'1000, 0x7'4000'0000, 0x1234'5678'9000, 0xFFFF'FFFF'F000};
  for (size_t i = 0; i < offsets.size(); ++i) {
    const int level = i % 2;
    const uint64_t size = level_size(level);
    builder.map(g_small, (huge_gpa + offsets[i]) & ~(size - 1), (0x40'0000'0000 + (i << 24)) & ~(size - 1), level,
                kGuestLeaf);
  }

  const int g_huge = builder.new_space(Mode::Sv57x4);
  const int vs_small = builder.new_space(Mode::Sv57, g_huge, kTableGpa);
  const uint64_t small_va = 0x0012'3456'7800'0000;
  const uint64_t g_huge_gpa = uint64_t(0x37) << 48;
  builder.map(g_huge, g_huge_gpa, uint64_t(0x5) << 48, 4, kGuestLeaf);
  for (size_t i = 0; i < offsets.size(); ++i) {
    builder.map(vs_small, small_va + (i << 12), g_huge_gpa + offsets[i], 0, model::PTE_LEAF_RWX);
  }
  const int vs_both = builder.new_space(Mode::Sv57, g_huge, kTableGpa + 0x100'0000);
  const uint64_t both_va = uint64_t(0x77) << 48;
  builder.map(vs_both, both_va, g_huge_gpa, 4, model::PTE_LEAF_RWX);

  const int plain = builder.new_space(Mode::Sv57);
  const uint64_t plain_va = uint64_t(0x55) << 48;
  builder.map(plain, plain_va, uint64_t(0x9) << 48, 4, model::PTE_LEAF_RWX);
  builder.take_journal();

  struct Case {
    const char* name;
    uint64_t satp;
    uint64_t vsatp;
    uint64_t hgatp;
    bool virt;
    uint64_t va;
  };
  const Case cases[] = {
      {"V=0 256 TiB", builder.satp(plain, 3), 0, 0, false, plain_va},
      {"VS 256 TiB over small G pages", 0, builder.satp(vs_huge, 4), builder.hgatp(g_small, 21), true, vs_huge_va},
      {"small VS pages over a G 256 TiB", 0, builder.satp(vs_small, 5), builder.hgatp(g_huge, 22), true, small_va},
      {"256 TiB in both stages", 0, builder.satp(vs_both, 6), builder.hgatp(g_huge, 22), true, both_va},
  };
  for (const Case& item : cases) {
    HartCsr& csr = env.csr[0];
    csr.satp = item.satp;
    csr.vsatp = item.vsatp;
    csr.hgatp = item.hgatp;
    env.run(kContextDelay + 1);
    const bool vs_small_pages = item.va == small_va;

    // Twice over every address, ITLB then DTLB, so both L1s and the L2 answer
    for (int pass = 0; pass < 2; ++pass) {
      for (size_t i = 0; i < offsets.size(); ++i) {
        const uint64_t va = (vs_small_pages ? small_va + (i << 12) : item.va + offsets[i]) | 0x5A8;
        for (int port = 0; port < 2; ++port) {
          XlateReq req;
          req.va = va;
          req.virt = item.virt;
          req.access = port == kItlb ? kFetch : kLoad;
          const XlateRsp rsp = world.translate(0, port, req);
          expect_answer(world, csr, req, rsp, item.name);
          if (rsp.fault) env.fail(format("%s: va 0x%016llx faulted with cause %d", item.name, (unsigned long long)va, rsp.cause));
        }
      }
    }

    // A whole 256 TiB entry answers far from its first address in the L1
    if (item.va == plain_va || item.va == both_va) {
      XlateReq req;
      req.virt = item.virt;
      req.access = kLoad;
      req.va = item.va + 0x10;
      world.translate(0, kDtlb, req);
      req.va = item.va + 0xABCD'EF01'2340;
      uint64_t latency = 0;
      const XlateRsp rsp = world.translate(0, kDtlb, req, &latency);
      expect_answer(world, csr, req, rsp, item.name);
      if (latency != 2) {
        env.fail(format("%s: va 0x%016llx in a cached 256 TiB page took %llu cycles, an L1 hit takes 2", item.name,
                        (unsigned long long)req.va, (unsigned long long)latency));
      }
    }
  }
}

// =============================================================================
// Walk budgets of Sv57 over Sv57x4
// =============================================================================

namespace {

struct WalkTimes {
  std::vector<uint64_t> starts;
  std::vector<uint64_t> ends;
};

// Walk handshake of hart 0 between its L2 slice and the walker, the points of
// the guest walk latency figure
void watch_walks(Env& env, WalkTimes& times) {
  const Signal walk_valid("walk_valid");
  const Signal walk_ready("walk_ready");
  const Signal rsp_valid("walk_rsp_valid");
  env.monitors.push_back([&env, &times, walk_valid, walk_ready, rsp_valid] {
    env.dut().eval();
    if (walk_valid.bit(0) && walk_ready.bit(0)) times.starts.push_back(env.cycle());
    if (rsp_valid.bit(0)) times.ends.push_back(env.cycle());
  });
}

struct GuestSpace {
  int g_space = -1;
  int vs_space = -1;
};

// Sv57 over Sv57x4 with its VS tables at a guest physical address above bit 47
GuestSpace sv57_guest(model::PtBuilder& builder) {
  GuestSpace space;
  space.g_space = builder.new_space(Mode::Sv57x4);
  space.vs_space = builder.new_space(Mode::Sv57, space.g_space, uint64_t(0xC1) << 48);
  return space;
}

}  // namespace

TB_TEST(sv57_warm_walk) {
  World& world = World::create(env);
  need_sv57(world);
  model::PtBuilder& builder = world.builder;
  const GuestSpace space = sv57_guest(builder);
  const uint64_t va_base = 0xFFAB'CDEF'1230'0000;
  const uint64_t gpa_base = 0x00F5'4321'0980'0000;
  for (int page = 0; page < 8; ++page) {
    builder.map(space.vs_space, va_base + 0x1000 * page, gpa_base + 0x1000 * page, 0, model::PTE_LEAF_RWX);
    builder.map(space.g_space, gpa_base + 0x1000 * page, 0x9000'0000 + 0x1000 * page, 0, kGuestLeaf);
  }
  builder.take_journal();
  env.csr[0].vsatp = builder.satp(space.vs_space, 1);
  env.csr[0].hgatp = builder.hgatp(space.g_space, 3);
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = 40;
  WalkTimes times;
  watch_walks(env, times);

  // Cold miss by fetch, then the L2 hit by load
  XlateReq req;
  req.virt = true;
  req.va = va_base;
  req.access = kFetch;
  uint64_t cold = 0;
  const uint64_t cold_reads = env.axi().reads_total;
  world.translate(0, kItlb, req, &cold);
  const uint64_t cold_count = env.axi().reads_total - cold_reads;
  req.access = kLoad;
  uint64_t l2_hit = 0;
  world.translate(0, kDtlb, req, &l2_hit);
  uint64_t l1_hit = 0;
  world.translate(0, kDtlb, req, &l1_hit);

  // Pages of the same leaf tables: every non-leaf level of both stages is cached
  uint64_t worst_walk = 0;
  uint64_t worst_port = 0;
  for (int page = 1; page < 8; ++page) {
    req.va = va_base + 0x1000 * page + 0x38;
    const uint64_t reads_before = env.axi().reads_total;
    times.starts.clear();
    times.ends.clear();
    uint64_t latency = 0;
    world.translate(0, kDtlb, req, &latency);
    const uint64_t reads = env.axi().reads_total - reads_before;
    if (times.starts.size() != 1 || times.ends.size() != 1) {
      env.fail(format("page %d: %zu walk requests and %zu walk results, expected one of each", page,
                      times.starts.size(), times.ends.size()));
    }
    if (reads != 2) env.fail(format("page %d: warm walk made %llu PTE reads, expected 2", page, (unsigned long long)reads));
    worst_walk = std::max(worst_walk, times.ends[0] - times.starts[0]);
    worst_port = std::max(worst_port, latency);
  }
  env.monitors.pop_back();

  report_figure("sv57_cold_miss_reads", double(cold_count), "reads");
  report_figure("sv57_cold_miss_latency", double(cold), "cycles");
  report_figure("sv57_l2_hit_latency_after_l1", double(l2_hit) - 2, "cycles");
  report_figure("sv57_l1_hit_latency", double(l1_hit), "cycles");
  report_figure("sv57_warm_miss_latency_at_port", double(worst_port), "cycles");
  report_figure("sv57_warm_walk", double(worst_walk), "cycles");
  if (l1_hit != 2) env.fail(format("L1 hit of Sv57 over Sv57x4 took %llu cycles, expected 2", (unsigned long long)l1_hit));
  if (l2_hit != 8) env.fail(format("L2 hit of Sv57 over Sv57x4 took %llu cycles, expected 8", (unsigned long long)l2_hit));
  if (worst_walk > 96) {
    env.fail(format("warm Sv57 over Sv57x4 walk took %llu cycles from request to result, limit 96",
                    (unsigned long long)worst_walk));
  }
}

TB_TEST(sv57_cold_walk) {
  World& world = World::create(env);
  need_sv57(world);
  model::PtBuilder& builder = world.builder;
  const int g_space = builder.new_space(Mode::Sv57x4);

  // VS tables by hand, each table page and the final page under a G-stage
  // root index of its own, so that no walk-cache entry filled during the
  // walk serves a later G-stage walk of it
  const uint64_t va = 0x00AB'CDEF'1234'5000;
  const uint64_t gpa = uint64_t(0x70) << 48 | 0x0987'6000;
  uint64_t table_gpa[5];
  uint64_t table_host[5];
  for (int level = 4; level >= 0; --level) {
    table_gpa[level] = uint64_t(0x60 + level) << 48 | uint64_t(level) << 39 | 0x3000;
    table_host[level] = builder.alloc_pages(1);
    builder.map(g_space, table_gpa[level], table_host[level], 0, kGuestLeaf);
  }
  for (int level = 4; level >= 0; --level) {
    const uint64_t index = va >> model::level_shift(level) & 0x1FF;
    const uint64_t pte = level ? model::pte_make(table_gpa[level - 1], model::PTE_V)
                               : model::pte_make(gpa, model::PTE_LEAF_RWX);
    builder.write_pte_at(table_host[level] + 8 * index, pte);
  }
  builder.map(g_space, gpa, 0x0ABC'DEF0'1000, 0, kGuestLeaf);
  builder.take_journal();
  HartCsr& csr = env.csr[0];
  csr.vsatp = model::mode_field(Mode::Sv57) << 60 | uint64_t(1) << 44 | table_gpa[4] >> 12;
  csr.hgatp = builder.hgatp(g_space, 3);
  env.run(kContextDelay + 1);

  // Every PTE read on AXI, in order, against the model's walk
  std::vector<uint64_t> addresses;
  env.axi().on_read_issue = [&](const ReadEvent& event) {
    if (event.id < 8) addresses.push_back(event.addr);
  };
  XlateReq req;
  req.va = va | 0x9A8;
  req.virt = true;
  req.access = kLoad;
  const XlateRsp rsp = world.translate(0, kDtlb, req);
  env.axi().on_read_issue = nullptr;
  expect_answer(world, csr, req, rsp, "cold Sv57 over Sv57x4");
  if (rsp.fault) env.fail(format("cold Sv57 over Sv57x4 walk faulted with cause %d", rsp.cause));
  const model::WalkResult walk = model_walk(world, csr, req);
  report_figure("sv57_cold_walk_reads", double(addresses.size()), "reads");
  if (walk.steps.size() != 35) {
    env.fail(format("the model reads %zu PTEs, the specification's table gives 35", walk.steps.size()));
  }
  if (addresses.size() != walk.steps.size()) {
    env.fail(format("cold walk read %zu PTEs, expected %zu", addresses.size(), walk.steps.size()));
  }
  for (size_t i = 0; i < addresses.size(); ++i) {
    if ((addresses[i] & ~uint64_t(7)) != walk.steps[i].addr) {
      env.fail(format("PTE read %zu at 0x%llx, the model reads 0x%llx", i, (unsigned long long)addresses[i],
                      (unsigned long long)walk.steps[i].addr));
    }
  }
}

TB_TEST(sv57_concurrent_walks) {
  World& world = World::create(env);
  need_sv57(world);
  model::PtBuilder& builder = world.builder;
  const GuestSpace space = sv57_guest(builder);

  // One page per walk, each under root indices of its own in both stages
  constexpr int kWalks = 8;
  std::vector<uint64_t> pages;
  for (int walk = 0; walk < kWalks; ++walk) {
    const uint64_t va = sign_extend(uint64_t(0x100 + 17 * walk) << 48 | uint64_t(walk) << 39 | 0x5000, 57);
    const uint64_t gpa = uint64_t(0x10 + walk) << 48 | uint64_t(walk) << 30 | 0x7000;
    builder.map(space.vs_space, va, gpa, 0, model::PTE_LEAF_RWX);
    builder.map(space.g_space, gpa, 0x9000'0000 + 0x1000 * walk, 0, kGuestLeaf);
    pages.push_back(va);
  }
  builder.take_journal();
  for (int hart = 0; hart < kNumHarts; ++hart) {
    env.csr[hart].vsatp = builder.satp(space.vs_space, 1);
    env.csr[hart].hgatp = builder.hgatp(space.g_space, 3);
  }
  env.run(kContextDelay + 1);

  AxiConfig& cfg = env.axi().cfg;
  cfg.latency_min = 20;
  cfg.latency_max = 120;
  cfg.ar_ready = 0.4;
  cfg.r_gap = 0.5;
  cfg.aw_ready = 0.5;
  cfg.w_ready = 0.5;
  cfg.b_gap = 0.5;
  cfg.interleave = true;

  // The eight misses are presented in the same cycle on as many ports
  for (int walk = 0; walk < kWalks; ++walk) {
    const int port_index = walk % (2 * kNumHarts);
    XlateReq req;
    req.va = pages[walk] | 0x1F0;
    req.virt = true;
    req.access = port_index % 2 ? kLoad : kFetch;
    env.core(port_index / 2, port_index % 2).push(req);
  }
  const uint64_t reads = env.axi().reads_total;
  world.drain(60000);
  report_figure("sv57_concurrent_walk_reads", double(env.axi().reads_total - reads), "reads");
  report_figure("sv57_walker_reads_outstanding", double(env.axi().max_walker_reads), "reads");
  if (env.axi().max_walker_reads < kWalks) {
    env.fail(format("at most %d PTE reads were outstanding, eight walks were asked at once", env.axi().max_walker_reads));
  }
}

// =============================================================================
// Hit latencies at Sv57
// =============================================================================

TB_TEST(sv57_hit_latency) {
  World& world = World::create(env);
  if (!env.native() && !world.model->hyp_sv57) env.fail("BUILD does not give Sv57, the model runs without it");
  model::PtBuilder& builder = world.builder;
  const int plain = builder.new_space(Mode::Sv57);
  const uint64_t va_base = 0xFF12'3456'789A'0000;
  for (int page = 0; page < 8; ++page) {
    builder.map(plain, va_base + 0x1000 * page, 0x9000'0000 + 0x1000 * page, 0, model::PTE_LEAF_RWX);
  }
  builder.take_journal();
  env.csr[0].satp = builder.satp(plain, 7);
  env.run(kContextDelay + 1);

  XlateReq req;
  uint64_t worst_l1 = 0;
  uint64_t worst_l2 = 0;
  for (int page = 0; page < 8; ++page) {
    req.va = va_base + 0x1000 * page + 0x10;
    req.access = kFetch;
    world.translate(0, kItlb, req);
    uint64_t latency = 0;
    world.translate(0, kItlb, req, &latency);
    worst_l1 = std::max(worst_l1, latency);
    req.access = kLoad;
    world.translate(0, kDtlb, req, &latency);
    worst_l2 = std::max(worst_l2, latency);
    world.translate(0, kDtlb, req, &latency);
    worst_l1 = std::max(worst_l1, latency);
  }
  report_figure("sv57_v0_l1_hit_latency", double(worst_l1), "cycles");
  report_figure("sv57_v0_l2_hit_latency_after_l1", double(worst_l2) - 2, "cycles");
  if (worst_l1 != 2) env.fail(format("Sv57 L1 hit took up to %llu cycles, expected 2", (unsigned long long)worst_l1));
  if (worst_l2 != 8) env.fail(format("Sv57 L2 hit took up to %llu cycles, expected 8", (unsigned long long)worst_l2));
}

// =============================================================================
// BUILD register
// =============================================================================

TB_TEST(sv57_build) {
  World& world = World::create(env);
  const ApbResult build = env.apb().read(kRegBuild);
  const bool hyp = !env.native();
  const uint32_t modes = hyp ? kBuildSv57 | kBuildSv57x4 : kBuildSv57;
  const uint32_t expected = uint32_t(hyp) | modes | uint32_t(kNumHarts) << 8 | world.cluster << 16 | kBuildRelease << 24;
  if (build.error || build.data != expected) {
    env.fail(format("BUILD reads 0x%08x (error %d), expected 0x%08x", build.data, build.error, expected));
  }
  if ((build.data >> 28) != 1 || (build.data >> 24 & 0xF) != 1) env.fail("BUILD does not give release 1.1");

  // Read-only: a write completes with PSLVERR and changes nothing
  const ApbResult write = env.apb().write(kRegBuild, ~build.data);
  const ApbResult again = env.apb().read(kRegBuild);
  if (!write.error) env.fail("a write to BUILD completed without PSLVERR");
  if (again.data != build.data) env.fail(format("BUILD reads 0x%08x after a write, 0x%08x before", again.data, build.data));
  if (hyp != world.model->hyp_sv57) env.fail("the model's Sv57x4 option does not follow BUILD");
}
