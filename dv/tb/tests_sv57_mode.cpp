// =============================================================================
// tests_sv57_mode.cpp : mode changes to and from Sv57 and Sv57x4
// =============================================================================

#include <string>
#include <vector>

#include "tb_access.h"
#include "tb_test.h"
#include "tb_world.h"

using namespace tb;
using model::Action;
using model::Mode;
using model::SdKind;

namespace tb {
bool need_sv57(World& world);
void watch_sv57_points(World& world);
}  // namespace tb

namespace {

constexpr uint64_t kGiga        = uint64_t(1) << 30;
constexpr uint64_t kTera        = uint64_t(1) << 39;   // 512 GiB
constexpr uint64_t kHuge        = uint64_t(1) << 48;   // 256 TiB
constexpr uint64_t kFirstFlags  = model::PTE_LEAF_RWX;
constexpr uint64_t kGuestFlags  = model::PTE_LEAF_RWX | model::PTE_U;
constexpr uint64_t kCleanFlags  = model::PTE_V | model::PTE_R | model::PTE_W | model::PTE_X | model::PTE_A;
constexpr int      kTrafficHart = 1;

void need_hyp(Env& env) {
  if (env.native()) env.fail("two-stage tests need the HYP build");
}

// One address and the physical address that each of two contexts gives it
struct Target {
  uint64_t va = 0;
  bool     virt = false;
  uint64_t before = 0;
  uint64_t after = 0;
};

XlateReq request_of(const Target& target, int access) {
  XlateReq req;
  req.va = target.va;
  req.virt = target.virt;
  req.access = access;
  return req;
}

// Every hart from kTrafficHart on draws loads and fetches of the targets
void start_traffic(World& world, const std::vector<Target>& targets, double rate) {
  Env& env = world.env;
  for (int hart = kTrafficHart; hart < kNumHarts; ++hart) {
    for (int port = 0; port < 2; ++port) {
      CorePort& core = env.core(hart, port);
      core.rate = rate;
      core.source = [&env, &targets, port](XlateReq& req) {
        req = request_of(targets[env.random(0, targets.size() - 1)], port == kItlb ? kFetch : kLoad);
        req.va += env.random(0, 63) * 8;
        return true;
      };
    }
  }
}

void stop_traffic(World& world) {
  for (int hart = 0; hart < kNumHarts; ++hart) {
    world.env.core(hart, kItlb).source = nullptr;
    world.env.core(hart, kDtlb).source = nullptr;
  }
  world.drain();
}

void warm(World& world, const std::vector<Target>& targets) {
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (const Target& target : targets) {
      world.env.core(hart, kItlb).push(request_of(target, kFetch));
      world.env.core(hart, kDtlb).push(request_of(target, kLoad));
    }
  }
  world.drain();
}

// Once the owed shootdown has completed only the new translation is given
void expect_after(World& world, const std::vector<Target>& targets, const std::string& what) {
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (const Target& target : targets) {
      for (int port = 0; port < 2; ++port) {
        const XlateRsp rsp = world.translate(hart, port, request_of(target, port == kItlb ? kFetch : kLoad));
        if (rsp.fault || rsp.pa != target.after) {
          world.env.fail(format("%s: hart %d %s address 0x%llx gave fault %d cause %d address 0x%llx, expected 0x%llx",
                                what.c_str(), hart, port == kItlb ? "ITLB" : "DTLB", (unsigned long long)target.va,
                                rsp.fault, rsp.cause, (unsigned long long)rsp.pa, (unsigned long long)target.after));
        }
      }
    }
  }
}

// Hart 0 asks for a page cached under the earlier mode before the shootdown.
// Either answer is allowed and the scoreboard checks it. The point counts an
// answer of the earlier mode.
void probe_earlier(World& world, const Target& target, const char* what) {
  const XlateRsp rsp = world.translate(0, kDtlb, request_of(target, kLoad));
  if (!rsp.fault && rsp.pa == target.before) {
    cover("mode_change_earlier_entry_hit");
    world.env.note(format("%s: an entry of the earlier mode answered 0x%llx", what, (unsigned long long)target.va));
  }
}

// The owed shootdown, rung from hart 0 to every hart with traffic running
void owed_shootdown(World& world, const Action& action, const char* what) {
  const RingResult ring = world.ring(0, World::local_targets(world.all_harts_mask()), {action});
  if (!ring.accepted) world.env.fail(format("%s: doorbell refused", what));
  world.wait_complete(ring.index);
}

void slow_memory(Env& env) {
  env.axi().cfg.latency_min = 60;
  env.axi().cfg.latency_max = 160;
}

}  // namespace

// =============================================================================
// vsatp between Bare and Sv57 without a fence
// =============================================================================

// The same address is a guest physical page under Bare and a guest virtual
// page under Sv57, so an entry of one mode answering the other shows as a
// wrong address. Requests stay in flight across most of the changes.
TB_TEST(sv57_mode_vsatp_bare) {
  World& world = World::create(env);
  need_hyp(env);
  need_sv57(world);
  watch_sv57_points(world);
  model::PtBuilder& builder = world.builder;
  const int g_space = builder.new_space(Mode::Sv57x4);
  const int vs_space = builder.new_space(Mode::Sv57, g_space, 0x1'0000'0000);

  std::vector<Target> targets;
  for (int page = 0; page < 4; ++page) {
    const uint64_t address = 0x20'0000 + 0x1000 * page;
    builder.map(g_space, address, 0x9000'0000 + 0x1000 * page, 0, kGuestFlags);
    builder.map(g_space, 0x30'0000 + 0x1000 * page, 0xA000'0000 + 0x1000 * page, 0, kGuestFlags);
    builder.map(vs_space, address, 0x30'0000 + 0x1000 * page, 0, kFirstFlags);
    targets.push_back(Target{address + 0x30, true, 0x9000'0030 + 0x1000 * page, 0xA000'0030 + 0x1000 * page});
  }
  builder.map(g_space, kHuge, 2 * kHuge, 4, kGuestFlags);
  builder.map(g_space, 2 * kHuge, 3 * kHuge, 4, kGuestFlags);
  builder.map(vs_space, kHuge, 2 * kHuge, 4, kFirstFlags);
  targets.push_back(Target{kHuge + 5 * kGiga + 0x48, true, 2 * kHuge + 5 * kGiga + 0x48, 3 * kHuge + 5 * kGiga + 0x48});
  builder.take_journal();
  const uint64_t paged = builder.satp(vs_space, 2);
  const uint64_t bare = paged & ~(uint64_t(0xF) << 60);
  for (int hart = 0; hart < kNumHarts; ++hart) env.csr[hart].hgatp = builder.hgatp(g_space, 5);
  slow_memory(env);

  // Every answer against the mode it was asked under
  std::vector<Target>* expected = &targets;
  auto expect_own = [&env, expected](const Accepted& record, const XlateRsp& rsp, uint64_t) {
    for (const Target& target : *expected) {
      if ((record.req.va & ~uint64_t(0xFFF)) != (target.va & ~uint64_t(0xFFF))) continue;
      const bool is_bare = (record.csr.vsatp >> 60) == 0;
      const uint64_t pa = (is_bare ? target.before : target.after) + (record.req.va & 0xFFF) - (target.va & 0xFFF);
      if (rsp.fault || rsp.pa != pa) {
        env.fail(format("hart %d address 0x%llx under vsatp %s gave fault %d address 0x%llx, expected 0x%llx",
                        record.hart, (unsigned long long)record.req.va, is_bare ? "Bare" : "Sv57", rsp.fault,
                        (unsigned long long)rsp.pa, (unsigned long long)pa));
      }
    }
  };
  for (int hart = 0; hart < kNumHarts; ++hart) {
    env.core(hart, kItlb).on_response = expect_own;
    env.core(hart, kDtlb).on_response = expect_own;
  }

  // Alternate, each mode warm before the change
  for (int round = 0; round < 6; ++round) {
    const bool to_paged = round % 2 == 1;
    for (int hart = 0; hart < kNumHarts; ++hart) env.csr[hart].vsatp = to_paged ? paged : bare;
    warm(world, targets);
    if (round > 0) cover(to_paged ? "mode_change_vsatp_bare_to_sv57" : "mode_change_vsatp_sv57_to_bare");
  }

  // Changes while requests are in flight, at random cycles
  start_traffic(world, targets, 0.5);
  for (int round = 0; round < 24; ++round) {
    env.run(env.random(1, 120));
    const int hart = static_cast<int>(env.random(0, kNumHarts - 1));
    env.csr[hart].vsatp = env.csr[hart].vsatp == bare ? paged : bare;
  }
  stop_traffic(world);
  for (int hart = 0; hart < kNumHarts; ++hart) {
    env.core(hart, kItlb).on_response = nullptr;
    env.core(hart, kDtlb).on_response = nullptr;
  }
}

// =============================================================================
// satp from Sv48 to Sv57 under one ASID
// =============================================================================

// The hart takes Sv57 tables under the ASID its Sv48 tables used, with misses
// in flight, then rings the ASID action it owes. A later round goes from
// Sv39 through Bare to Sv57 under another ASID, which owes one too.
TB_TEST(sv57_mode_satp) {
  World& world = World::create(env);
  need_sv57(world);
  watch_sv57_points(world);
  model::PtBuilder& builder = world.builder;
  const uint16_t asid = 5;
  slow_memory(env);

  const int sv48 = builder.new_space(Mode::Sv48);
  const int sv57 = builder.new_space(Mode::Sv57);
  std::vector<Target> targets;
  for (int page = 0; page < 6; ++page) {
    const uint64_t va = 0x4000'0000 + 0x1000 * page;
    builder.map(sv48, va, 0x9000'0000 + 0x1000 * page, 0, kFirstFlags);
    builder.map(sv57, va, 0xA000'0000 + 0x1000 * page, 0, kFirstFlags);
    targets.push_back(Target{va + 0x18, false, 0x9000'0018 + 0x1000 * page, 0xA000'0018 + 0x1000 * page});
  }
  builder.map(sv48, 2 * kTera, 4 * kTera, 3, kFirstFlags);
  builder.map(sv57, 2 * kTera, 6 * kTera, 3, kFirstFlags);
  targets.push_back(Target{2 * kTera + 3 * kGiga + 0x28, false, 4 * kTera + 3 * kGiga + 0x28, 6 * kTera + 3 * kGiga + 0x28});

  // A clean Sv48 page, and an address beyond the Sv48 range
  const uint64_t clean = 0x4001'0000;
  builder.map(sv48, clean, 0x9001'0000, 0, kCleanFlags);
  builder.map(sv57, clean, 0xA001'0000, 0, kFirstFlags);
  const uint64_t wide = kHuge + 0x4000'0000;
  builder.map(sv57, wide, 0xA100'0000, 0, kFirstFlags);
  builder.take_journal();

  const uint64_t old_satp = builder.satp(sv48, asid);
  const uint64_t new_satp = builder.satp(sv57, asid);
  for (int hart = 0; hart < kNumHarts; ++hart) env.csr[hart].satp = old_satp;
  warm(world, targets);
  world.translate(0, kDtlb, request_of(Target{clean, false, 0, 0}, kLoad));

  // The change with walks in flight on the other harts
  start_traffic(world, targets, 0.4);
  env.run(300);
  world.model->note_context_reuse(model::Register::Satp, old_satp, new_satp);
  for (int hart = 0; hart < kNumHarts; ++hart) env.csr[hart].satp = new_satp;
  env.run(kContextDelay + 1);
  probe_earlier(world, targets[0], "satp Sv48 to Sv57");
  world.translate(0, kDtlb, request_of(Target{clean, false, 0, 0}, kStore));
  world.translate(0, kDtlb, request_of(Target{wide, false, 0, 0}, kLoad));
  env.run(200);
  owed_shootdown(world, World::asid_action(asid), "satp Sv48 to Sv57");
  stop_traffic(world);
  targets.push_back(Target{clean + 0x10, false, 0x9001'0010, 0xA001'0010});
  targets.push_back(Target{wide + 0x20, false, 0, 0xA100'0020});
  expect_after(world, targets, "satp Sv48 to Sv57");
  cover("mode_change_satp_sv48_to_sv57");

  // Sv39, then Bare, then Sv57 under ASID 7
  const uint16_t second = 7;
  const int sv39 = builder.new_space(Mode::Sv39);
  const int later = builder.new_space(Mode::Sv57);
  std::vector<Target> moved;
  for (int page = 0; page < 4; ++page) {
    const uint64_t va = 0x5000'0000 + 0x1000 * page;
    builder.map(sv39, va, 0x9800'0000 + 0x1000 * page, 0, kFirstFlags);
    builder.map(later, va, 0xA800'0000 + 0x1000 * page, 0, kFirstFlags);
    moved.push_back(Target{va + 0x8, false, 0x9800'0008 + 0x1000 * page, 0xA800'0008 + 0x1000 * page});
  }
  builder.take_journal();
  const uint64_t sv39_satp = builder.satp(sv39, second);
  const uint64_t sv57_satp = builder.satp(later, second);
  for (int hart = 0; hart < kNumHarts; ++hart) env.csr[hart].satp = sv39_satp;
  warm(world, moved);
  for (int hart = 0; hart < kNumHarts; ++hart) env.csr[hart].satp = uint64_t(second) << 44;
  warm(world, moved);
  world.model->note_context_reuse(model::Register::Satp, sv39_satp, sv57_satp);
  for (int hart = 0; hart < kNumHarts; ++hart) env.csr[hart].satp = sv57_satp;
  start_traffic(world, moved, 0.4);
  env.run(kContextDelay + 1);
  probe_earlier(world, moved[1], "satp Sv39 to Bare to Sv57");
  env.run(200);
  owed_shootdown(world, World::asid_action(second), "satp Sv39 to Bare to Sv57");
  stop_traffic(world);
  expect_after(world, moved, "satp Sv39 to Bare to Sv57");
}

// =============================================================================
// hgatp from Sv48x4 to Sv57x4, then vsatp from Sv48 to Sv57
// =============================================================================

// The guest moves to Sv57x4 tables under its VMID, with copies of its Sv48
// VS-stage tables at the same guest physical addresses, and rings the VMID
// action it owes. Then its VS-stage takes Sv57 tables under the same ASID
// and rings the ASID action in scope VS.
TB_TEST(sv57_mode_hgatp) {
  World& world = World::create(env);
  need_hyp(env);
  need_sv57(world);
  watch_sv57_points(world);
  model::PtBuilder& builder = world.builder;
  const uint16_t vmid = 3;
  const uint16_t asid = 4;
  slow_memory(env);

  // Sixteen harts of one guest walk with walk caches of their own
  env.watchdog = env.cycle() + 400000;

  const int g48 = builder.new_space(Mode::Sv48x4);
  const int vs48 = builder.new_space(Mode::Sv48, g48, 0x1'0000'0000);
  std::vector<Target> targets;
  for (int page = 0; page < 6; ++page) {
    const uint64_t va = 0x4000'0000 + 0x1000 * page;
    builder.map(vs48, va, 0x6000'0000 + 0x1000 * page, 0, kFirstFlags);
    builder.map(g48, 0x6000'0000 + 0x1000 * page, 0x9000'0000 + 0x1000 * page, 0, kGuestFlags);
    targets.push_back(Target{va + 0x18, true, 0x9000'0018 + 0x1000 * page, 0xA000'0018 + 0x1000 * page});
  }
  builder.map(vs48, 0x4010'0000, 2 * kTera + 0x1000, 0, kFirstFlags);
  builder.map(g48, 2 * kTera, 4 * kTera, 3, kGuestFlags);
  targets.push_back(Target{0x4010'0040, true, 4 * kTera + 0x1040, 6 * kTera + 0x1040});

  // A guest physical address beyond Sv48x4, which faults until the change
  const uint64_t wide_gpa = uint64_t(1) << 52;
  builder.map(vs48, 0x4020'0000, wide_gpa, 0, kFirstFlags);
  builder.take_journal();
  const uint64_t vsatp = builder.satp(vs48, asid);
  const uint64_t old_hgatp = builder.hgatp(g48, vmid);
  for (int hart = 0; hart < kNumHarts; ++hart) {
    env.csr[hart].vsatp = vsatp;
    env.csr[hart].hgatp = old_hgatp;
  }
  warm(world, targets);

  // The Sv57x4 tables: the VS-stage copied, every guest page on a new frame
  const int g57 = builder.new_space(Mode::Sv57x4);
  const int vs_copy = builder.copy_guest_space(vs48, g57);
  for (int page = 0; page < 6; ++page) {
    builder.map(g57, 0x6000'0000 + 0x1000 * page, 0xA000'0000 + 0x1000 * page, 0, kGuestFlags);
  }
  builder.map(g57, 2 * kTera, 6 * kTera, 3, kGuestFlags);
  builder.map(g57, wide_gpa, 0xA100'0000, 0, kGuestFlags);
  builder.take_journal();
  const uint64_t new_hgatp = builder.hgatp(g57, vmid);
  const uint64_t copied_vsatp = builder.satp(vs_copy, asid);
  if (copied_vsatp != vsatp) env.fail("the copied VS-stage tables have another root");

  start_traffic(world, targets, 0.4);
  env.run(300);
  world.model->note_context_reuse(model::Register::Hgatp, old_hgatp, new_hgatp);
  for (int hart = 0; hart < kNumHarts; ++hart) env.csr[hart].hgatp = new_hgatp;
  env.run(kContextDelay + 1);
  probe_earlier(world, targets[0], "hgatp Sv48x4 to Sv57x4");
  world.translate(0, kDtlb, request_of(Target{0x4020'0010, true, 0, 0}, kLoad));
  env.run(200);
  Action vmid_action;
  vmid_action.kind = static_cast<uint8_t>(SdKind::Vmid);
  vmid_action.vmid = vmid;
  owed_shootdown(world, vmid_action, "hgatp Sv48x4 to Sv57x4");
  stop_traffic(world);
  targets.push_back(Target{0x4020'0010, true, 0, 0xA100'0010});
  expect_after(world, targets, "hgatp Sv48x4 to Sv57x4");
  cover("mode_change_hgatp_sv48x4_to_sv57x4");

  // vsatp from Sv48 to Sv57 under the same ASID and VMID
  const int vs57 = builder.new_space(Mode::Sv57, g57, 0x2'0000'0000);
  std::vector<Target> guest_pages;
  for (int page = 0; page < 6; ++page) {
    const uint64_t va = 0x4000'0000 + 0x1000 * page;
    builder.map(vs57, va, 0x6000'0000 + 0x1000 * ((page + 2) % 6), 0, kFirstFlags);
    guest_pages.push_back(Target{va + 0x18, true, 0xA000'0018 + 0x1000 * page, 0xA000'0018 + 0x1000 * ((page + 2) % 6)});
  }
  builder.map(vs57, kHuge, 0, 4, kFirstFlags);
  guest_pages.push_back(Target{kHuge + 0x6000'0020, true, 0, 0xA000'0020});
  builder.take_journal();
  const uint64_t new_vsatp = builder.satp(vs57, asid);
  warm(world, std::vector<Target>(guest_pages.begin(), guest_pages.begin() + 6));
  start_traffic(world, guest_pages, 0.4);
  env.run(300);
  world.model->note_context_reuse(model::Register::Vsatp, vsatp, new_vsatp, vmid);
  for (int hart = 0; hart < kNumHarts; ++hart) env.csr[hart].vsatp = new_vsatp;
  env.run(kContextDelay + 1);
  probe_earlier(world, guest_pages[1], "vsatp Sv48 to Sv57");
  env.run(200);
  owed_shootdown(world, World::asid_action(asid, true, vmid), "vsatp Sv48 to Sv57");
  stop_traffic(world);
  expect_after(world, guest_pages, "vsatp Sv48 to Sv57");
  cover("mode_change_vsatp_sv48_to_sv57");
}
