// =============================================================================
// tests_private.cpp : walk caches that each hart sees as its own
// =============================================================================

#include <array>
#include <memory>
#include <string>

#include "tb_test.h"
#include "tb_world.h"

using namespace tb;
using model::Mode;

namespace {

constexpr int      kPages      = 24;
constexpr int      kRequests   = 300;
constexpr int      kLatency    = 40;
constexpr int      kSlowLatency = 200;
constexpr uint16_t kAsid       = 5;
constexpr uint16_t kOtherAsid  = 6;
constexpr uint16_t kVmid       = 0x33;

// Frames, guest pages and VS table bases of hart 0 and hart 1
constexpr uint64_t kFrames[2]   = {0x10'0000'0000, 0x20'0000'0000};
constexpr uint64_t kGuest[2]    = {0x4000'0000, 0x5000'0000};
constexpr uint64_t kVsTables[2] = {0x1000'0000, 0x2000'0000};

// =============================================================================
// Cases
// =============================================================================

enum class Layout {
  Single,
  GStage,
  VsTables,
  GTables,
  GRoot
};

// Single: a satp tree per hart. GStage: vsatp Bare over a G-stage tree per
// hart. VsTables: a VS tree per hart over one G-stage tree. GTables: one
// vsatp, its VS tables copied into a G-stage tree per hart and the copy's
// leaves moved to other guest pages. GRoot: the same copies with the same
// leaves, each G-stage tree mapping the guest pages to frames of its own.
enum class Timing {
  Random,     // random pages on both harts, about one request a cycle
  Together,   // one page at a time on both harts, up to 6 cycles apart
  InTurn      // one page at a time, one hart after the other
};

struct Case {
  Layout   layout = Layout::Single;
  Mode     mode   = Mode::Sv39;
  bool     global = false;
  std::array<uint16_t, 2> asid = {kAsid, kAsid};
  Timing   timing = Timing::Random;
};

model::HartCtx to_ctx(const HartCsr& csr) {
  model::HartCtx ctx;
  ctx.satp = csr.satp;
  ctx.vsatp = csr.vsatp;
  ctx.hgatp = csr.hgatp;
  return ctx;
}

// Eight pages in each of three 2 MiB regions, the last one at the top of the
// mode's range (of its lower half for a first-stage mode)
uint64_t page_va(Mode mode, int page) {
  const unsigned bits = model::mode_addr_bits(mode) - (model::mode_is_guest(mode) ? 0 : 1);
  const uint64_t regions[3] = {0x4000'0000, 0x4020'0000, (uint64_t{1} << bits) - 0x20'0000};
  return regions[page / 8] + (uint64_t(page % 8) << 12);
}

// Mode of the addresses that the requests carry
Mode request_mode(const Case& c) {
  return c.layout == Layout::Single || c.layout == Layout::GStage ? c.mode : Mode::Sv39;
}

uint64_t frame(int hart, int page) { return kFrames[hart] + (uint64_t(page) << 12); }

uint64_t guest_page(int hart, int page) { return kGuest[hart] + (uint64_t(page) << 12); }

// Sets G in every PTE from the root to each leaf
void make_global(model::PtBuilder& builder, int space, Mode mode) {
  const int levels = static_cast<int>(model::mode_levels(mode));
  for (int page = 0; page < kPages; ++page) {
    for (int level = levels - 1; level >= 0; --level) {
      const uint64_t va = page_va(mode, page);
      builder.set_pte(space, va, level, builder.read_pte(space, va, level) | model::PTE_G);
    }
  }
}

// =============================================================================
// Tables of hart 0 and hart 1
// =============================================================================

std::array<HartCsr, 2> build_tables(World& world, const Case& c) {
  model::PtBuilder& builder = world.builder;
  const uint64_t g_leaf = model::PTE_LEAF_RWX | model::PTE_U;
  const Mode vs_mode = request_mode(c);
  std::array<HartCsr, 2> csr;

  switch (c.layout) {
    case Layout::Single:
      for (int hart = 0; hart < 2; ++hart) {
        const int space = builder.new_space(c.mode);
        for (int page = 0; page < kPages; ++page) {
          builder.map(space, page_va(c.mode, page), frame(hart, page), 0, model::PTE_LEAF_RWX);
        }
        if (c.global) make_global(builder, space, c.mode);
        csr[hart].satp = builder.satp(space, c.asid[hart]);
      }
      break;

    case Layout::GStage:
      for (int hart = 0; hart < 2; ++hart) {
        const int space = builder.new_space(c.mode);
        for (int page = 0; page < kPages; ++page) {
          builder.map(space, page_va(c.mode, page), frame(hart, page), 0, g_leaf);
        }
        csr[hart].hgatp = builder.hgatp(space, kVmid);
      }
      break;

    case Layout::VsTables: {
      const int g_space = builder.new_space(c.mode);
      for (int hart = 0; hart < 2; ++hart) {
        const int vs_space = builder.new_space(vs_mode, g_space, kVsTables[hart]);
        for (int page = 0; page < kPages; ++page) {
          builder.map(vs_space, page_va(vs_mode, page), guest_page(hart, page), 0, model::PTE_LEAF_RWX);
          builder.map(g_space, guest_page(hart, page), frame(hart, page), 0, g_leaf);
        }
        csr[hart].vsatp = builder.satp(vs_space, c.asid[hart]);
        csr[hart].hgatp = builder.hgatp(g_space, kVmid);
      }
      break;
    }

    case Layout::GTables:
    case Layout::GRoot: {
      const int g_first = builder.new_space(c.mode);
      const int vs_first = builder.new_space(vs_mode, g_first, kVsTables[0]);
      for (int page = 0; page < kPages; ++page) {
        builder.map(vs_first, page_va(vs_mode, page), guest_page(0, page), 0, model::PTE_LEAF_RWX);
        builder.map(g_first, guest_page(0, page), frame(0, page), 0, g_leaf);
      }

      // Same guest addresses of every VS table, other host pages and leaves
      const int g_second = builder.new_space(c.mode);
      const int vs_second = builder.copy_guest_space(vs_first, g_second);
      const int guest = c.layout == Layout::GTables ? 1 : 0;
      for (int page = 0; page < kPages; ++page) {
        if (guest != 0) builder.map(vs_second, page_va(vs_mode, page), guest_page(1, page), 0, model::PTE_LEAF_RWX);
        builder.map(g_second, guest_page(guest, page), frame(1, page), 0, g_leaf);
      }
      csr[0].vsatp = builder.satp(vs_first, c.asid[0]);
      csr[0].hgatp = builder.hgatp(g_first, kVmid);
      csr[1].vsatp = builder.satp(vs_second, c.asid[1]);
      csr[1].hgatp = builder.hgatp(g_second, kVmid);
      break;
    }
  }
  builder.take_journal();
  return csr;
}

// Each tree must translate every page to its own frame, global as the case says
void check_tables(World& world, const Case& c, const std::array<HartCsr, 2>& csr) {
  for (int page = 0; page < kPages; ++page) {
    model::XlateReq req;
    req.vaddr = page_va(request_mode(c), page);
    req.virt = c.layout != Layout::Single;
    for (int hart = 0; hart < 2; ++hart) {
      const model::WalkResult walk = world.model->walk(to_ctx(csr[hart]), req);
      if (walk.rsp.fault || walk.rsp.paddr != frame(hart, page)) {
        world.env.fail(format("the tables of hart %d give %s for page %d, expected pa 0x%llx", hart,
                              model::to_string(walk.rsp).c_str(), page, (unsigned long long)frame(hart, page)));
      }
      if (walk.global != c.global) {
        world.env.fail(format("the tables of hart %d give page %d global %d", hart, page, walk.global));
      }
    }
  }
}

// =============================================================================
// Answers
// =============================================================================

struct Tally {
  int answers = 0;
  int wrong = 0;
  int other_hart = 0;
  std::string first;
};

// Every answer goes through the scoreboard, and its failures are counted
// rather than ending the run
std::shared_ptr<Tally> tally_answers(World& world, const std::array<HartCsr, 2>& csr) {
  auto tally = std::make_shared<Tally>();
  const std::array<model::HartCtx, 2> own = {to_ctx(csr[0]), to_ctx(csr[1])};
  world.env.check = [&world, tally, own](const Accepted& record, const XlateRsp& rsp, uint64_t cycle) {
    ++tally->answers;
    if (world.check(record, rsp, cycle).empty()) return std::string();
    ++tally->wrong;

    model::XlateRsp seen;
    seen.tag = static_cast<uint8_t>(record.tag);
    seen.fault = rsp.fault;
    seen.paddr = rsp.pa;
    seen.cause = static_cast<uint8_t>(rsp.cause);
    seen.tval = rsp.tval;
    seen.tval2 = rsp.tval2;
    seen.implicit = rsp.implicit;
    const model::XlateReq req = World::to_model(record.req, record.tag);
    const model::XlateRsp expected = world.model->walk(to_ctx(record.csr), req).rsp;
    std::string whose;
    if (record.hart < 2) {
      const int other = record.hart ^ 1;
      if (model::same_answer(world.model->walk(own[other], req).rsp, seen)) {
        ++tally->other_hart;
        whose = format(", the translation of hart %d", other);
      }
    }
    if (tally->first.empty()) {
      tally->first = format("hart %d %s, accepted in cycle %llu, answered in cycle %llu: expected %s, seen %s%s",
                            record.hart, model::to_string(req).c_str(), (unsigned long long)record.accept_cycle,
                            (unsigned long long)cycle, model::to_string(expected).c_str(),
                            model::to_string(seen).c_str(), whose.c_str());
    }
    return std::string();
  };
  return tally;
}

void finish_case(Env& env, const Tally& tally, int expected) {
  env.note(format("%d answers, %d wrong, %d of them the other hart's translation", tally.answers, tally.wrong,
                  tally.other_hart));
  if (tally.answers != expected) env.fail(format("%d answers, expected %d", tally.answers, expected));
  if (tally.wrong > 0) {
    env.fail(format("%d of %d answers wrong, %d of them the other hart's translation; first on %s", tally.wrong,
                    tally.answers, tally.other_hart, tally.first.c_str()));
  }
}

// =============================================================================
// Run
// =============================================================================

// Each page in turn, as a load and then as a fetch, from both harts: in the
// same cycle or a few apart, or once the other hart's answer is back. The
// leading hart alternates.
void run_pairs(World& world, const Case& c) {
  Env& env = world.env;
  const Mode mode = request_mode(c);
  const int skews[4] = {0, 1, 3, 6};
  for (int round = 0; round < 2 * kPages; ++round) {
    XlateReq req;
    req.virt = c.layout != Layout::Single;
    req.access = round < kPages ? kLoad : kFetch;
    req.va = page_va(mode, round % kPages) + (env.random(0, 0x7FF) << 1);
    const int port = req.access == kFetch ? kItlb : kDtlb;
    const int lead = round % 2;
    if (c.timing == Timing::InTurn) {
      world.translate(lead, port, req);
      world.translate(lead ^ 1, port, req);
      continue;
    }
    env.core(lead, port).push(req);
    env.run(skews[round / 2 % 4]);
    env.core(lead ^ 1, port).push(req);
    world.drain(40000);
  }
}

void run_case(Env& env, const Case& c) {
  World& world = World::create(env);
  if (c.layout != Layout::Single && env.native()) env.fail("two-stage cases need the HYP build");
  env.axi().cfg.latency_min = kLatency;
  env.axi().cfg.latency_max = c.timing == Timing::Random ? kLatency : kSlowLatency;

  const std::array<HartCsr, 2> csr = build_tables(world, c);
  check_tables(world, c, csr);
  const std::shared_ptr<Tally> tally = tally_answers(world, csr);

  // New tags on both harts, so no shootdown is owed
  env.csr[0] = csr[0];
  env.csr[1] = csr[1];
  env.run(2);

  if (c.timing != Timing::Random) {
    run_pairs(world, c);
    finish_case(env, *tally, 4 * kPages);
    return;
  }

  // About one load or fetch a cycle on each hart
  const Mode mode = request_mode(c);
  for (int hart = 0; hart < 2; ++hart) {
    env.core(hart, kItlb).rate = 0.5;
    env.core(hart, kDtlb).rate = 0.5;
    for (int count = 0; count < kRequests; ++count) {
      XlateReq req;
      req.virt = c.layout != Layout::Single;
      req.access = env.chance(0.5) ? kFetch : kLoad;
      const uint64_t offset = req.access == kFetch ? env.random(0, 0x7FF) << 1 : env.random(0, 0xFFF);
      req.va = page_va(mode, static_cast<int>(env.random(0, kPages - 1))) + offset;
      env.core(hart, req.access == kFetch ? kItlb : kDtlb).push(req);
    }
  }
  world.drain(40000);
  finish_case(env, *tally, 2 * kRequests);
}

}  // namespace

// =============================================================================
// One ASID on two harts, V=0
// =============================================================================

TB_TEST(private_asid_sv39) { run_case(env, Case{Layout::Single, Mode::Sv39}); }
TB_TEST(private_asid_sv48) { run_case(env, Case{Layout::Single, Mode::Sv48}); }
TB_TEST(private_asid_sv57) { run_case(env, Case{Layout::Single, Mode::Sv57}); }
TB_TEST(private_global_sv39) { run_case(env, Case{Layout::Single, Mode::Sv39, true}); }
TB_TEST(private_global_asids) { run_case(env, Case{Layout::Single, Mode::Sv39, true, {kAsid, kOtherAsid}}); }

// The same cases under the names that the lists run at the product's hart count
TB_TEST(private_hyp_asid_sv39) { run_case(env, Case{Layout::Single, Mode::Sv39}); }
TB_TEST(private_hyp_asid_sv48) { run_case(env, Case{Layout::Single, Mode::Sv48}); }
TB_TEST(private_hyp_asid_sv57) { run_case(env, Case{Layout::Single, Mode::Sv57}); }
TB_TEST(private_hyp_global_sv39) { run_case(env, Case{Layout::Single, Mode::Sv39, true}); }
TB_TEST(private_hyp_global_asids) { run_case(env, Case{Layout::Single, Mode::Sv39, true, {kAsid, kOtherAsid}}); }

// =============================================================================
// One VMID on two harts, V=1
// =============================================================================

TB_TEST(private_vmid_sv39x4) { run_case(env, Case{Layout::GStage, Mode::Sv39x4}); }
TB_TEST(private_vmid_sv48x4) { run_case(env, Case{Layout::GStage, Mode::Sv48x4}); }
TB_TEST(private_vmid_sv57x4) { run_case(env, Case{Layout::GStage, Mode::Sv57x4}); }
TB_TEST(private_vs_tables) { run_case(env, Case{Layout::VsTables, Mode::Sv39x4}); }
TB_TEST(private_g_tables) { run_case(env, Case{Layout::GTables, Mode::Sv39x4}); }
TB_TEST(private_g_root) { run_case(env, Case{Layout::GRoot, Mode::Sv39x4}); }

// =============================================================================
// Both harts on one page at a time
// =============================================================================

namespace {

const std::array<uint16_t, 2> kOneAsid = {kAsid, kAsid};

Case paired(Layout layout, Mode mode, bool global, Timing timing) {
  return Case{layout, mode, global, kOneAsid, timing};
}

}  // namespace

TB_TEST(private_asid_together) { run_case(env, paired(Layout::Single, Mode::Sv39, false, Timing::Together)); }
TB_TEST(private_asid_in_turn) { run_case(env, paired(Layout::Single, Mode::Sv39, false, Timing::InTurn)); }
TB_TEST(private_global_together) { run_case(env, paired(Layout::Single, Mode::Sv39, true, Timing::Together)); }
TB_TEST(private_global_in_turn) { run_case(env, paired(Layout::Single, Mode::Sv39, true, Timing::InTurn)); }

// The same cases under the names that the lists run at the product's hart count
TB_TEST(private_hyp_asid_together) { run_case(env, paired(Layout::Single, Mode::Sv39, false, Timing::Together)); }
TB_TEST(private_hyp_asid_in_turn) { run_case(env, paired(Layout::Single, Mode::Sv39, false, Timing::InTurn)); }
TB_TEST(private_hyp_global_together) { run_case(env, paired(Layout::Single, Mode::Sv39, true, Timing::Together)); }
TB_TEST(private_hyp_global_in_turn) { run_case(env, paired(Layout::Single, Mode::Sv39, true, Timing::InTurn)); }

TB_TEST(private_vmid_together) { run_case(env, paired(Layout::GStage, Mode::Sv39x4, false, Timing::Together)); }
TB_TEST(private_vmid_in_turn) { run_case(env, paired(Layout::GStage, Mode::Sv39x4, false, Timing::InTurn)); }
TB_TEST(private_vs_tables_together) { run_case(env, paired(Layout::VsTables, Mode::Sv39x4, false, Timing::Together)); }
TB_TEST(private_vs_tables_in_turn) { run_case(env, paired(Layout::VsTables, Mode::Sv39x4, false, Timing::InTurn)); }
TB_TEST(private_g_tables_together) { run_case(env, paired(Layout::GTables, Mode::Sv39x4, false, Timing::Together)); }
TB_TEST(private_g_tables_in_turn) { run_case(env, paired(Layout::GTables, Mode::Sv39x4, false, Timing::InTurn)); }
TB_TEST(private_g_root_together) { run_case(env, paired(Layout::GRoot, Mode::Sv39x4, false, Timing::Together)); }
TB_TEST(private_g_root_in_turn) { run_case(env, paired(Layout::GRoot, Mode::Sv39x4, false, Timing::InTurn)); }
