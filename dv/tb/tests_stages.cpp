// =============================================================================
// tests_stages.cpp : races at the cluster-wide bus stages
// =============================================================================

#include <algorithm>
#include <memory>
#include <set>
#include <vector>

#include "tb_access.h"
#include "tb_guest_flood.h"
#include "tb_test.h"
#include "tb_world.h"

using namespace tb;
using model::Action;
using model::Mode;
using model::SdKind;

namespace {

constexpr uint64_t kOldBase   = 0x9000'0000;
constexpr uint64_t kNewBase   = 0xA000'0000;
constexpr uint64_t kRegion    = 0x4000'0000;
constexpr uint64_t kPageBytes = 0x1000;
constexpr uint64_t kLeafSpan  = 0x20'0000;

// Walk answered by the walker as stale without a walk
constexpr uint32_t kEventWalkStale = 21;

void need_hyp(Env& env) {
  if (env.native()) env.fail("two-stage tests need the HYP build");
}

XlateReq load(uint64_t va) {
  XlateReq req;
  req.va = va + 0x40;
  req.access = kLoad;
  return req;
}

XlateReq fetch(uint64_t va) {
  XlateReq req;
  req.va = va + 0x40;
  req.access = kFetch;
  return req;
}

// Both ports of one hart, one after the other
void probe(World& world, int hart, uint64_t va) {
  world.translate(hart, kDtlb, load(va));
  world.translate(hart, kItlb, fetch(va));
}

// One Sv39 space of ASID 1 on every hart
int plain_space(World& world, uint16_t asid = 1) {
  const int space = world.builder.new_space(Mode::Sv39);
  for (int hart = 0; hart < kNumHarts; ++hart) world.env.csr[hart].satp = world.builder.satp(space, asid);
  return space;
}

void remap(World& world, int space, uint64_t va, uint64_t pa, uint64_t flags = model::PTE_LEAF_RWX) {
  world.builder.map(space, va, pa, 0, flags);
  world.commit_tables();
}

// =============================================================================
// Walk handshakes of one hart between its L2 slice and the walker
// =============================================================================

struct WalkWatch {
  uint64_t starts = 0;
  uint64_t ends = 0;
  int most = 0;
  std::vector<uint64_t> start_cycles;
  std::vector<uint64_t> end_cycles;

  int in_flight() const { return static_cast<int>(starts - ends); }
  void restart() {
    most = in_flight();
    start_cycles.clear();
    end_cycles.clear();
  }
};

std::shared_ptr<WalkWatch> watch_walks(Env& env, int hart) {
  auto watch = std::make_shared<WalkWatch>();
  auto valid = std::make_shared<Signal>("walk_valid");
  auto ready = std::make_shared<Signal>("walk_ready");
  auto rsp_valid = std::make_shared<Signal>("walk_rsp_valid");
  env.monitors.push_back([&env, hart, watch, valid, ready, rsp_valid] {
    // Settled with the inputs of the next cycle, so each handshake is seen at its edge
    env.dut().eval();
    if (valid->bit(hart) && ready->bit(hart)) {
      ++watch->starts;
      watch->start_cycles.push_back(env.cycle());
    }
    if (rsp_valid->bit(hart)) {
      ++watch->ends;
      watch->end_cycles.push_back(env.cycle());
    }
    watch->most = std::max(watch->most, watch->in_flight());
  });
  return watch;
}

// First cycle from a start at which a hart's ITLB port is not ready
struct WindowWatch {
  bool armed = false;
  uint64_t opened = 0;
};

std::shared_ptr<WindowWatch> watch_window(Env& env, int hart) {
  auto watch = std::make_shared<WindowWatch>();
  env.monitors.push_back([&env, hart, watch] {
    if (!watch->armed || watch->opened != 0) return;
    if (!((env.dut().itlb_req_ready_o >> hart) & 1)) watch->opened = env.cycle();
  });
  return watch;
}

// A command page that holds base and targets, so that the doorbell alone is timed
void write_command_page(World& world, int initiator, uint64_t base, const model::TargetMask& targets) {
  ApbDriver& apb = world.env.apb();
  bool refused = apb.write(cmd_reg(initiator, kCmdPayloadLo), static_cast<uint32_t>(base & 0xFFFFFF00u)).error;
  refused |= apb.write(cmd_reg(initiator, kCmdPayloadHi), static_cast<uint32_t>(base >> 32)).error;
  for (int word = 0; word < 4; ++word) {
    const uint64_t half = targets[word / 2];
    const uint32_t value = static_cast<uint32_t>(half >> (32 * (word % 2)));
    refused |= apb.write(cmd_reg(initiator, kCmdTarget0 + 4 * word), value).error;
  }
  if (refused) world.env.fail(format("command page write of hart %d refused", initiator));
}

unsigned target_status(const World& world, int index, int hart) {
  return model::status_of(world.shootdowns[index].status_bytes.data(), hart);
}

// Cluster sums of a few events, read with the block quiet
struct ClusterCounts {
  World& world;
  std::vector<uint32_t> events;

  ClusterCounts(World& target, std::vector<uint32_t> selected) : world(target), events(std::move(selected)) {
    for (size_t index = 0; index < events.size(); ++index) {
      world.select_counter(static_cast<int>(index), cnt_select(events[index], 0, true));
    }
  }

  std::vector<uint64_t> read() {
    world.env.run(kCounterLatency + 2);
    std::vector<uint64_t> values;
    for (size_t index = 0; index < events.size(); ++index) {
      values.push_back(world.read_counter(static_cast<int>(index)));
    }
    return values;
  }
};

}  // namespace

// =============================================================================
// A stale walk that returns after the walk asked again
// =============================================================================

TB_TEST(review_stale_slow_walk) {
  World& world = World::create(env);
  const int hart = 5 % kNumHarts;
  const int space = plain_space(world);
  const uint64_t other_region = kRegion + kLeafSpan;
  const int other_pages = 480;
  const int sweep = 121;
  const int rounds = sweep + 1;
  for (int page = 0; page < 512; ++page) {
    world.builder.map(space, kRegion + page * kPageBytes, kOldBase + page * kPageBytes, 0, model::PTE_LEAF_RWX);
    world.builder.map(space, other_region + page * kPageBytes, kOldBase + kLeafSpan + page * kPageBytes, 0,
                      model::PTE_LEAF_RWX);
  }
  world.builder.take_journal();
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = 40;
  env.axi().capture_at_issue = true;
  env.watchdog = env.cycle() + 600000;
  const std::shared_ptr<WalkWatch> walks = watch_walks(env, hart);

  // Level pointers of both regions cached by a neighbour page
  probe(world, hart, kRegion + 511 * kPageBytes);
  probe(world, hart, other_region + 511 * kPageBytes);

  // Round 0 holds the old leaf read for 1,500 cycles and gives the time from
  // the leaf read to completion. The sweep then returns the old result from
  // 20 cycles before completion to 100 cycles after it.
  uint64_t to_completion = 0;
  int after_completion = 0;
  int next_other = 0;
  std::set<long> landed;
  for (int round = 0; round < rounds; ++round) {
    const uint64_t va = kRegion + round * kPageBytes;
    const uint64_t leaf = world.builder.pte_addr(space, va, 0);
    const int latency = round == 0 ? 1500 : static_cast<int>(to_completion) - 20 + (round - 1);
    env.axi().slow.assign(1, SlowRange{leaf, leaf + 8, std::max(latency, 8)});
    uint64_t issued = 0;
    env.axi().on_read_issue = [&](const ReadEvent& event) {
      if (issued == 0 && event.addr <= leaf && leaf < event.addr + 8 * event.beats) issued = event.ar_cycle;
    };
    walks->restart();
    const uint64_t starts_before = walks->starts;

    // The miss of X reads its old leaf slowly
    env.core(hart, kDtlb).push(load(va));
    env.core(hart, kItlb).push(fetch(va));
    env.run_until([&] { return issued != 0; }, 2000, "old leaf read");
    env.axi().slow.clear();
    env.axi().on_read_issue = nullptr;

    // X moves, and a window of the hart makes the miss stale
    remap(world, space, va, kNewBase + round * kPageBytes);
    const RingResult ring = world.ring(hart, World::local_targets(1u << hart), {World::addr_action(va, 1)});
    if (!ring.accepted) env.fail(format("round %d: doorbell refused", round));

    // Odd rounds reuse the miss entries for other pages meanwhile
    if (round % 2) {
      for (int item = 0; item < 6; ++item) {
        env.core(hart, kDtlb).push(load(other_region + (next_other++ % other_pages) * kPageBytes));
      }
    }
    world.wait_complete(ring.index);
    const uint64_t completed = world.shootdowns[ring.index].completion_cycle;
    if (round == 0) to_completion = completed - issued;
    world.drain();

    // Where the old result landed, from the first result after the leaf read
    if (round % 2 == 0 && !walks->end_cycles.empty()) {
      const long offset = long(walks->end_cycles.front()) - long(completed);
      landed.insert(offset);
      after_completion += offset > 0;
    }
    if (round % 2 == 0 && walks->most > 1) {
      env.fail_later(format("round %d: %d walks of hart %d in flight at once for one miss", round, walks->most, hart));
    }
    if (round % 2 == 0 && walks->starts - starts_before > 2) {
      env.fail_later(format("round %d: %llu walk requests for one miss made stale once", round,
                            (unsigned long long)(walks->starts - starts_before)));
    }

    // Every answer for X is the new page
    probe(world, hart, va);
    probe(world, (hart + 1) % kNumHarts, va);
  }
  env.axi().capture_at_issue = false;
  report_figure("review_stale_slow_walk_leaf_read_to_completion", double(to_completion), "cycles");
  report_figure("review_stale_slow_walk_results_after_completion", double(after_completion), "rounds");
  env.note(format("old results landed from %ld to %ld cycles around completion, %zu distinct offsets, %llu responses "
                  "checked", landed.empty() ? 0L : *landed.begin(), landed.empty() ? 0L : *landed.rbegin(),
                  landed.size(), (unsigned long long)world.responses_checked));
  if (after_completion == 0) env.fail("no old walk result came after completion, so the case was not reached");
}

// =============================================================================
// Requests queued behind a long sweep of one hart
// =============================================================================

TB_TEST(review_sweep_backlog) {
  World& world = World::create(env);
  const int busy = 5 % kNumHarts;
  const uint32_t harts = world.all_harts_mask();
  const uint32_t idle = harts & ~(1u << busy);
  const uint16_t asid = 7;
  const int space = plain_space(world, asid);
  const int global_pages = 48;
  const int local_pages = 32;
  const uint64_t global_region = kRegion + kLeafSpan;

  // Global pages survive the ASID sweeps, so only their ADDR actions remove them
  for (int page = 0; page < global_pages; ++page) {
    world.builder.map(space, global_region + page * kPageBytes, kOldBase + kLeafSpan + page * kPageBytes, 0,
                      model::PTE_LEAF_RWX | model::PTE_G);
  }
  for (int page = 0; page < local_pages; ++page) {
    world.builder.map(space, kRegion + page * kPageBytes, kOldBase + page * kPageBytes, 0, model::PTE_LEAF_RWX);
  }
  world.builder.take_journal();
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = 40;
  env.watchdog = env.cycle() + 400000;

  // Every hart holds every page
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (int page = 0; page < global_pages; ++page) {
      env.core(hart, kDtlb).push(load(global_region + page * kPageBytes));
    }
    for (int page = 0; page < local_pages; ++page) env.core(hart, kItlb).push(fetch(kRegion + page * kPageBytes));
  }
  world.drain();

  // The busy hart keeps loading its pages; the others stay idle
  CorePort& busy_port = env.core(busy, kDtlb);
  busy_port.rate = 0.3;
  busy_port.source = [&](XlateReq& req) {
    const bool global = env.chance(0.6);
    req = load(global ? global_region + env.random(0, global_pages - 1) * kPageBytes
                      : kRegion + env.random(0, local_pages - 1) * kPageBytes);
    return true;
  };

  // Requests in doorbell order, with the ASID actions of the busy hart behind each
  struct Rung {
    int index = -1;
    bool idle_only = false;
    int sweeps_ahead = 0;
    int pages_ahead = 0;
  };
  std::vector<Rung> rung;
  int next_global = 0;
  int next_local = 0;
  int generation = 1;
  auto ring_one = [&](int initiator, uint32_t targets, const std::vector<Action>& actions, bool idle_only) {
    // A free request slot, so that no doorbell is refused
    env.run_until([&] {
      int held = 0;
      for (const Shootdown& shootdown : world.shootdowns) held += !shootdown.freed;
      return held < 30;
    }, 20000, "a free request slot");

    // Actions of the busy hart that were rung earlier and have not completed
    Rung item{-1, idle_only, 0, 0};
    for (const Rung& earlier : rung) {
      const Shootdown& shootdown = world.shootdowns[earlier.index];
      if (shootdown.completed || !model::target_bit(shootdown.request.targets, busy)) continue;
      for (const Action& action : shootdown.request.actions) {
        if (action.kind == static_cast<uint8_t>(SdKind::Asid)) {
          ++item.sweeps_ahead;
        } else {
          ++item.pages_ahead;
        }
      }
    }
    const RingResult ring = world.ring(initiator, World::local_targets(targets), actions);
    if (!ring.accepted) env.fail(format("doorbell of hart %d refused", initiator));
    item.index = ring.index;
    rung.push_back(item);
  };
  auto move_global = [&] {
    const uint64_t va = global_region + (next_global++ % global_pages) * kPageBytes;
    remap(world, space, va, kNewBase + kLeafSpan + generation++ * kPageBytes, model::PTE_LEAF_RWX | model::PTE_G);
    return World::addr_action(va, 1);
  };
  auto move_local = [&] {
    const uint64_t va = kRegion + (next_local++ % local_pages) * kPageBytes;
    remap(world, space, va, kNewBase + generation++ * kPageBytes);
    return va;
  };

  // Sixteen requests to the busy hart, two thirds of them with an ASID sweep
  for (int item = 0; item < 16; ++item) {
    const int initiator = item % kNumHarts;
    std::vector<Action> actions;
    if (item % 3 == 0) {
      move_local();
      actions.push_back(World::asid_action(asid));
    } else if (item % 3 == 1) {
      actions.push_back(move_global());
      actions.push_back(move_global());
      actions.push_back(World::asid_action(asid));
      actions.push_back(move_global());
      actions.push_back(World::asid_action(asid));
      actions.push_back(move_global());
    } else {
      for (int action = 0; action < 5; ++action) actions.push_back(move_global());
    }
    ring_one(initiator, 1u << busy, actions, false);

    // Single pages to the idle harts, and every fourth time to every hart
    if (idle != 0) ring_one((initiator + 1) % kNumHarts, idle, {World::addr_action(move_local(), 1)}, true);
    if (item % 4 == 3) ring_one((initiator + 2) % kNumHarts, harts, {World::addr_action(move_local(), 1)}, false);
    env.run(env.random(0, 40));
  }

  world.wait_all_complete(200000);
  busy_port.source = nullptr;
  busy_port.rate = 1.0;
  world.drain();

  // Requests to idle harts wait only for the dispatch of earlier ones
  uint64_t worst_idle = 0;
  for (const Rung& item : rung) {
    if (!item.idle_only) continue;
    const Shootdown& shootdown = world.shootdowns[item.index];
    const uint64_t latency = shootdown.completion_aw_cycle - shootdown.last_payload_beat;
    const uint64_t bound = 40 + 64 + 300 * uint64_t(item.sweeps_ahead) + 20 * uint64_t(item.pages_ahead);
    worst_idle = std::max(worst_idle, latency);
    if (latency > bound) {
      env.fail_later(format("request %u to the idle harts completed %llu cycles after its payload, with %d ASID "
                            "and %d ADDR actions of hart %d ahead, bound %llu", unsigned(shootdown.seq),
                            (unsigned long long)latency, item.sweeps_ahead, item.pages_ahead, busy,
                            (unsigned long long)bound));
    }
  }
  report_figure("review_sweep_backlog_worst_idle_request", double(worst_idle), "cycles");

  // Every page from every hart: a lost action leaves an old global page behind
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (int page = 0; page < global_pages; ++page) {
      env.core(hart, kDtlb).push(load(global_region + page * kPageBytes));
      env.core(hart, kItlb).push(fetch(global_region + page * kPageBytes));
    }
    for (int page = 0; page < local_pages; ++page) env.core(hart, kDtlb).push(load(kRegion + page * kPageBytes));
  }
  world.drain();
  env.note(format("%zu requests, %llu responses checked", rung.size(), (unsigned long long)world.responses_checked));
}

// =============================================================================
// Shootdown cost under walker-bound guest traffic
// =============================================================================

namespace {

struct WalkerBound : GuestFlood {
  using GuestFlood::GuestFlood;

  uint64_t run(uint64_t cycles, bool with_shootdowns) {
    Env& env = world.env;
    const uint64_t before = env.total_answered();
    start();
    const uint64_t begin = env.cycle();
    uint64_t next = begin + 1000;
    int round = 0;
    while (env.cycle() - begin < cycles) {
      if (with_shootdowns && env.cycle() >= next) {
        next += 2000;
        shoot(round++);
      }
      env.step();
    }
    const uint64_t answered = env.total_answered() - before;
    stop();
    world.drain(200000);
    world.wait_all_complete();
    return answered;
  }
};

}  // namespace

TB_TEST(sd_throughput_walker_bound) {
  World& world = World::create(env);
  need_hyp(env);
  WalkerBound traffic(world);
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = 40;
  const uint64_t cycles = 12000;
  env.watchdog = env.cycle() + 400000;

  enum { kWalk, kStale, kWalkStale, kWalkCycles, kL2Miss, kMerged, kRequests };
  ClusterCounts counts(world, {kEvWalk, kEvStaleFill, kEventWalkStale, kEvWalkCycles, kEvL2Miss, kEvMergedMiss,
                               kEvSdRequest});

  // Caches warm, then the same traffic without and with shootdowns
  traffic.run(3000, false);
  const std::vector<uint64_t> start = counts.read();
  const uint64_t base = traffic.run(cycles, false);
  const std::vector<uint64_t> middle = counts.read();
  const uint64_t with = traffic.run(cycles, true);
  const std::vector<uint64_t> end = counts.read();
  auto delta = [](const std::vector<uint64_t>& later, const std::vector<uint64_t>& earlier, int which) {
    return later[which] - earlier[which];
  };

  const double loss = 100.0 * (double(base) - double(with)) / double(base);
  report_figure("walker_bound_translations_without_shootdowns", double(base), "responses");
  report_figure("walker_bound_translations_with_shootdowns", double(with), "responses");
  report_figure("walker_bound_shootdown_throughput_cost", loss, "percent");

  // Walks of each run. An L2 miss that neither merges nor gets a walk was
  // retired stale before its walk was asked for, so the stale retirements at
  // a walk result are STALE_FILL less those. Of these, the walker answered
  // WALK_STALE without walking, and the rest were walked for a stale miss.
  const uint64_t base_walks = delta(middle, start, kWalk);
  const uint64_t walks = delta(end, middle, kWalk);
  const uint64_t walk_stale = delta(end, middle, kWalkStale);
  const uint64_t stale = delta(end, middle, kStale);
  const uint64_t misses = delta(end, middle, kL2Miss) - delta(end, middle, kMerged);
  const uint64_t never_asked = misses > walks ? misses - walks : 0;
  const uint64_t at_result = stale > never_asked ? stale - never_asked : 0;
  const uint64_t stale_walked = at_result > walk_stale ? at_result - walk_stale : 0;
  const uint64_t walk_cycles = delta(end, middle, kWalkCycles);
  const double mean_walk = walks > walk_stale ? double(walk_cycles) / double(walks - walk_stale) : 0.0;
  const double stale_share = 100.0 * double(stale_walked) * mean_walk / (double(cycles) * 8);
  report_figure("walker_bound_walks_without_shootdowns", double(base_walks), "walks");
  report_figure("walker_bound_walk_requests", double(walks), "walks");
  report_figure("walker_bound_walk_stale", double(walk_stale), "requests");
  report_figure("walker_bound_stale_fill", double(stale), "misses");
  report_figure("walker_bound_stale_before_walk", double(never_asked), "misses");
  report_figure("walker_bound_stale_misses_walked", double(stale_walked), "walks");
  report_figure("walker_bound_mean_walk", mean_walk, "cycles");
  report_figure("walker_bound_stale_walk_slot_share", stale_share, "percent");
  env.note(format("L2 misses %llu and %llu, merged %llu and %llu, %llu requests", 
                  (unsigned long long)delta(middle, start, kL2Miss), (unsigned long long)delta(end, middle, kL2Miss),
                  (unsigned long long)delta(middle, start, kMerged), (unsigned long long)delta(end, middle, kMerged),
                  (unsigned long long)delta(end, middle, kRequests)));

  if (delta(middle, start, kWalkStale) != 0) {
    env.fail_later(format("%llu walk requests answered as stale without any shootdown",
                          (unsigned long long)delta(middle, start, kWalkStale)));
  }
  if (walk_stale > walks) {
    env.fail_later(format("WALK_STALE counted %llu, more than the %llu walk requests", (unsigned long long)walk_stale,
                          (unsigned long long)walks));
  }

  // Every slice keeps requests queued at the walker, so each window leaves some of them stale
  if (stale >= 16 && walk_stale == 0) {
    env.fail_later(format("%llu misses retired stale, and the walker answered none of the queued ones as stale",
                          (unsigned long long)stale));
  }
  if (loss > 3.0) env.fail(format("shootdowns cost %.2f%% of translation throughput, limit 3%%", loss));
}

// =============================================================================
// A walk that returns while its hart goes offline
// =============================================================================

TB_TEST(review_offline_walk) {
  World& world = World::create(env);
  const int lone = 3 % kNumHarts;
  const int initiator = 0;
  const uint32_t harts = world.all_harts_mask();
  const uint32_t without = harts & ~(1u << lone);
  const int space = plain_space(world);
  const int early_rounds = 60;
  const int late_rounds = 16;
  for (int page = 0; page < 512; ++page) {
    world.builder.map(space, kRegion + page * kPageBytes, kOldBase + page * kPageBytes, 0, model::PTE_LEAF_RWX);
  }
  world.builder.take_journal();
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = 40;
  env.axi().capture_at_issue = true;
  env.watchdog = env.cycle() + 600000;
  probe(world, lone, kRegion + 511 * kPageBytes);
  probe(world, initiator, kRegion + 511 * kPageBytes);

  // Early rounds: offline, then the request, with the old leaf returning 20 to
  // 197 cycles after its read. Late rounds: the request first, offline 0 to 60
  // cycles after the doorbell, with the leaf held 200 cycles.
  int skipped = 0;
  int answered_after = 0;
  for (int round = 0; round < early_rounds + late_rounds; ++round) {
    const bool early = round < early_rounds;
    const uint64_t va = kRegion + round * kPageBytes;
    const uint64_t leaf = world.builder.pte_addr(space, va, 0);
    const int latency = early ? 20 + 3 * round : 200;
    env.axi().slow.assign(1, SlowRange{leaf, leaf + 8, latency});
    bool issued = false;
    env.axi().on_read_issue = [&](const ReadEvent& event) {
      issued |= event.addr <= leaf && leaf < event.addr + 8 * event.beats;
    };
    CorePort& loads = env.core(lone, kDtlb);
    CorePort& fetches = env.core(lone, kItlb);
    loads.push(load(va));
    fetches.push(fetch(va));
    env.run_until([&] { return issued; }, 2000, "old leaf read");
    env.axi().slow.clear();
    env.axi().on_read_issue = nullptr;

    RingResult ring;
    if (early) {
      world.set_online(without);
      remap(world, space, va, kNewBase + round * kPageBytes);
      ring = world.ring(initiator, World::local_targets(harts), {World::addr_action(va, 1)});
    } else {
      remap(world, space, va, kNewBase + round * kPageBytes);
      ring = world.ring(initiator, World::local_targets(harts), {World::addr_action(va, 1)});
      env.run(4 * (round - early_rounds));
      world.set_online(without);
    }
    if (!ring.accepted) env.fail(format("round %d: doorbell refused", round));
    world.wait_complete(ring.index);
    const unsigned status = target_status(world, ring.index, lone);
    if (status != 1 && status != 2) {
      env.fail(format("round %d: hart %d status %u, expected done (1) or skipped (2)", round, lone, status));
    }
    skipped += status == 2;
    const int held = loads.inflight() + fetches.inflight();
    answered_after += held > 0;
    if (status == 2 && held > 0) {
      env.fail_later(format("round %d: hart %d skipped at cycle %llu with %d accepted requests unanswered", round, lone,
                            (unsigned long long)world.shootdowns[ring.index].completion_cycle, held));
    }

    // The held requests are checked against the completed request
    env.run_until([&] { return loads.inflight() == 0 && fetches.inflight() == 0; }, 10000, "held requests");
    world.set_online(harts);
    probe(world, lone, va);
    probe(world, initiator, va);
  }
  env.axi().capture_at_issue = false;
  env.note(format("hart %d skipped in %d rounds, held requests answered after completion in %d, %llu responses "
                  "checked", lone, skipped, answered_after, (unsigned long long)world.responses_checked));
  if (skipped == 0) env.fail("the hart was never skipped, so the case was not reached");
}

// =============================================================================
// A walk result that arrives as its hart's window opens
// =============================================================================

TB_TEST(review_result_at_window) {
  World& world = World::create(env);
  const int hart = 2 % kNumHarts;
  const int other = (hart + 1) % kNumHarts;
  const uint32_t harts = world.all_harts_mask();
  const int space = plain_space(world);
  const int low = -24;
  const int high = 24;
  for (int page = 0; page < 512; ++page) {
    world.builder.map(space, kRegion + page * kPageBytes, kOldBase + page * kPageBytes, 0, model::PTE_LEAF_RWX);
  }
  world.builder.take_journal();
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = 40;
  env.watchdog = env.cycle() + 600000;
  const std::shared_ptr<WalkWatch> walks = watch_walks(env, hart);
  const std::shared_ptr<WindowWatch> window = watch_window(env, hart);
  probe(world, hart, kRegion + 511 * kPageBytes);

  // Leaf reads take 80 cycles, so that every doorbell of the sweep rings after the push
  const uint64_t leaf_table = world.builder.pte_addr(space, kRegion, 0) & ~uint64_t(0xFFF);
  env.axi().slow.assign(1, SlowRange{leaf_table, leaf_table + 0x1000, 80});

  // Cycles from the push to the walk result, and from the doorbell call to the window
  walks->restart();
  const uint64_t pushed = env.cycle();
  world.translate(hart, kDtlb, load(kRegion + 510 * kPageBytes));
  if (walks->end_cycles.size() != 1) env.fail("calibration miss did not walk once");
  const long to_result = long(walks->end_cycles.front() - pushed);
  uint64_t base = world.alloc_payload();
  write_command_page(world, hart, base, World::local_targets(1u << hart));
  window->armed = true;
  window->opened = 0;
  const uint64_t rung_at = env.cycle();
  const RingResult calibration = world.ring_bell(hart, World::local_targets(1u << hart),
                                                 {World::addr_action(kRegion + 509 * kPageBytes, 1)}, base);
  if (!calibration.accepted) env.fail("calibration doorbell refused");
  world.wait_complete(calibration.index);
  if (window->opened == 0) env.fail("no window was seen on the calibration request");
  const long to_window = long(window->opened - rung_at);
  report_figure("review_result_at_window_push_to_result", double(to_result), "cycles");
  report_figure("review_result_at_window_doorbell_to_window", double(to_window), "cycles");

  // The window opens from 24 cycles before the walk result to 24 after, alone or with every hart
  std::set<long> reached;
  std::string seen;
  int round = 0;
  for (int wanted = low; wanted <= high; ++wanted) {
    for (int scope = 0; scope < 2; ++scope, ++round) {
      const uint64_t va = kRegion + round * kPageBytes;
      const uint32_t targets = scope == 0 ? 1u << hart : harts;
      base = world.alloc_payload();
      write_command_page(world, hart, base, World::local_targets(targets));
      walks->restart();
      window->armed = false;

      // Push at zero, doorbell at the offset that puts the window on the wanted cycle
      const long bell = to_result + wanted - to_window;
      if (bell < 0) env.fail(format("round %d: the doorbell would ring %ld cycles before the push", round, -bell));
      env.core(hart, kDtlb).push(load(va));
      env.run(bell);
      remap(world, space, va, kNewBase + round * kPageBytes);
      window->opened = 0;
      window->armed = true;
      const RingResult ring = world.ring_bell(hart, World::local_targets(targets), {World::addr_action(va, 1)}, base);
      if (!ring.accepted) env.fail(format("round %d: doorbell refused", round));
      const int index = ring.index;
      world.wait_complete(index);
      world.drain();
      if (!walks->end_cycles.empty() && window->opened != 0) {
        const long offset = long(window->opened) - long(walks->end_cycles.front());
        reached.insert(offset);
        seen += format(" %d:%ld", wanted, offset);
      }

      // Every answer for X after completion is the new page
      probe(world, hart, va);
      probe(world, other, va);
    }
  }
  window->armed = false;
  env.axi().slow.clear();
  env.note("wanted and seen offsets:" + seen);
  const long first = reached.empty() ? 0 : *reached.begin();
  const long last = reached.empty() ? 0 : *reached.rbegin();
  env.note(format("window opened from %ld to %ld cycles around the walk result, %zu distinct offsets, %llu "
                  "responses checked", first, last, reached.size(), (unsigned long long)world.responses_checked));
  // Rounds on both sides of the result, close to it
  const bool before = reached.count(-1) || reached.count(-2) || reached.count(-3);
  const bool after = reached.count(0) || reached.count(1) || reached.count(2);
  if (!before) env.fail("no round opened the window 1 to 3 cycles before the walk result");
  if (!after) env.fail("no round opened the window 0 to 2 cycles after the walk result");
}

// =============================================================================
// A walk accepted as the walker applies a request
// =============================================================================

TB_TEST(review_walk_at_purge) {
  World& world = World::create(env);
  const int walker_hart = 1 % kNumHarts;
  const int checker = 2 % kNumHarts;
  const int initiator = 0;
  const uint32_t harts = world.all_harts_mask();
  const uint16_t asid = 1;
  const int space = plain_space(world, asid);
  const int first_offset = 20;
  const int offsets = 81;
  const int rounds = 2 * offsets;
  auto region = [](int round) { return kRegion + uint64_t(round) * kLeafSpan; };
  for (int round = 0; round < rounds; ++round) {
    for (int page = 1; page <= 3; ++page) {
      const uint64_t frame = kOldBase + (uint64_t(round) * 4 + page) * kPageBytes;
      world.builder.map(space, region(round) + page * kPageBytes, frame, 0, model::PTE_LEAF_RWX);
    }
  }
  world.builder.take_journal();
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = 40;
  env.watchdog = env.cycle() + 1000000;
  const std::shared_ptr<WalkWatch> walks = watch_walks(env, walker_hart);
  long earliest = 1L << 30;
  long latest = -(1L << 30);

  // Each round moves a leaf table whose pointer the walk caches hold. The walk
  // of X is accepted 20 to 100 cycles after the doorbell of the ASID request,
  // with the walking hart a target in even rounds and left out in odd ones.
  for (int round = 0; round < rounds; ++round) {
    const uint64_t warm = region(round) + 3 * kPageBytes;
    const uint64_t x = region(round) + 1 * kPageBytes;
    const uint64_t y = region(round) + 2 * kPageBytes;
    const bool included = round % 2 == 0;
    const uint32_t targets = included ? harts : harts & ~(1u << walker_hart);
    world.translate(walker_hart, kDtlb, load(warm));

    world.builder.unmap(space, region(round), 1);
    for (int page = 1; page <= 3; ++page) {
      world.builder.map(space, region(round) + page * kPageBytes, kNewBase + (uint64_t(round) * 4 + page) * kPageBytes,
                        0, model::PTE_LEAF_RWX);
    }
    world.commit_tables();
    const uint64_t base = world.alloc_payload();
    write_command_page(world, initiator, base, World::local_targets(targets));
    walks->restart();
    const uint64_t start = env.cycle();
    const RingResult ring = world.ring_bell(initiator, World::local_targets(targets), {World::asid_action(asid)}, base);
    if (!ring.accepted) env.fail(format("round %d: doorbell refused", round));
    const long wait = first_offset + round / 2 - long(env.cycle() - start);
    if (wait > 0) env.run(wait);
    env.core(walker_hart, kDtlb).push(load(x));
    world.wait_complete(ring.index);
    world.drain();
    if (!included && !walks->start_cycles.empty()) {
      const long accepted = long(walks->start_cycles.front()) - long(world.shootdowns[ring.index].last_payload_beat);
      earliest = std::min(earliest, accepted);
      latest = std::max(latest, accepted);
    }

    // A target that walks afterwards sees the new table alone
    probe(world, checker, x);
    probe(world, checker, y);
    probe(world, walker_hart, y);
  }
  env.note(format("walks of the hart left out accepted from %ld to %ld cycles after the last payload beat, %llu "
                  "responses checked", earliest, latest, (unsigned long long)world.responses_checked));
}
