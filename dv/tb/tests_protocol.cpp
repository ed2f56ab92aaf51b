// =============================================================================
// tests_protocol.cpp : shootdown protocol cases at the ports
// =============================================================================

#include <algorithm>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "tb_access.h"
#include "tb_test.h"
#include "tb_world.h"

using namespace tb;
using model::Action;
using model::Mode;

namespace {

constexpr uint64_t kOldBase   = 0x9000'0000;
constexpr uint64_t kNewBase   = 0xA000'0000;
constexpr uint64_t kVaBase    = 0x4000'0000;
constexpr uint64_t kRegion    = 0x20'0000;
constexpr uint64_t kOffset    = 0x40;
constexpr uint64_t kFlushGap  = 200;
constexpr uint64_t kBudget    = 60000;
constexpr uint64_t kIdleRange = 0x6000'0000;

// =============================================================================
// Page tables: one page per 2 MiB region, so each region has its own leaf table
// =============================================================================

struct Tables {
  World& world;
  int space = -1;
  int slots = 0;

  Tables(World& target, int count) : world(target), slots(count) {
    space = world.builder.new_space(Mode::Sv39);
    for (int slot = 0; slot < slots; ++slot) {
      world.builder.map(space, va(slot), old_pa(slot), 0, model::PTE_LEAF_RWX);
    }
    world.builder.take_journal();
    for (int hart = 0; hart < kNumHarts; ++hart) world.env.csr[hart].satp = world.builder.satp(space, 1);
    world.env.axi().capture_at_issue = true;
    world.env.watchdog = world.env.cycle() + kBudget * static_cast<uint64_t>(count + 1);
  }

  static uint64_t va(int slot) { return kVaBase + kRegion * slot; }
  static uint64_t old_pa(int slot) { return kOldBase + 0x1000ull * slot; }
  static uint64_t new_pa(int slot) { return kNewBase + 0x1000ull * slot; }

  uint64_t pointer(int slot) const { return world.builder.pte_addr(space, va(slot), 1); }
  uint64_t leaf(int slot) const { return world.builder.pte_addr(space, va(slot), 0); }

  // The old leaf table is left in memory with its old leaf, so that a walk
  // through a stale walk-cache pointer still gives the old address
  void relink(int slot) {
    world.builder.unmap(space, va(slot), 1);
    world.builder.map(space, va(slot), new_pa(slot), 0, model::PTE_LEAF_RWX);
    world.commit_tables();
  }
};

XlateReq load_of(int slot) {
  XlateReq req;
  req.va = Tables::va(slot) + kOffset;
  req.access = kLoad;
  return req;
}

void push_load(Env& env, int hart, int slot) { env.core(hart, kDtlb).push(load_of(slot)); }

// One walk of the hart, so the walk cache and its TLB hold the old path
void warm(World& world, int hart, int slot) {
  const XlateRsp rsp = world.translate(hart, kDtlb, load_of(slot));
  if (rsp.fault || rsp.pa != Tables::old_pa(slot) + kOffset) {
    world.env.fail(format("warm-up of hart %d slot %d gives %s0x%llx", hart, slot, rsp.fault ? "fault " : "",
                          (unsigned long long)rsp.pa));
  }
}

// Sends a load whose read of addr is answered after latency cycles, and
// returns once that read has been issued with the old PTE captured
void hold_read(World& world, int hart, int slot, uint64_t addr, int latency) {
  Env& env = world.env;
  bool issued = false;
  env.axi().slow.clear();
  env.axi().slow.push_back({addr, addr + 8, latency});
  env.axi().on_read_issue = [&](const ReadEvent& event) {
    issued |= event.addr <= addr && addr < event.addr + 8 * event.beats;
  };
  push_load(env, hart, slot);
  env.run_until([&] { return issued; }, 4000, "held PTE read");
  env.axi().slow.clear();
  env.axi().on_read_issue = nullptr;
}

// An ASID action is used because an address action need not remove
// first-stage pointers from the walk cache
int purge_asid(World& world, uint32_t harts) {
  const RingResult ring = world.ring(0, World::local_targets(harts), {World::asid_action(1)});
  if (!ring.accepted) world.env.fail("doorbell refused");
  return ring.index;
}

// After completion the hart must give the new address
void expect_new(World& world, int hart, int slot, const std::string& where) {
  Env& env = world.env;
  const XlateRsp rsp = world.translate(hart, kDtlb, load_of(slot));
  const uint64_t want = Tables::new_pa(slot) + kOffset;
  if (rsp.fault || rsp.pa != want) {
    env.fail_later(format("%s: hart %d at cycle %llu gives %s0x%llx, expected 0x%llx", where.c_str(), hart,
                          (unsigned long long)env.cycle(), rsp.fault ? "fault " : "", (unsigned long long)rsp.pa,
                          (unsigned long long)want));
  }
}

void expect_done_or_skipped(World& world, int index, int hart, const std::string& where) {
  const Shootdown& shootdown = world.shootdowns[index];
  const unsigned status = model::status_of(shootdown.status_bytes.data(), hart);
  if (status != 1 && status != 2) {
    world.env.fail_later(format("%s: request %u gives hart %d status %u, expected done (1) or skipped (2)",
                                where.c_str(), unsigned(shootdown.seq), hart, status));
  }
}

void settle(World& world, int index) {
  world.wait_complete(index, 20000);
  world.drain(20000);
}

// Which side of the race the racing load fell on
void note_race(World& world, int hart, const std::string& where) {
  const XlateRsp& rsp = world.env.core(hart, kDtlb).last_rsp;
  world.env.note(format("%s: racing load gives %s0x%llx", where.c_str(), rsp.fault ? "fault " : "",
                        (unsigned long long)rsp.pa));
}

std::string at(const char* name, uint64_t value) { return format("%s %llu", name, (unsigned long long)value); }

const std::vector<int> kOffsets = {0, 1, 2, 3, 4, 6, 8, 12, 16, 24, 32, 48, 64, 96, 128};

// Online return after the doorbell, first with a fast payload read, then
// around the end of a payload read held for kPayloadDelay cycles
constexpr int kPayloadDelay = 200;

struct Point {
  int delay = 0;
  int offset = 0;
};

std::vector<Point> sweep_points(int scale) {
  std::vector<Point> points;
  for (int offset : kOffsets) points.push_back({0, offset * scale});
  for (int offset = kPayloadDelay - 12; offset <= kPayloadDelay + 12; offset += 2) points.push_back({kPayloadDelay, offset});
  return points;
}

void hold_payload(Env& env, int delay) {
  env.axi().slow.clear();
  if (delay > 0) env.axi().slow.push_back({kPayloadArea, kPayloadArea + 0x10'0000, delay});
}


// Status of one target in the written status vector, against the allowed ones
void expect_status(World& world, int index, int hart, bool skip_allowed, const std::string& where) {
  const Shootdown& shootdown = world.shootdowns[index];
  if (!shootdown.completed) {
    world.env.fail_later(format("%s: request %u not complete at cycle %llu", where.c_str(), unsigned(shootdown.seq),
                                (unsigned long long)world.env.cycle()));
    return;
  }
  const unsigned status = model::status_of(shootdown.status_bytes.data(), hart);
  if (status == 1 || (skip_allowed && status == 2)) return;
  world.env.fail_later(format("%s: request %u gives hart %d status %u, expected %s", where.c_str(),
                              unsigned(shootdown.seq), hart, status,
                              skip_allowed ? "done (1) or skipped (2)" : "done (1)"));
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

std::vector<Action> asid_actions(int count) { return std::vector<Action>(count, World::asid_action(1)); }

// Actions of 256 pages each, which keep an agent probing for about 256 cycles apiece
std::vector<Action> long_probes(int count) {
  std::vector<Action> actions;
  for (int action = 0; action < count; ++action) {
    actions.push_back(World::addr_action(kIdleRange + (uint64_t(action) << 20), 256));
  }
  return actions;
}

int ring_checked(World& world, int initiator, uint32_t harts, const std::vector<Action>& actions) {
  const RingResult ring = world.ring(initiator, World::local_targets(harts), actions);
  if (!ring.accepted) world.env.fail("doorbell refused");
  return ring.index;
}

}  // namespace

// =============================================================================
// C1: hart back online just as a request is dispatched
// =============================================================================

TB_TEST(proto_c1) {
  World& world = World::create(env);
  const uint32_t harts = world.all_harts_mask();
  const int hart = 5 % kNumHarts;
  const std::vector<Point> points = sweep_points(1);
  Tables tables(world, static_cast<int>(points.size()));

  for (size_t step = 0; step < points.size(); ++step) {
    const int slot = static_cast<int>(step);
    const std::string where = format("C1 payload delay %d offset %d", points[step].delay, points[step].offset);
    warm(world, hart, slot);
    world.set_online(harts & ~(1u << hart));
    env.run(kFlushGap);

    tables.relink(slot);
    hold_payload(env, points[step].delay);
    const int index = purge_asid(world, harts);
    env.run(points[step].offset);
    world.set_online(harts);
    push_load(env, hart, slot);

    settle(world, index);
    hold_payload(env, 0);
    note_race(world, hart, where);
    expect_done_or_skipped(world, index, hart, where);
    expect_new(world, hart, slot, where);
  }
}

// =============================================================================
// C2: new walk through the old walk-cache entry before the walker purge
// =============================================================================

TB_TEST(proto_c2) {
  World& world = World::create(env);
  const uint32_t harts = world.all_harts_mask();
  const int hart = 2 % kNumHarts;
  const int holder = 7 % kNumHarts;
  const int filler = 15 % kNumHarts;
  const int spares = static_cast<int>(kOffsets.size());
  Tables tables(world, 2 * spares);

  for (size_t step = 0; step < kOffsets.size(); ++step) {
    const int slot = static_cast<int>(step);
    const int spare = spares + slot;

    // The walk cache holds the old pointer, the hart's TLBs nothing
    warm(world, filler, slot);

    // Another walk keeps the walker busy across the window
    hold_read(world, holder, spare, tables.leaf(spare), 800);

    tables.relink(slot);
    const int index = purge_asid(world, harts);
    env.run(kOffsets[step]);
    push_load(env, hart, slot);

    settle(world, index);
    note_race(world, hart, at("C2 offset", kOffsets[step]));
    expect_new(world, hart, slot, at("C2 offset", kOffsets[step]));
    expect_new(world, holder, slot, at("C2 offset", kOffsets[step]));
  }
}

// =============================================================================
// C3: as C2, with the online bit cleared while the window is open
// =============================================================================

TB_TEST(proto_c3) {
  World& world = World::create(env);
  const uint32_t harts = world.all_harts_mask();
  const int hart = 4 % kNumHarts;
  const int holder = 9 % kNumHarts;
  const int spares = static_cast<int>(kOffsets.size());
  Tables tables(world, 2 * spares);

  for (size_t step = 0; step < kOffsets.size(); ++step) {
    const int slot = static_cast<int>(step);
    const int spare = spares + slot;
    warm(world, hart, slot);
    hold_read(world, holder, spare, tables.leaf(spare), 800);

    tables.relink(slot);
    const int index = purge_asid(world, harts);
    env.run(kOffsets[step]);
    push_load(env, hart, slot);
    env.run(kOffsets[step] / 2);
    world.set_online(harts & ~(1u << hart));

    // A load not yet accepted waits for the hart to come back
    world.wait_complete(index, 20000);
    expect_done_or_skipped(world, index, hart, at("C3 offset", kOffsets[step]));
    world.set_online(harts);
    world.drain(20000);
    note_race(world, hart, at("C3 offset", kOffsets[step]));
    expect_new(world, hart, slot, at("C3 offset", kOffsets[step]));
  }
}

// =============================================================================
// C4: stale miss outstanding when the online bit clears
// =============================================================================

TB_TEST(proto_c4) {
  World& world = World::create(env);
  const uint32_t harts = world.all_harts_mask();
  const int hart = 6 % kNumHarts;
  Tables tables(world, static_cast<int>(kOffsets.size()));

  for (size_t step = 0; step < kOffsets.size(); ++step) {
    const int slot = static_cast<int>(step);
    CorePort& core = env.core(hart, kDtlb);
    const uint64_t answered = core.answered;
    hold_read(world, hart, slot, tables.leaf(slot), 400);

    tables.relink(slot);
    const int index = purge_asid(world, harts);
    env.run(kOffsets[step]);
    world.set_online(harts & ~(1u << hart));

    settle(world, index);
    env.run_until([&] { return core.answered > answered; }, 10000, "held load");
    expect_done_or_skipped(world, index, hart, at("C4 offset", kOffsets[step]));
    world.set_online(harts);
    expect_new(world, hart, slot, at("C4 offset", kOffsets[step]));
  }
}

// =============================================================================
// C5: walk with the old PTE returning between window and walker purges
// =============================================================================

TB_TEST(proto_c5) {
  World& world = World::create(env);
  const uint32_t harts = world.all_harts_mask();
  const int hart = 1 % kNumHarts;
  const int other = 12 % kNumHarts;
  const std::vector<int> latencies = {40, 70, 100, 130, 160, 200, 250, 300, 360, 430, 520, 640, 800};
  Tables tables(world, static_cast<int>(latencies.size()));

  for (size_t step = 0; step < latencies.size(); ++step) {
    const int slot = static_cast<int>(step);
    hold_read(world, hart, slot, tables.leaf(slot), latencies[step]);

    tables.relink(slot);
    const int index = purge_asid(world, harts);

    settle(world, index);
    expect_new(world, hart, slot, at("C5 latency", latencies[step]));
    expect_new(world, other, slot, at("C5 latency", latencies[step]));
  }
}

// =============================================================================
// C6: untargeted hart refills the walk cache with the old pointer
// =============================================================================

TB_TEST(proto_c6) {
  World& world = World::create(env);
  const uint32_t harts = world.all_harts_mask();
  const int outsider = 10 % kNumHarts;
  const int hart = 3 % kNumHarts;
  const std::vector<int> latencies = {40, 80, 120, 160, 200, 260, 330, 420, 550, 700};
  Tables tables(world, static_cast<int>(latencies.size()));

  for (size_t step = 0; step < latencies.size(); ++step) {
    const int slot = static_cast<int>(step);
    hold_read(world, outsider, slot, tables.pointer(slot), latencies[step]);

    tables.relink(slot);
    const int index = purge_asid(world, harts & ~(1u << outsider));

    settle(world, index);
    expect_new(world, hart, slot, at("C6 latency", latencies[step]));
  }
}

// =============================================================================
// C7: request dispatched while a hart is going offline
// =============================================================================

TB_TEST(proto_c7) {
  World& world = World::create(env);
  const uint32_t harts = world.all_harts_mask();
  const int hart = 11 % kNumHarts;
  const int spares = static_cast<int>(kOffsets.size());
  Tables tables(world, 2 * spares);

  for (size_t step = 0; step < kOffsets.size(); ++step) {
    const int slot = static_cast<int>(step);
    const int spare = spares + slot;
    warm(world, hart, slot);

    // A slow miss keeps the hart busy, so it stays unflushed for a while
    hold_read(world, hart, spare, tables.leaf(spare), 1200);
    world.set_online(harts & ~(1u << hart));
    env.run(kOffsets[step]);

    tables.relink(slot);
    const int index = purge_asid(world, harts);
    settle(world, index);
    expect_done_or_skipped(world, index, hart, at("C7 offset", kOffsets[step]));

    world.set_online(harts);
    expect_new(world, hart, slot, at("C7 offset", kOffsets[step]));
  }
}

// =============================================================================
// C8: request naming a hart that is going offline
// =============================================================================

TB_TEST(proto_c8) {
  World& world = World::create(env);
  const uint32_t harts = world.all_harts_mask();
  const int hart = 13 % kNumHarts;
  const int spares = static_cast<int>(kOffsets.size());
  Tables tables(world, 2 * spares);

  for (size_t step = 0; step < kOffsets.size(); ++step) {
    const int slot = static_cast<int>(step);
    const int spare = spares + slot;
    warm(world, hart, slot);
    hold_read(world, hart, spare, tables.leaf(spare), 600);
    world.set_online(harts & ~(1u << hart));
    env.run(kOffsets[step]);

    // Only the leaving hart, then every hart
    tables.relink(slot);
    const RingResult lone = world.ring(0, World::local_targets(1u << hart), {World::asid_action(1)});
    if (!lone.accepted) env.fail("doorbell refused");
    const int index = purge_asid(world, harts);
    world.wait_complete(lone.index, 20000);
    settle(world, index);
    expect_done_or_skipped(world, lone.index, hart, at("C8 offset", kOffsets[step]));
    expect_done_or_skipped(world, index, hart, at("C8 offset", kOffsets[step]));

    world.set_online(harts);
    expect_new(world, hart, slot, at("C8 offset", kOffsets[step]));
  }
}

// =============================================================================
// C9: fill racing the L2 probe, swept one cycle at a time
// =============================================================================

TB_TEST(proto_c9) {
  World& world = World::create(env);
  const uint32_t harts = world.all_harts_mask();
  const int hart = 8 % kNumHarts;
  constexpr int kSteps = 48;
  Tables tables(world, kSteps + 1);

  // Cycles from a doorbell to its completion, on a quiet block
  warm(world, hart, kSteps);
  const uint64_t before = env.cycle();
  tables.relink(kSteps);
  const int first = purge_asid(world, harts);
  settle(world, first);
  const int span = static_cast<int>(world.shootdowns[first].completion_cycle - before);
  env.note(format("doorbell to completion: %d cycles", span));

  // Leaf reads answered across the last part of that span
  for (int step = 0; step < kSteps; ++step) {
    const int latency = std::max(8, span - kSteps + step);
    hold_read(world, hart, step, tables.leaf(step), latency);
    tables.relink(step);
    const int index = purge_asid(world, harts);
    settle(world, index);
    expect_new(world, hart, step, at("C9 latency", latency));
  }
}

// =============================================================================
// C10: hart back online while the walker still holds its request
// =============================================================================

TB_TEST(proto_c10) {
  World& world = World::create(env);
  const uint32_t harts = world.all_harts_mask();
  const int hart = 14 % kNumHarts;
  const int holder = 0;
  const std::vector<Point> points = sweep_points(4);
  const int spares = static_cast<int>(points.size());
  Tables tables(world, 2 * spares);

  for (size_t step = 0; step < points.size(); ++step) {
    const int slot = static_cast<int>(step);
    const int spare = spares + slot;
    const std::string where = format("C10 payload delay %d offset %d", points[step].delay, points[step].offset);
    warm(world, hart, slot);
    world.set_online(harts & ~(1u << hart));
    env.run(kFlushGap);

    // A slow walk of another hart keeps the walker on the request
    hold_read(world, holder, spare, tables.leaf(spare), 1000 + points[step].delay);

    tables.relink(slot);
    hold_payload(env, points[step].delay);
    const int index = purge_asid(world, harts);
    env.run(points[step].offset);
    world.set_online(harts);
    push_load(env, hart, slot);

    settle(world, index);
    hold_payload(env, 0);
    note_race(world, hart, where);
    expect_done_or_skipped(world, index, hart, where);
    expect_new(world, hart, slot, where);
  }
}

// =============================================================================
// C11: second request sent while the first is in the dispatch stage
// =============================================================================

// Two requests of ASID actions, each to one hart, are rung from two command
// pages written beforehand, so that the doorbells are a set number of cycles
// apart. Together they hold more actions than the walker's 4-entry purge
// queue. Every other step a slow walk of a third hart keeps the walker busy.
TB_TEST(proto_c11) {
  World& world = World::create(env);
  const int first_hart = 1 % kNumHarts;
  const int second_hart = 2 % kNumHarts;
  const int holder = 3 % kNumHarts;
  const std::vector<int> gaps = {0, 1, 2, 3, 4, 6, 8, 12, 16, 24, 32, 48};
  const std::vector<std::pair<int, int>> sizes = {{4, 4}, {8, 8}, {2, 8}};
  const int steps = static_cast<int>(gaps.size() * sizes.size());
  Tables tables(world, 3 * steps);

  for (int step = 0; step < steps; ++step) {
    const int gap = gaps[step % gaps.size()];
    const std::pair<int, int> size = sizes[step / gaps.size()];
    const int first_slot = 3 * step;
    const int second_slot = first_slot + 1;
    const int spare = first_slot + 2;
    const std::string where = format("C11 actions %d and %d gap %d", size.first, size.second, gap);

    // Both targets hold the old path
    warm(world, first_hart, first_slot);
    warm(world, second_hart, second_slot);

    const uint64_t first_base = world.alloc_payload();
    const uint64_t second_base = world.alloc_payload();
    const model::TargetMask first_targets = World::local_targets(1u << first_hart);
    const model::TargetMask second_targets = World::local_targets(1u << second_hart);
    write_command_page(world, first_hart, first_base, first_targets);
    write_command_page(world, second_hart, second_base, second_targets);

    if (step % 2) hold_read(world, holder, spare, tables.leaf(spare), 300);

    // The doorbells, gap cycles apart
    tables.relink(first_slot);
    tables.relink(second_slot);
    const RingResult first = world.ring_bell(first_hart, first_targets, asid_actions(size.first), first_base);
    env.run(gap);
    const RingResult second = world.ring_bell(second_hart, second_targets, asid_actions(size.second), second_base);
    if (!first.accepted || !second.accepted) env.fail(format("%s: doorbell refused", where.c_str()));

    world.wait_complete(first.index, 20000);
    world.wait_complete(second.index, 20000);
    world.drain(20000);
    expect_status(world, first.index, first_hart, false, where);
    expect_status(world, second.index, second_hart, false, where);
    expect_new(world, first_hart, first_slot, where);
    expect_new(world, second_hart, second_slot, where);
    expect_new(world, holder, first_slot, where);
    expect_new(world, holder, second_slot, where);
  }
}

// =============================================================================
// C12: hart back online before the stage brings the last dispatch number
// =============================================================================

// Another hart fills the walk cache with the old pointer, the target goes
// offline and is flushed, and its online bit is set again around the
// dispatch of an ASID request, which is swept one cycle at a time: first with
// a fast payload read, then around the end of a payload read held for
// kPayloadDelay cycles.
TB_TEST(proto_c12) {
  World& world = World::create(env);
  const uint32_t harts = world.all_harts_mask();
  const int target = 3 % kNumHarts;
  const int filler = 6 % kNumHarts;
  constexpr int kPayloadDelay = 200;

  struct Point {
    int delay;
    int offset;
  };
  std::vector<Point> points;
  for (int offset = 0; offset <= 40; ++offset) points.push_back({0, offset});
  for (int offset = kPayloadDelay - 12; offset <= kPayloadDelay + 12; ++offset) points.push_back({kPayloadDelay, offset});
  Tables tables(world, static_cast<int>(points.size()));
  int included = 0;
  int skipped = 0;

  for (size_t step = 0; step < points.size(); ++step) {
    const int slot = static_cast<int>(step);
    const std::string where = format("C12 payload delay %d offset %d", points[step].delay, points[step].offset);

    // The walk cache holds the old pointer, the target's TLBs nothing
    warm(world, filler, slot);
    world.set_online(harts & ~(1u << target));
    env.run(kFlushGap);

    tables.relink(slot);
    hold_payload(env, points[step].delay);
    const RingResult ring = world.ring(0, World::local_targets(harts), {World::asid_action(1)});
    if (!ring.accepted) env.fail("doorbell refused");
    env.run(points[step].offset);
    world.set_online(harts);
    push_load(env, target, slot);

    world.wait_complete(ring.index, 20000);
    world.drain(20000);
    hold_payload(env, 0);
    note_race(world, target, where);
    expect_status(world, ring.index, target, true, where);
    expect_status(world, ring.index, filler, false, where);
    const unsigned status = model::status_of(world.shootdowns[ring.index].status_bytes.data(), target);
    included += status == 1;
    skipped += status == 2;
    expect_new(world, target, slot, where);
    expect_new(world, filler, slot, where);
  }

  // The sweep must put the online write on both sides of the dispatch
  env.note(format("target done in %d steps and skipped in %d", included, skipped));
  if (included == 0 || skipped == 0) env.fail("the online write never fell on both sides of the dispatch");
}

// =============================================================================
// An 8-action request to a hart that goes offline behind a full FIFO
// =============================================================================

// A request of eight long ADDR actions fills the hart's agent FIFO, and a
// second of seven long actions and an ASID action follows it, to that hart
// alone in even steps and with another hart in odd ones. The hart's online
// bit is cleared at a swept time from the second doorbell, while the second
// request waits for credits or is being applied. Both requests must
// complete, and the hart must give the new address once back online.
TB_TEST(review_partial_offline) {
  World& world = World::create(env);
  const uint32_t harts = world.all_harts_mask();
  const int hart = 1 % kNumHarts;
  const int other = 2 % kNumHarts;
  constexpr int kSteps = 20;
  constexpr int kStride = 200;
  Tables tables(world, kSteps);
  int skipped = 0;

  for (int step = 0; step < kSteps; ++step) {
    const int slot = step;
    const uint32_t targets = step % 2 ? (1u << hart) | (1u << other) : 1u << hart;
    const int offset = kStride * step + static_cast<int>(env.random(0, kStride - 1));
    const std::string where = format("offline %d cycles after the second doorbell, targets 0x%x", offset, targets);
    warm(world, hart, slot);
    if (targets >> other & 1) warm(world, other, slot);

    // A full FIFO, then the request that waits on it
    tables.relink(slot);
    const int first = ring_checked(world, 0, 1u << hart, long_probes(8));
    std::vector<Action> actions = long_probes(7);
    actions.push_back(World::asid_action(1));
    const int second = ring_checked(world, 0, targets, actions);
    const uint64_t rung = env.cycle();
    env.run(offset);
    world.set_online(harts & ~(1u << hart));

    world.wait_complete(first, 20000);
    world.wait_complete(second, 20000);
    expect_status(world, first, hart, true, where);
    expect_status(world, second, hart, true, where);
    if (targets >> other & 1) expect_status(world, second, other, false, where);
    const unsigned status = model::status_of(world.shootdowns[second].status_bytes.data(), hart);
    skipped += status == 2;
    env.note(format("%s: second request status %u, complete %llu cycles after its doorbell", where.c_str(), status,
                    (unsigned long long)(world.shootdowns[second].completion_cycle - rung)));

    world.set_online(harts);
    world.drain(20000);
    expect_new(world, hart, slot, where);
    expect_new(world, other, slot, where);
  }

  if (skipped == 0) env.fail("the hart was never skipped by the second request, so the case was not reached");
}

// =============================================================================
// Walk handshakes at the walker
// =============================================================================

namespace {

constexpr uint64_t kNever = ~uint64_t{0};

// Walk requests taken and walk results of each hart, and the walker's purges
struct WalkTrace {
  std::vector<std::vector<uint64_t>> requests = std::vector<std::vector<uint64_t>>(kNumHarts);
  std::vector<std::vector<uint64_t>> results = std::vector<std::vector<uint64_t>>(kNumHarts);
  std::vector<uint64_t> purges;

  static uint64_t first_from(const std::vector<uint64_t>& cycles, uint64_t from) {
    for (uint64_t cycle : cycles) {
      if (cycle >= from) return cycle;
    }
    return kNever;
  }

  static uint64_t last_until(const std::vector<uint64_t>& cycles, uint64_t until) {
    uint64_t found = kNever;
    for (uint64_t cycle : cycles) {
      if (cycle <= until) found = cycle;
    }
    return found;
  }
};

std::shared_ptr<WalkTrace> trace_walks(Env& env) {
  auto trace = std::make_shared<WalkTrace>();
  auto valid = std::make_shared<Signal>("walk_valid");
  auto ready = std::make_shared<Signal>("walk_ready");
  auto result = std::make_shared<Signal>("walk_rsp_valid");
  auto purge = std::make_shared<Signal>("u_walker.purge_fire");
  env.monitors.push_back([&env, trace, valid, ready, result, purge] {
    env.dut().eval();
    for (int hart = 0; hart < kNumHarts; ++hart) {
      if (valid->bit(hart) && ready->bit(hart)) trace->requests[hart].push_back(env.cycle());
      if (result->bit(hart)) trace->results[hart].push_back(env.cycle());
    }
    if (purge->bit(0)) trace->purges.push_back(env.cycle());
  });
  return trace;
}

// The host's walk that read the old PTE, and the joiner's first walk request
// after its load was pushed
struct Meeting {
  uint64_t host_taken = kNever;
  uint64_t host_answered = kNever;
  uint64_t joiner_taken = kNever;
  uint64_t purge = kNever;

  bool reached() const { return joiner_taken != kNever && host_answered != kNever && joiner_taken < host_answered; }
  bool after_purge() const { return purge != kNever && purge <= joiner_taken; }
};

Meeting meet(const WalkTrace& trace, int host, uint64_t held, int joiner, uint64_t pushed) {
  Meeting meeting;
  meeting.host_taken = WalkTrace::last_until(trace.requests[host], held);
  if (meeting.host_taken == kNever) return meeting;
  meeting.host_answered = WalkTrace::first_from(trace.results[host], meeting.host_taken + 1);
  meeting.joiner_taken = WalkTrace::first_from(trace.requests[joiner], pushed);
  meeting.purge = WalkTrace::first_from(trace.purges, meeting.host_taken);
  return meeting;
}

std::string describe(const Meeting& meeting) {
  auto cycle = [](uint64_t value) { return value == kNever ? std::string("none") : format("%llu", (unsigned long long)value); };
  return format("host walk taken %s answered %s, joiner taken %s, walker purge %s", cycle(meeting.host_taken).c_str(),
                cycle(meeting.host_answered).c_str(), cycle(meeting.joiner_taken).c_str(), cycle(meeting.purge).c_str());
}

// Leaf rewritten in place, so the walk caches stay valid
void move_leaf(World& world, const Tables& tables, int slot) {
  world.builder.map(tables.space, Tables::va(slot), Tables::new_pa(slot), 0, model::PTE_LEAF_RWX);
  world.commit_tables();
}

// The racing load itself must give the new address
void expect_new_answer(World& world, int hart, int slot, const std::string& where) {
  const XlateRsp& rsp = world.env.core(hart, kDtlb).last_rsp;
  const uint64_t want = Tables::new_pa(slot) + kOffset;
  if (rsp.fault || rsp.pa != want) {
    world.env.fail_later(format("%s: racing load of hart %d gives %s0x%llx, expected 0x%llx", where.c_str(), hart,
                                rsp.fault ? "fault " : "", (unsigned long long)rsp.pa, (unsigned long long)want));
  }
}

void wait_answer(Env& env, int hart, uint64_t before, uint64_t limit, const char* what) {
  CorePort& core = env.core(hart, kDtlb);
  env.run_until([&] { return core.answered > before; }, limit, what);
}

// =============================================================================
// C13: join of a walk whose fill right a purge has withdrawn
// =============================================================================

enum class Change { kPointer, kLeaf };

// The host is not targeted and the joiner alone is. Every point must finish
// the request while the host's leaf read is held, then the joiner loads the
// page at a swept offset from the completion.
void fill_right_case(Env& env, Change change) {
  World& world = World::create(env);
  const int host = 1 % kNumHarts;
  const int joiner = 2 % kNumHarts;
  const std::vector<int> latencies = {300, 500, 700, 900, 1100, 1300, 1500};
  const std::vector<int> offsets = {0, 1, 2, 4, 8, 16, 32, 64, 128, 256};
  Tables tables(world, static_cast<int>(latencies.size() * offsets.size()));
  const std::shared_ptr<WalkTrace> trace = trace_walks(env);
  const char* name = change == Change::kPointer ? "C13 ASID" : "C13 ADDR";
  int held = 0;
  int reached = 0;
  int host_old = 0;

  for (size_t step = 0; step < latencies.size() * offsets.size(); ++step) {
    const int slot = static_cast<int>(step);
    const int latency = latencies[step / offsets.size()];
    const int offset = offsets[step % offsets.size()];
    const std::string where = format("%s latency %d offset %d", name, latency, offset);
    CorePort& host_core = env.core(host, kDtlb);
    CorePort& joiner_core = env.core(joiner, kDtlb);
    const uint64_t host_before = host_core.answered;

    hold_read(world, host, slot, tables.leaf(slot), latency);
    const uint64_t issued = env.cycle();

    int index = -1;
    if (change == Change::kPointer) {
      tables.relink(slot);
      index = purge_asid(world, 1u << joiner);
    } else {
      move_leaf(world, tables, slot);
      index = ring_checked(world, 0, 1u << joiner, {World::addr_action(Tables::va(slot), 1)});
    }
    world.wait_complete(index, 20000);
    const uint64_t completed = world.shootdowns[index].completion_cycle;
    const bool open = host_core.answered == host_before;

    env.run(offset);
    const uint64_t pushed = env.cycle();
    const uint64_t joiner_before = joiner_core.answered;
    push_load(env, joiner, slot);
    wait_answer(env, joiner, joiner_before, 20000, "joiner load");
    world.drain(20000);

    const Meeting meeting = meet(*trace, host, issued, joiner, pushed);
    const bool hit = open && meeting.reached() && meeting.host_answered > completed;
    held += open;
    reached += hit;
    host_old += !host_core.last_rsp.fault && host_core.last_rsp.pa == Tables::old_pa(slot) + kOffset;
    if (env.options.verbose) env.note(where + ": " + describe(meeting));
    expect_new_answer(world, joiner, slot, where);
    expect_new(world, joiner, slot, where);
  }

  env.note(format("%s: %zu points, host read held at completion in %d, joiner at the walker in the host's walk in %d, "
                  "host old in %d",
                  name, latencies.size() * offsets.size(), held, reached, host_old));
  if (reached == 0) env.fail("the joiner never reached the walker while the host's walk was in flight");
}

}  // namespace

TB_TEST(proto_c13) { fill_right_case(env, Change::kPointer); }
TB_TEST(proto_c13_leaf) { fill_right_case(env, Change::kLeaf); }

// =============================================================================
// C10 through a join: hart back online while the host's walk holds the old PTE
// =============================================================================

// As C10, but the slow walk is the host's own walk of the page, which reads
// the old leaf. The joiner is offline and flushed when the ASID request to
// every hart is rung, comes back at a swept offset and loads the page at once.
TB_TEST(proto_c10_join) {
  World& world = World::create(env);
  const uint32_t harts = world.all_harts_mask();
  const int joiner = 14 % kNumHarts;
  const int host = 0;

  // One cycle a step across the dispatch and the walker purge
  std::vector<Point> points;
  for (int offset : {0, 8, 16}) points.push_back({0, offset});
  for (int offset = 24; offset <= 56; ++offset) points.push_back({0, offset});
  for (int offset : {64, 128, 256, 512}) points.push_back({0, offset});
  for (int offset = kPayloadDelay - 16; offset <= kPayloadDelay + 16; ++offset) points.push_back({kPayloadDelay, offset});
  Tables tables(world, static_cast<int>(points.size()));
  const std::shared_ptr<WalkTrace> trace = trace_walks(env);
  int early = 0;
  int reached = 0;
  int joinable = 0;

  for (size_t step = 0; step < points.size(); ++step) {
    const int slot = static_cast<int>(step);
    const std::string where = format("C10 join payload delay %d offset %d", points[step].delay, points[step].offset);
    world.set_online(harts & ~(1u << joiner));
    env.run(kFlushGap);

    hold_read(world, host, slot, tables.leaf(slot), 1000 + points[step].delay);
    const uint64_t issued = env.cycle();

    tables.relink(slot);
    hold_payload(env, points[step].delay);
    const int index = purge_asid(world, harts);
    env.run(points[step].offset);
    const uint64_t back = env.cycle();
    world.set_online(harts);
    push_load(env, joiner, slot);

    settle(world, index);
    hold_payload(env, 0);
    // Skipped and back before the walker purge is the case of C10
    const Meeting meeting = meet(*trace, host, issued, joiner, back);
    const bool skipped = model::status_of(world.shootdowns[index].status_bytes.data(), joiner) == 2;
    const bool early_back = skipped && (meeting.purge == kNever || back < meeting.purge);
    early += early_back;
    reached += early_back && meeting.reached();
    joinable += meeting.reached() && !meeting.after_purge() && skipped;
    if (env.options.verbose) env.note(format("%s: %s, back %llu, %s", where.c_str(), describe(meeting).c_str(), (unsigned long long)back, skipped ? "skipped" : "done"));
    note_race(world, joiner, where);
    expect_done_or_skipped(world, index, joiner, where);
    expect_new_answer(world, joiner, slot, where);
    expect_new(world, joiner, slot, where);
  }

  env.note(format("C10 join: %zu points, skipped and back online before the walker purge in %d, of them at the "
                  "walker in the host's walk in %d, skipped and at the walker before the walker purge in %d",
                  points.size(), early, reached, joinable));
  if (reached == 0) env.fail("the skipped joiner never came back before the walker purge and met the host's walk");
}

// =============================================================================
// Joined miss marked for retry by an ASID action of its own hart
// =============================================================================

// The leaf stays slow until the purge, so that a joiner that walks alone is
// held as well and cannot be answered before the request.
TB_TEST(proto_join_retry) {
  World& world = World::create(env);
  const int host = 3 % kNumHarts;
  const int joiner = 1 % kNumHarts;
  const std::vector<int> latencies = {400, 800, 1500};
  const std::vector<int> gaps = {0, 2, 8, 32, 128};
  const int steps = static_cast<int>(latencies.size() * gaps.size());
  Tables tables(world, steps);
  const std::shared_ptr<WalkTrace> trace = trace_walks(env);
  int joinable = 0;

  for (int step = 0; step < steps; ++step) {
    const int slot = step;
    const int latency = latencies[step / gaps.size()];
    const int gap = gaps[step % gaps.size()];
    const std::string where = format("join retry latency %d gap %d", latency, gap);
    const uint64_t leaf = tables.leaf(slot);
    CorePort& joiner_core = env.core(joiner, kDtlb);

    hold_read(world, host, slot, leaf, latency);
    const uint64_t issued = env.cycle();
    env.axi().slow.push_back({leaf, leaf + 8, latency});

    // The joiner's walk request, then the request after gap cycles
    const uint64_t pushed = env.cycle();
    const uint64_t before = joiner_core.answered;
    const size_t taken = trace->requests[joiner].size();
    push_load(env, joiner, slot);
    env.run_until([&] { return trace->requests[joiner].size() > taken; }, 400, "joiner walk request");
    env.run(gap);
    tables.relink(slot);
    const int index = purge_asid(world, 1u << joiner);
    env.axi().slow.clear();

    wait_answer(env, joiner, before, latency + 8000, "joined load");
    settle(world, index);
    const Meeting meeting = meet(*trace, host, issued, joiner, pushed);
    joinable += meeting.reached() && !meeting.after_purge();
    if (env.options.verbose) env.note(where + ": " + describe(meeting));
    expect_status(world, index, joiner, false, where);
    expect_new_answer(world, joiner, slot, where);
    expect_new(world, joiner, slot, where);
  }

  env.note(format("join retry: %d points, joiner at the walker in the host's walk before any purge in %d", steps,
                  joinable));
  if (joinable == 0) env.fail("the joiner never reached the walker while the host's walk held its fill right");
}
