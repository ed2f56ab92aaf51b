// =============================================================================
// tests_review.cpp : shootdown races and bounds at the ports
// =============================================================================

#include <algorithm>

#include "tb_test.h"
#include "tb_world.h"

using namespace tb;
using model::Action;
using model::Mode;
using model::SdKind;

namespace {

constexpr uint64_t kOldBase = 0x9000'0000;
constexpr uint64_t kNewBase = 0xA000'0000;

void need_hyp(Env& env) {
  if (env.native()) env.fail("two-stage tests need the HYP build");
}

// Sv39 pages of one ASID, shared by every hart
struct Pages {
  World& world;
  int space = -1;
  uint16_t asid = 1;
  std::vector<uint64_t> pages;

  Pages(World& target, int count, uint16_t asid_value = 1, uint64_t va_base = 0x4000'0000) : world(target) {
    asid = asid_value;
    space = world.builder.new_space(Mode::Sv39);
    for (int page = 0; page < count; ++page) {
      pages.push_back(va_base + (uint64_t(page) << 12));
      world.builder.map(space, pages.back(), kOldBase + (uint64_t(page) << 12), 0, model::PTE_LEAF_RWX);
    }
    world.builder.take_journal();
    for (int hart = 0; hart < kNumHarts; ++hart) world.env.csr[hart].satp = world.builder.satp(space, asid);
  }

  // Both ports of every hart in the mask read every listed page
  void touch(uint32_t harts, const std::vector<int>& which) {
    for (int hart = 0; hart < kNumHarts; ++hart) {
      if (!(harts >> hart & 1)) continue;
      for (int page : which) {
        XlateReq req;
        req.va = pages[page] + 0x40;
        req.access = kFetch;
        world.env.core(hart, kItlb).push(req);
        req.access = kLoad;
        world.env.core(hart, kDtlb).push(req);
      }
    }
    world.drain();
  }

  std::vector<int> all() const {
    std::vector<int> which;
    for (int page = 0; page < static_cast<int>(pages.size()); ++page) which.push_back(page);
    return which;
  }

  void remap(int page, uint64_t pa) {
    world.builder.map(space, pages[page], pa, 0, model::PTE_LEAF_RWX);
    world.commit_tables();
  }
};

uint64_t completion_latency(const Shootdown& shootdown) {
  return shootdown.completion_aw_cycle - shootdown.last_payload_beat;
}

void expect_done_or_skipped(World& world, int index, int hart) {
  const Shootdown& shootdown = world.shootdowns[index];
  const unsigned status = model::status_of(shootdown.status_bytes.data(), hart);
  if (status != 1 && status != 2) {
    world.env.fail(format("request %u gives hart %d status %u, expected done (1) or skipped (2)",
                          unsigned(shootdown.seq), hart, status));
  }
  world.env.note(format("request %u: hart %d status %u", unsigned(shootdown.seq), hart, status));
}

// Sv39 guest over Sv39x4 on every hart
struct Guest {
  int g_space = -1;
  int vs_space = -1;
  uint16_t asid = 5;
  uint16_t vmid = 9;
};

Guest make_guest(World& world) {
  Guest guest;
  guest.g_space = world.builder.new_space(Mode::Sv39x4);
  guest.vs_space = world.builder.new_space(Mode::Sv39, guest.g_space, 0x1'0000'0000);
  return guest;
}

void point_guest(World& world, const Guest& guest) {
  for (int hart = 0; hart < kNumHarts; ++hart) {
    world.env.csr[hart].vsatp = world.builder.satp(guest.vs_space, guest.asid);
    world.env.csr[hart].hgatp = world.builder.hgatp(guest.g_space, guest.vmid);
  }
}

void touch_guest(World& world, const std::vector<uint64_t>& addresses) {
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (uint64_t va : addresses) {
      XlateReq req;
      req.va = va;
      req.virt = true;
      req.access = kFetch;
      world.env.core(hart, kItlb).push(req);
      req.access = kLoad;
      world.env.core(hart, kDtlb).push(req);
    }
  }
  world.drain();
}

}  // namespace

// =============================================================================
// A walk ended by a purge touches no table page afterwards
// =============================================================================

TB_TEST(review_walk_after_purge) {
  World& world = World::create(env);
  const int hart = 2 % kNumHarts;
  const uint32_t harts = world.all_harts_mask();
  const int space = world.builder.new_space(Mode::Sv39);
  for (int other = 0; other < kNumHarts; ++other) {
    env.csr[other].satp = world.builder.satp(space, 1);
    env.csr[other].adue = true;
  }
  env.axi().capture_at_issue = true;

  // Round 0 holds the non-leaf PTE read, round 1 the read of T with a leaf whose A is clear
  for (int round = 0; round < 2; ++round) {
    const uint64_t va = 0x4000'0000ull * (round + 1) + 0x3000;
    const uint64_t flags = round == 0 ? model::PTE_LEAF_RWX : (model::PTE_V | model::PTE_R | model::PTE_W | model::PTE_X);
    world.builder.map(space, va, kOldBase + 0x1000 * round, 0, flags);
    world.commit_tables();
    const uint64_t pointer = world.builder.pte_addr(space, va, 1);
    const uint64_t leaf = world.builder.pte_addr(space, va, 0);
    const uint64_t table = leaf & ~uint64_t(0xFFF);
    const uint64_t held = round == 0 ? pointer : leaf;

    env.axi().slow.clear();
    env.axi().slow.push_back({held, held + 8, 2500});
    bool held_read = false;
    uint64_t completed_at = ~uint64_t(0);
    int late_reads = 0;
    int late_atomics = 0;
    int table_writes = 0;
    env.axi().on_read_issue = [&](const ReadEvent& event) {
      held_read |= event.addr <= held && held < event.addr + 8 * event.beats;
      if (event.addr >= table && event.addr < table + 0x1000 && event.ar_cycle > completed_at) {
        ++late_reads;
        env.fail_later(format("round %d: PTE read of 0x%llx at cycle %llu, completion visible at %llu", round,
                              (unsigned long long)event.addr, (unsigned long long)event.ar_cycle,
                              (unsigned long long)completed_at));
      }
    };
    const auto scoreboard_write = env.axi().on_write;
    env.axi().on_write = [&, scoreboard_write](const WriteEvent& event) {
      if (event.addr + 16 > table && event.addr < table + 0x1000) {
        if (event.atop != 0 && event.aw_cycle > completed_at) {
          ++late_atomics;
          env.fail_later(format("round %d: AtomicCompare to 0x%llx at cycle %llu, completion visible at %llu", round,
                                (unsigned long long)event.addr, (unsigned long long)event.aw_cycle,
                                (unsigned long long)completed_at));
        }
        if (event.aw_cycle > completed_at) ++table_writes;
      }
      if (scoreboard_write) scoreboard_write(event);
    };

    // The walk holds a PTE of the path to T
    XlateReq req;
    req.va = va + 0x80;
    req.access = kLoad;
    env.core(hart, kDtlb).push(req);
    env.run_until([&] { return held_read; }, 2000, "held PTE read");
    env.axi().slow.clear();

    // Unlink T and purge the ASID everywhere
    world.builder.unmap(space, va, 1);
    world.commit_tables();
    const RingResult ring = world.ring(0, World::local_targets(harts), {World::asid_action(1)});
    if (!ring.accepted) env.fail("doorbell refused");
    world.wait_complete(ring.index);
    completed_at = world.shootdowns[ring.index].completion_cycle;
    if (env.core(hart, kDtlb).inflight() == 0) env.note(format("round %d: the walk answered before completion", round));

    // T reused as a page of leaves with A clear
    std::vector<uint64_t> written;
    for (int entry = 0; entry < 512; ++entry) {
      const uint64_t value = model::pte_make(0xC000'0000 + 0x1000 * entry, model::PTE_V | model::PTE_R | model::PTE_W | model::PTE_X);
      world.mem.write64(table + 8 * entry, value);
      written.push_back(value);
    }

    world.drain();
    world.translate(hart, kDtlb, req);
    env.run(3000);

    for (int entry = 0; entry < 512; ++entry) {
      if (world.mem.read64(table + 8 * entry) != written[entry]) {
        env.fail_later(format("round %d: PTE 0x%llx changed after completion", round,
                              (unsigned long long)(table + 8 * entry)));
        break;
      }
    }
    env.note(format("round %d: T at 0x%llx, late reads %d, late atomics %d, late writes %d", round,
                    (unsigned long long)table, late_reads, late_atomics, table_writes));
    env.axi().on_read_issue = nullptr;
    env.axi().on_write = scoreboard_write;
  }
  env.axi().capture_at_issue = false;
}

// =============================================================================
// VS-scope ADDR purge of a 2 MiB guest page held as 4 KiB pieces
// =============================================================================

TB_TEST(review_frag_addr) {
  World& world = World::create(env);
  world.track_purges();
  need_hyp(env);
  const Guest guest = make_guest(world);
  const uint64_t va = 0x4000'0000;
  const uint64_t old_gpa = 0x0800'0000;
  const uint64_t new_gpa = 0x0A00'0000;
  world.builder.map(guest.vs_space, va, old_gpa, 1, model::PTE_LEAF_RWX);
  for (uint64_t offset = 0; offset < 0x20'0000; offset += 0x1000) {
    world.builder.map(guest.g_space, old_gpa + offset, 0x9000'0000 + offset, 0, model::PTE_LEAF_RWX | model::PTE_U);
    world.builder.map(guest.g_space, new_gpa + offset, 0xB000'0000 + offset, 0, model::PTE_LEAF_RWX | model::PTE_U);
  }
  world.builder.take_journal();
  point_guest(world, guest);

  const std::vector<uint64_t> probes = {va + 0x10, va + 0x5010, va + 0x1F'F010};
  touch_guest(world, {va + 0x10, va + 0x5010});

  // New 2 MiB leaf, purged by its first page only
  world.builder.map(guest.vs_space, va, new_gpa, 1, model::PTE_LEAF_RWX);
  world.commit_tables();
  Action action = World::addr_action(va, 1);
  action.scope_vs = true;
  action.vmid = guest.vmid;
  const RingResult ring = world.ring(1, World::local_targets(world.all_harts_mask()), {action});
  if (!ring.accepted) env.fail("doorbell refused");
  world.wait_complete(ring.index);

  // Every hart, new leaf only
  const uint64_t before = world.responses_checked;
  touch_guest(world, probes);
  env.note(format("%llu responses checked after completion", (unsigned long long)(world.responses_checked - before)));
}

// =============================================================================
// Hart taken offline while its walk holds an old leaf
// =============================================================================

TB_TEST(review_offline_race) {
  World& world = World::create(env);
  const int lone = 3 % kNumHarts;
  const int initiator = 0;
  const uint32_t harts = world.all_harts_mask();
  Pages scene(world, 4);
  const int page = 1;

  // Every hart caches every page, except page P on the lone hart
  scene.touch(harts & ~(1u << lone), scene.all());
  scene.touch(1u << lone, {0, 2, 3});

  env.axi().capture_at_issue = true;
  const uint64_t leaf = world.builder.pte_addr(scene.space, scene.pages[page], 0);
  env.axi().slow.push_back({leaf, leaf + 8, 2500});
  bool leaf_read = false;
  env.axi().on_read_issue = [&](const ReadEvent& event) { leaf_read |= event.addr <= leaf && leaf < event.addr + 8 * event.beats; };
  XlateReq req;
  req.va = scene.pages[page] + 0x100;
  req.access = kLoad;
  CorePort& core = env.core(lone, kDtlb);
  const uint64_t answered = core.answered;
  core.push(req);
  env.run_until([&] { return leaf_read; }, 2000, "leaf PTE read");
  env.axi().slow.clear();
  env.axi().on_read_issue = nullptr;

  // Offline, then remap and purge on every hart from another one
  world.set_online(harts & ~(1u << lone));
  scene.remap(page, kNewBase);
  const RingResult ring = world.ring(initiator, World::local_targets(harts), {World::addr_action(scene.pages[page], 1)});
  if (!ring.accepted) env.fail("doorbell refused");
  world.wait_complete(ring.index);
  expect_done_or_skipped(world, ring.index, lone);
  if (core.answered == answered) env.note("the held load was still waiting at completion");

  // The held load is answered, and checked against the covered tables
  env.run_until([&] { return core.answered > answered; }, 10000, "held load");
  env.note(format("held load answered %s", core.last_rsp.fault ? "with a fault" : "with a translation"));
  world.set_online(harts);
  scene.touch(harts, scene.all());

  // A late second completion write fails in the scoreboard
  env.run(3000);
  env.axi().capture_at_issue = false;
}

// =============================================================================
// Single-page GPA purge on 16 harts
// =============================================================================

TB_TEST(review_gpa_single_page) {
  World& world = World::create(env);
  world.track_purges();
  need_hyp(env);
  const Guest guest = make_guest(world);
  std::vector<uint64_t> addresses;
  for (int page = 0; page < 8; ++page) {
    const uint64_t va = 0x1000 * (page + 1);
    const uint64_t gpa = 0x20'0000 + 0x1000 * page;
    world.builder.map(guest.vs_space, va, gpa, 0, model::PTE_LEAF_RWX);
    world.builder.map(guest.g_space, gpa, 0x9000'0000 + 0x1000 * page, 0, model::PTE_LEAF_RWX | model::PTE_U);
    addresses.push_back(va + 0x80);
  }
  world.builder.take_journal();
  point_guest(world, guest);
  touch_guest(world, addresses);
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = 40;

  const uint64_t gpa = 0x20'0000 + 0x1000 * 3;
  world.builder.map(guest.g_space, gpa, kNewBase + 0x3000, 0, model::PTE_LEAF_RWX | model::PTE_U);
  world.commit_tables();
  Action action;
  action.kind = static_cast<uint8_t>(SdKind::Gpa);
  action.vmid = guest.vmid;
  action.pages = 1;
  action.address = gpa;
  const RingResult ring = world.ring(5 % kNumHarts, World::local_targets(world.all_harts_mask()), {action});
  if (!ring.accepted) env.fail("doorbell refused");
  world.wait_complete(ring.index);
  const uint64_t latency = completion_latency(world.shootdowns[ring.index]);
  report_figure("review_gpa_single_page_16_harts_latency", double(latency), "cycles");

  touch_guest(world, addresses);
  if (latency > 40) {
    env.fail(format("completion write issued %llu cycles after the last payload beat, limit 40",
                    (unsigned long long)latency));
  }
}

// =============================================================================
// Eight actions while a target goes offline during dispatch
// =============================================================================

TB_TEST(review_offline_multi_action) {
  World& world = World::create(env);
  const int lone = 3 % kNumHarts;
  const uint32_t harts = world.all_harts_mask();
  Pages scene(world, 8, 4);
  env.axi().cfg.latency_min = 20;
  env.axi().cfg.latency_max = 60;

  for (int round = 0; round < 8; ++round) {
    scene.touch(harts, scene.all());
    const int page = round % 8;
    scene.remap(page, kNewBase + 0x1000 * round);

    std::vector<Action> actions;
    for (int item = 0; item < 6; ++item) actions.push_back(World::addr_action(scene.pages[(page + item) % 8], 1));
    actions.push_back(World::addr_action(0x5000'0000, 16));
    actions.push_back(World::asid_action(4));
    const RingResult ring = world.ring(round % kNumHarts, World::local_targets(harts), actions);
    if (!ring.accepted) env.fail(format("round %d: doorbell refused", round));

    // ONLINE cleared after the payload has arrived, at a varying point of dispatch
    const Shootdown& shootdown = world.shootdowns[ring.index];
    env.run_until([&] { return world.shootdowns[ring.index].payload_read; }, 2000, "payload read");
    env.run(static_cast<uint64_t>(round) * 6);
    if (shootdown.completed) env.note(format("round %d: completed before ONLINE was cleared", round));
    world.set_online(harts & ~(1u << lone));
    world.wait_complete(ring.index, 20000);
    expect_done_or_skipped(world, ring.index, lone);
    world.set_online(harts);

    // A later request to every hart completes, and nothing covered comes back
    const RingResult next = world.ring((round + 1) % kNumHarts, World::local_targets(harts), {World::addr_action(scene.pages[page], 1)});
    if (!next.accepted) env.fail(format("round %d: later doorbell refused", round));
    world.wait_complete(next.index, 20000);
  }
  scene.touch(harts, scene.all());
}

// =============================================================================
// A miss under a stream of shootdowns is answered within a bound
// =============================================================================

TB_TEST(review_starvation) {
  World& world = World::create(env);
  const uint32_t harts = world.all_harts_mask();
  const int victim = kNumHarts - 1;
  const int initiators = std::min(8, kNumHarts - 1);
  Pages scene(world, 32);
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = 40;
  scene.touch(harts, {0, 1, 2, 3, 4, 5, 6, 7, 8});
  env.watchdog = env.cycle() + 200000;

  // Each initiator keeps one single-page request in flight
  std::vector<int> last(initiators, -1);
  uint64_t rung = 0;
  auto pump = [&] {
    for (int initiator = 0; initiator < initiators; ++initiator) {
      if (last[initiator] >= 0 && !world.shootdowns[last[initiator]].completed) continue;
      const RingResult ring = world.ring(initiator, World::local_targets(harts),
                                         {World::addr_action(scene.pages[initiator], 1)});
      if (!ring.accepted) env.fail(format("doorbell of hart %d refused", initiator));
      last[initiator] = ring.index;
      ++rung;
    }
  };

  // Cold miss without the stream
  XlateReq quiet;
  quiet.va = scene.pages[31] + 0x20;
  quiet.access = kLoad;
  uint64_t quiet_latency = 0;
  world.translate(victim, kDtlb, quiet, &quiet_latency);
  report_figure("review_starvation_quiet_miss", double(quiet_latency), "cycles");

  const uint64_t bound = 2000;
  uint64_t worst = 0;
  uint64_t worst_accepted = 0;
  CorePort& core = env.core(victim, kDtlb);
  uint64_t answer_cycle = 0;
  core.on_response = [&](const Accepted&, const XlateRsp&, uint64_t cycle) { answer_cycle = cycle; };
  for (int round = 0; round < 8; ++round) {
    const uint64_t start = env.cycle();
    while (env.cycle() - start < 300) {
      pump();
      env.step();
    }

    // Cold page, unrelated to the stream
    XlateReq req;
    req.va = scene.pages[16 + round] + 0x20;
    req.access = kLoad;
    const uint64_t answered = core.answered;
    const uint64_t accepted = core.accepted;
    const uint64_t rung_before = rung;
    const uint64_t pushed = env.cycle();
    core.push(req);
    while (core.answered == answered && env.cycle() - pushed < 4 * bound) {
      pump();
      env.step();
    }
    const uint64_t waited = (core.answered == answered ? env.cycle() : answer_cycle) - pushed;
    worst = std::max(worst, waited);
    if (core.answered == answered) {
      env.fail_later(format("round %d: load of hart %d unanswered %llu cycles after it was presented (%s, %llu "
                            "requests rung meanwhile)", round, victim, (unsigned long long)waited,
                            core.accepted > accepted ? "accepted" : "never accepted",
                            (unsigned long long)(rung - rung_before)));

      // Time to the answer once the stream stops
      env.run_until([&] { return core.answered > answered; }, 20000, "starved load after the stream");
      worst = std::max(worst, answer_cycle - pushed);
      worst_accepted = std::max(worst_accepted, core.last_latency);
      break;
    }
    worst_accepted = std::max(worst_accepted, core.last_latency);
  }
  core.on_response = nullptr;
  world.wait_all_complete(60000);
  report_figure("review_starvation_worst_present_to_answer", double(worst), "cycles");
  report_figure("review_starvation_worst_accept_to_answer", double(worst_accepted), "cycles");
  report_figure("review_starvation_requests_rung", double(rung), "requests");
  if (worst > bound) {
    env.fail(format("load of hart %d answered %llu cycles after it was presented, limit %llu", victim,
                    (unsigned long long)worst, (unsigned long long)bound));
  }
}
