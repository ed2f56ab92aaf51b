// =============================================================================
// tests_sd.cpp : shootdown tests
// =============================================================================

#include <algorithm>

#include "tb_test.h"
#include "tb_traffic.h"
#include "tb_world.h"

using namespace tb;
using model::Action;
using model::Mode;
using model::SdKind;

namespace {

constexpr uint64_t kOldBase = 0x9000'0000;
constexpr uint64_t kNewBase = 0xA000'0000;

// One Sv39 space with a block of 4 KiB pages, shared by every hart
struct Scene {
  World& world;
  int space = -1;
  uint16_t asid = 1;
  std::vector<uint64_t> pages;

  Scene(World& target, int count, uint16_t asid_value = 1, uint64_t va_base = 0x4000'0000) : world(target) {
    asid = asid_value;
    space = world.builder.new_space(Mode::Sv39);
    for (int page = 0; page < count; ++page) {
      pages.push_back(va_base + (uint64_t(page) << 12));
      world.builder.map(space, pages.back(), kOldBase + (uint64_t(page) << 12), 0, model::PTE_LEAF_RWX);
    }
    world.builder.take_journal();
    for (int hart = 0; hart < kNumHarts; ++hart) world.env.csr[hart].satp = world.builder.satp(space, asid);
  }

  // Cache every page on the harts, on both ports
  void warm(uint32_t harts, int count = -1) {
    if (count < 0) count = static_cast<int>(pages.size());
    for (int hart = 0; hart < kNumHarts; ++hart) {
      if (!(harts >> hart & 1)) continue;
      for (int page = 0; page < count; ++page) {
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

  void remap(int page, uint64_t pa) {
    world.builder.map(space, pages[page], pa, 0, model::PTE_LEAF_RWX);
    world.commit_tables();
  }

  // Every page from the harts; the scoreboard refuses a covered old translation
  void probe(uint32_t harts, int count = -1) { warm(harts, count); }
};

uint64_t completion_latency(const Shootdown& shootdown) {
  return shootdown.completion_aw_cycle - shootdown.last_payload_beat;
}

}  // namespace

// =============================================================================
// Single requests
// =============================================================================

TB_TEST(sd_self_single_page) {
  World& world = World::create(env);
  world.track_purges();
  Scene scene(world, 4);
  scene.warm(1);
  scene.remap(1, kNewBase);
  const RingResult ring = world.ring(0, World::local_targets(1), {World::addr_action(scene.pages[1], 1)});
  if (!ring.accepted) env.fail("doorbell refused");
  world.wait_complete(ring.index);
  scene.probe(1);
  report_figure("sd_self_single_page_latency", double(completion_latency(world.shootdowns[ring.index])), "cycles");
}

TB_TEST(sd_all_harts) {
  World& world = World::create(env);
  Scene scene(world, 8);
  scene.warm(world.all_harts_mask());
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = 40;

  // Idle targets: the acceptance figure
  scene.remap(3, kNewBase);
  RingResult ring = world.ring(5 % kNumHarts, World::local_targets(world.all_harts_mask()), {World::addr_action(scene.pages[3], 1)});
  world.wait_complete(ring.index);
  const uint64_t idle_latency = completion_latency(world.shootdowns[ring.index]);
  report_figure("sd_single_page_16_harts_latency", double(idle_latency), "cycles");
  scene.probe(world.all_harts_mask());

  // Under full-rate traffic: measured and reported
  uint64_t issued = 0;
  start_traffic(world, scene.pages, 1.0, &issued, ~uint64_t(0));
  env.run(500);
  scene.remap(4, kNewBase + 0x4000);
  ring = world.ring(5 % kNumHarts, World::local_targets(world.all_harts_mask()), {World::addr_action(scene.pages[4], 1)});
  world.wait_complete(ring.index);
  env.run(500);
  stop_traffic(world);
  world.drain();
  report_figure("sd_single_page_16_harts_latency_under_traffic",
                double(completion_latency(world.shootdowns[ring.index])), "cycles");
  if (idle_latency > 40) {
    env.fail(format("completion write issued %llu cycles after the last payload beat, limit 40",
                    (unsigned long long)idle_latency));
  }
}

TB_TEST(sd_asid_latency) {
  World& world = World::create(env);
  world.track_purges();
  Scene scene(world, 16, 7);
  scene.warm(world.all_harts_mask());
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = 40;
  for (int page = 0; page < 16; page += 3) scene.remap(page, kNewBase + (uint64_t(page) << 12));
  const RingResult ring = world.ring(0, World::local_targets(world.all_harts_mask()), {World::asid_action(7)});
  world.wait_complete(ring.index);
  const uint64_t latency = completion_latency(world.shootdowns[ring.index]);
  report_figure("sd_asid_16_harts_latency", double(latency), "cycles");
  scene.probe(world.all_harts_mask());
  if (latency > 400) {
    env.fail(format("ASID completion write issued %llu cycles after the last payload beat, limit 400",
                    (unsigned long long)latency));
  }
}

// =============================================================================
// Action kinds and scopes
// =============================================================================

TB_TEST(sd_kinds) {
  World& world = World::create(env);
  world.track_purges();
  const bool hyp = !env.native();

  // Single stage: two ASIDs on two spaces
  Scene first(world, 8, 3);
  const int second = world.builder.new_space(Mode::Sv39);
  for (int page = 0; page < 8; ++page) {
    world.builder.map(second, first.pages[page], kOldBase + 0x100000 + (uint64_t(page) << 12), 0, model::PTE_LEAF_RWX);
  }
  world.builder.take_journal();
  for (int hart = 1; hart < kNumHarts; hart += 2) env.csr[hart].satp = world.builder.satp(second, 4);

  // Two-stage guest on hart 0 and 2 in the HYP build
  int g_space = -1;
  int vs_space = -1;
  if (hyp) {
    g_space = world.builder.new_space(Mode::Sv39x4);
    vs_space = world.builder.new_space(Mode::Sv39, g_space, 0x1'0000'0000);
    for (int page = 0; page < 8; ++page) {
      world.builder.map(vs_space, 0x1000 * (page + 1), 0x20'0000 + 0x1000 * page, 0, model::PTE_LEAF_RWX);
      world.builder.map(g_space, 0x20'0000 + 0x1000 * page, 0xB000'0000 + 0x1000 * page, 0,
                        model::PTE_LEAF_RWX | model::PTE_U);
    }
    world.builder.take_journal();
    for (int hart : {0, 2}) {
      env.csr[hart].vsatp = world.builder.satp(vs_space, 5);
      env.csr[hart].hgatp = world.builder.hgatp(g_space, 9);
    }
  }

  auto warm_all = [&] {
    first.warm(world.all_harts_mask());
    if (!hyp) return;
    for (int hart : {0, 2}) {
      for (int page = 0; page < 8; ++page) {
        XlateReq req;
        req.va = 0x1000 * (page + 1) + 0x80;
        req.virt = true;
        req.access = kLoad;
        env.core(hart, kDtlb).push(req);
        req.access = kFetch;
        env.core(hart, kItlb).push(req);
      }
    }
    world.drain();
  };

  struct Step {
    const char* name;
    Action action;
    std::function<void()> change;
  };
  std::vector<Step> steps;
  uint64_t fresh = kNewBase;
  auto remap_first = [&](int page) {
    return [&, page] {
      world.builder.map(first.space, first.pages[page], fresh, 0, model::PTE_LEAF_RWX);
      fresh += 0x1000;
      world.commit_tables();
    };
  };
  auto remap_second = [&](int page) {
    return [&, page] {
      world.builder.map(second, first.pages[page], fresh, 0, model::PTE_LEAF_RWX);
      fresh += 0x1000;
      world.commit_tables();
    };
  };

  Action action = World::addr_action(first.pages[2], 2);
  steps.push_back({"ADDR scope S", action, remap_first(2)});
  action = World::addr_action(first.pages[5], 1, true, 4);
  steps.push_back({"ADDR scope S with ASID", action, remap_second(5)});
  steps.push_back({"ASID scope S", World::asid_action(3), remap_first(6)});
  action = Action();
  action.kind = static_cast<uint8_t>(SdKind::All);
  steps.push_back({"ALL scope S", action, remap_second(1)});
  action.every = true;
  steps.push_back({"ALL every", action, remap_first(0)});
  if (hyp) {
    auto remap_guest = [&](int page) {
      return [&, page] {
        world.builder.map(g_space, 0x20'0000 + 0x1000 * page, fresh, 0, model::PTE_LEAF_RWX | model::PTE_U);
        fresh += 0x1000;
        world.commit_tables();
      };
    };
    auto remap_vs = [&](int page) {
      return [&, page] {
        world.builder.map(vs_space, 0x1000 * (page + 1), 0x20'0000 + 0x1000 * ((page + 3) % 8), 0,
                          model::PTE_LEAF_RWX);
        world.commit_tables();
      };
    };
    action = World::addr_action(0x3000, 1);
    action.scope_vs = true;
    action.vmid = 9;
    steps.push_back({"ADDR scope VS", action, remap_vs(2)});
    steps.push_back({"ASID scope VS", World::asid_action(5, true, 9), remap_vs(4)});
    action = Action();
    action.kind = static_cast<uint8_t>(SdKind::Gpa);
    action.vmid = 9;
    action.pages = 1;
    action.address = 0x20'0000 + 0x1000 * 3;
    steps.push_back({"GPA", action, remap_guest(3)});
    action.every = true;
    action.address = 0x20'0000 + 0x1000 * 5;
    steps.push_back({"GPA every VMID", action, remap_guest(5)});
    action = Action();
    action.kind = static_cast<uint8_t>(SdKind::Vmid);
    action.vmid = 9;
    steps.push_back({"VMID", action, remap_guest(6)});
    action = Action();
    action.kind = static_cast<uint8_t>(SdKind::All);
    action.scope_vs = true;
    action.vmid = 9;
    steps.push_back({"ALL scope VS", action, remap_guest(7)});
  }

  for (const Step& step : steps) {
    warm_all();
    step.change();
    const RingResult ring = world.ring(1, World::local_targets(world.all_harts_mask()), {step.action});
    if (!ring.accepted) env.fail(format("%s: doorbell refused", step.name));
    world.wait_complete(ring.index);
    warm_all();
    env.note(format("%s done", step.name));
  }
}

// =============================================================================
// Superpages
// =============================================================================

TB_TEST(sd_superpage_overlap) {
  World& world = World::create(env);
  world.track_purges();
  const int space = world.builder.new_space(Mode::Sv39);
  const uint64_t mega = 0x4000'0000;     // two 2 MiB pages
  const uint64_t giga = 0x1'0000'0000;   // one 1 GiB page
  world.builder.map(space, mega, 0xA000'0000, 1, model::PTE_LEAF_RWX);
  world.builder.map(space, mega + 0x20'0000, 0xA020'0000, 1, model::PTE_LEAF_RWX);
  world.builder.map(space, giga, 0x1'8000'0000, 2, model::PTE_LEAF_RWX);
  world.builder.take_journal();
  for (int hart = 0; hart < kNumHarts; ++hart) env.csr[hart].satp = world.builder.satp(space, 2);
  const uint32_t harts = world.all_harts_mask();

  auto touch = [&](const std::vector<uint64_t>& addresses) {
    for (int hart = 0; hart < kNumHarts; ++hart) {
      for (uint64_t va : addresses) {
        XlateReq req;
        req.va = va;
        req.access = kLoad;
        env.core(hart, kDtlb).push(req);
        req.access = kFetch;
        env.core(hart, kItlb).push(req);
      }
    }
    world.drain();
  };
  const std::vector<uint64_t> probes = {mega + 0x1000, mega + 0x1F'F000, mega + 0x20'0000, mega + 0x3F'F000,
                                        giga + 0x1000, giga + 0x2345'6000, giga + 0x3FFF'F000};

  // 4 KiB purges inside cached superpages; the software split each page first
  touch(probes);
  world.builder.map(space, mega + 0x5000, 0xB000'0000, 0, model::PTE_LEAF_RWX);
  world.builder.map(space, giga + 0x2345'6000, 0xB000'1000, 0, model::PTE_LEAF_RWX);
  world.commit_tables();
  RingResult ring = world.ring(0, World::local_targets(harts),
                               {World::addr_action(mega + 0x5000, 1), World::addr_action(giga + 0x2345'6000, 1)});
  world.wait_complete(ring.index);
  touch(probes);
  touch({mega + 0x5000, giga + 0x2345'6000});

  // A range that straddles the two 2 MiB pages
  world.builder.map(space, mega + 0x1F'F000, 0xB000'2000, 0, model::PTE_LEAF_RWX);
  world.builder.map(space, mega + 0x20'0000, 0xB000'3000, 0, model::PTE_LEAF_RWX);
  world.commit_tables();
  ring = world.ring(0, World::local_targets(harts), {World::addr_action(mega + 0x1F'F000, 2)});
  world.wait_complete(ring.index);
  touch(probes);
}

// =============================================================================
// Global mappings survive an ASID purge
// =============================================================================

TB_TEST(sd_asid_global) {
  World& world = World::create(env);
  world.track_purges();
  const int space = world.builder.new_space(Mode::Sv39);
  world.builder.map(space, 0x4000'0000, 0x9000'0000, 0, model::PTE_LEAF_RWX | model::PTE_G);
  world.builder.map(space, 0x4000'1000, 0x9000'1000, 0, model::PTE_LEAF_RWX);
  world.builder.take_journal();
  env.csr[0].satp = world.builder.satp(space, 6);
  env.csr[1].satp = env.csr[0].satp;

  for (int hart = 0; hart < 2; ++hart) {
    for (uint64_t va : {0x4000'0000ull, 0x4000'1000ull}) {
      XlateReq req;
      req.va = va;
      req.access = kLoad;
      world.translate(hart, kDtlb, req);
    }
  }
  world.builder.map(space, 0x4000'1000, 0x9100'1000, 0, model::PTE_LEAF_RWX);
  world.commit_tables();
  const RingResult ring = world.ring(0, World::local_targets(3), {World::asid_action(6)});
  world.wait_complete(ring.index);

  for (int hart = 0; hart < 2; ++hart) {
    XlateReq req;
    req.va = 0x4000'0010;
    req.access = kLoad;
    uint64_t latency = 0;
    world.translate(hart, kDtlb, req, &latency);
    if (latency != 2) env.fail(format("global entry of hart %d was purged (latency %llu)", hart,
                                      (unsigned long long)latency));
    req.va = 0x4000'1010;
    world.translate(hart, kDtlb, req);
  }
}

// =============================================================================
// Two initiators with overlapping targets
// =============================================================================

TB_TEST(sd_two_initiators) {
  World& world = World::create(env);
  Scene scene(world, 8);
  const uint32_t harts = world.all_harts_mask();
  scene.warm(harts);

  // Backpressure on every channel, and payload beats interleaved with PTE reads
  AxiConfig& axi = env.axi().cfg;
  axi.latency_min = 20;
  axi.latency_max = 90;
  axi.ar_ready = axi.aw_ready = axi.w_ready = 0.6;
  axi.r_gap = axi.b_gap = 0.3;
  axi.interleave = true;
  uint64_t issued = 0;
  start_traffic(world, scene.pages, 0.8, &issued, ~uint64_t(0));
  for (int round = 0; round < 4; ++round) {
    scene.remap(round, kNewBase + 0x1000 * round);
    scene.remap(round + 4, kNewBase + 0x1000 * (round + 4));
    const int first = round % kNumHarts;
    const int second = (round * 5 + 3) % kNumHarts;
    const uint32_t first_targets = (harts & 0x0F0F) | (1u << first);
    const uint32_t second_targets = (harts & 0x00FF) | (1u << second);
    const uint64_t spare = 0x5000'0000 + 0x10'0000 * round;
    const RingResult a = world.ring(first, World::local_targets(first_targets & harts),
                                    {World::addr_action(scene.pages[round], 1), World::addr_action(spare, 4)});
    const RingResult b = world.ring(second, World::local_targets(second_targets & harts & ~(1u << first)),
                                    {World::addr_action(spare, 2), World::addr_action(scene.pages[round + 4], 1),
                                     World::asid_action(99)});
    world.wait_complete(a.index);
    world.wait_complete(b.index);
  }
  stop_traffic(world);
  world.drain();
  scene.probe(harts);
}

// =============================================================================
// Request table full
// =============================================================================

TB_TEST(sd_table_full) {
  World& world = World::create(env);
  world.track_purges();
  Scene scene(world, 2);

  // Slow payload reads keep every slot busy
  env.axi().slow.push_back({kPayloadArea, kPayloadArea + 0x100000, 3000});
  std::vector<int> rung;
  for (int slot = 0; slot < 32; ++slot) {
    const RingResult ring = world.ring(slot % kNumHarts, World::local_targets(1), {World::addr_action(scene.pages[0], 1)});
    if (!ring.accepted) env.fail(format("doorbell %d refused", slot));
    rung.push_back(ring.index);
  }
  const RingResult refused = world.ring(1, World::local_targets(1), {World::addr_action(scene.pages[0], 1)});
  if (refused.accepted) env.fail("33rd doorbell accepted");
  if (((refused.status >> 16) & 7) != 1) env.fail(format("refusal reason %u, expected 1", (refused.status >> 16) & 7));

  env.axi().slow.clear();
  world.wait_all_complete(60000);

  // Bad arguments, with free slots
  const RingResult none = world.ring(1, World::local_targets(1), {});
  if (none.accepted) env.fail("doorbell with 0 actions accepted");
  if (kNumHarts < 16) {
    model::TargetMask mask{};
    model::set_target(mask, kNumHarts);
    const RingResult beyond = world.ring(1, mask, {World::addr_action(scene.pages[0], 1)});
    if (beyond.accepted) env.fail("doorbell naming a hart beyond NUM_HARTS accepted");
  }

  // A slot is free again
  const RingResult again = world.ring(2 % kNumHarts, World::local_targets(1), {World::addr_action(scene.pages[0], 1)});
  if (!again.accepted) env.fail("doorbell refused after the table drained");
  world.wait_complete(again.index);
}

// =============================================================================
// Malformed actions, payload and write errors
// =============================================================================

namespace {

uint64_t pop_error(World& world) {
  const ApbResult low = world.env.apb().read(kRegErrLo);
  const ApbResult high = world.env.apb().read(kRegErrHi);
  return uint64_t(high.data) << 32 | low.data;
}

void expect_log(World& world, int kind, const Shootdown& shootdown) {
  // The entry may follow the write response by a few cycles
  ApbResult status = world.env.apb().read(kRegErrStatus);
  for (int poll = 0; poll < 50 && (status.data & 0x1F) == 0; ++poll) status = world.env.apb().read(kRegErrStatus);
  if ((status.data & 0x1F) == 0) world.env.fail(format("error log empty, expected kind %d", kind));
  if (!world.env.dut().irq_o) world.env.fail("irq_o low with a non-empty error log");
  const uint64_t entry = pop_error(world);
  if (int(entry >> 60) != kind || int(entry >> 56 & 0xF) != shootdown.initiator ||
      (entry & 0xFFFF) != shootdown.seq) {
    world.env.fail(format("error log entry 0x%016llx, expected kind %d hart %d sequence %u", (unsigned long long)entry,
                          kind, shootdown.initiator, unsigned(shootdown.seq)));
  }
}

}  // namespace

TB_TEST(sd_malformed) {
  World& world = World::create(env);
  world.track_purges();
  Scene scene(world, 4);
  const uint32_t harts = world.all_harts_mask();
  std::vector<Action> bad;
  Action action = World::addr_action(scene.pages[0], 0);
  bad.push_back(action);
  action.pages = 513;
  bad.push_back(action);
  action = Action();
  action.kind = 5;
  bad.push_back(action);
  action.kind = 7;
  bad.push_back(action);
  if (env.native()) {
    action = Action();
    action.kind = static_cast<uint8_t>(SdKind::Gpa);
    action.pages = 1;
    bad.push_back(action);
    action.kind = static_cast<uint8_t>(SdKind::Vmid);
    bad.push_back(action);
    action = World::asid_action(1, true, 0);
    bad.push_back(action);
  }
  for (const Action& item : bad) {
    scene.warm(harts);
    scene.remap(1, kNewBase + env.random(0, 1000) * 0x1000);
    const RingResult ring = world.ring(2 % kNumHarts, World::local_targets(harts), {World::addr_action(scene.pages[3], 1), item});
    world.wait_complete(ring.index);
    expect_log(world, 5, world.shootdowns[ring.index]);
    scene.probe(harts);
  }
}

TB_TEST(sd_payload_error) {
  World& world = World::create(env);
  world.track_purges();
  Scene scene(world, 4);
  const uint32_t harts = world.all_harts_mask();
  scene.warm(harts);
  scene.remap(2, kNewBase);
  const RingResult ring = world.ring(3 % kNumHarts, World::local_targets(harts), {World::addr_action(scene.pages[0], 1)}, 0, true);
  world.wait_complete(ring.index);
  expect_log(world, 6, world.shootdowns[ring.index]);
  scene.probe(harts);
}

TB_TEST(sd_write_error) {
  World& world = World::create(env);
  world.track_purges();
  Scene scene(world, 4);
  const uint32_t harts = world.all_harts_mask();

  const int initiator = 4 % kNumHarts;
  for (int which = 0; which < 2; ++which) {
    const uint64_t base = world.alloc_payload();
    const uint64_t offset = which == 0 ? model::SD_STATUS_OFFSET : model::SD_RECORD_OFFSET;
    world.mem.add_error_range(base + offset, which == 0 ? 32 : 16, false, true);
    const RingResult ring = world.ring(initiator, World::local_targets(harts), {World::addr_action(scene.pages[0], 1)}, base);
    world.wait_complete(ring.index);
    env.run_until([&] { return world.shootdowns[ring.index].freed; }, 2000, "write response");
    const uint16_t seq = world.shootdowns[ring.index].seq;
    expect_log(world, 7, world.shootdowns[ring.index]);
    const ApbResult status = env.apb().read(cmd_reg(initiator, kCmdStatus));
    if (!(status.data >> 19 & 1)) env.fail("STATUS write error bit clear");
    const ApbResult werr = env.apb().read(cmd_reg(initiator, kCmdWerr));
    if ((werr.data & 0xFFFF) != seq || !(werr.data >> 16 & 1)) {
      env.fail(format("WERR reads 0x%08x, expected sequence %u and valid", werr.data, unsigned(seq)));
    }
    const ApbResult cleared = env.apb().read(cmd_reg(initiator, kCmdStatus));
    if (cleared.data >> 19 & 1) env.fail("reading WERR did not clear STATUS bit 19");
    world.mem.clear_error_ranges();
  }
}

// =============================================================================
// Offline harts
// =============================================================================

TB_TEST(sd_offline) {
  World& world = World::create(env);
  Scene scene(world, 4);
  const uint32_t harts = world.all_harts_mask();
  const int lone = kNumHarts - 1;
  scene.warm(harts);

  // The only target is offline
  world.set_online(harts & ~(1u << lone));
  RingResult ring = world.ring(0, World::local_targets(1u << lone), {World::addr_action(scene.pages[0], 1)});
  world.wait_complete(ring.index);

  // An offline hart accepts nothing; the request waits until the hart is back
  XlateReq req;
  req.va = scene.pages[0];
  req.access = kLoad;
  const uint64_t accepted = env.core(lone, kDtlb).accepted;
  env.core(lone, kDtlb).push(req);
  env.run(200);
  if (env.core(lone, kDtlb).accepted != accepted) env.fail("offline hart accepted a request");

  // Back online: empty TLBs, new tables seen
  scene.remap(0, kNewBase);
  world.set_online(harts);
  scene.probe(1u << lone);

  // A hart going offline and online while requests are in flight
  uint64_t issued = 0;
  start_traffic(world, scene.pages, 0.7, &issued, ~uint64_t(0));
  for (int round = 0; round < 6; ++round) {
    const int hart = (round * 3 + 1) % kNumHarts;
    scene.remap(round % 4, kNewBase + 0x1000 * (round + 1));
    ring = world.ring(0, World::local_targets(harts), {World::addr_action(scene.pages[round % 4], 1)});
    env.run(env.random(0, 30));
    world.set_online(harts & ~(1u << hart));
    env.run(env.random(0, 200));
    world.set_online(harts);
    world.wait_complete(ring.index);
  }
  stop_traffic(world);
  world.drain();
  scene.probe(harts);
}

// =============================================================================
// A stale fill that arrives after the ack
// =============================================================================

TB_TEST(sd_stale_fill) {
  World& world = World::create(env);
  Scene scene(world, 4);
  const int hart = 2 % kNumHarts;
  env.axi().capture_at_issue = true;

  for (int round = 0; round < 3; ++round) {
    // The walk of page P reads its leaf and gets the answer only much later
    const uint64_t leaf = world.builder.pte_addr(scene.space, scene.pages[round], 0);
    env.axi().slow.clear();
    env.axi().slow.push_back({leaf, leaf + 8, 600});
    bool leaf_read = false;
    env.axi().on_read_issue = [&](const ReadEvent& event) { leaf_read |= event.addr == leaf; };
    XlateReq req;
    req.va = scene.pages[round] + 0x100;
    req.access = kLoad;
    env.core(hart, kDtlb).push(req);
    env.run_until([&] { return leaf_read; }, 2000, "leaf PTE read");

    // Remap and shoot down while the read is in flight
    scene.remap(round, kNewBase + 0x1000 * round);
    env.axi().slow.clear();
    const RingResult ring = world.ring(0, World::local_targets(1u << hart), {World::addr_action(scene.pages[round], 1)});
    world.wait_complete(ring.index);
    if (env.core(hart, kDtlb).inflight() == 0) env.note("the walk answered before the completion");
    world.drain();
    for (int port = 0; port < 2; ++port) {
      req.access = port == kItlb ? kFetch : kLoad;
      world.translate(hart, port, req);
    }
  }
  env.axi().on_read_issue = nullptr;
}

// =============================================================================
// Throughput cost
// =============================================================================

namespace {

uint64_t throughput_run(World& world, Scene& scene, uint64_t cycles, bool shoot) {
  Env& env = world.env;
  uint64_t issued = 0;
  const uint64_t before = env.total_answered();
  start_traffic(world, scene.pages, 1.0, &issued, ~uint64_t(0));
  const uint64_t start = env.cycle();
  uint64_t next = start + 1000;
  int round = 0;
  while (env.cycle() - start < cycles) {
    if (shoot && env.cycle() >= next) {
      next += 2000;
      const int page = round % static_cast<int>(scene.pages.size());
      scene.remap(page, kNewBase + 0x1000 * round++);
      world.ring(0, World::local_targets(world.all_harts_mask()), {World::addr_action(scene.pages[page], 1)});
    }
    env.step();
  }
  const uint64_t answered = env.total_answered() - before;
  stop_traffic(world);
  world.drain();
  world.wait_all_complete();
  return answered;
}

}  // namespace

TB_TEST(sd_throughput) {
  World& world = World::create(env);
  Scene scene(world, 16);
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = 40;
  scene.warm(world.all_harts_mask());
  const uint64_t cycles = 12000;
  env.watchdog = env.cycle() + 100000;
  const uint64_t base = throughput_run(world, scene, cycles, false);
  const uint64_t with = throughput_run(world, scene, cycles, true);
  const double loss = 100.0 * (double(base) - double(with)) / double(base);
  report_figure("translations_without_shootdowns", double(base), "responses");
  report_figure("translations_with_shootdowns", double(with), "responses");
  report_figure("shootdown_throughput_cost", loss, "percent");
  if (loss > 3.0) env.fail(format("shootdowns cost %.2f%% of translation throughput, limit 3%%", loss));
}

// =============================================================================
// Remote targets time out while the link is not built
// =============================================================================

TB_TEST(sd_remote_timeout) {
  World& world = World::create(env);
  world.track_purges();
  Scene scene(world, 4);
  const uint32_t harts = world.all_harts_mask();
  scene.warm(harts);
  if (env.apb().write(kRegSdTimeout, 3000).error) env.fail("SD_TIMEOUT write refused");

  // Local harts and harts of clusters 1 and 7
  model::TargetMask targets = World::local_targets(harts);
  model::set_target(targets, 16 + 2);
  model::set_target(targets, 16 * 7 + 15);
  scene.remap(1, kNewBase);
  const RingResult ring = world.ring(1 % kNumHarts, targets, {World::addr_action(scene.pages[1], 1)});
  world.wait_complete(ring.index, 20000);
  const uint64_t waited = completion_latency(world.shootdowns[ring.index]);
  report_figure("sd_timeout_3000_completion_after_payload", double(waited), "cycles");
  if (waited < 3000) env.fail(format("timed out %llu cycles after the payload, before SD_TIMEOUT", (unsigned long long)waited));
  expect_log(world, 4, world.shootdowns[ring.index]);
  scene.probe(harts);

  // A later request is not held up
  const RingResult next = world.ring(0, World::local_targets(harts), {World::addr_action(scene.pages[2], 1)});
  world.wait_complete(next.index, 5000);
}
