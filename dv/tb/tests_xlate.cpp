// =============================================================================
// tests_xlate.cpp : single-stage translation tests
// =============================================================================

#include <algorithm>
#include <map>
#include <set>

#include "tb_test.h"
#include "tb_world.h"

using namespace tb;
using model::Mode;

namespace {

constexpr uint64_t kPageBase = 0x9000'0000;

// Request drawn from a list of addresses
XlateReq pick(Env& env, const std::vector<uint64_t>& pages, int port, double store_share = 0.3) {
  XlateReq req;
  req.va = pages[env.random(0, pages.size() - 1)] + (env.random(0, 511) << 3);
  req.access = port == kItlb ? kFetch : (env.chance(store_share) ? kStore : kLoad);
  return req;
}

void point_harts(World& world, uint32_t harts, uint64_t satp) {
  for (int hart = 0; hart < kNumHarts; ++hart) {
    if (harts >> hart & 1) world.env.csr[hart].satp = satp;
  }
}

void expect_latency(Env& env, const char* what, uint64_t seen, uint64_t expected) {
  if (seen != expected) env.fail(format("%s latency %llu cycles, expected %llu", what, (unsigned long long)seen,
                                        (unsigned long long)expected));
}

// Back-to-back stream on one port: every accept in consecutive cycles, every answer at the given latency
void stream_check(World& world, int hart, int port, const std::vector<XlateReq>& reqs, uint64_t expected,
                  const char* what) {
  Env& env = world.env;
  CorePort& core = env.core(hart, port);
  std::vector<uint64_t> accepts;
  std::vector<uint64_t> latencies;
  core.on_response = [&](const Accepted& record, const XlateRsp&, uint64_t cycle) {
    accepts.push_back(record.accept_cycle);
    latencies.push_back(cycle - record.accept_cycle);
  };
  for (const XlateReq& req : reqs) core.push(req);
  world.drain();
  core.on_response = nullptr;
  std::sort(accepts.begin(), accepts.end());
  for (size_t i = 1; i < accepts.size(); ++i) {
    if (accepts[i] != accepts[i - 1] + 1) {
      env.fail(format("%s: request %zu accepted at %llu, previous at %llu (not one per cycle)", what, i,
                      (unsigned long long)accepts[i], (unsigned long long)accepts[i - 1]));
    }
  }
  for (uint64_t latency : latencies) expect_latency(env, what, latency, expected);
}

}  // namespace

// =============================================================================
// Hit latency
// =============================================================================

TB_TEST(l1_hit_latency) {
  World& world = World::create(env);
  const int space = world.builder.new_space(Mode::Sv39);
  world.builder.map(space, 0x4000'0000, kPageBase, 0, model::PTE_LEAF_RWX);
  world.builder.take_journal();
  point_harts(world, 1, world.builder.satp(space, 1));

  for (int port = 0; port < 2; ++port) {
    XlateReq req;
    req.va = 0x4000'0010;
    req.access = port == kItlb ? kFetch : kLoad;
    world.translate(0, port, req);
    uint64_t latency = 0;
    world.translate(0, port, req, &latency);
    expect_latency(env, port == kItlb ? "ITLB hit" : "DTLB hit", latency, 2);

    std::vector<XlateReq> reqs;
    for (int i = 0; i < 32; ++i) {
      req.va = 0x4000'0000 + 8 * i;
      reqs.push_back(req);
    }
    stream_check(world, 0, port, reqs, 2, port == kItlb ? "ITLB hit stream" : "DTLB hit stream");
    report_figure(port == kItlb ? "itlb_hit_latency" : "dtlb_hit_latency", latency, "cycles");
  }
}

TB_TEST(l2_hit_latency) {
  World& world = World::create(env);
  const int space = world.builder.new_space(Mode::Sv39);
  for (int page = 0; page < 8; ++page) {
    world.builder.map(space, 0x4000'0000 + 0x1000 * page, kPageBase + 0x1000 * page, 0, model::PTE_LEAF_RWX);
  }
  world.builder.take_journal();
  point_harts(world, 1, world.builder.satp(space, 1));

  // Fetches fill the L2 slice and the ITLB; loads then miss the DTLB and hit the L2
  for (int page = 0; page < 8; ++page) {
    XlateReq fetch;
    fetch.va = 0x4000'0000 + 0x1000 * page;
    fetch.access = kFetch;
    world.translate(0, kItlb, fetch);
  }
  XlateReq load;
  load.va = 0x4000'0008;
  load.access = kLoad;
  uint64_t latency = 0;
  world.translate(0, kDtlb, load, &latency);
  expect_latency(env, "L2 hit", latency, 8);
  report_figure("l2_hit_latency_after_l1", double(latency) - 2, "cycles");

  // Four misses back to back fill the DTLB miss entries, one L2 lookup per cycle
  std::vector<XlateReq> reqs;
  for (int page = 1; page < 5; ++page) {
    load.va = 0x4000'0000 + 0x1000 * page;
    reqs.push_back(load);
  }
  stream_check(world, 0, kDtlb, reqs, 8, "L2 hit stream");
}

// =============================================================================
// Page sizes
// =============================================================================

TB_TEST(page_sizes) {
  World& world = World::create(env);
  const bool native = env.native();
  const int sv39 = world.builder.new_space(Mode::Sv39);
  const int sv48 = world.builder.new_space(Mode::Sv48);
  const int sv57 = native ? world.builder.new_space(Mode::Sv57) : -1;

  struct Case {
    int      space;
    uint64_t va;
    uint64_t pa;
    int      level;
    uint16_t asid;
  };
  std::vector<Case> cases = {
      {sv39, 0x4000'1000, 0x9000'1000, 0, 1},
      {sv39, 0x4020'0000, 0xA020'0000, 1, 1},
      {sv39, 0x8000'0000, 0x1'4000'0000, 2, 1},
      {sv48, 0x7F'8000'1000, 0x9400'0000, 0, 2},
      {sv48, 0x40'0000'0000, 0x80'0000'0000, 2, 2},
      {sv48, 0x80'0000'0000, 0x100'0000'0000, 3, 2},
  };
  if (native) cases.push_back({sv57, 0x1'0000'0000'0000, 0x1'0000'0000'0000, 4, 3});
  for (const Case& item : cases) world.builder.map(item.space, item.va, item.pa, item.level, model::PTE_LEAF_RWX);
  world.builder.take_journal();

  for (const Case& item : cases) {
    const uint64_t size = uint64_t(1) << (12 + 9 * item.level);
    env.csr[0].satp = world.builder.satp(item.space, item.asid);
    const uint64_t offsets[] = {0x10, size / 2 + 0x238, size - 8};
    for (uint64_t offset : offsets) {
      for (int port = 0; port < 2; ++port) {
        XlateReq req;
        req.va = item.va + offset;
        req.access = port == kItlb ? kFetch : kLoad;
        world.translate(0, port, req);
        uint64_t latency = 0;
        world.translate(0, port, req, &latency);
        expect_latency(env, "superpage hit", latency, 2);
      }
    }

    // A different hart reaches the L2 slice through its DTLB after an ITLB fill
    env.csr[1].satp = env.csr[0].satp;
    XlateReq fetch;
    fetch.va = item.va + size / 4;
    fetch.access = kFetch;
    world.translate(1, kItlb, fetch);
    XlateReq load = fetch;
    load.access = kLoad;
    load.va += 0x40;
    uint64_t latency = 0;
    world.translate(1, kDtlb, load, &latency);
    expect_latency(env, "superpage L2 hit", latency, 8);
  }
}

// =============================================================================
// Faults on random tables
// =============================================================================

namespace {

void random_faults(Env& env, Mode mode) {
  World& world = World::create(env);
  if (mode == Mode::Sv57 && !env.native()) env.fail("Sv57 needs the NATIVE build");
  const int space = world.builder.new_space(mode);
  model::RandomFill fill;
  fill.mappings = 96;
  fill.max_level = mode == Mode::Sv39 ? 2 : (mode == Mode::Sv48 ? 3 : 4);
  fill.va_base = 0;
  fill.va_span = uint64_t(1) << (mode == Mode::Sv39 ? 38 : (mode == Mode::Sv48 ? 47 : 56));
  fill.bad_percent = 40;
  fill.clear_ad = true;
  const std::vector<model::RandomProbe> probes = world.builder.random_fill(space, env.options.seed, fill);
  world.builder.take_journal();
  for (int hart = 0; hart < kNumHarts; ++hart) {
    env.csr[hart].satp = world.builder.satp(space, static_cast<uint16_t>(hart + 1));
    env.csr[hart].sum = hart & 1;
    env.csr[hart].mxr = hart & 2;
  }

  // Every probe from several harts, privileges and access types, plus non-canonical addresses
  std::vector<uint64_t> addresses;
  for (const model::RandomProbe& probe : probes) addresses.push_back(probe.va);
  const unsigned bits = mode == Mode::Sv39 ? 39 : (mode == Mode::Sv48 ? 48 : 57);
  for (int i = 0; i < 8; ++i) addresses.push_back((uint64_t(1) << (bits - 1)) + (env.random(0, 1023) << 12));
  for (int i = 0; i < 8; ++i) addresses.push_back((~uint64_t(0) << bits) + (env.random(0, 1023) << 12));

  std::map<int, int> causes;
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (int port = 0; port < 2; ++port) {
      CorePort& core = env.core(hart, port);
      core.on_response = [&](const Accepted&, const XlateRsp& rsp, uint64_t) { ++causes[rsp.fault ? rsp.cause : 0]; };
      for (uint64_t va : addresses) {
        if (env.chance(0.8)) continue;
        XlateReq req;
        req.va = va + (env.random(0, 511) << 3) % 4096;
        req.access = port == kItlb ? kFetch : (env.chance(0.4) ? kStore : kLoad);
        req.priv_u = env.chance(0.5);
        core.push(req);
      }
      core.rate = 0.7;
    }
  }
  world.drain(60000);
  for (int cause : {12, 13, 15}) {
    if (causes[cause] == 0) env.fail(format("no response with cause %d was seen", cause));
  }
  env.note(format("%llu responses checked, translations %d, faults 12:%d 13:%d 15:%d",
                  (unsigned long long)world.responses_checked, causes[0], causes[12], causes[13], causes[15]));
}

}  // namespace

TB_TEST(sv39_faults) { random_faults(env, Mode::Sv39); }
TB_TEST(sv48_faults) { random_faults(env, Mode::Sv48); }
TB_TEST(sv57_faults) { random_faults(env, Mode::Sv57); }

// =============================================================================
// A and D update
// =============================================================================

TB_TEST(ad_update) {
  World& world = World::create(env);
  const int space = world.builder.new_space(Mode::Sv39);
  const uint64_t clean = model::PTE_V | model::PTE_R | model::PTE_W | model::PTE_X;
  for (int page = 0; page < 4; ++page) {
    world.builder.map(space, 0x4000'0000 + 0x1000 * page, kPageBase + 0x1000 * page, 0, clean);
  }
  world.builder.take_journal();
  env.csr[0].satp = world.builder.satp(space, 1);
  env.csr[0].adue = true;

  // A set by a load, A and D by a store, D by a later store through a clean entry
  XlateReq req;
  req.va = 0x4000'0000;
  req.access = kLoad;
  world.translate(0, kDtlb, req);
  uint64_t pte = world.builder.read_pte(space, 0x4000'0000, 0);
  if (!(pte & model::PTE_A) || (pte & model::PTE_D)) env.fail(format("after a load the PTE is 0x%llx", (unsigned long long)pte));
  req.access = kStore;
  world.translate(0, kDtlb, req);
  pte = world.builder.read_pte(space, 0x4000'0000, 0);
  if (!(pte & model::PTE_D)) env.fail(format("after a store the PTE is 0x%llx", (unsigned long long)pte));
  req.va = 0x4000'1000;
  world.translate(0, kDtlb, req);
  pte = world.builder.read_pte(space, 0x4000'1000, 0);
  if ((pte & (model::PTE_A | model::PTE_D)) != (model::PTE_A | model::PTE_D)) env.fail("store did not set A and D");
  if (env.axi().atomics_total < 3) env.fail("fewer than 3 AtomicCompare transactions");

  // Compare failure: software remaps the page between the walk's read and its update
  const uint64_t leaf = world.builder.pte_addr(space, 0x4000'2000, 0);
  bool changed = false;
  env.axi().on_read_issue = [&](const ReadEvent& event) {
    if (event.addr == leaf && !changed) {
      changed = true;
      world.builder.map(space, 0x4000'2000, kPageBase + 0x10'0000, 0, clean);
      world.commit_tables();
    }
  };
  env.axi().slow.push_back({leaf, leaf + 8, 60});
  env.axi().capture_at_issue = true;
  const uint64_t failed_before = env.axi().atomics_failed;
  req.va = 0x4000'2010;
  req.access = kStore;
  const XlateRsp rsp = world.translate(0, kDtlb, req);
  if (!changed) env.fail("the leaf PTE was never read");
  if (env.axi().atomics_failed == failed_before) env.fail("no AtomicCompare failed its compare");
  if (rsp.fault || rsp.pa != kPageBase + 0x10'0010) env.fail("walk did not restart on the new PTE");
  env.axi().on_read_issue = nullptr;

  // Without ADUE a clean page faults and nothing is written
  env.csr[0].adue = false;
  const uint64_t atomics = env.axi().atomics_total;
  req.va = 0x4000'3000;
  req.access = kLoad;
  const XlateRsp fault = world.translate(0, kDtlb, req);
  if (!fault.fault || fault.cause != 13) env.fail("A clear without ADUE did not fault");
  if (env.axi().atomics_total != atomics) env.fail("AtomicCompare issued without ADUE");
}

// =============================================================================
// Access faults
// =============================================================================

TB_TEST(axi_error) {
  World& world = World::create(env);
  const int space = world.builder.new_space(Mode::Sv39);
  for (int page = 0; page < 8; ++page) {
    world.builder.map(space, 0x4000'0000 + 0x20'0000 * page, kPageBase + 0x1000 * page, 0, model::PTE_LEAF_RWX);
  }
  world.builder.map(space, 0x5000'0000, kPageBase + 0x10'0000, 0, model::PTE_V | model::PTE_R | model::PTE_W);
  world.builder.take_journal();
  env.csr[0].satp = world.builder.satp(space, 1);

  // Leaf table of page 0 (SLVERR), leaf of page 1 (DECERR), level-1 table of page 2
  const uint64_t leaf0 = world.builder.pte_addr(space, 0x4000'0000, 0);
  const uint64_t leaf1 = world.builder.pte_addr(space, 0x4020'0000, 0);
  const uint64_t mid = world.builder.pte_addr(space, 0x4040'0000, 1);
  world.mem.add_error_range(leaf0, 8);
  world.mem.add_error_range(leaf1, 8);
  env.axi().decode_errors.push_back({leaf1, leaf1 + 8});

  const struct {
    uint64_t va;
    int port;
    int access;
    int cause;
  } cases[] = {
      {0x4000'0000, kItlb, kFetch, 1}, {0x4000'0008, kDtlb, kLoad, 5}, {0x4000'0010, kDtlb, kStore, 7},
      {0x4020'0000, kItlb, kFetch, 1}, {0x4020'0000, kDtlb, kLoad, 5}, {0x4020'0000, kDtlb, kStore, 7},
  };
  for (const auto& item : cases) {
    XlateReq req;
    req.va = item.va;
    req.access = item.access;
    const XlateRsp rsp = world.translate(0, item.port, req);
    if (!rsp.fault || rsp.cause != item.cause) {
      env.fail(format("va 0x%llx access %d: cause %d, expected %d", (unsigned long long)item.va, item.access,
                      rsp.fault ? rsp.cause : 0, item.cause));
    }
  }

  // Non-leaf error, then the error is removed and the walk succeeds: faults are never cached
  world.mem.clear_error_ranges();
  world.mem.add_error_range(mid, 8);
  XlateReq req;
  req.va = 0x4040'0000;
  req.access = kLoad;
  XlateRsp rsp = world.translate(0, kDtlb, req);
  if (!rsp.fault || rsp.cause != 5) env.fail("non-leaf PTE read error did not give cause 5");
  world.mem.clear_error_ranges();
  rsp = world.translate(0, kDtlb, req);
  if (rsp.fault) env.fail("fault was cached");

  // AtomicCompare answered with an error
  env.csr[0].adue = true;
  const uint64_t clean_leaf = world.builder.pte_addr(space, 0x5000'0000, 0);
  world.mem.add_error_range(clean_leaf, 8, false, true);
  req.va = 0x5000'0000;
  req.access = kStore;
  rsp = world.translate(0, kDtlb, req);
  if (!rsp.fault || rsp.cause != 7) env.fail(format("AtomicCompare error gave cause %d, expected 7", rsp.cause));
  world.mem.clear_error_ranges();
}

// =============================================================================
// Merged misses with different access types
// =============================================================================

TB_TEST(merge_access_types) {
  World& world = World::create(env);
  const int space = world.builder.new_space(Mode::Sv39);
  world.builder.map(space, 0x4000'0000, kPageBase, 0, model::PTE_V | model::PTE_R | model::PTE_A | model::PTE_D);
  world.builder.map(space, 0x4000'1000, kPageBase + 0x1000, 0, model::PTE_V | model::PTE_X | model::PTE_A | model::PTE_D);
  world.builder.take_journal();
  env.csr[0].satp = world.builder.satp(space, 1);

  // Load and store to a read-only page in flight together
  std::map<uint64_t, XlateRsp> answers;
  env.core(0, kDtlb).on_response = [&](const Accepted& record, const XlateRsp& rsp, uint64_t) {
    answers[record.req.va] = rsp;
  };
  XlateReq load;
  load.va = 0x4000'0100;
  load.access = kLoad;
  XlateReq store;
  store.va = 0x4000'0208;
  store.access = kStore;
  env.core(0, kDtlb).push(load);
  env.core(0, kDtlb).push(store);
  world.drain();
  if (answers[load.va].fault) env.fail("load of a read-only page faulted");
  if (!answers[store.va].fault || answers[store.va].cause != 15 || answers[store.va].tval != store.va) {
    env.fail("store of a read-only page did not fault with its own tval");
  }

  // Store first, then load
  answers.clear();
  store.va = 0x4000'0010;
  load.va = 0x4000'0018;
  env.core(1, kDtlb).on_response = env.core(0, kDtlb).on_response;
  env.csr[1].satp = env.csr[0].satp;
  env.core(1, kDtlb).push(store);
  env.core(1, kDtlb).push(load);
  world.drain();

  // Fetch behind a load on an execute-only page, on one hart's two ports
  env.csr[2].satp = env.csr[0].satp;
  XlateRsp fetch_rsp;
  env.core(2, kItlb).on_response = [&](const Accepted&, const XlateRsp& rsp, uint64_t) { fetch_rsp = rsp; };
  load.va = 0x4000'1040;
  XlateReq fetch;
  fetch.va = 0x4000'1080;
  fetch.access = kFetch;
  env.core(2, kDtlb).push(load);
  env.step();
  env.core(2, kItlb).push(fetch);
  world.drain();
  if (fetch_rsp.fault) env.fail(format("fetch of an execute-only page faulted with cause %d", fetch_rsp.cause));
}

// =============================================================================
// Every miss resource full
// =============================================================================

TB_TEST(miss_full) {
  World& world = World::create(env);
  const int space = world.builder.new_space(Mode::Sv39);
  std::vector<uint64_t> pages;
  for (int page = 0; page < 512; ++page) {
    const uint64_t va = 0x4000'0000 + (uint64_t(page) << 12) * 37 % (uint64_t(1) << 30);
    pages.push_back(va & ~uint64_t(0xFFF));
    world.builder.map(space, pages.back(), kPageBase + (uint64_t(page) << 12), 0, model::PTE_LEAF_RWX);
  }
  world.builder.take_journal();
  point_harts(world, world.all_harts_mask(), world.builder.satp(space, 1));
  env.axi().cfg.latency_min = 40;
  env.axi().cfg.latency_max = 120;
  env.axi().cfg.ar_ready = 0.5;

  uint64_t issued = 0;
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (int port = 0; port < 2; ++port) {
      env.core(hart, port).source = [&, port](XlateReq& req) {
        if (issued >= 1200) return false;
        ++issued;
        req = pick(env, pages, port);
        return true;
      };
    }
  }
  world.drain(60000);
  env.note(format("%llu requests, most walker reads outstanding %d", (unsigned long long)issued,
                  env.axi().max_walker_reads));
  if (env.axi().max_walker_reads < 8) env.fail("the walker never had 8 reads outstanding");
}

// =============================================================================
// Context switch with misses in flight
// =============================================================================

TB_TEST(context_switch) {
  World& world = World::create(env);
  const int first = world.builder.new_space(Mode::Sv39);
  const int second = world.builder.new_space(Mode::Sv48);
  std::vector<uint64_t> pages;
  for (int page = 0; page < 64; ++page) {
    pages.push_back(0x4000'0000 + (uint64_t(page) << 16));
    world.builder.map(first, pages.back(), kPageBase + (uint64_t(page) << 12), 0, model::PTE_LEAF_RWX);
    world.builder.map(second, pages.back(), kPageBase + 0x100'0000 + (uint64_t(page) << 12), 0, model::PTE_LEAF_RWX);
  }
  world.builder.take_journal();
  const uint64_t satps[2] = {world.builder.satp(first, 11), world.builder.satp(second, 12)};
  env.axi().cfg.latency_min = 20;
  env.axi().cfg.latency_max = 80;

  uint64_t issued = 0;
  const int harts = std::min(kNumHarts, 4);
  for (int hart = 0; hart < harts; ++hart) {
    env.csr[hart].satp = satps[hart & 1];
    for (int port = 0; port < 2; ++port) {
      env.core(hart, port).source = [&, port](XlateReq& req) {
        if (issued >= 2000) return false;
        ++issued;
        req = pick(env, pages, port);
        return true;
      };
    }
  }
  env.monitors.push_back([&] {
    if (env.chance(0.02)) {
      const int hart = static_cast<int>(env.random(0, harts - 1));
      env.csr[hart].satp = satps[env.random(0, 1)];
      env.csr[hart].mxr = env.chance(0.5);
    }
  });
  world.drain(60000);
  env.monitors.clear();
}

// =============================================================================
// Reset in mid-traffic
// =============================================================================

TB_TEST(reset_mid_traffic) {
  World& world = World::create(env);
  const int space = world.builder.new_space(Mode::Sv39);
  std::vector<uint64_t> pages;
  for (int page = 0; page < 128; ++page) {
    pages.push_back(0x4000'0000 + (uint64_t(page) << 14));
    world.builder.map(space, pages.back(), kPageBase + (uint64_t(page) << 12), 0, model::PTE_LEAF_RWX);
  }
  world.builder.take_journal();
  point_harts(world, world.all_harts_mask(), world.builder.satp(space, 1));
  env.axi().cfg.latency_min = 10;
  env.axi().cfg.latency_max = 60;

  for (int round = 0; round < 3; ++round) {
    for (int hart = 0; hart < kNumHarts; ++hart) {
      for (int port = 0; port < 2; ++port) {
        env.core(hart, port).source = [&, port](XlateReq& req) {
          req = pick(env, pages, port);
          return true;
        };
      }
    }
    env.run(env.random(100, 1500));

    // Reset with walks, misses and AXI reads in flight
    env.assert_reset(true);
    world.model->note_reset();
    env.run(env.random(1, 6));
    for (int hart = 0; hart < kNumHarts; ++hart) {
      env.core(hart, kItlb).source = nullptr;
      env.core(hart, kDtlb).source = nullptr;
    }
    env.assert_reset(false);

    // Present a request during the release so it is accepted in the first cycle after it
    XlateReq req;
    req.va = pages[round] + 0x18;
    req.access = kLoad;
    CorePort& core = env.core(0, kDtlb);
    core.push(req);
    const uint64_t first = env.cycle() + kResetRelease;
    env.run_until([&] { return core.accepted > 0 && core.inflight() == 0 && core.queued() == 0 &&
                                core.last_record.req.va == req.va; },
                  5000, "first request after reset");
    if (core.last_record.accept_cycle != first) {
      env.fail(format("first request after reset accepted at %llu, expected %llu",
                      (unsigned long long)core.last_record.accept_cycle, (unsigned long long)first));
    }
    world.drain();
  }
}

// =============================================================================
// Random mix on every hart
// =============================================================================

TB_TEST(random_xlate) {
  World& world = World::create(env);
  const Mode modes[] = {Mode::Sv39, Mode::Sv48};
  std::vector<int> spaces;
  std::vector<std::vector<uint64_t>> space_pages;
  for (int index = 0; index < 3; ++index) {
    const int space = world.builder.new_space(modes[index % 2]);
    model::RandomFill fill;
    fill.mappings = 48;
    fill.va_base = 0x4000'0000;
    fill.va_span = uint64_t(1) << 34;
    fill.max_level = 2;
    fill.bad_percent = 10;
    fill.clear_ad = true;
    std::vector<uint64_t> pages;
    for (const model::RandomProbe& probe : world.builder.random_fill(space, env.options.seed + index, fill)) {
      pages.push_back(probe.va & ~uint64_t(0xFFF));
    }
    spaces.push_back(space);
    space_pages.push_back(pages);
  }
  world.builder.take_journal();
  env.axi().cfg.latency_min = 10;
  env.axi().cfg.latency_max = 100;
  env.axi().cfg.ar_ready = 0.7;
  env.axi().cfg.r_gap = 0.2;
  env.axi().cfg.aw_ready = 0.7;
  env.axi().cfg.w_ready = 0.7;
  env.axi().cfg.b_gap = 0.2;

  uint64_t issued = 0;
  for (int hart = 0; hart < kNumHarts; ++hart) {
    const int index = hart % 3;
    env.csr[hart].satp = world.builder.satp(spaces[index], static_cast<uint16_t>(index + 1));
    env.csr[hart].adue = hart & 1;
    env.csr[hart].sum = hart & 2;
    for (int port = 0; port < 2; ++port) {
      CorePort& core = env.core(hart, port);
      core.rate = 0.3 + 0.1 * (hart % 7);
      core.source = [&, port, index](XlateReq& req) {
        if (issued >= 3000) return false;
        ++issued;
        req = pick(env, space_pages[index], port);
        req.priv_u = env.chance(0.3);
        return true;
      };
    }
  }
  world.drain(60000);
  env.note(format("%llu responses checked", (unsigned long long)world.responses_checked));
}
