// =============================================================================
// tests_cov.cpp : link cases for the coverage plan
// =============================================================================

#include <vector>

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
