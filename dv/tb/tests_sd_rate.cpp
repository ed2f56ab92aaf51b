// =============================================================================
// tests_sd_rate.cpp : shootdown cost at full translation rate
// =============================================================================

#include <memory>
#include <set>
#include <vector>

#include "tb_test.h"
#include "tb_traffic.h"
#include "tb_world.h"

using namespace tb;
using model::Mode;

namespace {

constexpr uint16_t kRateAsid       = 0x66;
constexpr int      kRatePages      = 24;
constexpr double   kStoreShare     = 0.2;
constexpr uint64_t kWarmCycles     = 1200;
constexpr uint64_t kRunCycles      = 10000;
constexpr uint64_t kFirstShootdown = 1000;
constexpr uint64_t kShootdownEvery = 2000;
constexpr double   kCostLimit      = 3.0;
constexpr int      kWalkSlots      = 8;

// One Sv48 space of 4 KiB pages at random addresses, shared by every hart
struct RateScene {
  World& world;
  int space = -1;
  std::vector<uint64_t> pages;

  explicit RateScene(World& target) : world(target) {
    Env& env = world.env;
    space = world.builder.new_space(Mode::Sv48);
    std::set<uint64_t> taken;
    while (pages.size() < size_t(kRatePages)) {
      const uint64_t va = canonical(env.random(0, (uint64_t(1) << 36) - 1) << 12);
      if (!taken.insert(va).second) continue;
      pages.push_back(va);
      world.builder.map(space, va, random_frame(), 0, model::PTE_LEAF_RWX);
    }
    world.builder.take_journal();
    for (int hart = 0; hart < kNumHarts; ++hart) {
      env.csr[hart].satp = world.builder.satp(space, kRateAsid);
      env.csr[hart].sum = true;
    }
  }

  static uint64_t canonical(uint64_t va) { return va >> 47 & 1 ? va | ~((uint64_t(1) << 48) - 1) : va; }

  uint64_t random_frame() { return world.env.random(0, (uint64_t(1) << 44) - 1) << 12; }

  // A load and a fetch of every page from every hart
  void touch_all() {
    for (int hart = 0; hart < kNumHarts; ++hart) {
      for (const uint64_t page : pages) {
        XlateReq req;
        req.va = page + (world.env.random(0, 511) << 3);
        req.access = kFetch;
        world.env.core(hart, kItlb).push(req);
        req.access = kLoad;
        world.env.core(hart, kDtlb).push(req);
      }
    }
    world.drain();
  }

  void remap(int page) {
    world.builder.map(space, pages[page], random_frame(), 0, model::PTE_LEAF_RWX);
    world.commit_tables();
  }
};

uint64_t total_accepted(Env& env) {
  uint64_t total = 0;
  for (int hart = 0; hart < kNumHarts; ++hart) total += env.core(hart, kItlb).accepted + env.core(hart, kDtlb).accepted;
  return total;
}

struct RateRun {
  uint64_t accepted = 0;
  uint64_t pte_reads = 0;
  int shootdowns = 0;
};

// Requests accepted over the run, and PTE reads until its shootdowns complete
RateRun rate_run(World& world, RateScene& scene, const uint64_t& pte_reads, bool shoot) {
  Env& env = world.env;
  RateRun run;
  uint64_t issued = 0;
  const uint64_t accepted_before = total_accepted(env);
  const uint64_t reads_before = pte_reads;
  start_traffic(world, scene.pages, 1.0, &issued, ~uint64_t(0), kStoreShare);
  const uint64_t start = env.cycle();
  uint64_t next = start + kFirstShootdown;
  while (env.cycle() - start < kRunCycles) {
    if (shoot && env.cycle() >= next) {
      next += kShootdownEvery;
      const int page = static_cast<int>(env.random(0, kRatePages - 1));
      scene.remap(page);
      const RingResult ring =
          world.ring(0, World::local_targets(world.all_harts_mask()), {World::addr_action(scene.pages[page], 1)});
      if (!ring.accepted) env.fail(format("doorbell %d refused", run.shootdowns));
      ++run.shootdowns;
    }
    env.step();
  }
  run.accepted = total_accepted(env) - accepted_before;
  stop_traffic(world);
  world.drain();
  world.wait_all_complete();
  run.pte_reads = pte_reads - reads_before;
  return run;
}

}  // namespace

// =============================================================================
// Single-page shootdowns to every hart under full-rate hits
// =============================================================================

TB_TEST(sd_rate_cost) {
  World& world = World::create(env);
  AxiConfig& axi = env.axi().cfg;
  axi.latency_min = axi.latency_max = 40;
  axi.ar_ready = axi.aw_ready = axi.w_ready = 1.0;
  axi.r_gap = axi.b_gap = 0.0;
  axi.b_latency = 2;
  env.watchdog = env.cycle() + 100000;

  auto pte_reads = std::make_shared<uint64_t>(0);
  env.axi().on_read_issue = [pte_reads](const ReadEvent& event) {
    if (event.id < kWalkSlots) ++*pte_reads;
  };
  RateScene scene(world);

  // Warm-up
  uint64_t issued = 0;
  start_traffic(world, scene.pages, 1.0, &issued, ~uint64_t(0), kStoreShare);
  env.run(kWarmCycles);
  stop_traffic(world);
  world.drain();
  scene.touch_all();

  const RateRun without = rate_run(world, scene, *pte_reads, false);
  const RateRun with = rate_run(world, scene, *pte_reads, true);
  env.axi().on_read_issue = nullptr;

  const double cost = 100.0 * (double(without.accepted) - double(with.accepted)) / double(without.accepted);
  const double reads_per_shootdown = with.shootdowns ? double(with.pte_reads) / with.shootdowns : 0.0;
  report_figure("sd_rate_accepted_without_shootdowns", double(without.accepted), "requests");
  report_figure("sd_rate_accepted_with_shootdowns", double(with.accepted), "requests");
  report_figure("sd_rate_shootdown_cost", cost, "percent");
  report_figure("sd_rate_pte_reads_per_shootdown", reads_per_shootdown, "reads");

  // Every page must sit in both TLBs of every hart, or the run without shootdowns is not full rate
  if (without.pte_reads != 0) {
    env.fail_later(format("%llu PTE reads without shootdowns, so the warm-up left pages out of the TLBs",
                          (unsigned long long)without.pte_reads));
  }
  if (cost > kCostLimit) {
    env.fail(format("shootdowns cost %.2f%% of accepted translations, limit %.0f%%", cost, kCostLimit));
  }
}
