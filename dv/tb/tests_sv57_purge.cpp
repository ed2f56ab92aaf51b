// =============================================================================
// tests_sv57_purge.cpp : shootdown corners of Sv57 and Sv57x4 pages
// =============================================================================

#include <functional>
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

constexpr uint64_t kGiga       = uint64_t(1) << 30;
constexpr uint64_t kTera       = uint64_t(1) << 39;   // 512 GiB
constexpr uint64_t kHuge       = uint64_t(1) << 48;   // 256 TiB
constexpr uint64_t kFirstFlags = model::PTE_LEAF_RWX;
constexpr uint64_t kGuestFlags = model::PTE_LEAF_RWX | model::PTE_U;
constexpr uint64_t kTopPage    = 0xFFFF'FFFF'FFFF'F000;

// A page as the hart sees it, from its first address to the physical address
// that both stages give together
struct Mapping {
  uint64_t va = 0;
  uint64_t pa = 0;
  bool     virt = false;
};

struct Probe {
  int      mapping = 0;
  uint64_t offset = 0;
};

// Mappings and probes of one test, checked from every hart
struct Pages {
  World& world;
  std::vector<Mapping> mappings;
  uint32_t harts = 0;

  explicit Pages(World& target) : world(target), harts(target.all_harts_mask()) {}

  int add(uint64_t va, uint64_t pa, bool virt = false) {
    mappings.push_back(Mapping{va, pa, virt});
    return static_cast<int>(mappings.size() - 1);
  }

  XlateReq request(const Probe& probe, int access) const {
    XlateReq req;
    req.va = mappings[probe.mapping].va + probe.offset;
    req.virt = mappings[probe.mapping].virt;
    req.access = access;
    return req;
  }

  void touch(const std::vector<Probe>& probes) {
    for (int hart = 0; hart < kNumHarts; ++hart) {
      if (!(harts >> hart & 1)) continue;
      for (const Probe& probe : probes) {
        world.env.core(hart, kItlb).push(request(probe, kFetch));
        world.env.core(hart, kDtlb).push(request(probe, kLoad));
      }
    }
    world.drain();
  }

  // The completion record is visible, so every probe gives its current page
  void expect(const std::vector<Probe>& probes, const std::string& what) {
    for (int hart = 0; hart < kNumHarts; ++hart) {
      if (!(harts >> hart & 1)) continue;
      for (const Probe& probe : probes) {
        for (int port = 0; port < 2; ++port) {
          const XlateReq req = request(probe, port == kItlb ? kFetch : kLoad);
          const XlateRsp rsp = world.translate(hart, port, req);
          const uint64_t pa = mappings[probe.mapping].pa + probe.offset;
          if (rsp.fault || rsp.pa != pa) {
            world.env.fail(format("%s: hart %d %s address 0x%llx gave fault %d cause %d address 0x%llx, expected "
                                  "0x%llx",
                                  what.c_str(), hart, port == kItlb ? "ITLB" : "DTLB", (unsigned long long)req.va,
                                  rsp.fault, rsp.cause, (unsigned long long)rsp.pa, (unsigned long long)pa));
          }
        }
      }
    }
  }

  // Rings one request to every hart and waits for its completion record,
  // leaving the purge counts to the caller
  void shoot(const std::vector<Action>& actions, const std::string& what) {
    world.commit_tables();
    const RingResult ring = world.ring(0, World::local_targets(harts), actions);
    if (!ring.accepted) world.env.fail(what + ": doorbell refused");
    world.env.run_until([&] { return world.shootdowns[ring.index].completed; }, 50000, "shootdown completion");
  }

  void set_guest(uint64_t vsatp, uint64_t hgatp) {
    for (int hart = 0; hart < kNumHarts; ++hart) {
      world.env.csr[hart].vsatp = vsatp;
      world.env.csr[hart].hgatp = hgatp;
    }
    world.env.run(kContextDelay + 1);
  }

  void set_satp(uint64_t satp) {
    for (int hart = 0; hart < kNumHarts; ++hart) world.env.csr[hart].satp = satp;
    world.env.run(kContextDelay + 1);
  }
};

Action scoped(Action action, uint16_t vmid) {
  action.scope_vs = true;
  action.vmid = vmid;
  return action;
}

Action gpa_action(uint64_t gpa, unsigned pages, uint16_t vmid, bool every = false) {
  Action action;
  action.kind = static_cast<uint8_t>(SdKind::Gpa);
  action.address = gpa;
  action.pages = static_cast<uint16_t>(pages);
  action.vmid = vmid;
  action.every = every;
  return action;
}

Action vmid_action(uint16_t vmid) {
  Action action;
  action.kind = static_cast<uint8_t>(SdKind::Vmid);
  action.vmid = vmid;
  return action;
}

void need_hyp(Env& env) {
  if (env.native()) env.fail("two-stage tests need the HYP build");
}

// A count mismatch is recorded and the test goes on, so that the translations
// of the later steps are still checked
void check_counts(World& world) {
  try {
    world.check_purge_counts();
  } catch (const TestFailure& failure) {
    world.env.fail_later(failure.what());
  }
}

}  // namespace

// =============================================================================
// One page inside a 256 TiB and a 512 GiB entry
// =============================================================================

// Each leaf is remapped as a whole and purged by one 4 KiB action inside it,
// away from every probe, so that each probe shows whether the whole entry
// went. The probes of the large pages lie in distinct L2 sets.
TB_TEST(sv57_purge_4k_in_superpage) {
  World& world = World::create(env);
  const bool hyp = need_sv57(world);
  watch_sv57_points(world);
  world.track_purges();
  model::PtBuilder& builder = world.builder;
  Pages pages(world);

  const int space = builder.new_space(Mode::Sv57);
  builder.map(space, kHuge, 2 * kHuge, 4, kFirstFlags);
  builder.map(space, 2 * kTera, 4 * kTera, 3, kFirstFlags);
  const int huge = pages.add(kHuge, 2 * kHuge);
  const int tera = pages.add(2 * kTera, 4 * kTera);
  const std::vector<Probe> huge_probes = {{huge, kGiga + 0x3000}, {huge, 7 * kGiga + 0x5'5000}, {huge, kHuge - 0x1000}};
  const std::vector<Probe> tera_probes = {{tera, 2 * kGiga + 0x1000}, {tera, 9 * kGiga + 0x2000},
                                          {tera, 300 * kGiga + 0x7000}};

  // Two-stage: a 256 TiB guest page over a 256 TiB G-stage page, and one over
  // 1 GiB G-stage pages, which leaves 1 GiB fragments
  const uint16_t vmid = 4;
  int guest_huge = -1;
  int guest_frag = -1;
  int vs_space = -1;
  std::vector<Probe> guest_probes;
  if (hyp) {
    const int g_space = builder.new_space(Mode::Sv57x4);
    vs_space = builder.new_space(Mode::Sv57, g_space, 0x1'0000'0000);
    builder.map(g_space, kHuge, 3 * kHuge, 4, kGuestFlags);
    builder.map(g_space, 2 * kHuge, 5 * kHuge, 4, kGuestFlags);
    builder.map(g_space, 3 * kHuge + 16 * kGiga, 0x40'0000'0000, 2, kGuestFlags);
    builder.map(g_space, 3 * kHuge + 17 * kGiga, 0x40'4000'0000, 2, kGuestFlags);
    builder.map(vs_space, kHuge, kHuge, 4, kFirstFlags);
    builder.map(vs_space, 2 * kHuge, 3 * kHuge, 4, kFirstFlags);
    guest_huge = pages.add(kHuge, 3 * kHuge, true);
    guest_frag = pages.add(2 * kHuge, 0x40'0000'0000 - 16 * kGiga, true);
    guest_probes = {{guest_huge, 3 * kGiga + 0x4000}, {guest_huge, 12 * kGiga + 0x8000},
                    {guest_frag, 16 * kGiga + 0x9000}, {guest_frag, 17 * kGiga + 0xA000}};
    pages.set_guest(builder.satp(vs_space, 5), builder.hgatp(g_space, vmid));
  }
  builder.take_journal();
  pages.set_satp(builder.satp(space, 3));
  std::vector<Probe> every = huge_probes;
  every.insert(every.end(), tera_probes.begin(), tera_probes.end());
  every.insert(every.end(), guest_probes.begin(), guest_probes.end());
  pages.touch(every);

  builder.map(space, kHuge, 6 * kHuge, 4, kFirstFlags);
  pages.mappings[huge].pa = 6 * kHuge;
  pages.shoot({World::addr_action(kHuge + 0x2'3456'7000, 1)}, "4 KiB inside 256 TiB");
  pages.expect(every, "4 KiB inside 256 TiB");
  cover("addr_4k_removes_256t");
  check_counts(world);

  pages.touch(every);
  builder.map(space, 2 * kTera, 6 * kTera, 3, kFirstFlags);
  pages.mappings[tera].pa = 6 * kTera;
  pages.shoot({World::addr_action(2 * kTera + 0x41'2345'6000, 1)}, "4 KiB inside 512 GiB");
  pages.expect(every, "4 KiB inside 512 GiB");
  cover("addr_4k_removes_512g");
  check_counts(world);
  if (!hyp) return;

  // The guest page moves to the other 256 TiB G-stage page
  pages.touch(every);
  builder.map(vs_space, kHuge, 2 * kHuge, 4, kFirstFlags);
  pages.mappings[guest_huge].pa = 5 * kHuge;
  pages.shoot({scoped(World::addr_action(kHuge + 0x77'7777'7000, 1), vmid)}, "4 KiB inside a 256 TiB guest page");
  pages.expect(every, "4 KiB inside a 256 TiB guest page");
  check_counts(world);
}

// =============================================================================
// A range across two 512 GiB pages
// =============================================================================

TB_TEST(sv57_purge_straddle_512g) {
  World& world = World::create(env);
  need_sv57(world);
  watch_sv57_points(world);
  world.track_purges();
  model::PtBuilder& builder = world.builder;
  Pages pages(world);

  const int space = builder.new_space(Mode::Sv57);
  builder.map(space, 2 * kTera, 8 * kTera, 3, kFirstFlags);
  builder.map(space, 3 * kTera, 9 * kTera, 3, kFirstFlags);
  builder.map(space, 4 * kTera, 12 * kTera, 3, kFirstFlags);
  builder.take_journal();
  const int low = pages.add(2 * kTera, 8 * kTera);
  const int high = pages.add(3 * kTera, 9 * kTera);
  const int beyond = pages.add(4 * kTera, 12 * kTera);
  const std::vector<Probe> probes = {{low, kGiga + 0x1000},  {low, 5 * kGiga + 0x2000}, {low, kTera - 0x1000},
                                     {high, 0x3000},         {high, 6 * kGiga},         {high, 20 * kGiga + 0x4000},
                                     {beyond, 30 * kGiga + 0x5000}};
  pages.set_satp(builder.satp(space, 2));
  pages.touch(probes);

  builder.map(space, 2 * kTera, 10 * kTera, 3, kFirstFlags);
  builder.map(space, 3 * kTera, 11 * kTera, 3, kFirstFlags);
  pages.mappings[low].pa = 10 * kTera;
  pages.mappings[high].pa = 11 * kTera;
  pages.shoot({World::addr_action(3 * kTera - 0x1000, 2)}, "range across two 512 GiB pages");
  pages.expect(probes, "range across two 512 GiB pages");
  cover("addr_straddles_512g");
  check_counts(world);
}

// =============================================================================
// A range that passes the highest page number
// =============================================================================

// The highest Sv57 page has every tag bit set, so a two-page range from it
// goes on at page 0. In the HYP build a guest with vsatp Bare does the same
// with the highest guest physical page of Sv57x4.
TB_TEST(sv57_purge_wrap) {
  World& world = World::create(env);
  const bool hyp = need_sv57(world);
  watch_sv57_points(world);
  world.track_purges();
  model::PtBuilder& builder = world.builder;
  Pages pages(world);

  const int space = builder.new_space(Mode::Sv57);
  builder.map(space, kTopPage, 0x9000'0000, 0, kFirstFlags);
  builder.map(space, 0, 0x9000'1000, 0, kFirstFlags);
  builder.map(space, 0x1000, 0x9000'2000, 0, kFirstFlags);
  builder.map(space, kTopPage - 0x1000, 0x9000'3000, 0, kFirstFlags);
  const int top = pages.add(kTopPage, 0x9000'0000);
  const int zero = pages.add(0, 0x9000'1000);
  const int one = pages.add(0x1000, 0x9000'2000);
  const int below = pages.add(kTopPage - 0x1000, 0x9000'3000);
  std::vector<Probe> probes = {{top, 0x10}, {zero, 0x20}, {one, 0x30}, {below, 0x40}};

  const uint16_t vmid = 6;
  const uint64_t top_gpa = (uint64_t(1) << 59) - 0x1000;
  int g_space = -1;
  int guest_top = -1;
  int guest_zero = -1;
  if (hyp) {
    g_space = builder.new_space(Mode::Sv57x4);
    builder.map(g_space, top_gpa, 0x9100'0000, 0, kGuestFlags);
    builder.map(g_space, 0, 0x9100'1000, 0, kGuestFlags);
    builder.map(g_space, 0x1000, 0x9100'2000, 0, kGuestFlags);
    guest_top = pages.add(top_gpa, 0x9100'0000, true);
    guest_zero = pages.add(0, 0x9100'1000, true);
    const int guest_one = pages.add(0x1000, 0x9100'2000, true);
    probes.insert(probes.end(), {{guest_top, 0x50}, {guest_zero, 0x60}, {guest_one, 0x70}});
    pages.set_guest(0, builder.hgatp(g_space, vmid));
  }
  builder.take_journal();
  pages.set_satp(builder.satp(space, 4));
  pages.touch(probes);

  builder.map(space, kTopPage, 0xA000'0000, 0, kFirstFlags);
  builder.map(space, 0, 0xA000'1000, 0, kFirstFlags);
  pages.mappings[top].pa = 0xA000'0000;
  pages.mappings[zero].pa = 0xA000'1000;
  std::vector<Action> actions = {World::addr_action(kTopPage, 2)};
  if (hyp) {
    builder.map(g_space, top_gpa, 0xA100'0000, 0, kGuestFlags);
    builder.map(g_space, 0, 0xA100'1000, 0, kGuestFlags);
    pages.mappings[guest_top].pa = 0xA100'0000;
    pages.mappings[guest_zero].pa = 0xA100'1000;
    actions.push_back(scoped(World::addr_action(top_gpa, 2), vmid));
  }
  pages.shoot(actions, "range past the highest page");
  pages.expect(probes, "range past the highest page");
  cover("addr_wraps_top");
  check_counts(world);
}

// =============================================================================
// GPA action inside a 256 TiB G-stage page
// =============================================================================

// Entries of paged and Bare guests under one 256 TiB G-stage page go with a
// one-page GPA action that names none of their own pages
TB_TEST(sv57_purge_gpa_256t) {
  World& world = World::create(env);
  need_hyp(env);
  need_sv57(world);
  watch_sv57_points(world);
  world.track_purges();
  model::PtBuilder& builder = world.builder;
  Pages pages(world);
  const uint16_t vmid = 7;

  const int g_space = builder.new_space(Mode::Sv57x4);
  const int vs_space = builder.new_space(Mode::Sv57, g_space, 0x1'0000'0000);
  builder.map(g_space, kHuge, 2 * kHuge, 4, kGuestFlags);
  const uint64_t small = kHuge + 0x10'0000'0000;
  const uint64_t mega = kHuge + 0x20'0000'0000;
  for (int page = 0; page < 4; ++page) builder.map(vs_space, 0x4000'0000 + 0x1000 * page, small + 0x1000 * page, 0, kFirstFlags);
  builder.map(vs_space, 0x4020'0000, mega, 1, kFirstFlags);
  builder.map(vs_space, kHuge, kHuge, 4, kFirstFlags);
  builder.take_journal();

  const int paged_small = pages.add(0x4000'0000, 2 * kHuge + 0x10'0000'0000, true);
  const int paged_mega = pages.add(0x4020'0000, 2 * kHuge + 0x20'0000'0000, true);
  const int paged_huge = pages.add(kHuge, 2 * kHuge, true);
  const std::vector<Probe> paged = {{paged_small, 0x40}, {paged_small, 0x3080}, {paged_mega, 0x1'2340},
                                    {paged_huge, 5 * kGiga + 0x6000}};
  const int bare = pages.add(kHuge, 2 * kHuge, true);
  const std::vector<Probe> bare_probes = {{bare, 0x30'0000'1000}, {bare, 9 * kGiga + 0x2'0000}};

  const uint64_t vsatp = builder.satp(vs_space, 2);
  const uint64_t hgatp = builder.hgatp(g_space, vmid);
  pages.set_guest(vsatp, hgatp);
  pages.touch(paged);
  pages.set_guest(0, hgatp);
  pages.touch(bare_probes);

  builder.map(g_space, kHuge, 3 * kHuge, 4, kGuestFlags);
  for (Mapping& mapping : pages.mappings) mapping.pa += kHuge;
  pages.shoot({gpa_action(kHuge + 0x1234'5000, 1, vmid)}, "GPA inside a 256 TiB G-stage page");
  pages.expect(bare_probes, "GPA inside a 256 TiB G-stage page, vsatp Bare");
  pages.set_guest(vsatp, hgatp);
  pages.expect(paged, "GPA inside a 256 TiB G-stage page, vsatp Sv57");
  cover("gpa_in_256t_g_page");
  check_counts(world);
}

// =============================================================================
// Global Sv57 mappings survive an ASID action
// =============================================================================

TB_TEST(sv57_purge_asid_global) {
  World& world = World::create(env);
  const bool hyp = need_sv57(world);
  watch_sv57_points(world);
  world.track_purges();
  model::PtBuilder& builder = world.builder;
  Pages pages(world);
  const uint16_t asid = 6;
  const uint16_t vmid = 8;

  const int space = builder.new_space(Mode::Sv57);
  builder.map(space, 0x4000'0000, 0x9000'0000, 0, kFirstFlags | model::PTE_G);
  builder.map(space, kHuge, 2 * kHuge, 4, kFirstFlags | model::PTE_G);
  builder.map(space, 0x4000'1000, 0x9000'1000, 0, kFirstFlags);
  builder.map(space, 2 * kTera, 4 * kTera, 3, kFirstFlags);
  const int global_small = pages.add(0x4000'0000, 0x9000'0000);
  const int global_huge = pages.add(kHuge, 2 * kHuge);
  const int own_small = pages.add(0x4000'1000, 0x9000'1000);
  const int own_tera = pages.add(2 * kTera, 4 * kTera);
  std::vector<Probe> globals = {{global_small, 0x10}, {global_huge, 3 * kGiga + 0x20}};
  std::vector<Probe> owned = {{own_small, 0x30}, {own_tera, 5 * kGiga + 0x40}};

  int vs_space = -1;
  int guest_own = -1;
  if (hyp) {
    const int g_space = builder.new_space(Mode::Sv57x4);
    vs_space = builder.new_space(Mode::Sv57, g_space, 0x1'0000'0000);
    for (int page = 0; page < 3; ++page) builder.map(g_space, 0x5000'0000 + 0x1000 * page, 0xB000'0000 + 0x1000 * page, 0, kGuestFlags);
    builder.map(vs_space, 0x4000'0000, 0x5000'0000, 0, kFirstFlags | model::PTE_G);
    builder.map(vs_space, 0x4000'1000, 0x5000'1000, 0, kFirstFlags);
    const int guest_global = pages.add(0x4000'0000, 0xB000'0000, true);
    guest_own = pages.add(0x4000'1000, 0xB000'1000, true);
    globals.push_back({guest_global, 0x50});
    owned.push_back({guest_own, 0x60});
    pages.set_guest(builder.satp(vs_space, asid), builder.hgatp(g_space, vmid));
  }
  builder.take_journal();
  pages.set_satp(builder.satp(space, asid));
  std::vector<Probe> every = globals;
  every.insert(every.end(), owned.begin(), owned.end());
  pages.touch(every);

  builder.map(space, 0x4000'1000, 0x9100'1000, 0, kFirstFlags);
  builder.map(space, 2 * kTera, 6 * kTera, 3, kFirstFlags);
  pages.mappings[own_small].pa = 0x9100'1000;
  pages.mappings[own_tera].pa = 6 * kTera;
  std::vector<Action> actions = {World::asid_action(asid)};
  if (hyp) {
    builder.map(vs_space, 0x4000'1000, 0x5000'2000, 0, kFirstFlags);
    pages.mappings[guest_own].pa = 0xB000'2000;
    actions.push_back(World::asid_action(asid, true, vmid));
  }
  pages.shoot(actions, "ASID action");

  // Global entries still hit in the L1
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (const Probe& probe : globals) {
      uint64_t latency = 0;
      const XlateRsp rsp = world.translate(hart, kDtlb, pages.request(probe, kLoad), &latency);
      if (latency != 2 || rsp.fault) {
        env.fail(format("global page 0x%llx of hart %d answered after %llu cycles, fault %d",
                        (unsigned long long)pages.request(probe, kLoad).va, hart, (unsigned long long)latency,
                        rsp.fault));
      }
    }
  }
  pages.expect(every, "ASID action");
  cover("asid_keeps_global_sv57");
  check_counts(world);
}

// =============================================================================
// G-stage purges remove the combined entries of their VMID
// =============================================================================

// Sv57 guest pages over Sv57x4: 4 KiB pages inside a 512 GiB G-stage page,
// and 4 KiB fragments of a 256 TiB guest page over 4 KiB G-stage pages
TB_TEST(sv57_purge_gstage_combined) {
  World& world = World::create(env);
  need_hyp(env);
  need_sv57(world);
  watch_sv57_points(world);
  world.track_purges();
  model::PtBuilder& builder = world.builder;
  Pages pages(world);
  const uint16_t vmid = 9;

  // Sixteen harts of one guest walk with walk caches of their own
  env.watchdog = env.cycle() + 400000;

  const int g_space = builder.new_space(Mode::Sv57x4);
  const int vs_space = builder.new_space(Mode::Sv57, g_space, 0x1'0000'0000);
  builder.map(g_space, 2 * kTera, 4 * kTera, 3, kGuestFlags);
  for (int page = 0; page < 8; ++page) {
    builder.map(g_space, 0x6000'0000 + 0x1000 * page, 0xB000'0000 + 0x1000 * page, 0, kGuestFlags);
  }
  for (int page = 0; page < 4; ++page) {
    builder.map(vs_space, 0x4000'0000 + 0x1000 * page, 2 * kTera + 0x1000 * page, 0, kFirstFlags);
  }
  builder.map(vs_space, kHuge, 0, 4, kFirstFlags);
  builder.take_journal();
  pages.set_guest(builder.satp(vs_space, 3), builder.hgatp(g_space, vmid));

  const int over_tera = pages.add(0x4000'0000, 4 * kTera, true);
  std::vector<int> fragments;
  for (int page = 0; page < 8; ++page) {
    fragments.push_back(pages.add(kHuge + 0x6000'0000 + 0x1000 * page, 0xB000'0000 + 0x1000 * page, true));
  }
  std::vector<Probe> probes = {{over_tera, 0x40}, {over_tera, 0x2080}};
  for (int fragment : fragments) probes.push_back({fragment, 0x100});
  pages.touch(probes);

  // The 512 GiB G-stage page moves, purged by one page inside it
  builder.map(g_space, 2 * kTera, 6 * kTera, 3, kGuestFlags);
  pages.mappings[over_tera].pa = 6 * kTera;
  pages.shoot({gpa_action(2 * kTera + 0x5'0000'0000, 1, vmid)}, "GPA inside a 512 GiB G-stage page");
  pages.expect(probes, "GPA inside a 512 GiB G-stage page");
  check_counts(world);

  // One G-stage page under the 256 TiB guest page
  pages.touch(probes);
  builder.map(g_space, 0x6000'3000, 0xB100'3000, 0, kGuestFlags);
  pages.mappings[fragments[3]].pa = 0xB100'3000;
  pages.shoot({gpa_action(0x6000'3000, 1, vmid)}, "GPA under a 256 TiB guest page");
  pages.expect(probes, "GPA under a 256 TiB guest page");
  check_counts(world);

  // The G-stage table of those pages moves, and every page with it
  pages.touch(probes);
  const uint64_t pointer = builder.pte_addr(g_space, 0x6000'0000, 1);
  const uint64_t moved = builder.alloc_pages(1);
  for (int page = 0; page < 8; ++page) {
    world.mem.write64(moved + 8 * page, model::pte_make(0xB200'0000 + 0x1000 * page, kGuestFlags));
    pages.mappings[fragments[page]].pa = 0xB200'0000 + 0x1000 * page;
  }
  builder.write_pte_at(pointer, model::pte_make(moved, model::PTE_V));
  pages.shoot({vmid_action(vmid)}, "VMID after a G-stage table move");
  pages.expect(probes, "VMID after a G-stage table move");
  cover("gstage_purge_removes_vs");
  check_counts(world);
}

// =============================================================================
// Address bits above the tag are ignored
// =============================================================================

// The action's address differs from the entries' above VA[58] in the HYP
// build and above VA[56] in the NATIVE build
TB_TEST(sv57_purge_high_bits) {
  World& world = World::create(env);
  const bool hyp = need_sv57(world);
  watch_sv57_points(world);
  world.track_purges();
  model::PtBuilder& builder = world.builder;
  Pages pages(world);
  const uint64_t above = hyp ? 0xF800'0000'0000'0000 : 0xFE00'0000'0000'0000;
  const uint64_t small_va = 0x12'3456'7000;

  const int space = builder.new_space(Mode::Sv57);
  builder.map(space, small_va, 0x9000'0000, 0, kFirstFlags);
  builder.map(space, 2 * kTera, 4 * kTera, 3, kFirstFlags);
  const int small = pages.add(small_va, 0x9000'0000);
  const int tera = pages.add(2 * kTera, 4 * kTera);
  std::vector<Probe> probes = {{small, 0x10}, {tera, 3 * kGiga + 0x20}};

  const uint16_t vmid = 10;
  const uint64_t guest_gpa = 0x0400'0000'0000'5000;
  int g_space = -1;
  int guest = -1;
  if (hyp) {
    g_space = builder.new_space(Mode::Sv57x4);
    builder.map(g_space, guest_gpa, 0x9200'0000, 0, kGuestFlags);
    guest = pages.add(guest_gpa, 0x9200'0000, true);
    probes.push_back({guest, 0x30});
    pages.set_guest(0, builder.hgatp(g_space, vmid));
  }
  builder.take_journal();
  pages.set_satp(builder.satp(space, 5));
  pages.touch(probes);

  builder.map(space, small_va, 0x9100'0000, 0, kFirstFlags);
  builder.map(space, 2 * kTera, 6 * kTera, 3, kFirstFlags);
  pages.mappings[small].pa = 0x9100'0000;
  pages.mappings[tera].pa = 6 * kTera;
  std::vector<Action> actions = {World::addr_action(small_va ^ above, 1),
                                 World::addr_action((2 * kTera + 0x77'0000'0000) ^ above, 1)};
  if (hyp) {
    builder.map(g_space, guest_gpa, 0x9300'0000, 0, kGuestFlags);
    pages.mappings[guest].pa = 0x9300'0000;
    actions.push_back(scoped(World::addr_action(guest_gpa ^ above, 1), vmid));
  }
  pages.shoot(actions, "address bits above the tag");
  pages.expect(probes, "address bits above the tag");
  cover("addr_high_bits_ignored");
  check_counts(world);
}

// =============================================================================
// One action over entries of several modes
// =============================================================================

// Every hart holds one page under Sv39, Sv48 and Sv57, each under its own
// ASID, and in the HYP build under Bare, Sv39, Sv48 and Sv57 guests of one
// VMID, and under Bare guests of an Sv48x4 and an Sv57x4 VMID. One ADDR action
// per scope, then one GPA action of every VMID, remove them all.
TB_TEST(sv57_purge_modes) {
  World& world = World::create(env);
  const bool hyp = need_sv57(world);
  watch_sv57_points(world);
  world.track_purges();
  model::PtBuilder& builder = world.builder;
  Pages pages(world);
  const uint64_t va = 0x4000'5000;

  struct Context {
    bool     virt = false;
    uint64_t satp = 0;
    uint64_t vsatp = 0;
    uint64_t hgatp = 0;
    int      mapping = -1;
  };
  std::vector<Context> contexts;
  const Mode first_modes[] = {Mode::Sv39, Mode::Sv48, Mode::Sv57};
  std::vector<int> plain;
  for (int index = 0; index < 3; ++index) {
    const int space = builder.new_space(first_modes[index]);
    plain.push_back(space);
    builder.map(space, va, 0x9000'0000 + 0x1000 * index, 0, kFirstFlags);
    Context context;
    context.satp = builder.satp(space, static_cast<uint16_t>(index + 1));
    context.mapping = pages.add(va, 0x9000'0000 + 0x1000 * index);
    contexts.push_back(context);
  }

  const uint16_t vmid = 11;
  const uint16_t other_vmid = 12;
  int g_space = -1;
  int g_other = -1;
  std::vector<int> guests;
  if (hyp) {
    g_space = builder.new_space(Mode::Sv57x4);
    g_other = builder.new_space(Mode::Sv48x4);
    builder.map(g_space, va, 0xB000'0000, 0, kGuestFlags);
    builder.map(g_other, va, 0xB100'0000, 0, kGuestFlags);
    for (int page = 0; page < 6; ++page) {
      builder.map(g_space, 0x5000'0000 + 0x1000 * page, 0xB200'0000 + 0x1000 * page, 0, kGuestFlags);
    }
    Context bare;
    bare.virt = true;
    bare.hgatp = builder.hgatp(g_space, vmid);
    bare.mapping = pages.add(va, 0xB000'0000, true);
    contexts.push_back(bare);
    Context other = bare;
    other.hgatp = builder.hgatp(g_other, other_vmid);
    other.mapping = pages.add(va, 0xB100'0000, true);
    contexts.push_back(other);
    for (int index = 0; index < 3; ++index) {
      const int vs_space = builder.new_space(first_modes[index], g_space, 0x1'0000'0000 + 0x100'0000 * index);
      guests.push_back(vs_space);
      builder.map(vs_space, va, 0x5000'0000 + 0x1000 * index, 0, kFirstFlags);
      Context context = bare;
      context.vsatp = builder.satp(vs_space, static_cast<uint16_t>(index + 1));
      context.mapping = pages.add(va, 0xB200'0000 + 0x1000 * index, true);
      contexts.push_back(context);
    }
  }
  builder.take_journal();

  auto each_context = [&](const std::function<void(const Context&)>& body) {
    for (const Context& context : contexts) {
      if (context.virt) {
        pages.set_guest(context.vsatp, context.hgatp);
      } else {
        pages.set_satp(context.satp);
      }
      body(context);
    }
  };
  auto touch_all = [&] { each_context([&](const Context& context) { pages.touch({{context.mapping, 0x40}}); }); };
  auto expect_all = [&](const std::string& what) {
    each_context([&](const Context& context) { pages.expect({{context.mapping, 0x40}}, what); });
  };
  touch_all();

  // First-stage leaves of every mode move, one ADDR action per scope
  for (int index = 0; index < 3; ++index) {
    builder.map(plain[index], va, 0x9100'0000 + 0x1000 * index, 0, kFirstFlags);
    pages.mappings[contexts[index].mapping].pa = 0x9100'0000 + 0x1000 * index;
  }
  std::vector<Action> actions = {World::addr_action(va, 1)};
  if (hyp) {
    builder.map(g_space, va, 0xB000'8000, 0, kGuestFlags);
    pages.mappings[contexts[3].mapping].pa = 0xB000'8000;
    for (int index = 0; index < 3; ++index) {
      builder.map(guests[index], va, 0x5000'3000 + 0x1000 * index, 0, kFirstFlags);
      pages.mappings[contexts[5 + index].mapping].pa = 0xB200'3000 + 0x1000 * index;
    }
    actions.push_back(scoped(World::addr_action(va, 1), vmid));
  }
  pages.shoot(actions, "ADDR over several modes");
  expect_all("ADDR over several modes");
  check_counts(world);
  if (!hyp) {
    cover("action_several_modes");
    return;
  }

  // G-stage pages of an Sv48x4 and an Sv57x4 guest move, one GPA action of every VMID
  touch_all();
  builder.map(g_space, va, 0xB000'9000, 0, kGuestFlags);
  builder.map(g_other, va, 0xB100'9000, 0, kGuestFlags);
  pages.mappings[contexts[3].mapping].pa = 0xB000'9000;
  pages.mappings[contexts[4].mapping].pa = 0xB100'9000;
  pages.shoot({gpa_action(va, 1, vmid, true)}, "GPA of every VMID over two G-stage modes");
  expect_all("GPA of every VMID over two G-stage modes");
  cover("action_several_modes");
  check_counts(world);
}
