// =============================================================================
// tests_scope.cpp : walks in flight across a single-page window
// =============================================================================

#include <algorithm>
#include <bitset>
#include <memory>
#include <vector>

#include "tb_access.h"
#include "tb_guest_flood.h"
#include "tb_test.h"
#include "tb_world.h"

using namespace tb;
using model::Action;
using model::Mode;

namespace {

constexpr uint64_t kOldBase   = 0x9000'0000;
constexpr uint64_t kNewBase   = 0xA000'0000;
constexpr uint64_t kPageBytes = 0x1000;

int ones(uint64_t value) { return static_cast<int>(std::bitset<64>(value).count()); }

// =============================================================================
// Walks ended and results dropped by the windows
// =============================================================================

struct Census {
  uint64_t windows = 0;
  uint64_t slots_ended = 0;
  uint64_t mshrs_marked = 0;
  uint64_t results_dropped = 0;
  uint64_t stale_fills = 0;
};

std::shared_ptr<Census> watch_census(Env& env) {
  auto census = std::make_shared<Census>();
  auto purge = std::make_shared<Signal>("u_walker.purge_fire");
  auto busy = std::make_shared<Signal>("u_walker.busy_q");
  auto ended = std::make_shared<Signal>("u_walker.ended_q");
  auto valid = std::make_shared<std::vector<Signal>>();
  auto issued = std::make_shared<std::vector<Signal>>();
  auto stale = std::make_shared<std::vector<Signal>>();
  auto drop = std::make_shared<std::vector<Signal>>();
  auto stale_fill = std::make_shared<std::vector<Signal>>();
  for (int hart = 0; hart < kNumHarts; ++hart) {
    const std::string slice = format("g_hart[%d].u_l2tlb.", hart);
    valid->emplace_back(slice + "u_mshr.valid_q");
    issued->emplace_back(slice + "u_mshr.issued_q");
    stale->emplace_back(slice + "u_mshr.stale_q");
    drop->emplace_back(slice + "walk_drop");
    stale_fill->emplace_back(slice + "stale_event_q");
  }
  auto ended_before = std::make_shared<uint64_t>(0);
  auto stale_before = std::make_shared<std::vector<uint64_t>>(kNumHarts, 0);
  env.monitors.push_back([=] {
    if (purge->bit(0)) ++census->windows;
    const uint64_t now_ended = ended->field(0, ended->width()) & busy->field(0, busy->width());
    census->slots_ended += ones(now_ended & ~*ended_before);
    *ended_before = now_ended;
    for (int hart = 0; hart < kNumHarts; ++hart) {
      const Signal& mark = (*stale)[hart];
      const uint64_t marked = mark.field(0, mark.width()) & (*valid)[hart].field(0, mark.width());
      const uint64_t walked = (*issued)[hart].field(0, mark.width());
      census->mshrs_marked += ones(marked & walked & ~(*stale_before)[hart]);
      (*stale_before)[hart] = marked;
      if ((*drop)[hart].bit(0)) ++census->results_dropped;
      if ((*stale_fill)[hart].bit(0)) ++census->stale_fills;
    }
  });
  return census;
}

// =============================================================================
// One walk across a single-page window
// =============================================================================

// Walks, walk results and hold of one hart, seen at the handshake edges
struct WalkScope {
  uint64_t walks = 0;
  std::vector<uint64_t> results;
  std::vector<uint64_t> opens;
  std::vector<uint64_t> closes;
  bool held = false;
};

std::shared_ptr<WalkScope> watch_scope(Env& env, int hart) {
  auto watch = std::make_shared<WalkScope>();
  auto valid = std::make_shared<Signal>("walk_valid");
  auto ready = std::make_shared<Signal>("walk_ready");
  auto rsp_valid = std::make_shared<Signal>("walk_rsp_valid");
  auto hold = std::make_shared<Signal>(format("g_hart[%d].hold", hart));
  env.monitors.push_back([&env, hart, watch, valid, ready, rsp_valid, hold] {
    env.dut().eval();
    if (valid->bit(hart) && ready->bit(hart)) ++watch->walks;
    if (rsp_valid->bit(hart)) watch->results.push_back(env.cycle());
    const bool held = hold->bit(0);
    if (held && !watch->held) watch->opens.push_back(env.cycle());
    if (!held && watch->held) watch->closes.push_back(env.cycle());
    watch->held = held;
  });
  return watch;
}

uint64_t first_from(const std::vector<uint64_t>& cycles, uint64_t from) {
  for (uint64_t cycle : cycles) {
    if (cycle >= from) return cycle;
  }
  return 0;
}

// Page B's leaf against a single-page action for page A
enum class Leaf {
  kSuperpage,   // B and A in one 2 MiB leaf, which the request moves
  kSmallPage,   // B a 4 KiB leaf in A's 2 MiB page, A moved
  kFarPage,     // B a 4 KiB leaf in another 1 GiB page, A moved
  kGlobal       // B and A in one global 2 MiB leaf, action of another ASID
};

constexpr uint64_t kRegion   = 0x4000'0000;
constexpr uint64_t kFar      = 0x8000'0000;
constexpr uint64_t kSpan2M   = 0x20'0000;
constexpr uint64_t kPageA    = 3;
constexpr uint64_t kPageB    = 200;
constexpr uint16_t kAsid     = 1;
constexpr uint16_t kOtherAsid = 7;

XlateReq load(uint64_t va) {
  XlateReq req;
  req.va = va + 0x40;
  req.access = kLoad;
  return req;
}

// Rounds from the result arriving before the window to well after it. The
// leaf read of B is taken when issued and returns after a latency chosen so
// that the result reaches the slice at the wanted offset from the window.
void scope_rounds(Env& env, Leaf leaf, long low, long high, const char* figure) {
  World& world = World::create(env);
  const int hart = 0;
  const int initiator = 1 % kNumHarts;
  const int space = world.builder.new_space(Mode::Sv39);
  const bool superpage = leaf == Leaf::kSuperpage || leaf == Leaf::kGlobal;
  const int rounds = int(high - low) + 2;
  const uint64_t flags = model::PTE_LEAF_RWX | (leaf == Leaf::kGlobal ? model::PTE_G : 0);
  auto page_a = [](int round) { return kRegion + round * kSpan2M + kPageA * kPageBytes; };
  auto page_b = [leaf](int round) {
    return (leaf == Leaf::kFarPage ? kFar : kRegion) + round * kSpan2M + kPageB * kPageBytes;
  };
  for (int round = 0; round <= rounds; ++round) {
    const uint64_t frame = kOldBase + round * 2 * kSpan2M;
    if (superpage) {
      world.builder.map(space, kRegion + round * kSpan2M, frame, 1, flags);
    } else {
      world.builder.map(space, page_a(round), frame, 0, flags);
      world.builder.map(space, page_b(round), frame + kSpan2M, 0, flags);
    }
  }
  world.builder.take_journal();
  for (int other = 0; other < kNumHarts; ++other) env.csr[other].satp = world.builder.satp(space, kAsid);
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = 40;
  env.axi().capture_at_issue = true;
  env.watchdog = env.cycle() + 200000 + 4000 * uint64_t(rounds);
  const std::shared_ptr<WalkScope> watch = watch_scope(env, hart);

  // The leaf read of B in each round, found by its address
  uint64_t leaf_pte = 0;
  uint64_t leaf_issued = 0;
  env.axi().on_read_issue = [&](const ReadEvent& event) {
    if (leaf_issued == 0 && (event.addr & ~uint64_t(15)) == (leaf_pte & ~uint64_t(15))) {
      leaf_issued = event.ar_cycle;
    }
  };

  struct Round {
    long offset = 0;
    uint64_t issued = 0;
    uint64_t result = 0;
    uint64_t open = 0;
    uint64_t close = 0;
    uint64_t walks = 0;
  };

  auto play = [&](int round, int latency) {
    Round seen;
    const uint64_t va_b = page_b(round);
    leaf_pte = world.builder.pte_addr(space, va_b, superpage ? 1 : 0);
    const uint64_t leaf_table = leaf_pte & ~uint64_t(0xFFF);
    env.axi().slow.assign(1, SlowRange{leaf_table, leaf_table + 0x1000, latency});
    leaf_issued = 0;
    const uint64_t walks_before = watch->walks;
    const uint64_t started = env.cycle();
    env.core(hart, kDtlb).push(load(va_b));
    env.run_until([&] { return leaf_issued != 0; }, 2000, "the leaf read of page B");
    seen.issued = leaf_issued;

    // Table change after the read, then the single-page request for A
    if (leaf == Leaf::kSuperpage) {
      world.builder.map(space, kRegion + round * kSpan2M, kNewBase + round * 2 * kSpan2M, 1, flags);
    } else if (leaf != Leaf::kGlobal) {
      world.builder.map(space, page_a(round), kNewBase + round * 2 * kSpan2M, 0, flags);
    }
    world.commit_tables();
    const uint64_t rung = env.cycle();
    const model::Action action = leaf == Leaf::kGlobal ? World::addr_action(page_a(round), 1, true, kOtherAsid)
                                                       : World::addr_action(page_a(round), 1);
    const RingResult ring = world.ring(initiator, World::local_targets(1u << hart), {action});
    if (!ring.accepted) env.fail(format("round %d: doorbell refused", round));
    world.wait_complete(ring.index);
    world.drain();
    seen.walks = watch->walks - walks_before;
    seen.result = first_from(watch->results, started);
    seen.open = first_from(watch->opens, rung);
    seen.close = seen.open != 0 ? first_from(watch->closes, seen.open) : 0;
    if (seen.result == 0 || seen.open == 0 || seen.close == 0) {
      env.fail(format("round %d: result at %llu, window %llu to %llu", round, (unsigned long long)seen.result,
                      (unsigned long long)seen.open, (unsigned long long)seen.close));
    }
    seen.offset = long(seen.result) - long(seen.open);

    // Both pages answer the new tables from here on
    world.translate(hart, kDtlb, load(va_b));
    world.translate(hart, kDtlb, load(page_a(round)));
    return seen;
  };

  // Calibration on the last region: leaf issue to result, and to the window
  const int probe_latency = 600;
  const Round calibration = play(rounds, probe_latency);
  const long to_result = long(calibration.result) - long(calibration.issued) - probe_latency;
  const long to_window = long(calibration.open) - long(calibration.issued);
  report_figure(std::string(figure) + "_leaf_read_to_window", double(to_window), "cycles");

  int before = 0;
  int inside = 0;
  int after = 0;
  for (int round = 0; round < rounds - 1; ++round) {
    const long wanted = low + round;
    const long latency = std::max<long>(4, to_window + wanted - to_result);
    const Round seen = play(round, int(latency));
    const bool in_window = seen.result > seen.open && seen.result <= seen.close;
    const bool past = seen.result > seen.close + 2;
    before += seen.result <= seen.open;
    inside += in_window;
    after += past;
    if (env.options.verbose) {
      env.note(format("round %d: result %ld cycles from the window of %llu cycles, %llu walks", round, seen.offset,
                      (unsigned long long)(seen.close - seen.open), (unsigned long long)seen.walks));
    }
    if (leaf == Leaf::kSuperpage && seen.result > seen.open && seen.walks < 2) {
      env.fail_later(format("round %d: the 2 MiB result of B reached the slice %ld cycles into the window and was "
                            "used, %llu walk", round, seen.offset, (unsigned long long)seen.walks));
    }
    if (leaf != Leaf::kSuperpage && past && seen.walks != 1) {
      env.fail_later(format("round %d: B's walk out at the window returned %ld cycles after it opened, past its end, "
                            "and took %llu walks", round, seen.offset, (unsigned long long)seen.walks));
    }
  }
  env.axi().on_read_issue = nullptr;
  env.axi().slow.clear();
  report_figure(std::string(figure) + "_results_before_window", double(before), "rounds");
  report_figure(std::string(figure) + "_results_in_window", double(inside), "rounds");
  report_figure(std::string(figure) + "_results_after_window", double(after), "rounds");
  if (inside == 0 && leaf == Leaf::kSuperpage) env.fail_later("no round put the result of B inside the window");
  if (after == 0) env.fail_later("no round put the result of B after the window");
}

}  // namespace

// =============================================================================
// Tests
// =============================================================================

// A 2 MiB leaf of B holding A, walked before the change, is dropped and walked again
TB_TEST(scope_superpage_walk) {
  scope_rounds(env, Leaf::kSuperpage, -8, 40, "scope_superpage_walk");
}

// The same with B's old 2 MiB result in the result buffer and pipeline while
// the window applies, reaching S4 after the window ends
TB_TEST(scope_superpage_result_in_window) {
  scope_rounds(env, Leaf::kSuperpage, 0, 24, "scope_superpage_result_in_window");
}

// A 4 KiB leaf of B beside A completes across the window
TB_TEST(scope_small_page_walk) {
  scope_rounds(env, Leaf::kSmallPage, -8, 40, "scope_small_page_walk");
}

// A walk in another 1 GiB page completes across the window
TB_TEST(scope_unrelated_walk) {
  scope_rounds(env, Leaf::kFarPage, -8, 40, "scope_unrelated_walk");
}

// A global 2 MiB leaf holding A completes across an action of another ASID
TB_TEST(scope_global_asid) {
  scope_rounds(env, Leaf::kGlobal, -8, 40, "scope_global_asid");
}

// A walk made stale by an ASID window keeps that mark through a later window
// of ADDR actions alone, which opens before its result returns
TB_TEST(scope_asid_then_addr) {
  World& world = World::create(env);
  const int hart = 0;
  const int initiator = 1 % kNumHarts;
  const int space = world.builder.new_space(Mode::Sv39);
  const uint64_t va_b = kRegion + kPageB * kPageBytes;
  const uint64_t far = kFar + kPageA * kPageBytes;
  world.builder.map(space, va_b, kOldBase, 0, model::PTE_LEAF_RWX);
  world.builder.map(space, far, kOldBase + kSpan2M, 0, model::PTE_LEAF_RWX);
  world.builder.take_journal();
  for (int other = 0; other < kNumHarts; ++other) env.csr[other].satp = world.builder.satp(space, kAsid);
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = 40;
  env.axi().capture_at_issue = true;
  env.watchdog = env.cycle() + 100000;
  const std::shared_ptr<WalkScope> watch = watch_scope(env, hart);

  // The leaf read of B returns long after both windows
  const uint64_t leaf_pte = world.builder.pte_addr(space, va_b, 0);
  const uint64_t leaf_table = leaf_pte & ~uint64_t(0xFFF);
  uint64_t leaf_issued = 0;
  env.axi().on_read_issue = [&](const ReadEvent& event) {
    if (leaf_issued == 0 && (event.addr & ~uint64_t(15)) == (leaf_pte & ~uint64_t(15))) leaf_issued = event.ar_cycle;
  };
  env.axi().slow.assign(1, SlowRange{leaf_table, leaf_table + 0x1000, 3000});
  const uint64_t walks_before = watch->walks;
  env.core(hart, kDtlb).push(load(va_b));
  env.run_until([&] { return leaf_issued != 0; }, 2000, "the leaf read of page B");
  env.axi().slow.clear();

  // B moves under an ASID request, then an ADDR request for a far page
  world.builder.map(space, va_b, kNewBase, 0, model::PTE_LEAF_RWX);
  world.commit_tables();
  RingResult ring = world.ring(initiator, World::local_targets(1u << hart), {World::asid_action(kAsid)});
  if (!ring.accepted) env.fail("ASID doorbell refused");
  world.wait_complete(ring.index);
  ring = world.ring(initiator, World::local_targets(1u << hart), {World::addr_action(far, 1)});
  if (!ring.accepted) env.fail("ADDR doorbell refused");
  world.wait_complete(ring.index);
  const uint64_t second_closed = watch->closes.empty() ? 0 : watch->closes.back();
  world.drain();
  env.axi().on_read_issue = nullptr;

  const uint64_t result = first_from(watch->results, leaf_issued);
  if (watch->opens.size() < 2 || result <= second_closed) {
    env.fail(format("B's result at %llu does not follow the second window, closed at %llu",
                    (unsigned long long)result, (unsigned long long)second_closed));
  }
  if (watch->walks - walks_before < 2) {
    env.fail_later(format("B's result of the walk made stale by the ASID window was used, %llu walk",
                          (unsigned long long)(watch->walks - walks_before)));
  }
  world.translate(hart, kDtlb, load(va_b));
}

// Walker-bound guest traffic with a single-page window every 2,000 cycles
TB_TEST(scope_walker_bound_census) {
  World& world = World::create(env);
  if (env.native()) env.fail("two-stage tests need the HYP build");
  GuestFlood traffic(world);
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = 40;
  env.watchdog = env.cycle() + 400000;

  traffic.start();
  env.run(3000);
  auto census = watch_census(env);
  const uint64_t answered = env.total_answered();
  const uint64_t begin = env.cycle();
  uint64_t next = begin + 1000;
  int round = 0;
  while (env.cycle() - begin < 12000) {
    if (env.cycle() >= next) {
      next += 2000;
      traffic.shoot(round++);
    }
    env.step();
  }
  const uint64_t translations = env.total_answered() - answered;
  traffic.stop();
  world.drain(200000);
  world.wait_all_complete();

  const double windows = std::max<double>(1.0, double(census->windows));
  report_figure("scope_windows", double(census->windows), "windows");
  report_figure("scope_translations", double(translations), "responses");
  report_figure("scope_walks_ended_per_window", double(census->slots_ended) / windows, "walks");
  report_figure("scope_walked_mshrs_marked_per_window", double(census->mshrs_marked) / windows, "mshrs");
  report_figure("scope_results_dropped_per_window", double(census->results_dropped) / windows, "results");
  report_figure("scope_stale_fills_per_window", double(census->stale_fills) / windows, "misses");
  if (census->windows != uint64_t(round)) {
    env.fail_later(format("%llu purges seen at the walker for %d single-action requests",
                          (unsigned long long)census->windows, round));
  }
}
