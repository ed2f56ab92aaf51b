// =============================================================================
// tests_hyp.cpp : two-stage translation tests
// =============================================================================

#include <algorithm>
#include <map>
#include <vector>

#include "tb_access.h"
#include "tb_test.h"
#include "tb_world.h"

using namespace tb;
using model::Mode;

namespace {

void need_hyp(Env& env) {
  if (env.native()) env.fail("two-stage tests need the HYP build");
}

}  // namespace

// =============================================================================
// Guest-page faults on random two-stage tables
// =============================================================================

TB_TEST(guest_faults) {
  World& world = World::create(env);
  need_hyp(env);
  model::PtBuilder& builder = world.builder;
  const int g_space = builder.new_space(Mode::Sv48x4);
  const int vs_space = builder.new_space(Mode::Sv48, g_space, 0x1'0000'0000);

  // VS mappings into guest memory, mostly backed by 2 MiB G-stage pages
  model::RandomFill guest;
  guest.va_base = 0x7FFF'0000'0000;
  guest.pa_base = 0x4000'0000;
  guest.pa_span = 0x400'0000;
  guest.max_level = 1;
  guest.bad_percent = 10;
  guest.mappings = 80;
  const std::vector<model::RandomProbe> probes = builder.random_fill(vs_space, env.options.seed, guest);
  for (uint64_t gpa = 0x4000'0000; gpa < 0x4400'0000; gpa += 0x20'0000) {
    builder.map(g_space, gpa, 0x10'0000'0000 + gpa, 1, model::PTE_LEAF_RWX | model::PTE_U);
  }

  // Some guest pages split with bad G-stage leaves, and a few VS table pages too
  model::RandomFill host;
  host.mappings = 24;
  host.va_base = 0x4000'0000;
  host.va_span = 0x400'0000;
  host.pa_base = 0x20'0000'0000;
  host.max_level = 0;
  host.user_percent = 100;
  host.bad_percent = 40;
  builder.random_fill(g_space, env.options.seed + 1, host);
  // The VS root table is the first guest table page, so it is left intact
  model::RandomFill tables = host;
  tables.mappings = 2;
  tables.va_base = 0x1'0000'3000;
  tables.va_span = 0x6000;
  tables.bad_percent = 100;
  builder.random_fill(g_space, env.options.seed + 2, tables);
  builder.take_journal();

  for (int hart = 0; hart < kNumHarts; ++hart) {
    env.csr[hart].vsatp = builder.satp(vs_space, 4);
    env.csr[hart].hgatp = builder.hgatp(g_space, 2);
    env.csr[hart].vsum = hart & 1;
    env.csr[hart].vmxr = hart & 2;
    env.csr[hart].hadue = hart & 4;
    env.csr[hart].adue = hart & 4;
  }

  std::map<int, int> causes;
  int implicit = 0;
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (int port = 0; port < 2; ++port) {
      CorePort& core = env.core(hart, port);
      core.on_response = [&](const Accepted&, const XlateRsp& rsp, uint64_t) {
        ++causes[rsp.fault ? rsp.cause : 0];
        implicit += rsp.implicit;
      };
      core.rate = 0.7;
      for (const model::RandomProbe& probe : probes) {
        if (env.chance(0.5)) continue;
        XlateReq req;
        req.va = probe.va + (env.random(0, 511) << 3);
        req.virt = true;
        req.priv_u = env.chance(0.5);
        req.access = port == kItlb ? kFetch : (env.chance(0.4) ? kStore : kLoad);
        req.hlvx = port == kDtlb && req.access == kLoad && env.chance(0.2);
        core.push(req);
      }
    }
  }
  // Sixteen harts of one guest walk with walk caches of their own
  env.watchdog = env.cycle() + 400000;
  world.drain(300000);
  env.note(format("%llu responses: translations %d, guest faults 20:%d 21:%d 23:%d, implicit %d",
                  (unsigned long long)world.responses_checked, causes[0], causes[20], causes[21], causes[23],
                  implicit));
  for (int cause : {20, 21, 23}) {
    if (causes[cause] == 0) env.fail(format("no guest-page fault with cause %d was seen", cause));
  }
  if (implicit == 0) env.fail("no implicit guest-page fault was seen");
  if (causes[0] == 0) env.fail("no guest translation succeeded");
}

// =============================================================================
// Two-stage miss with warm walk caches
// =============================================================================

TB_TEST(guest_walk_latency) {
  World& world = World::create(env);
  need_hyp(env);
  model::PtBuilder& builder = world.builder;
  const int g_space = builder.new_space(Mode::Sv48x4);
  const int vs_space = builder.new_space(Mode::Sv48, g_space, 0x1'0000'0000);
  for (int page = 0; page < 8; ++page) {
    builder.map(vs_space, 0x10'0000 + 0x1000 * page, 0x4000'0000 + 0x1000 * page, 0, model::PTE_LEAF_RWX);
    builder.map(g_space, 0x4000'0000 + 0x1000 * page, 0x9000'0000 + 0x1000 * page, 0,
                model::PTE_LEAF_RWX | model::PTE_U);
  }
  builder.take_journal();
  env.csr[0].vsatp = builder.satp(vs_space, 1);
  env.csr[0].hgatp = builder.hgatp(g_space, 3);
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = 40;

  // Walk handshake of hart 0 between its L2 slice and the walker
  const Signal walk_valid("walk_valid");
  const Signal walk_ready("walk_ready");
  const Signal rsp_valid("walk_rsp_valid");
  std::vector<uint64_t> walk_starts;
  std::vector<uint64_t> walk_ends;
  env.monitors.push_back([&] {
    // Settled with the inputs of the next cycle, so these are the values at the coming edge
    env.dut().eval();
    if (walk_valid.bit(0) && walk_ready.bit(0)) walk_starts.push_back(env.cycle());
    if (rsp_valid.bit(0)) walk_ends.push_back(env.cycle());
  });

  XlateReq req;
  req.virt = true;
  req.access = kLoad;

  // L2 hit path of this hart for reference: fill by fetch, then load
  req.va = 0x10'0000;
  req.access = kFetch;
  uint64_t cold = 0;
  world.translate(0, kItlb, req, &cold);
  req.access = kLoad;
  uint64_t l2_hit = 0;
  world.translate(0, kDtlb, req, &l2_hit);

  // Pages of the same leaf tables: every non-leaf level of both stages is cached
  uint64_t worst_port = 0;
  uint64_t worst_walk = 0;
  uint64_t to_first_read = 0;
  uint64_t memory_span = 0;
  uint64_t to_result = 0;
  uint64_t first_ar = 0;
  uint64_t last_r = 0;
  env.axi().on_read_issue = [&](const ReadEvent& event) {
    if (first_ar == 0) first_ar = event.ar_cycle;
  };
  env.axi().on_read_done = [&](const ReadEvent& event) { last_r = event.last_beat_cycle; };
  for (int page = 1; page < 8; ++page) {
    req.va = 0x10'0000 + 0x1000 * page + 0x20;
    const uint64_t reads_before = env.axi().reads_total;
    walk_starts.clear();
    walk_ends.clear();
    first_ar = last_r = 0;
    uint64_t latency = 0;
    world.translate(0, kDtlb, req, &latency);
    const uint64_t reads = env.axi().reads_total - reads_before;
    if (walk_starts.size() != 1 || walk_ends.size() != 1) {
      env.fail(format("page %d: %zu walk requests and %zu walk results, expected one of each", page,
                      walk_starts.size(), walk_ends.size()));
    }
    if (reads != 2) env.fail(format("page %d: warm walk made %llu PTE reads, expected 2", page,
                                    (unsigned long long)reads));
    const uint64_t walk = walk_ends[0] - walk_starts[0];
    worst_port = std::max(worst_port, latency);
    if (walk > worst_walk) {
      worst_walk = walk;
      to_first_read = first_ar - walk_starts[0];
      memory_span = last_r - first_ar;
      to_result = walk_ends[0] - last_r;
    }
  }
  env.axi().on_read_issue = nullptr;
  env.axi().on_read_done = nullptr;
  env.monitors.pop_back();

  report_figure("guest_cold_miss_latency", double(cold), "cycles");
  report_figure("guest_l2_hit_latency", double(l2_hit), "cycles");
  report_figure("guest_warm_miss_latency_at_port", double(worst_port), "cycles");
  report_figure("guest_warm_walk_to_first_read", double(to_first_read), "cycles");
  report_figure("guest_warm_walk_first_read_to_last_data", double(memory_span), "cycles");
  report_figure("guest_warm_walk_last_data_to_result", double(to_result), "cycles");
  report_figure("guest_warm_walk", double(worst_walk), "cycles");
  if (worst_walk > 96) {
    env.fail(format("warm two-stage walk took %llu cycles from request to result, limit 96",
                    (unsigned long long)worst_walk));
  }
}

// =============================================================================
// Guest switching vsatp between Bare and a paged mode without a fence
// =============================================================================

TB_TEST(guest_vsatp_mode) {
  World& world = World::create(env);
  need_hyp(env);
  model::PtBuilder& builder = world.builder;
  const int g_space = builder.new_space(Mode::Sv39x4);
  const int vs_space = builder.new_space(Mode::Sv39, g_space, 0x1'0000'0000);

  // The same address is a guest physical page under Bare and a virtual page under Sv39
  for (int page = 0; page < 4; ++page) {
    const uint64_t address = 0x20'0000 + 0x1000 * page;
    builder.map(g_space, address, 0x9000'0000 + 0x1000 * page, 0, model::PTE_LEAF_RWX | model::PTE_U);
    builder.map(g_space, 0x30'0000 + 0x1000 * page, 0xA000'0000 + 0x1000 * page, 0, model::PTE_LEAF_RWX | model::PTE_U);
    builder.map(vs_space, address, 0x30'0000 + 0x1000 * page, 0, model::PTE_LEAF_RWX);
  }
  builder.take_journal();
  const uint64_t paged = builder.satp(vs_space, 2);
  const uint64_t bare = paged & ~(uint64_t(0xF) << 60);
  env.csr[0].hgatp = builder.hgatp(g_space, 5);

  for (int round = 0; round < 6; ++round) {
    env.csr[0].vsatp = round % 2 ? paged : bare;
    for (int page = 0; page < 4; ++page) {
      for (int port = 0; port < 2; ++port) {
        XlateReq req;
        req.va = 0x20'0000 + 0x1000 * page + 0x30;
        req.virt = true;
        req.access = port == kItlb ? kFetch : kLoad;
        world.translate(0, port, req);
      }
    }
  }
}

// =============================================================================
// Guest physical addresses beyond the G-stage width under vsatp Bare
// =============================================================================

// Under vsatp Bare the guest physical address is the whole virtual address,
// so a guest-page fault reports every bit of it, those above the physical
// address width included.
TB_TEST(guest_bare_range) {
  World& world = World::create(env);
  need_hyp(env);
  model::PtBuilder& builder = world.builder;

  struct Stage {
    Mode mode;
    int width;
  };
  for (const Stage stage : {Stage{Mode::Sv39x4, 41}, Stage{Mode::Sv48x4, 50}}) {
    const int g_space = builder.new_space(stage.mode);
    const uint64_t top_page = (uint64_t(1) << (stage.width - 1)) + 0x5000;
    builder.map(g_space, top_page, 0x7000'0000, 0, model::PTE_LEAF_RWX | model::PTE_U);
    builder.take_journal();
    env.csr[0].vsatp = 0;
    env.csr[0].hgatp = builder.hgatp(g_space, 3);
    env.run(8);

    // The highest valid guest page translates
    for (int port = 0; port < 2; ++port) {
      XlateReq req;
      req.va = top_page + 0x48;
      req.virt = true;
      req.access = port == kItlb ? kFetch : kLoad;
      const XlateRsp rsp = world.translate(0, port, req);
      if (rsp.fault || rsp.pa != 0x7000'0048) {
        env.fail(format("guest page 0x%llx under vsatp Bare: fault %d, address 0x%llx",
                        (unsigned long long)req.va, rsp.fault, (unsigned long long)rsp.pa));
      }
    }

    // Each address bit above the width faults with the whole address in tval2
    const std::vector<int> bits = {stage.width, 55, 56, 57, 59, 62, 63};
    for (int bit : bits) {
      for (int access : {kFetch, kLoad, kStore}) {
        XlateReq req;
        req.va = (uint64_t(1) << bit) | 0x3000 | (uint64_t(bit) << 3);
        req.virt = true;
        req.access = access;
        const int port = access == kFetch ? kItlb : kDtlb;
        const XlateRsp rsp = world.translate(0, port, req);
        const int cause = access == kFetch ? 20 : access == kLoad ? 21 : 23;
        if (!rsp.fault || rsp.cause != cause || rsp.tval != req.va || rsp.tval2 != req.va >> 2 || rsp.implicit) {
          env.fail(format("guest address 0x%016llx (bit %d) under vsatp Bare: fault %d cause %d tval 0x%llx "
                          "tval2 0x%llx implicit %d, expected cause %d with tval2 0x%llx",
                          (unsigned long long)req.va, bit, rsp.fault, rsp.cause, (unsigned long long)rsp.tval,
                          (unsigned long long)rsp.tval2, rsp.implicit, cause, (unsigned long long)(req.va >> 2)));
        }
      }
    }
  }
}
