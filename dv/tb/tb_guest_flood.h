// =============================================================================
// tb_guest_flood.h : walker-bound two-stage guest traffic
// =============================================================================

#pragma once

#include <cstdint>

#include "tb_world.h"

namespace tb {

// Two-stage misses on every hart over more pages than a slice holds
struct GuestFlood {
  World& world;
  int g_space = -1;
  int vs_space = -1;
  uint16_t asid = 5;
  uint16_t vmid = 9;
  int pages = 8192;
  uint64_t spare_gpa = 0x1800'0000;
  int spare_used = 0;

  static constexpr uint64_t kVaBase    = 0x10'0000'0000;
  static constexpr uint64_t kGpaBase   = 0x1000'0000;
  static constexpr uint64_t kFloodOld  = 0x9000'0000;
  static constexpr uint64_t kFloodNew  = 0xA000'0000;
  static constexpr uint64_t kFloodPage = 0x1000;

  explicit GuestFlood(World& target) : world(target) {
    model::PtBuilder& builder = world.builder;
    g_space = builder.new_space(model::Mode::Sv39x4);
    vs_space = builder.new_space(model::Mode::Sv39, g_space, 0x2'0000'0000);
    for (int page = 0; page < pages; ++page) {
      builder.map(vs_space, kVaBase + page * kFloodPage, kGpaBase + page * kFloodPage, 0, model::PTE_LEAF_RWX);
      builder.map(g_space, kGpaBase + page * kFloodPage, kFloodOld + page * kFloodPage, 0,
                  model::PTE_LEAF_RWX | model::PTE_U);
    }
    for (int page = 0; page < 256; ++page) {
      builder.map(g_space, spare_gpa + page * kFloodPage, kFloodNew + page * kFloodPage, 0,
                  model::PTE_LEAF_RWX | model::PTE_U);
    }
    builder.take_journal();
    for (int hart = 0; hart < kNumHarts; ++hart) {
      world.env.csr[hart].vsatp = builder.satp(vs_space, asid);
      world.env.csr[hart].hgatp = builder.hgatp(g_space, vmid);
    }
  }

  // Full rate over more pages than an L2 slice holds
  void start() {
    Env& env = world.env;
    for (int hart = 0; hart < kNumHarts; ++hart) {
      for (int port = 0; port < 2; ++port) {
        CorePort& core = env.core(hart, port);
        core.rate = 1.0;
        core.source = [&env, this, port](XlateReq& req) {
          req = XlateReq{};
          req.virt = true;
          req.va = kVaBase + env.random(0, pages - 1) * kFloodPage + (env.random(0, 511) << 3);
          req.access = port == kItlb ? kFetch : kLoad;
          return true;
        };
      }
    }
  }

  void stop() {
    for (int hart = 0; hart < kNumHarts; ++hart) {
      world.env.core(hart, kItlb).source = nullptr;
      world.env.core(hart, kDtlb).source = nullptr;
    }
  }

  // One page moves to a spare guest page, purged on every hart
  void shoot(int round) {
    const uint64_t va = kVaBase + ((uint64_t(round) * 977) % pages) * kFloodPage;
    world.builder.map(vs_space, va, spare_gpa + (spare_used++ % 256) * kFloodPage, 0, model::PTE_LEAF_RWX);
    world.commit_tables();
    model::Action action = World::addr_action(va, 1);
    action.scope_vs = true;
    action.vmid = vmid;
    const RingResult ring = world.ring(round % kNumHarts, World::local_targets(world.all_harts_mask()), {action});
    if (!ring.accepted) world.env.fail(format("doorbell %d refused", round));
  }
};

}  // namespace tb
