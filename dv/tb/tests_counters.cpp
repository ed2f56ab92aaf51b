// =============================================================================
// tests_counters.cpp : event counters
// =============================================================================

#include <algorithm>
#include <array>
#include <memory>
#include <vector>

#include "tb_access.h"
#include "tb_bits.h"
#include "tb_test.h"
#include "tb_world.h"

using namespace tb;
using model::Mode;

namespace {

constexpr uint64_t kVaBase = 0x4000'0000;
constexpr uint64_t kPaBase = 0x9000'0000;
constexpr uint64_t kNewBase = 0xA000'0000;

// =============================================================================
// Counter bank
// =============================================================================

struct Bank {
  World& world;
  std::array<uint32_t, kCounters> select{};
  std::array<const char*, kCounters> name{};

  explicit Bank(World& owner) : world(owner) {}

  void set(int counter, const char* label, uint32_t value) {
    select[counter] = value;
    name[counter] = label;
    world.select_counter(counter, value);
  }

  void control(uint32_t value) {
    if (world.env.apb().write(kRegCntCtrl, value).error) world.env.fail("CNT_CTRL write refused");
  }

  // Clears every counter once the events in flight have been counted
  void clear() {
    world.env.run(kCounterLatency + 2);
    control(kCntClear);
    world.env.run(kCounterLatency + 2);
  }

  uint64_t read(int counter) { return world.read_counter(counter); }

  // Every counter named in expected, after the events in flight have landed
  void expect(const std::vector<std::pair<int, uint64_t>>& expected, const std::string& what) {
    world.env.run(kCounterLatency + 2);
    for (const auto& [counter, value] : expected) {
      const uint64_t seen = read(counter);
      if (seen != value) {
        world.env.fail(format("%s: counter %d (%s) reads %llu, expected %llu", what.c_str(), counter,
                              name[counter] ? name[counter] : "?", (unsigned long long)seen,
                              (unsigned long long)value));
      }
    }
  }
};

// One Sv39 space of 4 KiB pages, shared by every hart
struct Pages {
  World& world;
  int space = 0;
  std::vector<uint64_t> va;

  Pages(World& owner, int count, uint64_t flags = model::PTE_LEAF_RWX) : world(owner) {
    space = world.builder.new_space(Mode::Sv39);
    for (int page = 0; page < count; ++page) {
      va.push_back(kVaBase + 0x1000 * uint64_t(page));
      world.builder.map(space, va.back(), kPaBase + 0x1000 * uint64_t(page), 0, flags);
    }
    world.builder.take_journal();
    for (int hart = 0; hart < kNumHarts; ++hart) world.env.csr[hart].satp = world.builder.satp(space, 1);
  }
};

XlateReq request(uint64_t va, int port) {
  XlateReq req;
  req.va = va;
  req.access = port == kItlb ? kFetch : kLoad;
  return req;
}

void need_hyp(Env& env) {
  if (env.native()) env.fail("two-stage tests need the HYP build");
}

// Random loads and fetches on every port, count of each, then a drain
void random_traffic(World& world, const Pages& pages, uint64_t count) {
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (int port = 0; port < 2; ++port) {
      CorePort& core = world.env.core(hart, port);
      core.rate = 0.8;
      auto issued = std::make_shared<uint64_t>(0);
      core.source = [&env = world.env, &va = pages.va, issued, count, port](XlateReq& req) {
        if (++*issued > count) return false;
        req.va = va[env.random(0, va.size() - 1)] + (env.random(0, 511) << 3);
        req.access = port == kItlb ? kFetch : kLoad;
        return true;
      };
    }
  }
  world.drain(200000);
}

}  // namespace

// =============================================================================
// Cold misses, then hits
// =============================================================================

TB_TEST(cnt_cold_then_hits) {
  World& world = World::create(env);
  const int pages_count = 6;
  Pages pages(world, pages_count);
  const int hart = 1 % kNumHarts;
  const uint64_t count = pages_count;

  Bank bank(world);
  bank.set(0, "DTLB_LOOKUP", cnt_select(kEvDtlbLookup, hart));
  bank.set(1, "DTLB_MISS", cnt_select(kEvDtlbMiss, hart));
  bank.set(2, "L2_LOOKUP", cnt_select(kEvL2Lookup, hart));
  bank.set(3, "L2_MISS", cnt_select(kEvL2Miss, hart));
  bank.set(4, "WALK", cnt_select(kEvWalk, hart));
  bank.set(5, "MERGED_MISS", cnt_select(kEvMergedMiss, hart));
  bank.set(6, "ITLB_MISS", cnt_select(kEvItlbMiss, hart));
  bank.set(7, "ITLB_LOOKUP", cnt_select(kEvItlbLookup, hart));
  bank.clear();
  bank.expect({{0, 0}, {1, 0}, {2, 0}, {3, 0}, {4, 0}, {5, 0}, {6, 0}, {7, 0}}, "after clear");

  // One cold miss at a time: each walks
  for (uint64_t va : pages.va) world.translate(hart, kDtlb, request(va + 0x10, kDtlb));
  bank.expect({{0, count}, {1, count}, {2, count}, {3, count}, {4, count}, {5, 0}, {6, 0}, {7, 0}}, "cold misses");

  // The same pages again hit the DTLB
  for (uint64_t va : pages.va) world.translate(hart, kDtlb, request(va + 0x20, kDtlb));
  bank.expect({{0, 2 * count}, {1, count}, {2, count}, {3, count}, {4, count}, {5, 0}}, "DTLB hits");

  // Fetches miss the ITLB and hit the L2
  for (uint64_t va : pages.va) world.translate(hart, kItlb, request(va + 0x30, kItlb));
  bank.expect({{2, 2 * count}, {3, count}, {4, count}, {6, count}, {7, count}}, "ITLB misses");
}

// =============================================================================
// Merged misses
// =============================================================================

TB_TEST(cnt_merged_miss) {
  World& world = World::create(env);
  const int pages_count = 4;
  Pages pages(world, pages_count);
  const int hart = kNumHarts - 1;
  const uint64_t count = pages_count;
  const uint64_t loads = 3;

  Bank bank(world);
  bank.set(0, "ITLB_LOOKUP", cnt_select(kEvItlbLookup, hart));
  bank.set(1, "ITLB_MISS", cnt_select(kEvItlbMiss, hart));
  bank.set(2, "DTLB_LOOKUP", cnt_select(kEvDtlbLookup, hart));
  bank.set(3, "DTLB_MISS", cnt_select(kEvDtlbMiss, hart));
  bank.set(4, "L2_LOOKUP", cnt_select(kEvL2Lookup, hart));
  bank.set(5, "L2_MISS", cnt_select(kEvL2Miss, hart));
  bank.set(6, "MERGED_MISS", cnt_select(kEvMergedMiss, hart));
  bank.set(7, "WALK", cnt_select(kEvWalk, hart));
  bank.clear();

  // A fetch and three loads of one page at once: the loads share a DTLB miss,
  // and the second L2 miss joins the first one's walk
  for (uint64_t va : pages.va) {
    env.core(hart, kItlb).push(request(va, kItlb));
    for (uint64_t load = 0; load < loads; ++load) env.core(hart, kDtlb).push(request(va + 0x100 * load, kDtlb));
    world.drain();
  }
  bank.expect({{0, count},
               {1, count},
               {2, loads * count},
               {3, count},
               {4, 2 * count},
               {5, 2 * count},
               {6, count},
               {7, count}},
              "merged misses");
}

// =============================================================================
// Walk restarted after a failed AtomicCompare
// =============================================================================

TB_TEST(cnt_walk_restart) {
  World& world = World::create(env);
  const uint64_t clean = model::PTE_V | model::PTE_R | model::PTE_W | model::PTE_X;
  Pages pages(world, 4, clean);
  const int hart = 0;
  env.csr[hart].adue = true;

  Bank bank(world);
  bank.set(0, "WALK_RESTART", cnt_select(kEvWalkRestart, 0, true));
  bank.set(1, "WALK", cnt_select(kEvWalk, hart));
  bank.set(2, "L2_MISS", cnt_select(kEvL2Miss, hart));
  bank.clear();

  // A successful update restarts nothing
  world.translate(hart, kDtlb, request(pages.va[0], kDtlb));
  bank.expect({{0, 0}, {1, 1}, {2, 1}}, "update without a race");

  // Software remaps two pages between the walk's read of the leaf and its update
  env.axi().capture_at_issue = true;
  uint64_t restarts = 0;
  for (int page = 1; page < 3; ++page) {
    const uint64_t leaf = world.builder.pte_addr(pages.space, pages.va[page], 0);
    bool changed = false;
    env.axi().on_read_issue = [&](const ReadEvent& event) {
      if (event.addr == leaf && !changed) {
        changed = true;
        world.builder.map(pages.space, pages.va[page], kNewBase + 0x1000 * uint64_t(page), 0, clean);
        world.commit_tables();
      }
    };
    env.axi().slow.clear();
    env.axi().slow.push_back({leaf, leaf + 8, 60});
    const uint64_t failed = env.axi().atomics_failed;
    XlateReq req = request(pages.va[page] + 0x10, kDtlb);
    req.access = kStore;
    const XlateRsp rsp = world.translate(hart, kDtlb, req);
    if (!changed) env.fail("the leaf PTE was never read");
    if (env.axi().atomics_failed != failed + 1) env.fail("the AtomicCompare did not fail exactly once");
    if (rsp.fault || rsp.pa != kNewBase + 0x1000 * uint64_t(page) + 0x10) env.fail("walk did not restart");
    ++restarts;
  }
  env.axi().on_read_issue = nullptr;
  env.axi().slow.clear();
  bank.expect({{0, restarts}, {1, 1 + restarts}, {2, 1 + restarts}}, "failed compares");
}

// =============================================================================
// Walk cycles against the walk handshake
// =============================================================================

TB_TEST(cnt_walk_cycles) {
  World& world = World::create(env);
  Pages pages(world, 16);
  const int hart = kNumHarts - 1;

  Bank bank(world);
  bank.set(0, "WALK_CYCLES", cnt_select(kEvWalkCycles, 0));
  bank.set(1, "WALK", cnt_select(kEvWalk, hart));
  bank.set(2, "WALK cluster", cnt_select(kEvWalk, 0, true));
  bank.clear();

  // A walk counts from the cycle after its request handshake to the cycle its
  // result arrives at the slice, so each edge adds the walks in flight before it
  const Signal walk_valid("walk_valid");
  const Signal walk_ready("walk_ready");
  const Signal rsp_valid("walk_rsp_valid");
  uint64_t walks = 0;
  uint64_t open = 0;
  uint64_t in_flight = 0;
  env.monitors.push_back([&] {
    env.dut().eval();
    in_flight += open;
    for (int other = 0; other < kNumHarts; ++other) {
      if (walk_valid.bit(other) && walk_ready.bit(other)) {
        ++open;
        ++walks;
      }
      if (rsp_valid.bit(other)) --open;
    }
  });
  auto compare = [&](const char* what, uint64_t hart_walks) {
    env.run(kCounterLatency + 2);
    const uint64_t cycles = bank.read(0);
    if (open != 0) env.fail(format("%s: %llu walks still open", what, (unsigned long long)open));
    if (bank.read(2) != walks || bank.read(1) != hart_walks) {
      env.fail(format("%s: %llu walk handshakes, WALK reads %llu for the cluster and %llu for hart %d", what,
                      (unsigned long long)walks, (unsigned long long)bank.read(2), (unsigned long long)bank.read(1),
                      hart));
    }
    if (cycles != in_flight) {
      env.fail(format("%s: WALK_CYCLES reads %llu, the handshakes give %llu for %llu walks", what,
                      (unsigned long long)cycles, (unsigned long long)in_flight, (unsigned long long)walks));
    }
    report_figure(std::string("walk_cycles_") + what, double(cycles), "cycles");
  };

  // Six walks of one hart, one at a time
  for (int page = 0; page < 6; ++page) world.translate(hart, kDtlb, request(pages.va[page], kDtlb));
  compare("serial", 6);

  // Every hart at once, fetches and loads over all pages
  bank.clear();
  walks = in_flight = 0;
  for (int other = 0; other < kNumHarts; ++other) {
    for (int page = 0; page < 16; ++page) {
      env.core(other, kDtlb).push(request(pages.va[page] + 0x40, kDtlb));
      env.core(other, kItlb).push(request(pages.va[15 - page] + 0x80, kItlb));
    }
  }
  world.drain();
  env.monitors.pop_back();
  if (walks < uint64_t(kNumHarts)) env.fail("fewer walks than harts");
  compare("concurrent", 10);
}

// =============================================================================
// Walk results dropped as stale
// =============================================================================

TB_TEST(cnt_stale_fill) {
  World& world = World::create(env);
  Pages pages(world, 4);
  const int hart = 2 % kNumHarts;
  env.axi().capture_at_issue = true;

  Bank bank(world);
  bank.set(0, "STALE_FILL", cnt_select(kEvStaleFill, hart));
  bank.set(1, "STALE_FILL cluster", cnt_select(kEvStaleFill, 0, true));
  bank.set(2, "WALK", cnt_select(kEvWalk, hart));
  bank.set(3, "SD_REQUEST", cnt_select(kEvSdRequest, 0, true));
  bank.set(4, "SD_ACTION", cnt_select(kEvSdAction, hart));
  bank.set(5, "SD_ACTION other", cnt_select(kEvSdAction, (hart + 1) % kNumHarts));
  bank.clear();

  // The walk of each page reads its leaf, and a shootdown of the hart lands before the answer
  const uint64_t rounds = 3;
  for (uint64_t round = 0; round < rounds; ++round) {
    const uint64_t leaf = world.builder.pte_addr(pages.space, pages.va[round], 0);
    env.axi().slow.clear();
    env.axi().slow.push_back({leaf, leaf + 8, 600});
    bool leaf_read = false;
    env.axi().on_read_issue = [&](const ReadEvent& event) { leaf_read |= event.addr == leaf; };
    env.core(hart, kDtlb).push(request(pages.va[round] + 0x100, kDtlb));
    env.run_until([&] { return leaf_read; }, 2000, "leaf PTE read");

    world.builder.map(pages.space, pages.va[round], kNewBase + 0x1000 * round, 0, model::PTE_LEAF_RWX);
    world.commit_tables();
    env.axi().slow.clear();
    const RingResult ring = world.ring(0, World::local_targets(1u << hart), {World::addr_action(pages.va[round], 1)});
    world.wait_complete(ring.index);
    if (env.core(hart, kDtlb).inflight() == 0) env.fail("the walk answered before the completion");
    world.drain();
  }
  env.axi().on_read_issue = nullptr;

  // Each round drops one result and walks once more
  bank.expect({{0, rounds}, {1, rounds}, {2, 2 * rounds}, {3, rounds}, {4, rounds}, {5, 0}}, "stale fills");
}

// =============================================================================
// Shootdown requests, actions and timeouts
// =============================================================================

TB_TEST(cnt_sd_events) {
  World& world = World::create(env);
  if (kNumHarts < 3) env.fail("the test needs three harts");
  Pages pages(world, 4);
  if (env.apb().write(kRegSdTimeout, 3000).error) env.fail("SD_TIMEOUT write refused");

  Bank bank(world);
  bank.set(0, "SD_REQUEST", cnt_select(kEvSdRequest, 0));
  bank.set(1, "SD_ACTION hart 0", cnt_select(kEvSdAction, 0));
  bank.set(2, "SD_ACTION hart 1", cnt_select(kEvSdAction, 1));
  bank.set(3, "SD_ACTION hart 2", cnt_select(kEvSdAction, 2));
  bank.set(4, "SD_ACTION cluster", cnt_select(kEvSdAction, 0, true));
  bank.set(5, "SD_TIMEOUT", cnt_select(kEvSdTimeout, 0));
  bank.set(6, "ACK_DROPPED", cnt_select(kEvAckDropped, 0));
  bank.clear();

  // Two actions to harts 0 and 1
  int index = world.ring(0, World::local_targets(3), {World::addr_action(pages.va[0], 1), World::asid_action(9)}).index;
  world.wait_complete(index);
  bank.expect({{0, 1}, {1, 2}, {2, 2}, {3, 0}, {4, 4}, {5, 0}}, "two actions to two harts");

  // An action to hart 2 while it is offline is not counted for it
  world.set_online(world.all_harts_mask() & ~4u);
  index = world.ring(1, World::local_targets(4), {World::addr_action(pages.va[1], 1)}).index;
  world.wait_complete(index);
  world.set_online(world.all_harts_mask());
  bank.expect({{0, 2}, {3, 0}, {4, 4}}, "offline target");

  // Hart 0 and a hart of cluster 1, which times out
  model::TargetMask targets = World::local_targets(1);
  model::set_target(targets, 16 + 2);
  index = world.ring(2, targets, {World::addr_action(pages.va[2], 1)}).index;
  world.wait_complete(index, 20000);
  bank.expect({{0, 3}, {1, 3}, {4, 5}, {5, 1}, {6, 0}}, "remote timeout");
}

// =============================================================================
// Hold cycles
// =============================================================================

TB_TEST(cnt_hold_cycles) {
  World& world = World::create(env);
  Pages pages(world, 4);
  const int hart = 1 % kNumHarts;
  const int other = (hart + 1) % kNumHarts;

  Bank bank(world);
  bank.set(0, "HOLD_CYCLES", cnt_select(kEvHoldCycles, hart));
  bank.set(1, "HOLD_CYCLES other", cnt_select(kEvHoldCycles, other));
  bank.clear();

  // With both ports idle, ready is low exactly while the hart is held
  uint64_t not_ready = 0;
  env.monitors.push_back([&] { not_ready += !get_bits(env.dut().itlb_req_ready_o, hart, 1); });

  // One ADDR action, then four ASID actions in a row that share windows
  RingResult ring = world.ring(0, World::local_targets(1u << hart), {World::addr_action(pages.va[0], 1)});
  world.wait_complete(ring.index);
  const Shootdown& single = world.shootdowns[ring.index];
  const uint64_t single_span = single.completion_aw_cycle - single.doorbell_cycle;
  env.run(kCounterLatency + 2);
  const uint64_t single_hold = bank.read(0);
  if (single_hold == 0 || single_hold > single_span) {
    env.fail(format("one ADDR action held the hart %llu cycles, expected 1 to %llu (doorbell to completion)",
                    (unsigned long long)single_hold, (unsigned long long)single_span));
  }
  if (single_hold != not_ready) {
    env.fail(format("HOLD_CYCLES %llu, but ready was low for %llu cycles", (unsigned long long)single_hold,
                    (unsigned long long)not_ready));
  }
  report_figure("hold_cycles_single_addr", double(single_hold), "cycles");

  std::vector<int> rings;
  for (int request = 0; request < 4; ++request) {
    rings.push_back(world.ring(0, World::local_targets(1u << hart), {World::asid_action(uint16_t(2 + request))}).index);
  }
  world.wait_all_complete();
  const uint64_t span = world.shootdowns[rings.back()].completion_aw_cycle - world.shootdowns[rings.front()].doorbell_cycle;
  env.run(kCounterLatency + 2);
  const uint64_t hold = bank.read(0) - single_hold;
  if (hold == 0 || hold > span) {
    env.fail(format("four ASID actions held the hart %llu cycles, expected 1 to %llu", (unsigned long long)hold,
                    (unsigned long long)span));
  }
  if (single_hold + hold != not_ready) {
    env.fail(format("HOLD_CYCLES %llu, but ready was low for %llu cycles", (unsigned long long)(single_hold + hold),
                    (unsigned long long)not_ready));
  }
  env.monitors.pop_back();
  report_figure("hold_cycles_four_asid", double(hold), "cycles");
  bank.expect({{1, 0}}, "untargeted hart");
}

// =============================================================================
// Purged and overpurged entries: fragment clear
// =============================================================================

TB_TEST(cnt_purge_fragments) {
  World& world = World::create(env);
  need_hyp(env);
  world.track_purges();
  model::PtBuilder& builder = world.builder;
  const int hart = 1 % kNumHarts;

  // A 2 MiB VS page over 4 KiB G-stage pages leaves 4 KiB fragments, and a
  // 4 KiB VS page over a 4 KiB G-stage page leaves a whole entry
  const int g_space = builder.new_space(Mode::Sv39x4);
  const int vs_space = builder.new_space(Mode::Sv39, g_space, 0x1'0000'0000);
  const uint64_t big_va = 0x20'0000;
  const uint64_t whole_va = 0x50'0000;
  builder.map(vs_space, big_va, 0x4000'0000, 1, model::PTE_LEAF_RWX);
  builder.map(vs_space, whole_va, 0x4100'0000, 0, model::PTE_LEAF_RWX);
  for (int page = 0; page < 8; ++page) {
    builder.map(g_space, 0x4000'0000 + 0x1000 * page, 0x9000'0000 + 0x1000 * page, 0,
                model::PTE_LEAF_RWX | model::PTE_U);
  }
  builder.map(g_space, 0x4100'0000, 0x9100'0000, 0, model::PTE_LEAF_RWX | model::PTE_U);
  builder.take_journal();
  const uint64_t vsatp = builder.satp(vs_space, 1);

  auto touch = [&](uint16_t vmid, int fragments, bool whole) {
    env.csr[hart].vsatp = vsatp;
    env.csr[hart].hgatp = builder.hgatp(g_space, vmid);
    for (int port = 0; port < 2; ++port) {
      for (int page = 0; page < fragments; ++page) {
        XlateReq req = request(big_va + 0x1000 * page, port);
        req.virt = true;
        world.translate(hart, port, req);
      }
      if (whole) {
        XlateReq req = request(whole_va, port);
        req.virt = true;
        world.translate(hart, port, req);
      }
    }
  };
  const uint64_t mine = 5;
  const uint64_t theirs = 3;
  touch(5, int(mine), true);
  touch(6, int(theirs), false);

  auto vs_addr = [](uint64_t va, uint16_t vmid) {
    model::Action action = World::addr_action(va, 1);
    action.scope_vs = true;
    action.vmid = vmid;
    return action;
  };

  // An ADDR action that overlaps nothing removes the VMID's fragments from the
  // L1s and every VMID's fragments from the L2, each an overpurge
  struct Step {
    model::Action action;
    uint64_t purged;
    uint64_t overpurged;
  };
  const std::vector<Step> steps = {
      {vs_addr(0x7000'0000, 5), 2 * mine + mine + theirs, 2 * mine + mine + theirs},
      {vs_addr(whole_va, 5), 3, 0},
      {vs_addr(0x7000'0000, 6), 2 * theirs, 2 * theirs},
  };
  model::PurgeCount before = world.purges_expected;
  for (const Step& step : steps) {
    const RingResult ring = world.ring(0, World::local_targets(1u << hart), {step.action});
    world.wait_complete(ring.index);
    const uint64_t purged = world.purges_expected.purged - before.purged;
    const uint64_t overpurged = world.purges_expected.overpurged - before.overpurged;
    if (purged != step.purged || overpurged != step.overpurged) {
      env.fail(format("the model counts %llu purged and %llu overpurged, the construction %llu and %llu",
                      (unsigned long long)purged, (unsigned long long)overpurged, (unsigned long long)step.purged,
                      (unsigned long long)step.overpurged));
    }
    before = world.purges_expected;
  }
  if (world.purge_checks != int(steps.size())) env.fail("purge counts were not checked after every shootdown");
}

// =============================================================================
// Purged and overpurged entries: guest hash collision
// =============================================================================

TB_TEST(cnt_purge_gpa_hash) {
  World& world = World::create(env);
  need_hyp(env);
  world.track_purges();
  model::PtBuilder& builder = world.builder;
  const int hart = 0;

  // Guest frames 0x200 and 0x211 share hash 2, frame 0x201 has hash 3
  const int g_space = builder.new_space(Mode::Sv39x4);
  const int vs_space = builder.new_space(Mode::Sv39, g_space, 0x1'0000'0000);
  const std::vector<uint64_t> guest = {0x4000'0000, 0x4220'0000, 0x4020'0000};
  for (size_t index = 0; index < guest.size(); ++index) {
    builder.map(vs_space, 0x10'0000 + 0x1000 * index, guest[index], 0, model::PTE_LEAF_RWX);
    builder.map(g_space, guest[index], 0x9000'0000 + 0x1000 * index, 0, model::PTE_LEAF_RWX | model::PTE_U);
  }
  builder.take_journal();
  if (model::guest_frame_hash(guest[0]) != model::guest_frame_hash(guest[1]) ||
      model::guest_frame_hash(guest[0]) == model::guest_frame_hash(guest[2])) {
    env.fail("guest frames do not collide as the test needs");
  }

  auto touch = [&](uint16_t vmid, size_t first, size_t last) {
    env.csr[hart].vsatp = builder.satp(vs_space, 1);
    env.csr[hart].hgatp = builder.hgatp(g_space, vmid);
    for (int port = 0; port < 2; ++port) {
      for (size_t index = first; index <= last; ++index) {
        XlateReq req = request(0x10'0000 + 0x1000 * index, port);
        req.virt = true;
        world.translate(hart, port, req);
      }
    }
  };
  touch(6, 1, 1);
  touch(5, 0, 2);

  // A GPA action of VMID 5 for the first frame: both colliding entries of
  // VMID 5 from the L1s, and those of either VMID from the L2
  model::Action action;
  action.kind = static_cast<uint8_t>(model::SdKind::Gpa);
  action.vmid = 5;
  action.pages = 1;
  action.address = guest[0];
  const RingResult ring = world.ring(0, World::local_targets(1u << hart), {action});
  world.wait_complete(ring.index);
  const uint64_t expected = 2 * 2 + 3;
  if (world.purges_expected.purged != expected || world.purges_expected.overpurged != expected) {
    env.fail(format("the model counts %llu purged and %llu overpurged, the construction %llu each",
                    (unsigned long long)world.purges_expected.purged,
                    (unsigned long long)world.purges_expected.overpurged, (unsigned long long)expected));
  }

  // The entry of another hash still hits the L1
  XlateReq req = request(0x10'0000 + 0x2000, kDtlb);
  req.virt = true;
  uint64_t latency = 0;
  world.translate(hart, kDtlb, req, &latency);
  if (latency != 2) env.fail(format("entry of another guest hash took %llu cycles", (unsigned long long)latency));
}

// =============================================================================
// Purged entries: ranges that straddle two superpages
// =============================================================================

TB_TEST(cnt_purge_straddle) {
  World& world = World::create(env);
  world.track_purges();
  model::PtBuilder& builder = world.builder;
  const int space = builder.new_space(Mode::Sv39);
  const uint64_t mega = 0x4000'0000;
  const uint64_t giga = 0x1'0000'0000;
  builder.map(space, mega, 0xA000'0000, 1, model::PTE_LEAF_RWX);
  builder.map(space, mega + 0x20'0000, 0xA020'0000, 1, model::PTE_LEAF_RWX);
  builder.map(space, giga, 0x1'8000'0000, 2, model::PTE_LEAF_RWX);
  builder.map(space, giga + 0x4000'0000, 0x1'C000'0000, 2, model::PTE_LEAF_RWX);
  builder.take_journal();
  std::vector<int> harts = {0, kNumHarts - 1};
  harts.erase(std::unique(harts.begin(), harts.end()), harts.end());
  uint32_t targets = 0;
  for (int hart : harts) {
    env.csr[hart].satp = builder.satp(space, 1);
    targets |= 1u << hart;
  }

  auto touch = [&](uint64_t first) {
    for (int hart : harts) {
      for (int port = 0; port < 2; ++port) {
        world.translate(hart, port, request(first + 0x100, port));
        world.translate(hart, port, request(first + (first == mega ? 0x20'0000 : 0x4000'0000) + 0x100, port));
      }
    }
  };

  // The last 4 KiB of one superpage and the first of the next: both entries
  // go from the ITLB, DTLB and L2 of each target
  struct Step {
    uint64_t first;
    uint64_t range;
  };
  for (const Step& step : {Step{mega, mega + 0x1F'F000}, Step{giga, giga + 0x3FFF'F000}}) {
    touch(step.first);
    const model::PurgeCount before = world.purges_expected;
    const RingResult ring = world.ring(0, World::local_targets(targets), {World::addr_action(step.range, 2)});
    world.wait_complete(ring.index);
    const uint64_t expected = 2 * 3 * harts.size();
    const uint64_t purged = world.purges_expected.purged - before.purged;
    if (purged != expected || world.purges_expected.overpurged != before.overpurged) {
      env.fail(format("straddle at 0x%llx: the model counts %llu purged, the construction %llu",
                      (unsigned long long)step.range, (unsigned long long)purged, (unsigned long long)expected));
    }
    for (int hart : harts) {
      uint64_t latency = 0;
      world.translate(hart, kDtlb, request(step.first + 0x100, kDtlb), &latency);
      if (latency <= 2) env.fail(format("hart %d: first superpage still hits the DTLB after the straddle", hart));
    }
  }
}

// =============================================================================
// Purged and overpurged entries: 4 KiB entry under a 2 MiB G-stage leaf
// =============================================================================

TB_TEST(cnt_purge_gpa_large_g) {
  World& world = World::create(env);
  need_hyp(env);
  world.track_purges();
  model::PtBuilder& builder = world.builder;
  const int hart = 2 % kNumHarts;

  // Guest page A sits in a 2 MiB G-stage leaf (frame 0x200), guest page B in
  // a 4 KiB one (frame 0x201), and the action names frame 0x203
  const int g_space = builder.new_space(Mode::Sv39x4);
  const int vs_space = builder.new_space(Mode::Sv39, g_space, 0x1'0000'0000);
  const uint64_t a_va = 0x10'0000;
  const uint64_t b_va = 0x11'0000;
  const uint64_t a_gpa = 0x4000'3000;
  const uint64_t b_gpa = 0x4020'0000;
  const uint64_t far_gpa = 0x4060'0000;
  builder.map(vs_space, a_va, a_gpa, 0, model::PTE_LEAF_RWX);
  builder.map(vs_space, b_va, b_gpa, 0, model::PTE_LEAF_RWX);
  builder.map(g_space, 0x4000'0000, 0x1'2000'0000, 1, model::PTE_LEAF_RWX | model::PTE_U);
  builder.map(g_space, b_gpa, 0x9100'0000, 0, model::PTE_LEAF_RWX | model::PTE_U);
  builder.take_journal();
  const uint8_t far_hash = model::guest_frame_hash(far_gpa);
  if (far_hash == model::guest_frame_hash(a_gpa) || far_hash == model::guest_frame_hash(b_gpa)) {
    env.fail("guest frames collide, the test needs distinct hashes");
  }

  auto touch = [&](uint16_t vmid, bool with_b) {
    env.csr[hart].vsatp = builder.satp(vs_space, 1);
    env.csr[hart].hgatp = builder.hgatp(g_space, vmid);
    for (int port = 0; port < 2; ++port) {
      XlateReq req = request(a_va, port);
      req.virt = true;
      world.translate(hart, port, req);
      if (!with_b) continue;
      req.va = b_va;
      world.translate(hart, port, req);
    }
  };
  touch(6, false);
  touch(5, true);

  // A GPA action of VMID 5 on a range that neither guest page overlaps. A's
  // G-stage page is larger than A's entries, so they go as overpurges: the
  // ITLB, DTLB and L2 entries of VMID 5, and the L2 entry of VMID 6.
  model::Action action;
  action.kind = static_cast<uint8_t>(model::SdKind::Gpa);
  action.vmid = 5;
  action.pages = 1;
  action.address = far_gpa;
  const RingResult ring = world.ring(0, World::local_targets(1u << hart), {action});
  world.wait_complete(ring.index);
  const uint64_t expected = 3 + 1;
  if (world.purges_expected.purged != expected || world.purges_expected.overpurged != expected) {
    env.fail(format("the model counts %llu purged and %llu overpurged, the construction %llu each",
                    (unsigned long long)world.purges_expected.purged,
                    (unsigned long long)world.purges_expected.overpurged, (unsigned long long)expected));
  }

  // B still hits the DTLB, A walks again
  uint64_t latency = 0;
  XlateReq req = request(b_va, kDtlb);
  req.virt = true;
  world.translate(hart, kDtlb, req, &latency);
  if (latency != 2) env.fail(format("guest page under a 4 KiB G-stage leaf took %llu cycles", (unsigned long long)latency));
  req.va = a_va;
  world.translate(hart, kDtlb, req, &latency);
  if (latency <= 2) env.fail("guest page under a 2 MiB G-stage leaf still hits the DTLB after the GPA action");
}

// =============================================================================
// Per hart and summed over the cluster
// =============================================================================

TB_TEST(cnt_per_hart_cluster) {
  World& world = World::create(env);
  Pages pages(world, 4);
  const int harts = std::min(kNumHarts, 4);

  Bank bank(world);
  bank.set(0, "DTLB_LOOKUP hart 0", cnt_select(kEvDtlbLookup, 0));
  bank.set(1, "DTLB_LOOKUP hart 1", cnt_select(kEvDtlbLookup, 1 % kNumHarts));
  bank.set(2, "DTLB_LOOKUP cluster", cnt_select(kEvDtlbLookup, 0, true));
  bank.set(3, "ITLB_LOOKUP cluster", cnt_select(kEvItlbLookup, 3, true));
  bank.set(4, "CYCLES", cnt_select(kEvCycles, 0));
  bank.set(5, "CYCLES with a hart and sum", cnt_select(kEvCycles, 7, true));
  bank.set(6, "event 0", cnt_select(0, 0, true));
  bank.set(7, "event 22", cnt_select(22, 0, true));
  bank.clear();

  // Hart h issues 5 (h + 1) loads and 3 (h + 2) fetches, at full rate, together
  uint64_t loads[4] = {};
  uint64_t fetches = 0;
  for (int hart = 0; hart < harts; ++hart) {
    for (int index = 0; index < 5 * (hart + 1); ++index) {
      env.core(hart, kDtlb).push(request(pages.va[index % 4] + 8 * index, kDtlb));
      ++loads[hart];
    }
    for (int index = 0; index < 3 * (hart + 2); ++index) {
      env.core(hart, kItlb).push(request(pages.va[index % 4] + 8 * index, kItlb));
      ++fetches;
    }
  }
  world.drain();
  uint64_t total = 0;
  for (int hart = 0; hart < harts; ++hart) total += loads[hart];
  bank.expect({{0, loads[0]}, {1, kNumHarts > 1 ? loads[1] : loads[0]}, {2, total}, {3, fetches}, {6, 0}, {7, 0}},
              "lookups");

  // Cluster events ignore the hart fields: both cycle counters agree once frozen
  bank.control(kCntFreeze);
  env.run(kCounterLatency + 2);
  const uint64_t cycles = bank.read(4);
  if (bank.read(5) != cycles || cycles == 0) {
    env.fail(format("CYCLES counters read %llu and %llu", (unsigned long long)cycles, (unsigned long long)bank.read(5)));
  }
  bank.control(0);

  // A hart number beyond the cluster counts nothing
  if (kNumHarts < 16) {
    bank.set(0, "DTLB_LOOKUP hart 15", cnt_select(kEvDtlbLookup, 15));
    bank.clear();
    for (int hart = 0; hart < harts; ++hart) world.translate(hart, kDtlb, request(pages.va[0], kDtlb));
    bank.expect({{0, 0}, {2, uint64_t(harts)}}, "hart beyond the cluster");
  }
}

// =============================================================================
// Identities of the event list under random traffic
// =============================================================================

TB_TEST(cnt_identities) {
  World& world = World::create(env);
  Pages pages(world, 96);
  Bank bank(world);
  bank.set(0, "ITLB_LOOKUP", cnt_select(kEvItlbLookup, 0, true));
  bank.set(1, "DTLB_LOOKUP", cnt_select(kEvDtlbLookup, 0, true));
  bank.set(2, "ITLB_MISS", cnt_select(kEvItlbMiss, 0, true));
  bank.set(3, "DTLB_MISS", cnt_select(kEvDtlbMiss, 0, true));
  bank.set(4, "L2_LOOKUP", cnt_select(kEvL2Lookup, 0, true));
  bank.set(5, "L2_MISS", cnt_select(kEvL2Miss, 0, true));
  bank.set(6, "MERGED_MISS", cnt_select(kEvMergedMiss, 0, true));
  bank.set(7, "WALK", cnt_select(kEvWalk, 0, true));
  bank.clear();

  // More pages than an L1 holds, so that hits and misses mix
  random_traffic(world, pages, 1500);
  uint64_t accepted[2] = {};
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (int port = 0; port < 2; ++port) accepted[port] += env.core(hart, port).accepted;
  }
  env.run(kCounterLatency + 2);

  std::array<uint64_t, kCounters> count{};
  for (int counter = 0; counter < kCounters; ++counter) count[counter] = bank.read(counter);
  const std::string counts = format("lookups %llu/%llu, misses %llu/%llu, L2 %llu lookups %llu misses, %llu merged, %llu walks",
                                    (unsigned long long)count[0], (unsigned long long)count[1],
                                    (unsigned long long)count[2], (unsigned long long)count[3],
                                    (unsigned long long)count[4], (unsigned long long)count[5],
                                    (unsigned long long)count[6], (unsigned long long)count[7]);
  env.note(counts);
  if (count[0] != accepted[kItlb] || count[1] != accepted[kDtlb]) {
    env.fail(format("lookups counted %llu and %llu, the ports accepted %llu and %llu", (unsigned long long)count[0],
                    (unsigned long long)count[1], (unsigned long long)accepted[kItlb],
                    (unsigned long long)accepted[kDtlb]));
  }
  if (count[4] != count[2] + count[3]) env.fail("L2_LOOKUP is not ITLB_MISS + DTLB_MISS: " + counts);
  if (count[5] != count[6] + count[7]) env.fail("L2_MISS is not MERGED_MISS + WALK without shootdowns: " + counts);
  if (count[2] == 0 || count[2] >= count[0] || count[3] == 0 || count[3] >= count[1] || count[5] >= count[4]) {
    env.fail("the traffic did not mix hits and misses: " + counts);
  }
}

// =============================================================================
// Stale walks: none without shootdowns, through every kind of hart filter
// =============================================================================

TB_TEST(cnt_walk_stale_quiet) {
  World& world = World::create(env);
  Pages pages(world, 64);
  const int last = kNumHarts - 1;

  Bank bank(world);
  bank.set(0, "WALK_STALE hart 0", cnt_select(kEvWalkStale, 0));
  bank.set(1, "WALK_STALE last hart", cnt_select(kEvWalkStale, last));
  bank.set(2, "WALK_STALE cluster", cnt_select(kEvWalkStale, last, true));
  bank.set(3, "WALK_STALE hart 15", cnt_select(kEvWalkStale, 15));
  bank.set(4, "WALK hart 0", cnt_select(kEvWalk, 0));
  bank.set(5, "WALK last hart", cnt_select(kEvWalk, last));
  bank.set(6, "WALK cluster", cnt_select(kEvWalk, 0, true));
  bank.set(7, "WALK_STALE cluster, hart 15", cnt_select(kEvWalkStale, 15, true));
  bank.clear();

  // Each select keeps its event, hart and sum fields
  for (int counter = 0; counter < kCounters; ++counter) {
    const ApbResult select = env.apb().read(cnt_sel_reg(counter));
    if (select.error || select.data != bank.select[counter]) {
      env.fail(format("CNT_SEL[%d] reads 0x%x, written 0x%x", counter, select.data, bank.select[counter]));
    }
  }

  // Walk handshakes of every slice
  const Signal walk_valid("walk_valid");
  const Signal walk_ready("walk_ready");
  std::vector<uint64_t> walks(kNumHarts, 0);
  env.monitors.push_back([&] {
    env.dut().eval();
    for (int hart = 0; hart < kNumHarts; ++hart) {
      if (walk_valid.bit(hart) && walk_ready.bit(hart)) ++walks[hart];
    }
  });

  // Loads and fetches on every hart over more pages than an L1 holds
  random_traffic(world, pages, 400);
  env.monitors.pop_back();

  uint64_t total = 0;
  for (uint64_t count : walks) total += count;
  env.note(format("%llu walks, %llu of hart 0, %llu of hart %d", (unsigned long long)total,
                  (unsigned long long)walks[0], (unsigned long long)walks[last], last));
  if (walks[0] == 0 || walks[last] == 0) env.fail("the traffic walked no page on hart 0 or the last hart");
  bank.expect({{0, 0}, {1, 0}, {2, 0}, {3, 0}, {4, walks[0]}, {5, walks[last]}, {6, total}, {7, 0}},
              "traffic without shootdowns");
}

// =============================================================================
// Clear and freeze
// =============================================================================

TB_TEST(cnt_clear_freeze) {
  World& world = World::create(env);
  Pages pages(world, 4);
  Bank bank(world);
  bank.set(0, "DTLB_LOOKUP", cnt_select(kEvDtlbLookup, 0));
  bank.set(1, "CYCLES", cnt_select(kEvCycles, 0));
  bank.clear();

  auto loads = [&](int count) {
    for (int index = 0; index < count; ++index) env.core(0, kDtlb).push(request(pages.va[index % 4] + 8 * index, kDtlb));
    world.drain();
  };

  // Counting, then frozen: lookups and cycles stop
  loads(10);
  bank.expect({{0, 10}}, "before freezing");
  bank.control(kCntFreeze);
  env.run(kCounterLatency + 2);
  const uint64_t frozen = bank.read(1);
  loads(7);
  env.run(100);
  bank.expect({{0, 10}, {1, frozen}}, "frozen");
  const ApbResult control = env.apb().read(kRegCntCtrl);
  if (control.error || control.data != kCntFreeze) env.fail(format("CNT_CTRL reads 0x%x while frozen", control.data));

  // Running again
  bank.control(0);
  env.run(kCounterLatency + 2);
  loads(5);
  bank.expect({{0, 15}}, "after thawing");
  if (bank.read(1) <= frozen) env.fail("CYCLES did not run again after the freeze");

  // Clear: every counter and the latch read zero, and the clear bit reads 0
  bank.control(kCntClear);
  const ApbResult after = env.apb().read(kRegCntCtrl);
  if (after.error || after.data != 0) env.fail(format("CNT_CTRL reads 0x%x after a clear", after.data));
  const ApbResult latch = env.apb().read(cnt_hi_reg(3));
  if (latch.data != 0) env.fail(format("CNT_HI reads 0x%x after a clear", latch.data));
  bank.expect({{0, 0}}, "after clearing");
  const uint64_t since_clear = bank.read(1);
  if (since_clear == 0 || since_clear > 100) {
    env.fail(format("CYCLES reads %llu shortly after a clear", (unsigned long long)since_clear));
  }

  // Clear while frozen: zero and staying zero
  bank.control(kCntFreeze | kCntClear);
  env.run(kCounterLatency + 2);
  loads(3);
  env.run(50);
  bank.expect({{0, 0}, {1, 0}}, "cleared while frozen");
  bank.control(0);
}

// =============================================================================
// 48-bit reads across the carry out of bit 31
// =============================================================================

namespace {

// Counter values are preloaded in the bank's flops, because the map has no
// write and 2^32 events take too long to simulate
void preload(int counter, uint64_t value) {
  const Signal counts("u_regs.u_counters.count_q");
  counts.set_field(48 * counter, 48, value & mask_of(48));
}

}  // namespace

TB_TEST(cnt_carry_48) {
  World& world = World::create(env);
  Bank bank(world);
  bank.set(0, "CYCLES", cnt_select(kEvCycles, 0));
  bank.set(1, "CYCLES", cnt_select(kEvCycles, 0));
  bank.set(2, "CYCLES", cnt_select(kEvCycles, 0));
  bank.clear();

  const uint64_t carry = uint64_t{1} << 32;
  const uint64_t top = uint64_t{1} << 48;
  preload(0, carry - 150);
  preload(1, 0x5'1234'0000);
  preload(2, top - 150);

  // Every pair is consistent: no value goes back, and none jumps further than the cycles between reads
  uint64_t previous = 0;
  uint64_t previous_cycle = 0;
  bool below = false;
  bool above = false;
  for (int read = 0; read < 120; ++read) {
    const uint64_t value = bank.read(0);
    const uint64_t cycle = env.cycle();
    below |= value < carry;
    above |= value >= carry;
    if (read > 0 && (value < previous || value - previous > cycle - previous_cycle + kCounterLatency)) {
      env.fail(format("counter read 0x%012llx after 0x%012llx, %llu cycles later", (unsigned long long)value,
                      (unsigned long long)previous, (unsigned long long)(cycle - previous_cycle)));
    }
    previous = value;
    previous_cycle = cycle;
  }
  if (!below || !above) env.fail("the reads did not straddle the carry into bit 32");

  // CNT_HI gives the latch of the last CNT_LO read, of whichever counter
  const ApbResult low = env.apb().read(cnt_lo_reg(1));
  const ApbResult high = env.apb().read(cnt_hi_reg(0));
  if ((high.data & 0xFFFF) != 5 || low.data < 0x1234'0000) {
    env.fail(format("CNT_LO[1] then CNT_HI[0] read 0x%08x and 0x%08x, expected the upper bits of counter 1",
                    low.data, high.data));
  }

  // The top counter wraps to zero
  const uint64_t wrapped = bank.read(2);
  if (wrapped >= 0x1'0000'0000 || wrapped == 0) {
    env.fail(format("counter 2 reads 0x%012llx after passing 2^48", (unsigned long long)wrapped));
  }
}
