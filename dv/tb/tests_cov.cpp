// =============================================================================
// tests_cov.cpp : link, mode and page size cases for the coverage plan
// =============================================================================

#include <algorithm>
#include <vector>

#include "tb_access.h"
#include "tb_test.h"
#include "tb_world.h"
#include "tb_xc.h"

using namespace tb;
using model::Action;
using model::Mode;

namespace {

constexpr uint64_t kTableBase = 0x9000'0000;
constexpr uint16_t kSceneAsid = 1;
constexpr int      kSlots     = 32;

// A peer cluster other than the block's own
int peer_of(Env& env) { return (env.dut().cluster_id_i & 7) == 2 ? 3 : 2; }

// One Sv39 space of 4 KiB pages on every hart, mapped under ASID 1
std::vector<uint64_t> map_pages(World& world, int count) {
  const int space = world.builder.new_space(Mode::Sv39);
  std::vector<uint64_t> pages;
  for (int page = 0; page < count; ++page) {
    pages.push_back(0x4000'0000 + (uint64_t(page) << 12));
    world.builder.map(space, pages.back(), kTableBase + (uint64_t(page) << 12), 0, model::PTE_LEAF_RWX);
  }
  world.builder.take_journal();
  for (int hart = 0; hart < kNumHarts; ++hart) world.env.csr[hart].satp = world.builder.satp(space, kSceneAsid);
  return pages;
}

void warm(World& world, const std::vector<uint64_t>& pages) {
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (uint64_t page : pages) {
      XlateReq req;
      req.va = page + 0x40;
      req.access = kFetch;
      world.env.core(hart, kItlb).push(req);
      req.access = kLoad;
      world.env.core(hart, kDtlb).push(req);
    }
  }
  world.drain();
}

std::vector<uint8_t> framed(size_t flits) {
  std::vector<uint8_t> marks(flits, 0);
  marks.front() |= 1;
  marks.back() |= 2;
  return marks;
}

model::TargetMask remote_targets(int cluster, uint32_t harts) {
  model::TargetMask mask{};
  for (int hart = 0; hart < kClusterHarts; ++hart) {
    if (harts >> hart & 1) model::set_target(mask, kClusterHarts * cluster + hart);
  }
  return mask;
}

void expect_remote_done(World& world, const Shootdown& shootdown, int cluster, uint32_t harts) {
  for (int hart = 0; hart < kClusterHarts; ++hart) {
    if (!(harts >> hart & 1)) continue;
    const uint8_t seen = model::status_of(shootdown.status_bytes.data(), kClusterHarts * cluster + hart);
    if (seen != model::ST_DONE) {
      world.env.fail(format("request %u: hart %d of cluster %d has status %u, expected done",
                            unsigned(shootdown.seq), hart, cluster, unsigned(seen)));
    }
  }
}

void expect_empty_log(World& world) {
  const ApbResult status = world.env.apb().read(kRegErrStatus);
  if ((status.data & 0x1F) != 0 || (status.data >> 8 & 0xFF) != 0) {
    world.env.fail(format("error log not empty: ERR_STATUS 0x%08x", status.data));
  }
}

}  // namespace

// =============================================================================
// A REQ whose context still holds an earlier REQ waits for its ACK
// =============================================================================

// The peer sends a REQ whose ASID action needs a sweep of every L2, then the
// same REQ again, as it does after a HELLO of the block. The copy must wait
// for the context and be answered too. A second round sends, behind the
// first REQ, one with another sequence number, like the REQ of a request
// that timed out at its sender.
TB_TEST(cov_req_waits_context) {
  const int cluster = peer_of(env);
  PeerConfig steady;
  steady.ack_delay_min = 20;
  steady.ack_delay_max = 20;
  Bench bench = make_bench(env, {{cluster, steady}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  XcPeer& peer = fabric.peer(cluster);
  const std::vector<uint64_t> pages = map_pages(world, 4);
  const uint32_t local = world.all_harts_mask();
  warm(world, pages);

  for (int round = 0; round < 2; ++round) {
    const int index = fabric.issue(cluster, local, {World::asid_action(kSceneAsid)}, round % kNumHarts);
    env.run_until([&] { return peer.requests[index].sent != 0; }, 2000, "the peer's REQ");
    const PeerRequest& first = peer.requests[index];

    XcMessage behind;
    behind.type = kXcReq;
    behind.src = cluster;
    behind.dst = int(world.cluster);
    behind.tracker = first.tracker;
    behind.seq = round == 0 ? first.seq : static_cast<uint16_t>(first.seq + 0x2000);
    behind.origin = first.origin;
    behind.harts = first.harts;
    behind.actions = first.actions;
    const std::vector<uint64_t> flits = behind.flits();
    const uint64_t injected = env.cycle();
    peer.extra_acks.push_back({behind.tracker, behind.seq});
    fabric.inject_raw(cluster, kVcReq, flits, framed(flits.size()));

    // The first REQ holds its context for the sweep, long after the second has arrived
    env.run_until([&] { return peer.requests[index].acked != 0; }, 4000, "the ACK of the first REQ");
    const uint64_t held = peer.requests[index].acked - injected;
    if (held < 100) env.fail(format("round %d: first REQ answered %llu cycles after the second was sent, too early "
                                    "for a wait", round, (unsigned long long)held));
    if (round == 1 && peer.extra_acks.empty()) env.fail("the REQ behind was answered before the first");
    env.run_until([&] { return peer.extra_acks.empty(); }, 4000, "the ACK of the REQ that waited");
    fabric.wait_quiet(4000);
    world.drain();
    warm(world, pages);
  }
  expect_empty_log(world);
}

// =============================================================================
// A HELLO meets every position of the distributor's slot scan
// =============================================================================

// Two requests hold REQs to a peer that does not answer until it resets. Its
// HELLO then reaches the block in a different cycle of the slot count in each
// round, so that the block takes it while its slot scan stands on each slot
// in turn, among them the two that wait for the peer's ACK.
TB_TEST(cov_hello_resend_sweep) {
  const int cluster = peer_of(env);
  PeerConfig holding;
  holding.kind = PeerKind::Slow;
  holding.ack_delay_min = 1'000'000;
  holding.ack_delay_max = 1'000'000;
  Bench bench = make_bench(env, {{cluster, holding}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  XcPeer& peer = fabric.peer(cluster);
  fabric.latency_min = 4;
  fabric.latency_max = 4;
  fabric.rx_gap = 0.0;
  const std::vector<uint64_t> pages = map_pages(world, 2);
  warm(world, pages);

  for (int round = 0; round < 2 * kSlots; ++round) {
    fabric.configure(cluster, holding);
    const RingResult first = world.ring(0, remote_targets(cluster, 0x0001), {World::addr_action(pages[0], 1)});
    const RingResult second =
        world.ring(1 % kNumHarts, remote_targets(cluster, 0x0002), {World::addr_action(pages[1], 1)});
    if (!first.accepted || !second.accepted) env.fail("doorbell refused");
    env.run_until(
        [&] {
          const XcFabric::RemoteTrack* one = fabric.track(first.index, cluster);
          const XcFabric::RemoteTrack* two = fabric.track(second.index, cluster);
          return one && two && one->req_sent != 0 && two->req_sent != 0 && !fabric.dut_inside(kVcReq);
        },
        2000, "both REQs on the link");
    env.run_until([&] { return peer.busy_contexts() == 2; }, 200, "both REQs at the peer");

    env.run_until([&] { return env.cycle() % kSlots == uint64_t(round % kSlots); }, 2 * kSlots, "the round's phase");
    fabric.reset_peer(cluster);
    fabric.configure(cluster, PeerConfig());

    world.wait_complete(first.index, 4000);
    world.wait_complete(second.index, 4000);
    expect_remote_done(world, world.shootdowns[first.index], cluster, 0x0001);
    expect_remote_done(world, world.shootdowns[second.index], cluster, 0x0002);
    env.run_until([&] { return peer.ready(); }, 2000, "the HELLO_ACK to the peer");
    fabric.wait_quiet(4000);
  }
  expect_empty_log(world);
}

// =============================================================================
// Modes and page sizes of the Sv57 release
// =============================================================================

namespace {

constexpr unsigned kHugeShift = 48;

const char* mode_name(Mode mode) {
  static const char* const kNames[] = {"bare", "sv39", "sv48", "sv57", "sv39x4", "sv48x4", "sv57x4"};
  return kNames[static_cast<unsigned>(mode)];
}

model::HartCtx context_of(const HartCsr& csr) {
  model::HartCtx ctx;
  ctx.satp = csr.satp;
  ctx.vsatp = csr.vsatp;
  ctx.hgatp = csr.hgatp;
  ctx.sum = csr.sum;
  ctx.mxr = csr.mxr;
  ctx.vsum = csr.vsum;
  ctx.vmxr = csr.vmxr;
  ctx.adue = csr.adue;
  ctx.hadue = csr.hadue;
  return ctx;
}

// Points of one answer that the scoreboard accepted
void count_answer(World& world, const Accepted& record, const XlateRsp& rsp, uint64_t cycle) {
  const bool virt = !world.env.native() && record.req.virt;
  const bool sv57 = world.model->hyp_sv57;
  const model::HartCtx ctx = context_of(record.csr);
  const Mode first = model::first_stage_mode(virt ? ctx.vsatp : ctx.satp, world.build, sv57);
  const Mode g_stage = virt ? model::g_stage_mode(ctx.hgatp, sv57) : Mode::Bare;
  const bool missed = cycle - record.accept_cycle > 2;

  // Answered under a mode that the hart's inputs no longer hold
  const HartCsr& now = world.env.csr[record.hart];
  const Mode first_now = model::first_stage_mode(virt ? now.vsatp : now.satp, world.build, sv57);
  const Mode g_now = virt ? model::g_stage_mode(now.hgatp, sv57) : Mode::Bare;
  if (missed && (first_now != first || g_now != g_stage)) cover("miss_across_mode_change");

  if (rsp.fault) return;
  if (virt) cover(format("mode_pair_%s_%s", mode_name(first), mode_name(g_stage)));

  // Page sizes of the current tables only; an older answer has no known size
  const model::WalkResult walk = world.model->walk(ctx, World::to_model(record.req, record.tag));
  if (walk.rsp.fault || walk.rsp.paddr != rsp.pa) return;
  if (first != Mode::Bare && walk.page_shift == kHugeShift) cover(virt ? "leaf_256t_vs" : "leaf_256t_s");
  if (g_stage != Mode::Bare && walk.g_page_shift == kHugeShift) cover("leaf_256t_g");
  if (virt && first != Mode::Bare && walk.page_shift == kHugeShift && walk.g_page_shift < kHugeShift) {
    cover("frag_256t_combined");
  }
  const unsigned size = virt ? std::min(walk.page_shift, walk.g_page_shift) : walk.page_shift;
  if (size == kHugeShift && missed) cover("frag_256t_l2");
}

}  // namespace

namespace tb {

bool need_sv57(World& world) {
  const ApbResult info = world.env.apb().read(kRegBuild);
  const uint32_t expected = world.env.native() ? 0x2 : 0x6;
  if ((info.data & 0x6) != expected) {
    world.env.fail(format("BUILD reads 0x%08x, expected Sv57 bits 0x%x", info.data, expected));
  }
  if (!world.env.native()) world.model->hyp_sv57 = true;
  return !world.env.native();
}

void watch_sv57_points(World& world) {
  Env& env = world.env;
  const XlateCheck inner = env.check;
  env.check = [&world, inner](const Accepted& record, const XlateRsp& rsp, uint64_t cycle) {
    const std::string verdict = inner ? inner(record, rsp, cycle) : std::string();
    if (verdict.empty()) count_answer(world, record, rsp, cycle);
    return verdict;
  };
}

}  // namespace tb

// Every pair of VS-stage and G-stage modes, with a 256 TiB leaf in each stage
// that has one. The NATIVE build runs the three single-stage modes.
TB_TEST(cov_sv57_mode_pairs) {
  World& world = World::create(env);
  const bool hyp = need_sv57(world);
  watch_sv57_points(world);
  model::PtBuilder& builder = world.builder;
  const uint64_t huge = uint64_t(1) << kHugeShift;
  const uint64_t first_flags = model::PTE_LEAF_RWX;
  const uint64_t g_flags = model::PTE_LEAF_RWX | model::PTE_U;

  auto run_both = [&](const std::vector<uint64_t>& addresses, bool virt) {
    for (uint64_t va : addresses) {
      XlateReq req;
      req.va = va;
      req.virt = virt;
      for (int pass = 0; pass < 2; ++pass) {
        req.access = kFetch;
        world.translate(0, kItlb, req);
        req.access = kLoad;
        world.translate(0, kDtlb, req);
      }
    }
  };

  // Single stage
  const Mode first_modes[] = {Mode::Sv39, Mode::Sv48, Mode::Sv57};
  uint16_t asid = 1;
  for (const Mode mode : first_modes) {
    const int space = builder.new_space(mode);
    builder.map(space, 0x4000'1000, 0x9000'1000, 0, first_flags);
    if (mode == Mode::Sv57) builder.map(space, huge, 2 * huge, 4, first_flags);
    builder.take_journal();
    env.csr[0].satp = builder.satp(space, asid++);
    run_both({0x4000'1040, huge + 0x1234'5678'9000, 2 * huge - 0x1000}, false);
  }
  if (!hyp) return;

  // Two stages. The VS-stage tables of a Bare G-stage are in host memory.
  const Mode g_modes[] = {Mode::Bare, Mode::Sv39x4, Mode::Sv48x4, Mode::Sv57x4};
  const Mode vs_modes[] = {Mode::Bare, Mode::Sv39, Mode::Sv48, Mode::Sv57};
  uint16_t vmid = 1;
  uint64_t table_base = 0x1'0000'0000;
  for (const Mode g_mode : g_modes) {
    int g_space = -1;
    if (g_mode != Mode::Bare) {
      g_space = builder.new_space(g_mode);
      builder.map(g_space, 0x5000'0000, 0xA000'0000, 0, g_flags);
      builder.map(g_space, 0x6000'0000, 0xA000'1000, 0, g_flags);
      if (g_mode == Mode::Sv57x4) builder.map(g_space, huge, 3 * huge, 4, g_flags);
    }
    const uint64_t hgatp = g_space < 0 ? 0 : builder.hgatp(g_space, vmid);
    for (const Mode vs_mode : vs_modes) {
      std::vector<uint64_t> addresses;
      uint64_t vsatp = 0;
      if (vs_mode == Mode::Bare) {
        addresses = {0x5000'0040, 0x6000'0080};
        if (g_mode == Mode::Sv57x4) addresses.push_back(huge + 0x55'5555'5000);
      } else {
        const int vs_space = g_space < 0 ? builder.new_space(vs_mode) : builder.new_space(vs_mode, g_space, table_base);
        table_base += 0x100'0000;
        builder.map(vs_space, 0x4000'1000, 0x5000'0000, 0, first_flags);
        addresses = {0x4000'1040};
        if (vs_mode == Mode::Sv57) {
          builder.map(vs_space, huge, 0, 4, first_flags);
          addresses.push_back(huge + 0x6000'0100);
        }
        if (g_mode == Mode::Sv57x4) {
          builder.map(vs_space, 0x4000'2000, huge + 0x7000'0000, 0, first_flags);
          addresses.push_back(0x4000'2010);
        }
        vsatp = builder.satp(vs_space, asid++);
      }
      builder.take_journal();
      env.csr[0].vsatp = vsatp;
      env.csr[0].hgatp = hgatp;
      run_both(addresses, true);
    }
    ++vmid;
  }
}
